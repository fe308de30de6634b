// Operand buffer of the far atomics.
module lse_hn_atomic_buf
  import lse_pkg::*;
#(
    parameter int unsigned Entries = 8,
    localparam int unsigned IndexWidth = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned CountWidth = $clog2(Entries + 1)
) (
    input logic clk,
    input logic rst_n,

    output logic                  alloc_ready,
    output logic [IndexWidth-1:0] alloc_index,
    input  logic                  alloc_valid,
    input  logic                  alloc_beat,   // data_id of the beat that holds the operand

    input logic                     wr_valid,
    input logic    [IndexWidth-1:0] wr_index,
    input logic                     wr_data_id,
    input data_t                    wr_data,
    input poison_t                  wr_poison,

    output logic [Entries-1:0] entry_used,
    output logic [Entries-1:0] entry_full,  // both beats have arrived

    input  logic                     rd_valid,
    input  logic    [IndexWidth-1:0] rd_index,
    output data_t                    rd_data,
    output poison_t                  rd_poison,

    input logic                  free_valid,
    input logic [IndexWidth-1:0] free_index,

    output logic [CountWidth-1:0] free_count
);

  // STATE
  logic    [Entries-1:0]      used_q;
  logic    [Entries-1:0]      beat_q;
  logic    [Entries-1:0][1:0] seen_q;
  data_t   [Entries-1:0]      data_q;
  poison_t [Entries-1:0]      poison_q;

  assign entry_used = used_q;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) entry_full[e] = used_q[e] && (seen_q[e] == 2'b11);
  end

  // ALLOCATION
  always_comb begin
    alloc_index = '0;
    free_count  = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (!used_q[e]) alloc_index = IndexWidth'(e);
    end
    for (int unsigned e = 0; e < Entries; e++) free_count += CountWidth'(!used_q[e]);
  end

  assign alloc_ready = !(&used_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
      beat_q <= '0;
      seen_q <= '0;
    end else begin
      if (free_valid) used_q[free_index] <= 1'b0;
      if (wr_valid) seen_q[wr_index][wr_data_id] <= 1'b1;
      if (alloc_valid) begin
        used_q[alloc_index] <= 1'b1;
        beat_q[alloc_index] <= alloc_beat;
        seen_q[alloc_index] <= 2'b00;
      end
    end
  end

  // DATA
  // Only the operand beat is kept. The other beat is counted and dropped.
  logic keep_beat;

  assign keep_beat = wr_valid && (wr_data_id == beat_q[wr_index]);

  always_ff @(posedge clk) begin
    if (keep_beat) begin
      data_q[wr_index]   <= wr_data;
      poison_q[wr_index] <= wr_poison;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      rd_data   <= data_q[rd_index];
      rd_poison <= poison_q[rd_index];
    end
  end

endmodule
