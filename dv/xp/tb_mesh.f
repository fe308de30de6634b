-f rtl/common/common.f
-f dv/common/checkers.f
-f rtl/xp/xp.f
-f rtl/xp/xp_chk.f
dv/xp/xp_tb_pkg.sv
dv/xp/mesh_env.sv
dv/xp/tb_mesh.sv
