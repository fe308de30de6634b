// Simulation checker for lse_credit_counter: the properties of the credit link proof at the sender.
module lse_credit_counter_sva #(
    parameter int unsigned MaxCredits = 4
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 crd_grant,
    input logic                                 crd_spend,
    input logic                                 crd_available,
    input logic [lse_pkg::CreditCountWidth-1:0] crd_count
);

  localparam int unsigned CountWidth = lse_pkg::CreditCountWidth;

  logic [CountWidth-1:0] expected_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) expected_count_q <= '0;
    else expected_count_q <= expected_count_q + CountWidth'(crd_grant) - CountWidth'(crd_spend);
  end

  // ENVIRONMENT
  m_spend_with_credit :
  assume property (@(posedge clk) disable iff (!rst_n) crd_spend |-> crd_available)
  else formal_sva_pkg::fail("m_spend_with_credit", $sformatf("%m"));

  // PROPERTIES
  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) crd_count == expected_count_q)
  else formal_sva_pkg::fail("a_count_matches", $sformatf("%m"));

  a_available :
  assert property (@(posedge clk) disable iff (!rst_n) crd_available == (crd_count != '0))
  else formal_sva_pkg::fail("a_available", $sformatf("%m"));

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) crd_count <= CountWidth'(MaxCredits))
  else formal_sva_pkg::fail("a_count_bound", $sformatf("%m"));

endmodule
