// Proof harness for lse_arb_rr and lse_arb_age: grant shape and waiting bound.
module lse_arb_formal #(
    parameter int unsigned Requesters = 4,
    parameter int unsigned AgeWidth = 3,
    parameter bit UseAge = 1'b0
) (
    input logic                                        clk,
    input logic                                        reset_request,
    input logic [        Requesters-1:0]               req,
    input logic [        Requesters-1:0][AgeWidth-1:0] age,
    input logic                                        advance,
    input logic [$clog2(Requesters)-1:0]               watched
);
  localparam int unsigned WaitWidth = $clog2(Requesters) + 2;

  logic rst_n;
  logic start_q = 1'b1;
  logic [Requesters-1:0] grant;

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q && !reset_request;

  if (UseAge) begin : g_age
    lse_arb_age #(
        .Requesters(Requesters),
        .AgeWidth  (AgeWidth)
    ) u_arb (
        .clk(clk),
        .rst_n(rst_n),
        .req(req),
        .age(age),
        .grant(grant),
        .advance(advance)
    );
  end else begin : g_rr
    lse_arb_rr #(
        .Requesters(Requesters)
    ) u_arb (
        .clk(clk),
        .rst_n(rst_n),
        .req(req),
        .grant(grant),
        .advance(advance)
    );
  end

  // ELIGIBLE REQUESTERS
  // The round-robin arbiter serves every requester. The age arbiter serves
  // those that no requester is older than.
  logic [Requesters-1:0] eligible;
  logic                  grant_oldest;

  always_comb begin
    eligible = req;
    grant_oldest = 1'b1;
    if (UseAge) begin
      for (int unsigned i = 0; i < Requesters; i++) begin
        for (int unsigned j = 0; j < Requesters; j++) begin
          if (req[j] && age[j] > age[i]) eligible[i] = 1'b0;
          if (grant[i] && req[j] && age[j] > age[i]) grant_oldest = 1'b0;
        end
      end
    end
  end

  // WAITING BOUND
  // Count the advances that served another requester while the watched one
  // stayed eligible and was not served.
  logic                 watched_waits;
  logic                 other_served;
  logic [WaitWidth-1:0] passed_over_q;

  assign watched_waits = eligible[watched] && !(grant[watched] && advance);
  assign other_served  = advance && grant != '0 && !grant[watched];

  always_ff @(posedge clk) begin
    if (!rst_n || !watched_waits) passed_over_q <= '0;
    else if (other_served) passed_over_q <= passed_over_q + 1'b1;
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      a_onehot : assert ((grant & (grant - 1'b1)) == '0);
      a_requested : assert ((grant & ~req) == '0);
      a_work_conserving : assert (req == '0 || grant != '0);
      a_oldest_wins : assert (grant_oldest);
      a_served_in_turn : assert (32'(passed_over_q) < Requesters);
    end
  end

  // The watched requester is a constant for the whole run.
  logic [$clog2(Requesters)-1:0] watched_q;

  always_ff @(posedge clk) watched_q <= watched;

  always_comb begin
    if (!start_q) assume (watched == watched_q);
    assume (32'(watched) < Requesters);
  end

endmodule
