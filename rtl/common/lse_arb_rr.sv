// Round-robin arbiter with a registered priority mask.
module lse_arb_rr #(
    parameter int unsigned Requesters = 4
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [Requesters-1:0] req,
    output logic [Requesters-1:0] grant,
    input  logic                  advance
);

  logic [Requesters-1:0] mask_q;  // requesters at or after the pointer
  logic [Requesters-1:0] req_masked;
  logic [Requesters-1:0] grant_masked;
  logic [Requesters-1:0] grant_unmasked;
  logic [Requesters-1:0] mask_next;

  // LOWEST SET BIT
  assign req_masked = req & mask_q;
  assign grant_masked = req_masked & (~req_masked + 1'b1);
  assign grant_unmasked = req & (~req + 1'b1);
  assign grant = (req_masked != '0) ? grant_masked : grant_unmasked;

  // POINTER
  // The new mask holds every requester above the granted one, and is empty after
  // the top requester.
  assign mask_next = ~((grant << 1) - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && (grant != '0)) begin
      mask_q <= mask_next;
    end
  end

endmodule
