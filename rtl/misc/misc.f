rtl/misc/lse_misc_apb.sv
rtl/misc/lse_misc_root.sv
rtl/misc/lse_misc_req.sv
rtl/misc/lse_misc_dvm.sv
rtl/misc/lse_misc_egress.sv
rtl/misc/lse_misc_regs.sv
rtl/misc/lse_misc_node.sv
