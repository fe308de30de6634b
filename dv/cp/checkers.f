rtl/cp/lse_cluster_port_chk.sv
rtl/cp/lse_cp_binds.sv
