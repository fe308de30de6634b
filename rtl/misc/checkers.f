rtl/misc/lse_misc_node_chk.sv
rtl/misc/lse_misc_binds.sv
