[options]
mode prove

[engines]
abc pdr

[script]
read_slang -G Depth=16 --top lse_credit_formal lse_pkg.sv lse_credit_counter.sv lse_credit_grant.sv lse_credit_formal.sv
prep -top lse_credit_formal

[files]
../../rtl/common/lse_pkg.sv
../../rtl/common/lse_credit_counter.sv
../../rtl/common/lse_credit_grant.sv
lse_credit_formal.sv
