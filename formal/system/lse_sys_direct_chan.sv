// One channel of the direct network: a one-flit register per sender, delivered by target.
module lse_sys_direct_chan #(
    parameter int unsigned Width = 8,
    parameter int unsigned TgtLsb = 0,
    parameter logic [3:0][6:0] NodeIds = '0,
    localparam int unsigned Nodes = 4
) (
    input logic clk,
    input logic rst_n,

    input  logic [Nodes-1:0]            send_valid,
    input  logic [Nodes-1:0][Width-1:0] send_flit,
    output logic [Nodes-1:0]            send_crd,
    output logic [Nodes-1:0]            take_valid,
    output logic [Nodes-1:0][Width-1:0] take_flit,
    input  logic [Nodes-1:0]            take_crd,

    output logic misrouted
);

  localparam int unsigned CreditWidth = 5;

  logic [Nodes-1:0]                  held_q;
  logic [Nodes-1:0][      Width-1:0] flit_q;
  logic [Nodes-1:0]                  owed_q;
  logic [Nodes-1:0][CreditWidth-1:0] credits_q;
  logic [      1:0]                  turn_q;
  logic [Nodes-1:0][      Nodes-1:0] wants;  // [target][sender]
  logic [Nodes-1:0][      Nodes-1:0] picks;
  logic [Nodes-1:0]                  leaves;

  // ROUTES
  always_comb begin
    misrouted = 1'b0;
    wants = '0;
    for (int s = 0; s < Nodes; s++) begin
      logic found;
      found = 1'b0;
      for (int t = 0; t < Nodes; t++) begin
        if (held_q[s] && flit_q[s][TgtLsb+:7] == NodeIds[t]) begin
          wants[t][s] = 1'b1;
          found = 1'b1;
        end
      end
      if (held_q[s] && !found) misrouted = 1'b1;
    end
  end

  // DELIVERY
  // Each target takes one flit per cycle while it has a credit. Senders take
  // turns by a counter that rotates every cycle, so none waits long.
  always_comb begin
    picks  = '0;
    leaves = '0;
    for (int t = 0; t < Nodes; t++) begin
      logic done;
      done = 1'b0;
      for (int k = 0; k < Nodes; k++) begin
        int s;
        s = (k + int'(turn_q)) % Nodes;
        if (!done && wants[t][s] && credits_q[t] != '0) begin
          picks[t][s] = 1'b1;
          leaves[s] = 1'b1;
          done = 1'b1;
        end
      end
    end
    for (int t = 0; t < Nodes; t++) begin
      take_valid[t] = picks[t] != '0;
      take_flit[t]  = '0;
      for (int s = 0; s < Nodes; s++) begin
        if (picks[t][s]) take_flit[t] = flit_q[s];
      end
    end
  end

  assign send_crd = owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      flit_q <= '0;
      owed_q <= '1;
      credits_q <= '0;
      turn_q <= '0;
    end else begin
      turn_q <= turn_q + 1'b1;
      for (int s = 0; s < Nodes; s++) begin
        owed_q[s] <= leaves[s];
        if (send_valid[s]) begin
          held_q[s] <= 1'b1;
          flit_q[s] <= send_flit[s];
        end else if (leaves[s]) begin
          held_q[s] <= 1'b0;
        end
      end
      for (int t = 0; t < Nodes; t++) begin
        credits_q[t] <= credits_q[t] + CreditWidth'(take_crd[t]) - CreditWidth'(take_valid[t]);
      end
    end
  end

endmodule
