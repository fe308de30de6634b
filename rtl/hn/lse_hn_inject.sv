// Error injector that flips one or two bits of one code word per array read.
module lse_hn_inject #(
    parameter int unsigned WordsA = 16,  // code words of the first kind, low in the row
    parameter int unsigned WidthA = 41,
    parameter int unsigned WordsB = 0,  // code words of the second kind, above them
    parameter int unsigned WidthB = 1,
    parameter int unsigned LastBaseB = WordsA,  // INJ_LAST number of the first word above
    localparam int unsigned Words = WordsA + WordsB,
    localparam int unsigned RowWidth = WordsA * WidthA + WordsB * WidthB,
    localparam int unsigned WordIndexWidth = (Words > 1) ? $clog2(Words) : 1,
    localparam int unsigned MaxWidth = (WidthA > WidthB) ? WidthA : WidthB,
    localparam int unsigned PosWidth = $clog2(MaxWidth)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  lse_pkg::cfg_req_t                      cfg_req,
    output lse_pkg::cfg_rsp_t                      cfg_rsp,
    input  logic                                   read_fire,     // RAM output of a read this cycle
    output logic              [      RowWidth-1:0] flip_q,        // flips for the registered read
    output logic                                   inj_valid_q,
    output logic                                   inj_double_q,
    output logic              [WordIndexWidth-1:0] inj_word_q,
    output logic              [      PosWidth-1:0] inj_pos1_q,
    output logic              [      PosWidth-1:0] inj_pos2_q
);

  localparam int unsigned PosWidthA = (WidthA > 1) ? $clog2(WidthA) : 1;
  localparam int unsigned PosWidthB = (WidthB > 1) ? $clog2(WidthB) : 1;
  localparam int unsigned StepWidthA = (WidthA > 2) ? $clog2(WidthA - 1) : 1;
  localparam int unsigned StepWidthB = (WidthB > 2) ? $clog2(WidthB - 1) : 1;
  localparam logic [63:0] SeedDefault = 64'h9e37_79b9_7f4a_7c15;

  localparam logic [2:0] RegCtrl = 3'd0;
  localparam logic [2:0] RegSeedLo = 3'd1;
  localparam logic [2:0] RegSeedHi = 3'd2;
  localparam logic [2:0] RegSingleCount = 3'd3;
  localparam logic [2:0] RegDoubleCount = 3'd4;
  localparam logic [2:0] RegLast = 3'd5;
  localparam logic [2:0] RegWordSel = 3'd6;

  // word kinds of WORD_SEL, kept only where the row has two kinds
  localparam bit TwoKinds = WordsB > 0;
  localparam logic [1:0] SelFirst = 2'd1;
  localparam logic [1:0] SelSecond = 2'd2;

  logic                     single_en_q;
  logic                     double_en_q;
  logic              [ 4:0] single_exp_q;
  logic              [ 4:0] double_exp_q;
  logic              [63:0] seed_q;
  logic              [63:0] lfsr_q;
  logic              [63:0] lfsr_next;
  logic              [31:0] single_count_q;
  logic              [31:0] double_count_q;
  logic              [ 1:0] word_sel_q;
  logic                     last_valid_q;
  logic                     last_double_q;
  logic              [ 4:0] last_word_q;
  logic                     seed_write;
  logic              [63:0] seed_new;

  // REGISTER ACCESS
  logic                     cfg_write;
  logic              [ 2:0] cfg_reg;
  logic              [31:0] write_mask;
  logic              [31:0] ctrl_value;
  logic              [31:0] read_value;
  lse_pkg::cfg_rsp_t        rsp_q;

  assign cfg_write = cfg_req.valid && cfg_req.write;
  assign cfg_reg   = cfg_req.offset[2:0];

  always_comb begin
    for (int unsigned i = 0; i < 4; i++) write_mask[8*i+:8] = {8{cfg_req.strb[i]}};
  end

  assign ctrl_value = {11'b0, double_exp_q, 3'b0, single_exp_q, 6'b0, double_en_q, single_en_q};

  always_comb begin
    case (cfg_reg)
      RegCtrl: read_value = ctrl_value;
      RegSeedLo: read_value = seed_q[31:0];
      RegSeedHi: read_value = seed_q[63:32];
      RegSingleCount: read_value = single_count_q;
      RegDoubleCount: read_value = double_count_q;
      RegLast: read_value = {last_valid_q, 22'b0, last_double_q, 3'b0, last_word_q};
      RegWordSel: read_value = {30'b0, word_sel_q};
      default: read_value = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
    end else begin
      rsp_q.valid <= cfg_req.valid;
      rsp_q.err   <= 1'b0;
      rsp_q.rdata <= (cfg_req.valid && !cfg_req.write) ? read_value : '0;
    end
  end

  assign cfg_rsp = rsp_q;

  // CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      single_en_q  <= 1'b0;
      double_en_q  <= 1'b0;
      single_exp_q <= '0;
      double_exp_q <= '0;
    end else if (cfg_write && (cfg_reg == RegCtrl)) begin
      if (cfg_req.strb[0]) begin
        single_en_q <= cfg_req.wdata[0];
        double_en_q <= cfg_req.wdata[1];
      end
      if (cfg_req.strb[1]) single_exp_q <= cfg_req.wdata[12:8];
      if (cfg_req.strb[2]) double_exp_q <= cfg_req.wdata[20:16];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_sel_q <= '0;
    end else if (cfg_write && (cfg_reg == RegWordSel) && cfg_req.strb[0] && TwoKinds) begin
      word_sel_q <= cfg_req.wdata[1:0];
    end
  end

  // SEED
  always_comb begin
    seed_new = seed_q;
    if (cfg_reg == RegSeedLo) begin
      seed_new[31:0] = (seed_q[31:0] & ~write_mask) | (cfg_req.wdata & write_mask);
    end
    if (cfg_reg == RegSeedHi) begin
      seed_new[63:32] = (seed_q[63:32] & ~write_mask) | (cfg_req.wdata & write_mask);
    end
  end

  assign seed_write = cfg_write && ((cfg_reg == RegSeedLo) || (cfg_reg == RegSeedHi));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_q <= '0;
    end else if (seed_write) begin
      seed_q <= seed_new;
    end
  end

  // GENERATOR
  // Xorshift64 step. The state never reaches zero, because zero seeds are replaced.
  function automatic logic [63:0] xorshift(logic [63:0] state);
    logic [63:0] value;
    value = state ^ (state << 13);
    value = value ^ (value >> 7);
    value = value ^ (value << 17);
    return value;
  endfunction

  assign lfsr_next = xorshift(lfsr_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_q <= SeedDefault;
    end else if (seed_write) begin
      lfsr_q <= (seed_new == '0) ? SeedDefault : seed_new;
    end else begin
      lfsr_q <= lfsr_next;
    end
  end

  // DRAW
  // The draws test the current state and the word and bit choices use the next
  // one, so a draw that needs low bits at zero does not bias the choices.
  logic                      draw_single;
  logic                      draw_double;
  logic                      inject_single;
  logic                      inject_double;
  logic [WordIndexWidth-1:0] word_pick;
  logic [WordIndexWidth-1:0] word_index;
  logic                      word_is_b;
  logic [      PosWidth-1:0] pos1;
  logic [      PosWidth-1:0] pos2;

  assign draw_single = (lfsr_q[31:0] & ~(32'hffff_ffff << single_exp_q)) == '0;
  assign draw_double = (lfsr_q[63:32] & ~(32'hffff_ffff << double_exp_q)) == '0;
  assign inject_double = read_fire && double_en_q && draw_double;
  assign inject_single = read_fire && single_en_q && draw_single && !inject_double;

  assign word_pick = lfsr_next[WordIndexWidth-1:0];

  // A word of one kind is picked from as many low bits of the draw as that
  // kind needs, so a single fold brings it into range.
  localparam int unsigned PickWidthA = (WordsA > 1) ? $clog2(WordsA) : 1;
  localparam int unsigned PickWidthB = (WordsB > 1) ? $clog2(WordsB) : 1;

  logic [WordIndexWidth-1:0] word_any;
  logic [WordIndexWidth-1:0] word_first;
  logic [WordIndexWidth-1:0] word_second;

  localparam logic [WordIndexWidth:0] CountAll = (WordIndexWidth + 1)'(Words);
  localparam logic [WordIndexWidth:0] CountA = (WordIndexWidth + 1)'(WordsA);
  localparam logic [WordIndexWidth:0] CountB = (WordIndexWidth + 1)'(WordsB);

  function automatic logic [WordIndexWidth-1:0] fold_words(logic [WordIndexWidth-1:0] value,
                                                           logic [WordIndexWidth:0] count);
    logic [WordIndexWidth:0] wide;
    wide = {1'b0, value};
    if (wide >= count) wide = wide - count;
    return wide[WordIndexWidth-1:0];
  endfunction

  always_comb begin
    word_any = fold_words(word_pick, CountAll);
    word_first = fold_words(WordIndexWidth'(lfsr_next[PickWidthA-1:0]), CountA);
    word_second = CountA[WordIndexWidth-1:0] +
        (TwoKinds ? fold_words(WordIndexWidth'(lfsr_next[PickWidthB-1:0]), CountB) : '0);
    if (TwoKinds && word_sel_q == SelFirst) word_index = word_first;
    else if (TwoKinds && word_sel_q == SelSecond) word_index = word_second;
    else word_index = word_any;
  end

  assign word_is_b = ({1'b0, word_index} >= (WordIndexWidth + 1)'(WordsA));

  // Positions are folded into the word width once, which is enough because the
  // random field is narrower than twice the width. The second bit is a nonzero
  // step away from the first, so the two bits always differ.
  function automatic logic [PosWidth-1:0] fold(logic [PosWidth:0] value, logic [PosWidth:0] width);
    return (value >= width) ? PosWidth'(value - width) : PosWidth'(value);
  endfunction

  localparam logic [PosWidth:0] FoldA = (PosWidth + 1)'(WidthA);
  localparam logic [PosWidth:0] FoldB = (PosWidth + 1)'(WidthB);
  localparam logic [PosWidth:0] FoldStepA = (PosWidth + 1)'(WidthA - 1);
  localparam logic [PosWidth:0] FoldStepB = (PosWidth + 1)'(WidthB - 1);

  logic [PosWidth-1:0] pos1_a;
  logic [PosWidth-1:0] pos1_b;
  logic [PosWidth-1:0] step_a;
  logic [PosWidth-1:0] step_b;
  logic [  PosWidth:0] sum_a;
  logic [  PosWidth:0] sum_b;

  assign pos1_a = fold((PosWidth + 1)'(lfsr_next[16+:PosWidthA]), FoldA);
  assign pos1_b = fold((PosWidth + 1)'(lfsr_next[16+:PosWidthB]), FoldB);
  assign step_a = fold((PosWidth + 1)'(lfsr_next[32+:StepWidthA]), FoldStepA) + PosWidth'(1);
  assign step_b = fold((PosWidth + 1)'(lfsr_next[32+:StepWidthB]), FoldStepB) + PosWidth'(1);
  assign sum_a  = {1'b0, pos1_a} + {1'b0, step_a};
  assign sum_b  = {1'b0, pos1_b} + {1'b0, step_b};

  assign pos1   = word_is_b ? pos1_b : pos1_a;
  assign pos2   = word_is_b ? fold(sum_b, FoldB) : fold(sum_a, FoldA);

  // FLIP MASK
  logic [RowWidth-1:0] flip;

  for (genvar word = 0; word < WordsA; word++) begin : g_flip_a
    for (genvar b = 0; b < WidthA; b++) begin : g_bit
      assign flip[word*WidthA+b] = (word_index == WordIndexWidth'(word)) &&
          ((pos1 == PosWidth'(b)) || (inject_double && (pos2 == PosWidth'(b))));
    end
  end

  for (genvar word = 0; word < WordsB; word++) begin : g_flip_b
    for (genvar b = 0; b < WidthB; b++) begin : g_bit
      assign flip[WordsA*WidthA+word*WidthB+b] = (word_index == WordIndexWidth'(WordsA + word)) &&
          ((pos1 == PosWidth'(b)) || (inject_double && (pos2 == PosWidth'(b))));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_q       <= '0;
      inj_valid_q  <= 1'b0;
      inj_double_q <= 1'b0;
      inj_word_q   <= '0;
      inj_pos1_q   <= '0;
      inj_pos2_q   <= '0;
    end else begin
      flip_q       <= (inject_single || inject_double) ? flip : '0;
      inj_valid_q  <= inject_single || inject_double;
      inj_double_q <= inject_double;
      inj_word_q   <= word_index;
      inj_pos1_q   <= pos1;
      inj_pos2_q   <= pos2;
    end
  end

  // LAST INJECTED ERROR
  // A row with fewer words than the register layout keeps the layout's
  // numbers, so the second kind is reported from LastBaseB up.
  logic [4:0] last_word;

  if (TwoKinds && LastBaseB != WordsA) begin : g_last_offset
    assign last_word = word_is_b ? 5'(word_index) - 5'(WordsA) + 5'(LastBaseB) : 5'(word_index);
  end else begin : g_last_plain
    assign last_word = 5'(word_index);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q  <= 1'b0;
      last_double_q <= 1'b0;
      last_word_q   <= '0;
    end else if (cfg_write && (cfg_reg == RegLast)) begin
      last_valid_q  <= 1'b0;
      last_double_q <= 1'b0;
      last_word_q   <= '0;
    end else if (inject_single || inject_double) begin
      last_valid_q  <= 1'b1;
      last_double_q <= inject_double;
      last_word_q   <= last_word;
    end
  end

  // COUNTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      single_count_q <= '0;
    end else if (cfg_write && (cfg_reg == RegSingleCount)) begin
      single_count_q <= '0;
    end else if (inject_single && (single_count_q != '1)) begin
      single_count_q <= single_count_q + 32'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      double_count_q <= '0;
    end else if (cfg_write && (cfg_reg == RegDoubleCount)) begin
      double_count_q <= '0;
    end else if (inject_double && (double_count_q != '1)) begin
      double_count_q <= double_count_q + 32'd1;
    end
  end

endmodule
