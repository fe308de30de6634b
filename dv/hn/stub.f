rtl/common/lse_pkg.sv
+define+HN_STUB
-f dv/hn/bench.f
dv/hn/tb_hn_stub.sv
