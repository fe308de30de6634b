-f rtl/common/common.f
-f rtl/mem/mem.f
-f dv/common/checkers.f
-f rtl/mem/checkers.f
dv/mem/mem_axi_model.sv
dv/mem/tb_mem_port.sv
