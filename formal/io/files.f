lse_pkg.sv
lse_fifo.sv
lse_arb_rr.sv
lse_credit_counter.sv
lse_credit_grant.sv
lse_ras_record.sv
lse_cfg_page.sv
lse_rn_sam.sv
lse_io_br_pkg.sv
lse_io_br_split.sv
lse_io_br_alloc.sv
lse_io_br_req.sv
lse_io_br_rd.sv
lse_io_br_wr.sv
lse_io_br_regs.sv
lse_io_bridge.sv
