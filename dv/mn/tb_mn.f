-f rtl/common/common.f
-f dv/common/checkers.f
-f rtl/misc/misc.f
-f rtl/misc/checkers.f
dv/mn/tb_mn.sv
