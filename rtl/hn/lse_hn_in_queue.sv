// Ingress queue with a registered head.
module lse_hn_in_queue #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4   // places, the head among them
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             wr_valid,
    input  logic [Width-1:0] wr_data,
    output logic             rd_valid,
    output logic [Width-1:0] rd_data,
    input  logic             rd_ready
);

  logic             head_valid_q;
  logic [Width-1:0] head_q;
  logic             head_free;
  logic             tail_valid;
  logic [Width-1:0] tail_data;
  logic             tail_pop;
  logic             bypass;

  // An input finds the head free only when the queue behind it is empty, so
  // the order is kept.
  assign head_free = !head_valid_q || rd_ready;
  assign tail_pop  = head_free && tail_valid;
  assign bypass    = head_free && !tail_valid && wr_valid;

  // QUEUE BEHIND THE HEAD
  lse_fifo #(
      .Width(Width),
      .Depth(Depth - 1)
  ) u_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(wr_valid && !bypass),
      .wr_data (wr_data),
      .wr_ready(),
      .rd_valid(tail_valid),
      .rd_data (tail_data),
      .rd_ready(tail_pop),
      .count   ()
  );

  // HEAD
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (head_free) begin
      head_valid_q <= tail_valid || wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tail_pop) head_q <= tail_data;
    else if (bypass) head_q <= wr_data;
  end

  assign rd_valid = head_valid_q;
  assign rd_data  = head_q;

endmodule
