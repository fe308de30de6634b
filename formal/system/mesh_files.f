lse_pkg.sv
lse_fifo.sv
lse_credit_counter.sv
lse_credit_grant.sv
lse_arb_rr.sv
lse_arb_age.sv
lse_ras_record.sv
lse_cfg_page.sv
lse_xp_buffer.sv
lse_xp_input.sv
lse_xp_output.sv
lse_xp_channel.sv
lse_xp_ring.sv
lse_xp_regs.sv
lse_xp.sv
lse_mesh.sv
