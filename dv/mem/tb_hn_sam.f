rtl/common/lse_pkg.sv
rtl/hn/lse_hn_sam.sv
dv/mem/tb_hn_sam.sv
