// Formal stand-in for the register file wrapper that returns a free word on every read.
module lse_ram_1r1w #(
    parameter int unsigned Words = 16,
    parameter int unsigned Width = 8,
    localparam int unsigned AddrWidth = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic                 clk,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 wr_en,
    input  logic [AddrWidth-1:0] wr_addr,
    input  logic [    Width-1:0] wr_data,
    input  logic                 rd_en,
    input  logic [AddrWidth-1:0] rd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [    Width-1:0] rd_data
);

  // The proofs read no stored data, so any word the real array could hold is
  // allowed, and the array's flops drop out of the proof.
  (* anyseq *) logic [Width-1:0] free_word;

  always_ff @(posedge clk) rd_data <= free_word;

endmodule
