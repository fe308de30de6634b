// Proof harness for lse_fifo: two tracked words and a reference count.
module lse_fifo_formal #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4
) (
    input logic             clk,
    input logic             reset_request,
    input logic             wr_valid,
    input logic [Width-1:0] wr_data,
    input logic             rd_ready,
    input logic             mark_first,
    input logic             mark_second
);
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic                  rst_n;
  logic                  start_q = 1'b1;
  logic                  wr_ready;
  logic                  rd_valid;
  logic [     Width-1:0] rd_data;
  logic [CountWidth-1:0] count;
  logic                  push;
  logic                  pop;

  // The first cycle is always in reset, later cycles may reset at any time.
  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q && !reset_request;

  lse_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(wr_valid),
      .wr_data(wr_data),
      .wr_ready(wr_ready),
      .rd_valid(rd_valid),
      .rd_data(rd_data),
      .rd_ready(rd_ready),
      .count(count)
  );

  assign push = wr_valid && wr_ready;
  assign pop  = rd_valid && rd_ready;

  // REFERENCE COUNT
  logic [CountWidth:0] expected_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) expected_count_q <= '0;
    else expected_count_q <= expected_count_q + (CountWidth + 1)'(push) - (CountWidth + 1)'(pop);
  end

  // TRACKED WORDS
  // A word is marked when it is written. Its distance to the head is the count
  // it found, less a pop in the same cycle, and falls with every pop.
  logic                  first_mark;
  logic                  second_mark;
  logic                  first_inside_q;
  logic                  second_inside_q;
  logic                  first_done_q;
  logic                  second_done_q;
  logic [CountWidth-1:0] first_ahead_q;
  logic [CountWidth-1:0] second_ahead_q;
  logic [     Width-1:0] first_data_q;
  logic [     Width-1:0] second_data_q;
  logic                  first_leaves;
  logic                  second_leaves;

  assign first_mark = push && mark_first && !first_inside_q && !first_done_q;
  assign second_mark = push && mark_second && !first_mark && first_inside_q && !second_inside_q
      && !second_done_q;
  assign first_leaves = first_inside_q && pop && first_ahead_q == '0;
  assign second_leaves = second_inside_q && pop && second_ahead_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_inside_q  <= 1'b0;
      second_inside_q <= 1'b0;
      first_done_q    <= 1'b0;
      second_done_q   <= 1'b0;
      first_ahead_q   <= '0;
      second_ahead_q  <= '0;
    end else begin
      if (first_mark) begin
        first_inside_q <= 1'b1;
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
        second_done_q   <= 1'b1;
      end else if (second_inside_q && pop) begin
        second_ahead_q <= second_ahead_q - 1'b1;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      a_count_matches : assert (count == CountWidth'(expected_count_q));
      a_count_bound : assert (expected_count_q <= (CountWidth + 1)'(Depth));
      a_ready_not_full : assert (wr_ready == (count != CountWidth'(Depth)));
      a_valid_not_empty : assert (rd_valid == (count != '0));
      a_first_inside : assert (!first_inside_q || first_ahead_q < count);
      a_second_inside : assert (!second_inside_q || second_ahead_q < count);
      a_first_at_head :
      assert (!(first_inside_q && first_ahead_q == '0) || (rd_valid && rd_data == first_data_q));
      a_second_at_head :
      assert (!(second_inside_q && second_ahead_q == '0) || (rd_valid && rd_data == second_data_q));
      a_order : assert (!second_inside_q || !first_inside_q || first_ahead_q < second_ahead_q);
      a_second_not_first : assert (!second_leaves || first_done_q);
    end
  end

endmodule
