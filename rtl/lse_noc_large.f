-f rtl/lse_noc_core.f
rtl/top/lse_noc_large.sv
