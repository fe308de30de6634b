// Legal random traffic for one crosspoint channel: senders, receivers and tracked-flit marks.
module formal_sva_traffic #(
    parameter int unsigned Width = 58,
    parameter bit IsData = 1'b0,
    parameter int unsigned X = 0,
    parameter int unsigned Y = 0,
    parameter int unsigned Dim = 2,
    parameter int unsigned DevPorts = 2,
    parameter logic [3:0] DevPresent = 4'b0011,
    localparam int unsigned Ports = 4 + DevPorts
) (
    input logic       clk,
    input logic       rst_n,
    input logic       live,       // receivers free and grant at once
    input logic [7:0] send_rate,  // percent
    input logic [7:0] drain_rate, // percent

    output logic [Ports-1:0]            in_valid,
    output logic [Ports-1:0][Width-1:0] in_flit,
    input  logic [Ports-1:0]            in_crd,
    input  logic [Ports-1:0]            out_valid,
    input  logic [Ports-1:0][Width-1:0] out_flit,
    output logic [Ports-1:0]            out_crd
);
  import lse_pkg::*;

  localparam int unsigned Depth = 4;
  localparam int unsigned AgeLsb = Width - 1 - AgeWidth;
  localparam int unsigned TgtLsb = AgeLsb - QosWidth - NodeIdWidth;
  localparam int unsigned FirstMark = TgtLsb - 2 * NodeIdWidth;
  localparam int unsigned SecondMark = FirstMark + 1;

  // FLIT MAKER
  function automatic node_id_fields_t random_target(bit routable);
    node_id_fields_t target;
    target = node_id_fields_t'($urandom);
    if (routable || $urandom_range(4) != 0) begin
      target.x = 2'($urandom_range(Dim - 1));
      target.y = 2'($urandom_range(Dim - 1));
      target.reserved = 1'b0;
    end
    if (routable && 32'(target.x) == X && 32'(target.y) == Y) begin
      do target.port = 2'($urandom_range(DevPorts - 1)); while (!DevPresent[target.port]);
    end
    return target;
  endfunction

  function automatic logic [Width-1:0] random_flit(bit first, bit second);
    logic [Width-1:0] flit;
    for (int unsigned b = 0; b < Width; b += 32) flit[b+:32] = $urandom;
    flit[TgtLsb+:NodeIdWidth] = random_target(first || second);
    flit[FirstMark] = first;
    flit[SecondMark] = second;
    if (IsData) begin
      dat_flit_t dat;
      dat = dat_flit_t'(flit);
      dat.data_par = data_byte_parity(dat.data);
      if ($urandom_range(9) == 0) dat.data_par[$urandom_range(ByteEnWidth-1)] ^= 1'b1;
      dat.hdr_par = dat_hdr_parity(dat);
      flit = Width'(dat);
    end else begin
      flit[Width-1] = ^flit[AgeLsb-1:0];
    end
    if ($urandom_range(19) == 0) flit[Width-1] ^= 1'b1;
    return flit;
  endfunction

  // MARKS
  // A first mark goes out when nothing is tracked, and sometimes a second one
  // from the same input while the first is still inside.
  typedef enum logic [1:0] {
    MarkIdle,
    MarkFirst,
    MarkBoth
  } mark_state_e;

  mark_state_e mark_state_q;
  int unsigned mark_input_q;
  logic        first_left_q;
  logic        second_left_q;
  logic        first_leaves;
  logic        second_leaves;

  always_comb begin
    first_leaves  = 1'b0;
    second_leaves = 1'b0;
    for (int unsigned p = 0; p < Ports; p++) begin
      if (out_valid[p] && out_flit[p][FirstMark]) first_leaves = 1'b1;
      if (out_valid[p] && out_flit[p][SecondMark]) second_leaves = 1'b1;
    end
  end

  // SENDERS
  logic [Ports-1:0][2:0] sender_credits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sender_credits_q <= '0;
      in_valid <= '0;
      in_flit <= '0;
      mark_state_q <= MarkIdle;
      mark_input_q <= 0;
      first_left_q <= 1'b0;
      second_left_q <= 1'b0;
    end else begin
      mark_state_e mark_state;
      int unsigned mark_input;
      logic        first_gone;
      logic        second_gone;
      mark_state  = mark_state_q;
      mark_input  = mark_input_q;
      first_gone  = first_left_q || first_leaves;
      second_gone = second_left_q || second_leaves;
      if ((mark_state == MarkFirst && first_gone) || (mark_state == MarkBoth && first_gone && second_gone))
        mark_state = MarkIdle;
      first_left_q  <= first_gone;
      second_left_q <= second_gone;

      for (int unsigned p = 0; p < Ports; p++) begin
        logic send;
        bit   first;
        bit   second;
        send   = sender_credits_q[p] != '0 && $urandom_range(99) < send_rate;
        first  = 1'b0;
        second = 1'b0;
        if (send && mark_state == MarkIdle && $urandom_range(7) == 0) begin
          first = 1'b1;
          mark_state = MarkFirst;
          mark_input = p;
          first_left_q  <= 1'b0;
          second_left_q <= 1'b0;
        end else if (send && mark_state == MarkFirst && mark_input == p && !first_gone
                     && $urandom_range(
                1
            ) == 0) begin
          second = 1'b1;
          mark_state = MarkBoth;
        end
        in_valid[p] <= send;
        if (send) in_flit[p] <= random_flit(first, second);
        sender_credits_q[p] <= sender_credits_q[p] + 3'(in_crd[p]) - 3'(send);
      end
      mark_state_q <= mark_state;
      mark_input_q <= mark_input;
    end
  end

  for (genvar p = 0; p < Ports; p++) begin : g_sender_check
    a_sender_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(sender_credits_q[p]) <= Depth)
    else formal_sva_pkg::fail("a_sender_bound", $sformatf("%m"));
  end

  // RECEIVERS
  logic [Ports-1:0][4:0] rx_occupancy_q;
  logic [Ports-1:0][4:0] rx_owed_q;

  for (genvar o = 0; o < Ports; o++) begin : g_receiver
    localparam int unsigned RxDepth = (o < 4) ? 4 : 16;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rx_occupancy_q[o] <= '0;
        rx_owed_q[o] <= 5'(RxDepth);
        out_crd[o] <= 1'b0;
      end else begin
        logic free;
        logic grant;
        free = (rx_occupancy_q[o] != '0 || out_valid[o]) &&
            (live || $urandom_range(99) < drain_rate);
        grant = rx_owed_q[o] != '0 && (live || $urandom_range(99) < drain_rate);
        rx_occupancy_q[o] <= rx_occupancy_q[o] + 5'(out_valid[o]) - 5'(free);
        rx_owed_q[o] <= rx_owed_q[o] + 5'(free) - 5'(grant);
        out_crd[o] <= grant;
      end
    end

    a_receiver_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[o] |-> 32'(rx_occupancy_q[o]) < RxDepth)
    else formal_sva_pkg::fail("a_receiver_no_overflow", $sformatf("%m"));
  end

endmodule
