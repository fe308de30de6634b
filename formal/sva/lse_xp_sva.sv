// Simulation checker for one lse_xp channel: the properties of the crosspoint proofs as concurrent assertions.
module lse_xp_sva #(
    parameter int unsigned Width = 58,
    parameter bit IsData = 1'b0,
    parameter int unsigned X = 0,
    parameter int unsigned Y = 0,
    parameter int unsigned Dim = 2,
    parameter int unsigned DevPorts = 2,
    parameter logic [3:0] DevPresent = 4'b0011,
    parameter int unsigned Depth = 4,
    parameter int unsigned MeshCredits = 4,
    parameter int unsigned DevCredits = 16,
    localparam int unsigned Ports = 4 + DevPorts
) (
    input logic clk,
    input logic rst_n,

    input logic [Ports-1:0]                      link_xp_valid,
    input logic [Ports-1:0][          Width-1:0] link_xp_flit,
    input logic [Ports-1:0]                      xp_link_crd,
    input logic [Ports-1:0]                      xp_link_valid,
    input logic [Ports-1:0][          Width-1:0] xp_link_flit,
    input logic [Ports-1:0]                      link_xp_crd,
    input logic [Ports-1:0][$clog2(Depth+1)-1:0] buffer_count,
    input logic [Ports-1:0]                      out_crd_available
);
  import lse_pkg::*;

  localparam int unsigned AgeLsb = Width - 1 - AgeWidth;
  localparam int unsigned TgtLsb = AgeLsb - QosWidth - NodeIdWidth;
  localparam int unsigned FirstMark = TgtLsb - 2 * NodeIdWidth;
  localparam int unsigned SecondMark = FirstMark + 1;
  localparam int unsigned CreditWidth = 6;
  localparam int unsigned ProgressBound = 4 * ((1 << AgeWidth) - 1 + Ports) + 3;

  // ROUTE AND FLIT MODELS
  function automatic logic [Ports-1:0] expected_route(node_id_fields_t target);
    logic [Ports-1:0] route = '0;
    if (32'(target.x) < Dim && 32'(target.y) < Dim) begin
      if (32'(target.x) > X) route[1] = 1'b1;
      else if (32'(target.x) < X) route[3] = 1'b1;
      else if (32'(target.y) > Y) route[0] = 1'b1;
      else if (32'(target.y) < Y) route[2] = 1'b1;
      else if (32'(target.port) < DevPorts && DevPresent[target.port]) route[4+target.port] = 1'b1;
    end
    return route;
  endfunction

  function automatic logic [Width-1:0] expected_flit(logic [Width-1:0] flit);
    logic [Width-1:0] expected = flit;
    if (IsData) begin
      dat_flit_t dat_in;
      dat_flit_t dat_out;
      byte_en_t  byte_bad;
      dat_in   = dat_flit_t'(flit);
      dat_out  = dat_in;
      byte_bad = data_byte_parity(dat_in.data) ^ dat_in.data_par;
      for (int unsigned g = 0; g < GranulesPerBeat; g++) begin
        if (byte_bad[g*8+:8] != '0) dat_out.poison[g] = 1'b1;
      end
      dat_out.data_par = data_byte_parity(dat_in.data);
      dat_out.hdr_par = dat_in.hdr_par ^ dat_hdr_parity(dat_in) ^ dat_hdr_parity(dat_out);
      expected = Width'(dat_out);
    end
    return expected;
  endfunction

  function automatic logic [Width-1:0] without_age(logic [Width-1:0] flit);
    logic [Width-1:0] masked = flit;
    masked[AgeLsb+:AgeWidth] = '0;
    return masked;
  endfunction

  // CREDIT MODELS
  // Credits each neighbour holds for our inputs, and credits we hold for each
  // output as the pulses and flits on the wires count them.
  logic [Ports-1:0][CreditWidth-1:0] sender_credits_q;
  logic [Ports-1:0][CreditWidth-1:0] xp_credits_q;
  logic [Ports-1:0]                  out_crd_q;

  for (genvar p = 0; p < Ports; p++) begin : g_credit_model
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sender_credits_q[p] <= '0;
        xp_credits_q[p] <= '0;
        out_crd_q[p] <= 1'b0;
      end else begin
        sender_credits_q[p] <= sender_credits_q[p] + CreditWidth'(xp_link_crd[p])
            - CreditWidth'(link_xp_valid[p]);
        xp_credits_q[p] <= xp_credits_q[p] + CreditWidth'(link_xp_crd[p])
            - CreditWidth'(xp_link_valid[p]);
        out_crd_q[p] <= link_xp_crd[p];
      end
    end
  end

  // TRACKED FLITS
  logic [Ports-1:0] first_enters;
  logic [Ports-1:0] second_enters;
  logic [Ports-1:0] first_leaves;
  logic [Ports-1:0] second_leaves;
  logic [$clog2(Ports)-1:0] entry_port;

  for (genvar p = 0; p < Ports; p++) begin : g_marks
    assign first_enters[p]  = link_xp_valid[p] && link_xp_flit[p][FirstMark];
    assign second_enters[p] = link_xp_valid[p] && link_xp_flit[p][SecondMark];
    assign first_leaves[p]  = xp_link_valid[p] && xp_link_flit[p][FirstMark];
    assign second_leaves[p] = xp_link_valid[p] && xp_link_flit[p][SecondMark];
  end

  always_comb begin
    entry_port = '0;
    for (int unsigned p = 0; p < Ports; p++) begin
      if (first_enters[p] || second_enters[p]) entry_port = $clog2(Ports)'(p);
    end
  end

  logic                     first_inside_q;
  logic                     first_done_q;
  logic [$clog2(Ports)-1:0] first_input_q;
  logic [        Width-1:0] first_flit_q;
  logic [        Ports-1:0] first_route_q;
  logic [              7:0] first_wait_q;
  logic                     second_inside_q;
  logic [        Width-1:0] second_flit_q;
  logic [        Ports-1:0] second_route_q;

  // Waiting cycles count only while every output holds a credit, which in the
  // proof every live receiver keeps true.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_inside_q <= 1'b0;
      first_done_q <= 1'b0;
      first_input_q <= '0;
      first_flit_q <= '0;
      first_route_q <= '0;
      first_wait_q <= '0;
      second_inside_q <= 1'b0;
      second_flit_q <= '0;
      second_route_q <= '0;
    end else begin
      if (first_enters != '0) begin
        first_inside_q <= 1'b1;
        first_done_q   <= 1'b0;
        first_input_q  <= entry_port;
        first_flit_q   <= link_xp_flit[entry_port];
        first_route_q  <= expected_route(link_xp_flit[entry_port][TgtLsb+:NodeIdWidth]);
        first_wait_q   <= '0;
      end else if (first_leaves != '0) begin
        first_inside_q <= 1'b0;
        first_done_q   <= 1'b1;
      end else if (first_inside_q && &out_crd_available && first_wait_q != '1) begin
        first_wait_q <= first_wait_q + 1'b1;
      end

      if (second_enters != '0) begin
        second_inside_q <= 1'b1;
        second_flit_q   <= link_xp_flit[entry_port];
        second_route_q  <= expected_route(link_xp_flit[entry_port][TgtLsb+:NodeIdWidth]);
      end else if (second_leaves != '0) begin
        second_inside_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && first_leaves != '0) formal_sva_pkg::note_tracked();
    if (rst_n && second_leaves != '0) formal_sva_pkg::note_tracked();
  end

  // ENVIRONMENT
  // One flit at a time carries each mark. A second follows a first at the
  // same input while the first is inside, and both go to a present target.
  m_one_mark_per_cycle :
  assume property (@(posedge clk) disable iff (!rst_n) $countones(
      first_enters | second_enters
  ) <= 1)
  else formal_sva_pkg::fail("m_one_mark_per_cycle", $sformatf("%m"));

  m_first_when_idle :
  assume property (@(posedge clk) disable iff (!rst_n)
      first_enters != '0 |-> !first_inside_q && !second_inside_q)
  else formal_sva_pkg::fail("m_first_when_idle", $sformatf("%m"));

  m_second_behind_first :
  assume property (@(posedge clk) disable iff (!rst_n)
      second_enters != '0 |-> first_inside_q && !second_inside_q && first_enters == '0
      && second_enters[first_input_q])
  else formal_sva_pkg::fail("m_second_behind_first", $sformatf("%m"));

  m_marked_routable :
  assume property (@(posedge clk) disable iff (!rst_n)
      first_enters != '0 || second_enters != '0 |->
      expected_route(
      link_xp_flit[entry_port][TgtLsb+:NodeIdWidth]
  ) != '0)
  else formal_sva_pkg::fail("m_marked_routable", $sformatf("%m"));

  for (genvar p = 0; p < Ports; p++) begin : g_port
    localparam int unsigned MaxCredits = (p < 4) ? MeshCredits : DevCredits;

    m_arrival_has_credit :
    assume property (@(posedge clk) disable iff (!rst_n) link_xp_valid[p] |-> sender_credits_q[p] != '0)
    else formal_sva_pkg::fail("m_arrival_has_credit", $sformatf("%m"));

    m_single_mark :
    assume property (@(posedge clk) disable iff (!rst_n)
        link_xp_valid[p] |-> !(link_xp_flit[p][FirstMark] && link_xp_flit[p][SecondMark]))
    else formal_sva_pkg::fail("m_single_mark", $sformatf("%m"));

    // CREDIT PROPERTIES
    a_input_credit_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(sender_credits_q[p]) + 32'(buffer_count[p]) <= Depth)
    else formal_sva_pkg::fail("a_input_credit_bound", $sformatf("%m"));

    a_send_with_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        xp_link_valid[p] |-> xp_credits_q[p] > CreditWidth'(out_crd_q[p]))
    else formal_sva_pkg::fail("a_send_with_credit", $sformatf("%m"));

    a_receiver_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(xp_credits_q[p]) - 32'(xp_link_valid[p]) <= MaxCredits)
    else formal_sva_pkg::fail("a_receiver_bound", $sformatf("%m"));

    // TRACKED FLIT PROPERTIES
    a_first_once :
    assert property (@(posedge clk) disable iff (!rst_n) first_leaves[p] |-> first_inside_q)
    else formal_sva_pkg::fail("a_first_once", $sformatf("%m"));

    a_first_route :
    assert property (@(posedge clk) disable iff (!rst_n) first_leaves[p] |-> first_route_q[p])
    else formal_sva_pkg::fail("a_first_route", $sformatf("%m"));

    a_first_unchanged :
    assert property (@(posedge clk) disable iff (!rst_n) first_leaves[p] |-> without_age(
        xp_link_flit[p]
    ) == without_age(
        expected_flit(first_flit_q)
    ))
    else formal_sva_pkg::fail("a_first_unchanged", $sformatf("%m"));

    a_first_age :
    assert property (@(posedge clk) disable iff (!rst_n)
        first_leaves[p] |-> xp_link_flit[p][AgeLsb+:AgeWidth] >= first_flit_q[AgeLsb+:AgeWidth])
    else formal_sva_pkg::fail("a_first_age", $sformatf("%m"));

    a_second_once :
    assert property (@(posedge clk) disable iff (!rst_n) second_leaves[p] |-> second_inside_q)
    else formal_sva_pkg::fail("a_second_once", $sformatf("%m"));

    a_second_route :
    assert property (@(posedge clk) disable iff (!rst_n) second_leaves[p] |-> second_route_q[p])
    else formal_sva_pkg::fail("a_second_route", $sformatf("%m"));

    a_second_unchanged :
    assert property (@(posedge clk) disable iff (!rst_n) second_leaves[p] |-> without_age(
        xp_link_flit[p]
    ) == without_age(
        expected_flit(second_flit_q)
    ))
    else formal_sva_pkg::fail("a_second_unchanged", $sformatf("%m"));

    a_order :
    assert property (@(posedge clk) disable iff (!rst_n) second_leaves[p] |-> first_done_q)
    else formal_sva_pkg::fail("a_order", $sformatf("%m"));
  end

  a_one_exit :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      first_leaves
  ) <= 1 && $countones(
      second_leaves
  ) <= 1)
  else formal_sva_pkg::fail("a_one_exit", $sformatf("%m"));

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_inside_q |-> 32'(first_wait_q) < ProgressBound)
  else formal_sva_pkg::fail("a_progress", $sformatf("%m"));

endmodule
