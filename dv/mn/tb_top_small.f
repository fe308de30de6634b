dv/mn/tb_top.sv
