// Register file wrapper with one read and one write port.
module lse_ram_1r1w #(
    parameter int unsigned Words = 16,
    parameter int unsigned Width = 8,
    localparam int unsigned AddrWidth = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic                 clk,
    input  logic                 wr_en,
    input  logic [AddrWidth-1:0] wr_addr,
    input  logic [    Width-1:0] wr_data,
    input  logic                 rd_en,
    input  logic [AddrWidth-1:0] rd_addr,
    output logic [    Width-1:0] rd_data
);

  // BEHAVIORAL MODEL
  logic [Width-1:0] memory_q[Words];

  always_ff @(posedge clk) begin
    if (wr_en) memory_q[wr_addr] <= wr_data;
  end

  // A read of the address being written returns the old word.
  always_ff @(posedge clk) begin
    if (rd_en) rd_data <= memory_q[rd_addr];
  end

endmodule
