// Proof harness for one credit link: lse_credit_counter at the sender, lse_credit_grant at the receiver.
module lse_credit_formal #(
    parameter int unsigned Depth = 4
) (
    input logic clk,
    input logic reset_request,
    input logic send_wanted,
    input logic free_wanted,
    input logic grant_enable
);
  localparam int unsigned CountWidth = lse_pkg::CreditCountWidth;
  localparam int unsigned OwedWidth = $clog2(Depth + 1);
  localparam int unsigned SumWidth = CountWidth + 2;

  logic rst_n;
  logic start_q = 1'b1;

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q && !reset_request;

  // SENDER
  logic                  crd_spend;
  logic                  crd_available;
  logic [CountWidth-1:0] crd_count;
  logic                  crd_pulse;
  logic                  link_valid_q;

  // The sender obeys the link rule and spends only a credit it holds.
  assign crd_spend = send_wanted && crd_available;

  lse_credit_counter #(
      .MaxCredits(Depth)
  ) u_counter (
      .clk(clk),
      .rst_n(rst_n),
      .crd_grant(crd_pulse),
      .crd_spend(crd_spend),
      .crd_available(crd_available),
      .crd_count(crd_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) link_valid_q <= 1'b0;
    else link_valid_q <= crd_spend;
  end

  // RECEIVER
  // The buffer is modelled by its occupancy. A place is freed only when a flit
  // is held, and the flit that arrives in the same cycle may leave at once.
  logic [OwedWidth:0] occupancy_q;
  logic               slot_freed;

  assign slot_freed = free_wanted && (occupancy_q != '0 || link_valid_q);

  always_ff @(posedge clk) begin
    if (!rst_n) occupancy_q <= '0;
    else occupancy_q <= occupancy_q + (OwedWidth + 1)'(link_valid_q) - (OwedWidth + 1)'(slot_freed);
  end

  lse_credit_grant #(
      .Depth(Depth)
  ) u_grant (
      .clk(clk),
      .rst_n(rst_n),
      .grant_enable(grant_enable),
      .slot_freed(slot_freed),
      .crd_pulse(crd_pulse)
  );

  // REFERENCE
  logic [CountWidth-1:0] expected_count_q;
  logic                  enable_q;
  logic                  owing_q;
  logic [  SumWidth-1:0] credit_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_count_q <= '0;
      enable_q <= 1'b0;
      owing_q <= 1'b0;
    end else begin
      expected_count_q <= expected_count_q + CountWidth'(crd_pulse) - CountWidth'(crd_spend);
      enable_q <= grant_enable;
      owing_q <= grant_enable && u_grant.owed_q != '0;
    end
  end

  // Every credit is in exactly one place: owed by the receiver, on its way as a
  // pulse, held by the sender, spent on a flit on the link, or a buffer place.
  assign credit_sum = SumWidth'(u_grant.owed_q) + SumWidth'(crd_pulse) + SumWidth'(crd_count)
      + SumWidth'(link_valid_q) + SumWidth'(occupancy_q);

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      a_count_matches : assert (crd_count == expected_count_q);
      a_available : assert (crd_available == (crd_count != '0));
      a_count_bound : assert (crd_count <= CountWidth'(Depth));
      a_owed_bound : assert (u_grant.owed_q <= OwedWidth'(Depth));
      a_no_overflow : assert (occupancy_q <= (OwedWidth + 1)'(Depth));
      a_credits_conserved : assert (credit_sum == SumWidth'(Depth));
      a_pulse_enabled : assert (!crd_pulse || enable_q);
      a_owed_emitted : assert (!owing_q || crd_pulse);
    end
  end

endmodule
