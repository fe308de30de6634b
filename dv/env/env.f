+incdir+dv/env
dv/env/lse_dv_pkg.sv
dv/env/lse_cluster_if.sv
dv/env/lse_axi_if.sv
dv/env/lse_apb_if.sv
