// Row counter that walks every row once after reset.
module lse_hn_arr_sweep #(
    parameter int unsigned Rows = 256,
    parameter bit Enable = 1'b1,
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1
) (
    input  logic                clk,
    input  logic                rst_n,
    output logic                sweep_active,
    output logic [RowWidth-1:0] sweep_row,
    output logic                sweep_done
);

  localparam logic [RowWidth-1:0] LastRow = RowWidth'(Rows - 1);

  logic [RowWidth-1:0] row_q;
  logic                done_q;

  // ROW COUNTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q <= '0;
    end else if (!done_q && Enable) begin
      row_q <= row_q + RowWidth'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else if (!done_q) begin
      done_q <= !Enable || (row_q == LastRow);
    end
  end

  assign sweep_active = Enable && !done_q;
  assign sweep_row = row_q;
  assign sweep_done = done_q;

endmodule
