// Assertions for lse_credit_counter.
module lse_credit_counter_chk #(
    parameter int unsigned MaxCredits = 4
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 crd_grant,
    input logic                                 crd_spend,
    input logic [lse_pkg::CreditCountWidth-1:0] crd_count
);

  localparam int unsigned CountWidth = lse_pkg::CreditCountWidth;

  initial begin
    if (MaxCredits >= (1 << CountWidth))
      $error("MaxCredits %0d does not fit the count", MaxCredits);
  end

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) crd_count <= CountWidth'(MaxCredits));

  a_no_spend_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) (crd_count == '0) |-> !crd_spend);

  a_no_grant_at_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      (crd_count == CountWidth'(MaxCredits)) && crd_grant |-> crd_spend);

endmodule
