// Simulation checker for lse_arb_rr and lse_arb_age: grant shape, oldest first and the waiting bound.
module lse_arb_sva #(
    parameter int unsigned Requesters = 4,
    parameter int unsigned AgeWidth = 3,
    parameter bit UseAge = 1'b0
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [Requesters-1:0]               req,
    input logic [Requesters-1:0][AgeWidth-1:0] age,
    input logic [Requesters-1:0]               grant,
    input logic                                advance
);

  localparam int unsigned WaitWidth = $clog2(Requesters) + 2;

  // ELIGIBLE REQUESTERS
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

  // PROPERTIES
  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & (grant - 1'b1)) == '0)
  else formal_sva_pkg::fail("a_onehot", $sformatf("%m"));

  a_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else formal_sva_pkg::fail("a_requested", $sformatf("%m"));

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) req != '0 |-> grant != '0)
  else formal_sva_pkg::fail("a_work_conserving", $sformatf("%m"));

  a_oldest_wins :
  assert property (@(posedge clk) disable iff (!rst_n) grant_oldest)
  else formal_sva_pkg::fail("a_oldest_wins", $sformatf("%m"));

  // WAITING BOUND
  // Every requester is watched at once, each with its own count of advances
  // that served another while it stayed eligible.
  for (genvar w = 0; w < Requesters; w++) begin : g_watch
    logic                 watched_waits;
    logic                 other_served;
    logic [WaitWidth-1:0] passed_over_q;

    assign watched_waits = eligible[w] && !(grant[w] && advance);
    assign other_served  = advance && grant != '0 && !grant[w];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) passed_over_q <= '0;
      else if (!watched_waits) passed_over_q <= '0;
      else if (other_served) passed_over_q <= passed_over_q + 1'b1;
    end

    a_served_in_turn :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(passed_over_q) < Requesters)
    else formal_sva_pkg::fail("a_served_in_turn", $sformatf("%m"));
  end

endmodule
