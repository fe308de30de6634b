// Binds the simulation checkers of the formal properties into every proved unit.
bind lse_fifo lse_fifo_sva #(
    .Width(Width),
    .Depth(Depth)
) u_fifo_sva (
    .clk(clk),
    .rst_n(rst_n),
    .wr_valid(wr_valid),
    .wr_data(wr_data),
    .wr_ready(wr_ready),
    .rd_valid(rd_valid),
    .rd_data(rd_data),
    .rd_ready(rd_ready),
    .count(count)
);

bind lse_credit_counter lse_credit_counter_sva #(
    .MaxCredits(MaxCredits)
) u_credit_counter_sva (
    .clk(clk),
    .rst_n(rst_n),
    .crd_grant(crd_grant),
    .crd_spend(crd_spend),
    .crd_available(crd_available),
    .crd_count(crd_count)
);

bind lse_credit_grant lse_credit_grant_sva #(
    .Depth(Depth)
) u_credit_grant_sva (
    .clk(clk),
    .rst_n(rst_n),
    .grant_enable(grant_enable),
    .slot_freed(slot_freed),
    .crd_pulse(crd_pulse),
    .owed(owed_q)
);

bind lse_arb_rr lse_arb_sva #(
    .Requesters(Requesters),
    .AgeWidth(1),
    .UseAge(1'b0)
) u_arb_sva (
    .clk(clk),
    .rst_n(rst_n),
    .req(req),
    .age('0),
    .grant(grant),
    .advance(advance)
);

bind lse_arb_age lse_arb_sva #(
    .Requesters(Requesters),
    .AgeWidth(AgeWidth),
    .UseAge(1'b1)
) u_arb_sva (
    .clk(clk),
    .rst_n(rst_n),
    .req(req),
    .age(age),
    .grant(grant),
    .advance(advance)
);

bind lse_xp_channel lse_xp_sva #(
    .Width(Width),
    .IsData(IsData),
    .X(X),
    .Y(Y),
    .Dim(Dim),
    .DevPorts(DevPorts),
    .DevPresent(DevPresent),
    .Depth(Depth),
    .MeshCredits(MeshCredits),
    .DevCredits(DevCredits)
) u_xp_sva (
    .clk(clk),
    .rst_n(rst_n),
    .link_xp_valid(link_xp_valid),
    .link_xp_flit(link_xp_flit),
    .xp_link_crd(xp_link_crd),
    .xp_link_valid(xp_link_valid),
    .xp_link_flit(xp_link_flit),
    .link_xp_crd(link_xp_crd),
    .buffer_count(buffer_count),
    .out_crd_available(out_crd_available)
);
