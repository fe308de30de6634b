// Sender-side credit counter for one channel.
module lse_credit_counter #(
    // Only the bound checker reads the limit, the receiver enforces it.
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned MaxCredits = 4
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 crd_grant,
    input  logic                                 crd_spend,
    output logic                                 crd_available,
    output logic [lse_pkg::CreditCountWidth-1:0] crd_count
);

  logic [lse_pkg::CreditCountWidth-1:0] count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (crd_grant != crd_spend) begin
      count_q <= crd_grant ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  assign crd_available = (count_q != '0);
  assign crd_count = count_q;

endmodule
