// Oldest-first arbiter with round robin among equal ages.
module lse_arb_age #(
    parameter int unsigned Requesters = 4,
    parameter int unsigned AgeWidth   = 3
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [Requesters-1:0]               req,
    input  logic [Requesters-1:0][AgeWidth-1:0] age,
    output logic [Requesters-1:0]               grant,
    input  logic                                advance
);

  logic [Requesters-1:0] req_oldest;

  // OLDEST REQUESTERS
  // A requester is eligible when no other requester is strictly older. All pairs
  // are compared in parallel to keep one compare level on the path.
  always_comb begin
    for (int unsigned i = 0; i < Requesters; i++) begin
      req_oldest[i] = req[i];
      for (int unsigned j = 0; j < Requesters; j++) begin
        if (req[j] && (age[j] > age[i])) req_oldest[i] = 1'b0;
      end
    end
  end

  // TIE BREAK
  lse_arb_rr #(
      .Requesters(Requesters)
  ) u_arb_rr (
      .clk(clk),
      .rst_n(rst_n),
      .req(req_oldest),
      .grant(grant),
      .advance(advance)
  );

endmodule
