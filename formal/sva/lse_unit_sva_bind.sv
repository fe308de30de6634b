// Binds the order checkers into every I/O bridge and memory port.
bind lse_io_bridge lse_io_bridge_sva u_order_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ib_xp_req(ib_xp_req),
    .xp_ib_rsp(xp_ib_rsp),
    .xp_ib_dat(xp_ib_dat),
    .ib_xp_dat(ib_xp_dat),
    .info(u_req.info_q)
);

bind lse_mem_port lse_mem_port_sva u_order_sva (
    .clk(clk),
    .rst_n(rst_n),
    .xp_mp_req(xp_mp_req),
    .mp_xp_dat(mp_xp_dat),
    .mp_mem_aw(mp_mem_aw),
    .mp_mem_awvalid(mp_mem_awvalid),
    .mem_mp_awready(mem_mp_awready),
    .mem_mp_b(mem_mp_b),
    .mem_mp_bvalid(mem_mp_bvalid),
    .mp_mem_bready(mp_mem_bready),
    .mp_mem_ar(mp_mem_ar),
    .mp_mem_arvalid(mp_mem_arvalid),
    .mem_mp_arready(mem_mp_arready)
);
