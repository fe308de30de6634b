// Filter lines waiting for a rebuild.
module lse_hn_rebuild
  import lse_pkg::*;
  import lse_hn_pkg::*;
#(
    parameter int unsigned SfSets = 2048,
    parameter int unsigned Ways = lse_pkg::SfWays,
    localparam int unsigned SfSetWidth = $clog2(SfSets),
    localparam int unsigned SfTagWidth = LineAddrWidth - SfSetWidth,
    localparam int unsigned TagWordWidth = SfTagWidth + 3
) (
    input logic clk,
    input logic rst_n,

    // lookup at L+4
    input logic                                    valid,
    input line_addr_t                              line,
    input logic       [Ways-1:0][TagWordWidth-1:0] sf_tag_word,
    input logic       [Ways-1:0]                   sf_tag_double,
    input logic       [Ways-1:0]                   sf_vec_double,

    // line to rebuild, until the maintenance entry takes it
    output logic       rebuild_valid,
    output line_addr_t rebuild_line,
    input  logic       rebuild_take
);

  localparam int unsigned ValidBit = 0;
  localparam int unsigned LostBit = 1;
  localparam int unsigned PendingBit = 2;

  // PENDING WAYS
  // A way is pending when its tag word says so, or when its vector word fails
  // in this pass and the write-back is about to mark it.
  logic [Ways-1:0] pending;
  way_t            first;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      pending[w] = sf_tag_word[w][ValidBit] && !sf_tag_word[w][LostBit] && !sf_tag_double[w] &&
          (sf_tag_word[w][PendingBit] || sf_vec_double[w]);
    end
    first = '0;
    for (int w = Ways - 1; w >= 0; w--) if (pending[w]) first = way_t'(w);
  end

  // CAPTURE
  // One line is kept. Another pending way of the set is found again by a later
  // lookup, so none is lost while the register is full.
  logic       valid_q;
  line_addr_t line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      line_q  <= '0;
    end else if (rebuild_take) begin
      valid_q <= 1'b0;
    end else if (!valid_q && valid && pending != '0) begin
      valid_q <= 1'b1;
      line_q  <= {sf_tag_word[first][TagWordWidth-1:3], line[SfSetWidth-1:0]};
    end
  end

  assign rebuild_valid = valid_q;
  assign rebuild_line  = line_q;

  logic unused;
  assign unused = ^line[LineAddrWidth-1:SfSetWidth];

endmodule
