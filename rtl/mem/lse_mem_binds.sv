// Checker binds for the memory port.
bind lse_mem_port lse_mem_port_chk #(
    .ReadSlots (ReadSlots),
    .WriteSlots(WriteSlots)
) u_lse_mem_port_chk (
    .clk(clk),
    .rst_n(rst_n),
    .mp_mem_aw(mp_mem_aw),
    .mp_mem_awvalid(mp_mem_awvalid),
    .mem_mp_awready(mem_mp_awready),
    .mp_mem_w(mp_mem_w),
    .mp_mem_wvalid(mp_mem_wvalid),
    .mem_mp_wready(mem_mp_wready),
    .mem_mp_b(mem_mp_b),
    .mem_mp_bvalid(mem_mp_bvalid),
    .mp_mem_bready(mp_mem_bready),
    .mp_mem_ar(mp_mem_ar),
    .mp_mem_arvalid(mp_mem_arvalid),
    .mem_mp_arready(mem_mp_arready),
    .mem_mp_r(mem_mp_r),
    .mem_mp_rvalid(mem_mp_rvalid),
    .mp_mem_rready(mp_mem_rready),
    .rd_slots_used(rd_slots_used),
    .wr_slots_used(wr_slots_used)
);

bind lse_mem_rd lse_mem_rd_chk #(
    .OutDepth(OutDepth)
) u_lse_mem_rd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .beat_send(beat_send),
    .s1_valid_q(s1_valid_q),
    .out_queue_ready(out_queue_ready),
    .out_count(out_count),
    .out_held_q(out_held_q),
    .dat_load(dat_load),
    .dat_credit(dat_credit)
);
