+incdir+dv/hn
dv/hn/hn_dev_if.sv
dv/hn/hn_tb_pkg.sv
dv/hn/tb_hn.sv
