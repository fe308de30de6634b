// Proof model of the register file wrapper: a flop array that starts invalid.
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

  // The slot data words (one beat, poison and a flag above it) keep only the
  // bits above the beat's data, which read as zero.
  localparam int unsigned CutBits = lse_pkg::DataWidth;
  localparam int unsigned SlotWidth = lse_pkg::DataWidth + lse_pkg::GranulesPerBeat + 1;
  localparam int unsigned KeptLsb = (Width == SlotWidth) ? CutBits : 0;
  localparam int unsigned KeptWidth = Width - KeptLsb;

  logic [    Words-1:0][KeptWidth-1:0] memory_q = '0;
  logic [KeptWidth-1:0]                rd_data_q = '0;

  always_ff @(posedge clk) begin
    if (wr_en) memory_q[wr_addr] <= wr_data[Width-1:KeptLsb];
  end

  // A read of the address being written returns the old word.
  always_ff @(posedge clk) begin
    if (rd_en && 32'(rd_addr) < Words) rd_data_q <= memory_q[rd_addr];
  end

  if (KeptLsb > 0) begin : g_cut
    logic unused_data;

    assign unused_data = ^wr_data[KeptLsb-1:0];
    assign rd_data = {rd_data_q, KeptLsb'(0)};
  end else begin : g_whole
    assign rd_data = rd_data_q;
  end

endmodule
