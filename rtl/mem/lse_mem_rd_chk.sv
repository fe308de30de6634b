// Assertions for the read data egress of lse_mem_rd.
module lse_mem_rd_chk #(
    parameter int unsigned OutDepth = 3,
    localparam int unsigned OutCountWidth = $clog2(OutDepth + 1)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     beat_send,
    input logic                     s1_valid_q,
    input logic                     out_queue_ready,
    input logic [OutCountWidth-1:0] out_count,
    input logic [OutCountWidth-1:0] out_held_q,
    input logic                     dat_load,
    input logic                     dat_credit
);

  // OUTPUT QUEUE
  a_out_never_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid_q |-> out_queue_ready);

  // Summed at full width, so a fourth beat cannot wrap to a match.
  int unsigned out_beats;
  assign out_beats = 32'(s1_valid_q) + 32'(out_count);

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(out_held_q) == out_beats);

  a_out_beats_bound :
  assert property (@(posedge clk) disable iff (!rst_n) out_beats <= OutDepth);

  a_send_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_send |-> out_held_q < OutCountWidth'(OutDepth));

  // DAT CREDITS
  a_load_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) dat_load |-> dat_credit);

endmodule
