// Checker binds for the common library.
bind lse_fifo lse_fifo_chk #(
    .Width(Width),
    .Depth(Depth)
) u_lse_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .count(count)
);

bind lse_credit_counter lse_credit_counter_chk #(
    .MaxCredits(MaxCredits)
) u_lse_credit_counter_chk (
    .clk(clk),
    .rst_n(rst_n),
    .crd_grant(crd_grant),
    .crd_spend(crd_spend),
    .crd_count(crd_count)
);

bind lse_credit_grant lse_credit_grant_chk #(
    .Depth(Depth)
) u_lse_credit_grant_chk (
    .clk(clk),
    .rst_n(rst_n),
    .grant_enable(grant_enable),
    .slot_freed(slot_freed),
    .crd_pulse(crd_pulse),
    .owed(owed_q)
);

bind lse_arb_rr lse_arb_chk #(
    .Requesters(Requesters)
) u_lse_arb_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (req),
    .grant(grant)
);

bind lse_arb_age lse_arb_chk #(
    .Requesters(Requesters)
) u_lse_arb_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (req),
    .grant(grant)
);
