// Assertions for lse_fifo.
module lse_fifo_chk #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  wr_valid,
    input logic                  wr_ready,
    input logic                  rd_valid,
    input logic                  rd_ready,
    input logic [CountWidth-1:0] count
);

  logic push;
  logic pop;
  logic [CountWidth-1:0] count_next;

  assign push = wr_valid && wr_ready;
  assign pop = rd_valid && rd_ready;
  assign count_next = count + CountWidth'(push) - CountWidth'(pop);

  initial begin
    if (Width == 0 || Depth == 0) $error("lse_fifo needs Width and Depth of at least one");
  end

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) (count == CountWidth'(Depth)) |-> !push);

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (count == '0) |-> !pop);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountWidth'(Depth));

  a_ready_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ready == (count != CountWidth'(Depth)));

  a_valid_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid == (count != '0));

  // The step is checked only from the second cycle out of reset, so a previous
  // cycle that was still in reset carries no unknown count.
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> count == $past(count_next));

endmodule
