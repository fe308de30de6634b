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

  // Bit i of the result is the OR of bits 0 to i. The doubling steps keep the
  // depth at log2 of the width, where a subtract would ripple through every
  // requester of a wide arbiter.
  function automatic logic [Requesters-1:0] prefix_or(logic [Requesters-1:0] bits);
    logic [Requesters-1:0] result = bits;
    for (int unsigned step = 1; step < Requesters; step *= 2) result |= result << step;
    return result;
  endfunction

  function automatic logic [Requesters-1:0] lowest_set(logic [Requesters-1:0] bits);
    return bits & ~(prefix_or(bits) << 1);
  endfunction

  logic [Requesters-1:0] mask_q;  // requesters at or after the pointer
  logic [Requesters-1:0] req_masked;
  logic [Requesters-1:0] mask_next;

  // LOWEST SET BIT
  assign req_masked = req & mask_q;
  assign grant = (req_masked != '0) ? lowest_set(req_masked) : lowest_set(req);

  // POINTER
  // The new mask holds every requester above the granted one, and is empty after
  // the top requester.
  assign mask_next = prefix_or(grant) << 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && (grant != '0)) begin
      mask_q <= mask_next;
    end
  end

endmodule
