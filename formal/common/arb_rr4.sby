[options]
mode prove

[engines]
abc pdr

[script]
read_slang -G Requesters=4 -G UseAge=0 --top lse_arb_formal lse_pkg.sv lse_arb_rr.sv lse_arb_age.sv lse_arb_formal.sv
prep -top lse_arb_formal

[files]
../../rtl/common/lse_pkg.sv
../../rtl/common/lse_arb_rr.sv
../../rtl/common/lse_arb_age.sv
lse_arb_formal.sv
