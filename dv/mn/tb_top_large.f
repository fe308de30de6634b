+define+TB_BUILD_LARGE
dv/mn/tb_top.sv
