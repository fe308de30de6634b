// Simulation checker for lse_credit_grant: the properties of the credit link proof at the receiver.
module lse_credit_grant_sva #(
    parameter int unsigned Depth = 4,
    localparam int unsigned OwedWidth = $clog2(Depth + 1)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 grant_enable,
    input logic                 slot_freed,
    input logic                 crd_pulse,
    input logic [OwedWidth-1:0] owed
);

  // Credits the receiver still owes, from its own pulses and freed places.
  logic [OwedWidth+1:0] expected_owed_q;
  logic                 started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_owed_q <= (OwedWidth + 2)'(Depth);
      started_q <= 1'b0;
    end else begin
      expected_owed_q <= expected_owed_q + (OwedWidth + 2)'(slot_freed) - (OwedWidth + 2)'(crd_pulse);
      started_q <= 1'b1;
    end
  end

  // PROPERTIES
  // A pulse pays a credit owed in the cycle before, so the owed count, less
  // the pulse now on its way, matches the credits issued and freed.
  a_owed_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(owed) + 32'(crd_pulse) == 32'(expected_owed_q))
  else formal_sva_pkg::fail("a_owed_matches", $sformatf("%m"));

  a_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) owed <= OwedWidth'(Depth))
  else formal_sva_pkg::fail("a_owed_bound", $sformatf("%m"));

  a_pulse_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && crd_pulse |-> $past(
      grant_enable
  ))
  else formal_sva_pkg::fail("a_pulse_enabled", $sformatf("%m"));

  a_owed_emitted :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && grant_enable && owed != '0 |=> crd_pulse)
  else formal_sva_pkg::fail("a_owed_emitted", $sformatf("%m"));

endmodule
