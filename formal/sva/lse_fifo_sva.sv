// Simulation checker for lse_fifo: the properties of the FIFO proof as concurrent assertions.
module lse_fifo_sva #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  wr_valid,
    input logic [     Width-1:0] wr_data,
    input logic                  wr_ready,
    input logic                  rd_valid,
    input logic [     Width-1:0] rd_data,
    input logic                  rd_ready,
    input logic [CountWidth-1:0] count
);

  logic push;
  logic pop;

  assign push = wr_valid && wr_ready;
  assign pop  = rd_valid && rd_ready;

  // REFERENCE COUNT
  logic [CountWidth:0] expected_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) expected_count_q <= '0;
    else expected_count_q <= expected_count_q + (CountWidth + 1)'(push) - (CountWidth + 1)'(pop);
  end

  // TRACKED WORDS
  // The checker marks written words at random, a second one only behind a
  // first, and marks again once both have left.
  logic                  mark_first;
  logic                  mark_second;
  logic                  first_mark;
  logic                  second_mark;
  logic                  first_inside_q;
  logic                  second_inside_q;
  logic                  first_done_q;
  logic [CountWidth-1:0] first_ahead_q;
  logic [CountWidth-1:0] second_ahead_q;
  logic [     Width-1:0] first_data_q;
  logic [     Width-1:0] second_data_q;
  logic                  first_leaves;
  logic                  second_leaves;

  always_ff @(posedge clk) begin
    mark_first  <= ($urandom_range(3) == 0);
    mark_second <= ($urandom_range(1) == 0);
  end

  assign first_mark = push && mark_first && !first_inside_q && !second_inside_q;
  assign second_mark = push && mark_second && !first_mark && first_inside_q && !second_inside_q;
  assign first_leaves = first_inside_q && pop && first_ahead_q == '0;
  assign second_leaves = second_inside_q && pop && second_ahead_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_inside_q  <= 1'b0;
      second_inside_q <= 1'b0;
      first_done_q    <= 1'b0;
      first_ahead_q   <= '0;
      second_ahead_q  <= '0;
      first_data_q    <= '0;
      second_data_q   <= '0;
    end else begin
      if (first_mark) begin
        first_inside_q <= 1'b1;
        first_done_q   <= 1'b0;
        first_ahead_q  <= count - CountWidth'(pop);
        first_data_q   <= wr_data;
      end else if (first_leaves) begin
        first_inside_q <= 1'b0;
        first_done_q   <= 1'b1;
      end else if (first_inside_q && pop) begin
        first_ahead_q <= first_ahead_q - 1'b1;
      end

      if (second_mark) begin
        second_inside_q <= 1'b1;
        second_ahead_q  <= count - CountWidth'(pop);
        second_data_q   <= wr_data;
      end else if (second_leaves) begin
        second_inside_q <= 1'b0;
      end else if (second_inside_q && pop) begin
        second_ahead_q <= second_ahead_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && first_leaves) formal_sva_pkg::note_tracked();
  end

  // PROPERTIES
  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) count == CountWidth'(expected_count_q))
  else formal_sva_pkg::fail("a_count_matches", $sformatf("%m"));

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) expected_count_q <= (CountWidth + 1)'(Depth))
  else formal_sva_pkg::fail("a_count_bound", $sformatf("%m"));

  a_ready_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ready == (count != CountWidth'(Depth)))
  else formal_sva_pkg::fail("a_ready_not_full", $sformatf("%m"));

  a_valid_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid == (count != '0))
  else formal_sva_pkg::fail("a_valid_not_empty", $sformatf("%m"));

  a_first_inside :
  assert property (@(posedge clk) disable iff (!rst_n) first_inside_q |-> first_ahead_q < count)
  else formal_sva_pkg::fail("a_first_inside", $sformatf("%m"));

  a_second_inside :
  assert property (@(posedge clk) disable iff (!rst_n) second_inside_q |-> second_ahead_q < count)
  else formal_sva_pkg::fail("a_second_inside", $sformatf("%m"));

  a_first_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_inside_q && first_ahead_q == '0 |-> rd_valid && rd_data == first_data_q)
  else formal_sva_pkg::fail("a_first_at_head", $sformatf("%m"));

  a_second_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      second_inside_q && second_ahead_q == '0 |-> rd_valid && rd_data == second_data_q)
  else formal_sva_pkg::fail("a_second_at_head", $sformatf("%m"));

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_inside_q && second_inside_q |-> first_ahead_q < second_ahead_q)
  else formal_sva_pkg::fail("a_order", $sformatf("%m"));

  a_second_not_first :
  assert property (@(posedge clk) disable iff (!rst_n) second_leaves |-> first_done_q)
  else formal_sva_pkg::fail("a_second_not_first", $sformatf("%m"));

endmodule
