// Assertions for lse_credit_grant.
module lse_credit_grant_chk #(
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

  a_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) owed <= OwedWidth'(Depth));

  a_no_free_when_owing_all :
  assert property (@(posedge clk) disable iff (!rst_n) (owed == OwedWidth'(Depth)) |-> !slot_freed);

  a_pulse_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n) crd_pulse |-> $past(grant_enable));

endmodule
