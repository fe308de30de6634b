rtl/mem/lse_mem_port_chk.sv
rtl/mem/lse_mem_rd_chk.sv
rtl/mem/lse_mem_binds.sv
