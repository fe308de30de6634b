// Random legal traffic through the proved units with the simulation checkers bound.
module tb_formal_sva;

  localparam int unsigned Cycles = 40000;
  localparam int unsigned PhaseCycles = 2000;
  localparam int unsigned ResetCycle = 21000;
  localparam int unsigned MinTracked = 400;
  localparam int unsigned LinkDepth = 4;

  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  logic       live;
  logic [7:0] send_rate;
  logic [7:0] drain_rate;

  always #5 clk = ~clk;

  // CROSSPOINTS
  // a middle crosspoint of the 4x4 mesh and a corner of the 2x2 mesh
  formal_sva_xp #(
      .X(1),
      .Y(1),
      .Dim(4),
      .DevPorts(2),
      .DevPresent(4'b0011)
  ) u_xp_middle (
      .clk(clk),
      .rst_n(rst_n),
      .live(live),
      .send_rate(send_rate),
      .drain_rate(drain_rate)
  );

  formal_sva_xp #(
      .X(0),
      .Y(0),
      .Dim(2),
      .DevPorts(4),
      .DevPresent(4'b0111)
  ) u_xp_corner (
      .clk(clk),
      .rst_n(rst_n),
      .live(live),
      .send_rate(send_rate),
      .drain_rate(drain_rate)
  );

  // CREDIT LINK
  // The crosspoint always enables its credits, so this link also covers a
  // receiver that holds them back.
  logic                                 link_grant_enable;
  logic                                 link_send_wanted;
  logic                                 link_spend;
  logic                                 link_crd_available;
  logic [lse_pkg::CreditCountWidth-1:0] link_crd_count;
  logic                                 link_crd_pulse;
  logic                                 link_valid_q;
  logic [                         15:0] link_data_q;
  logic                                 link_wr_ready;
  logic                                 link_rd_valid;
  logic [                         15:0] link_rd_data;
  logic                                 link_pop;
  logic [      $clog2(LinkDepth+1)-1:0] link_count;

  assign link_spend = link_send_wanted && link_crd_available;

  lse_credit_counter #(
      .MaxCredits(LinkDepth)
  ) u_link_counter (
      .clk(clk),
      .rst_n(rst_n),
      .crd_grant(link_crd_pulse),
      .crd_spend(link_spend),
      .crd_available(link_crd_available),
      .crd_count(link_crd_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_valid_q <= 1'b0;
      link_data_q <= '0;
      link_send_wanted <= 1'b0;
      link_grant_enable <= 1'b0;
      link_pop <= 1'b0;
    end else begin
      link_valid_q <= link_spend;
      if (link_spend) link_data_q <= 16'($urandom);
      link_send_wanted <= $urandom_range(99) < send_rate;
      link_grant_enable <= link_grant_enable ? $urandom_range(49) != 0 : $urandom_range(9) == 0;
      link_pop <= live || $urandom_range(99) < drain_rate;
    end
  end

  lse_fifo #(
      .Width(16),
      .Depth(LinkDepth)
  ) u_link_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(link_valid_q),
      .wr_data(link_data_q),
      .wr_ready(link_wr_ready),
      .rd_valid(link_rd_valid),
      .rd_data(link_rd_data),
      .rd_ready(link_pop),
      .count(link_count)
  );

  lse_credit_grant #(
      .Depth(LinkDepth)
  ) u_link_grant (
      .clk(clk),
      .rst_n(rst_n),
      .grant_enable(link_grant_enable),
      .slot_freed(link_rd_valid && link_pop),
      .crd_pulse(link_crd_pulse)
  );

  a_link_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) link_valid_q |-> link_wr_ready)
  else formal_sva_pkg::fail("a_link_no_overflow", $sformatf("%m"));

  a_link_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(u_link_grant.owed_q) + 32'(link_crd_pulse) + 32'(link_crd_count) + 32'(link_valid_q)
      + 32'(link_count) == LinkDepth)
  else formal_sva_pkg::fail("a_link_conserved", $sformatf("%m"));

  // ROUND ROBIN WITH HELD GRANTS
  // The crosspoint advances on every grant, this arbiter also holds them.
  logic [4:0] rr_req;
  logic [4:0] rr_grant;
  logic       rr_advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_req <= '0;
      rr_advance <= 1'b0;
    end else begin
      for (int unsigned i = 0; i < 5; i++) begin
        if (!rr_req[i] || (rr_grant[i] && rr_advance)) rr_req[i] <= $urandom_range(2) != 0;
      end
      rr_advance <= $urandom_range(3) != 0;
    end
  end

  lse_arb_rr #(
      .Requesters(5)
  ) u_rr (
      .clk(clk),
      .rst_n(rst_n),
      .req(rr_req),
      .grant(rr_grant),
      .advance(rr_advance)
  );

  // PHASES
  // Rates and live receivers change every phase, and a reset hits the run
  // in the middle of traffic.
  initial begin
    live = 1'b0;
    send_rate = 8'd50;
    drain_rate = 8'd50;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      if (cycle % PhaseCycles == 0) begin
        live <= (cycle / PhaseCycles) % 3 == 1;
        send_rate <= 8'($urandom_range(100, 20));
        drain_rate <= 8'($urandom_range(90, 10));
      end
      if (cycle == ResetCycle) rst_n <= 1'b0;
      if (cycle == ResetCycle + 2) begin
        @(negedge clk);
        rst_n = 1'b1;
      end
    end

    if (formal_sva_pkg::tracked < MinTracked) begin
      formal_sva_pkg::fail($sformatf("at least %0d tracked flits and words leaving", MinTracked),
                           $sformatf("%m"));
    end
    $display("%0d passed, %0d failed", formal_sva_pkg::tracked, formal_sva_pkg::failures);
    if (formal_sva_pkg::failures != 0) $fatal(1, "formal property checkers failed");
    $finish;
  end

endmodule
