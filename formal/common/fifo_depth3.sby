[options]
mode prove

[engines]
abc pdr

[script]
read_slang -G Depth=3 --top lse_fifo_formal lse_pkg.sv lse_fifo.sv lse_fifo_formal.sv
prep -top lse_fifo_formal

[files]
../../rtl/common/lse_pkg.sv
../../rtl/common/lse_fifo.sv
lse_fifo_formal.sv
