// Array write-back of the slice pipeline.
module lse_hn_pipe_wb
  import lse_pkg::*;
  import lse_hn_pkg::*;
#(
    parameter int unsigned Entries = 64,
    parameter int unsigned Clusters = 16,
    parameter int unsigned ScSets = 1024,
    parameter int unsigned SfSets = 2048,
    parameter int unsigned ScWays = lse_pkg::ScWays,
    parameter int unsigned SfWays = lse_pkg::SfWays,
    localparam int unsigned ScSetWidth = $clog2(ScSets),
    localparam int unsigned SfSetWidth = $clog2(SfSets),
    localparam int unsigned SfTagWidth = LineAddrWidth - SfSetWidth,
    localparam int unsigned TagWordWidth = SfTagWidth + 3,
    localparam int unsigned OwnerWidth = (Clusters > 1) ? $clog2(Clusters) : 1,
    localparam int unsigned VecWordWidth = Clusters + OwnerWidth + 2,
    localparam int unsigned ScTagWidth = LineAddrWidth - ScSetWidth
) (
    input logic clk,
    input logic rst_n,

    // pass at L+4
    input logic       l4_valid,
    input line_addr_t l4_line,
    input logic       walk_l4,

    // decision
    input action_t                    act_d,
    input logic                       sf_wb_d,
    input way_t                       sf_wb_way_d,
    input logic                       sf_wb_tag_en_d,
    input logic    [TagWordWidth-1:0] sf_wb_tag_word_d,
    input logic                       sf_wb_vec_en_d,
    input logic    [VecWordWidth-1:0] sf_wb_vec_word_d,
    input logic                       sf_touch_d,
    input logic                       sc_wb_d,
    input logic                       sc_wb_hit_way_d,
    input way_t                       sc_hit_way_d,
    input logic    [  ScTagWidth+1:0] sc_wb_word_d,
    input logic                       sc_data_wr_d,
    input logic                       sc_touch_d,

    // walker pass
    input logic                                pg_sf_wb,
    input logic [SfWays-1:0]                   pg_tag_en,
    input logic [SfWays-1:0]                   pg_vec_en,
    input logic [SfWays-1:0][VecWordWidth-1:0] pg_vec_new,
    input logic                                pg_sc_drop,
    input logic                                pg_poison,

    // lookup results
    input logic [ScWays-1:0]                   sc_res_hit,
    input logic [ScWays-1:0]                   sc_res_single,
    input logic [ScWays-1:0]                   sc_res_double,
    input logic [SfWays-1:0][TagWordWidth-1:0] sf_res_tag_word,
    input logic [SfWays-1:0]                   sf_res_tag_single,
    input logic [SfWays-1:0]                   sf_res_tag_double,
    input logic [SfWays-1:0]                   sf_res_vec_single,
    input logic [SfWays-1:0]                   sf_res_vec_double,

    // victim choices
    input way_t sc_vic_way,
    input logic sf_vic_found,
    input way_t sf_vic_way,

    output action_t act,

    // cache write-back
    output logic                                  sc_wb_q,
    output logic [ScSetWidth-1:0]                 sc_wb_set_q,
    output way_t                                  sc_wb_way,
    output logic [    ScWays-1:0]                 sc_wb_way_en,
    output logic [    ScWays-1:0][ScTagWidth+1:0] sc_wb_words,
    output logic                                  sc_data_wr_q,
    output logic                                  sc_touch_q,

    // filter write-back
    output logic                                    sf_wb_q,
    output logic [SfSetWidth-1:0]                   sf_wb_set_q,
    output logic [    SfWays-1:0]                   sf_wb_tag_en_q,
    output logic [    SfWays-1:0]                   sf_wb_vec_en_q,
    output logic [    SfWays-1:0][TagWordWidth-1:0] sf_wb_tag_word_q,
    output logic [    SfWays-1:0][VecWordWidth-1:0] sf_wb_vec_word_q,
    output logic                                    sf_touch_q,
    output way_t                                    sf_touch_way_q,

    // the bank busy in the next lookup cycle
    output logic       wb_bank_next,
    output logic [1:0] wb_bank,

    // victim check
    output line_addr_t vchk_line,
    output entry_t     vchk_entry,
    input  logic       vchk_busy,
    output logic       vres_valid,
    output entry_t     vres_entry,
    output logic       vres_busy,
    output logic       vres_none,
    output way_t       vres_way,
    output line_addr_t vres_line
);

  logic [    ScWays-1:0] sc_kill_q;
  logic                  sc_wb_dec_q;
  logic                  sc_wb_hit_way_q;
  way_t                  sc_hit_way_q;
  logic [ScTagWidth+1:0] sc_wb_word_q;

  // BANK OF THE WRITE-BACK
  // Both arrays write the set of the pass at L+4, so the bank is that of its
  // line. Own registers feed the pass arbiter, which masks every entry with
  // them, so the filter and cache write registers keep their own loads.
  logic                  sf_wb_any_d;
  logic                  sc_wb_any_d;
  logic                  wb_bank_next_q;
  logic [           1:0] wb_bank_q;

  assign wb_bank_next = wb_bank_next_q;
  assign wb_bank = wb_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_bank_next_q <= 1'b0;
      wb_bank_q      <= '0;
    end else begin
      wb_bank_next_q <= sf_wb_any_d || sc_wb_any_d;
      wb_bank_q      <= l4_line[1:0];
    end
  end

  // CACHE WRITE-BACK, L+5
  // A tag word with a double-bit error is invalidated, and a row with a
  // corrected error is written back whole.
  logic sc_wb_dec_d;

  assign sc_wb_dec_d = walk_l4 ? (pg_sc_drop && sc_res_hit != '0) : sc_wb_d;
  assign sc_wb_any_d = l4_valid && (sc_wb_dec_d || sc_res_single != '0 || sc_res_double != '0);
  assign sc_wb_way = sc_wb_hit_way_q ? sc_hit_way_q : sc_vic_way;
  assign sc_wb_way_en = (sc_wb_dec_q ? ScWays'(1) << sc_wb_way : '0) | sc_kill_q;

  always_comb begin
    for (int w = 0; w < ScWays; w++) begin
      sc_wb_words[w] = (sc_wb_dec_q && sc_wb_way == way_t'(w)) ? sc_wb_word_q : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_wb_q         <= 1'b0;
      sc_wb_dec_q     <= 1'b0;
      sc_kill_q       <= '0;
      sc_wb_set_q     <= '0;
      sc_wb_hit_way_q <= 1'b0;
      sc_hit_way_q    <= '0;
      sc_wb_word_q    <= '0;
      sc_data_wr_q    <= 1'b0;
      sc_touch_q      <= 1'b0;
    end else begin
      sc_wb_q <= sc_wb_any_d;
      sc_wb_dec_q <= l4_valid && sc_wb_dec_d;
      sc_kill_q <= l4_valid ? sc_res_double : '0;
      sc_wb_set_q <= l4_line[ScSetWidth-1:0];
      sc_wb_hit_way_q <= walk_l4 || sc_wb_hit_way_d;
      sc_hit_way_q <= sc_hit_way_d;
      sc_wb_word_q <= walk_l4 ? '0 : sc_wb_word_d;
      sc_data_wr_q <= l4_valid && !walk_l4 && sc_data_wr_d;
      sc_touch_q <= l4_valid && !walk_l4 && sc_touch_d;
    end
  end

  // WRITE-BACK, L+5
  // The decision rewrites one way, the purge any number. A way whose tag word
  // failed and that neither rewrites is marked LOST. One whose vector word
  // failed keeps its tag, is marked for a rebuild and gets an empty vector. A
  // corrected error writes the row back.
  //
  // The decision's write and the double-bit flags are registered apart and
  // merged after the registers, because the merge per way sat behind the
  // decision, the latest logic of L+4.
  localparam logic [2:0] LostState = 3'b011;
  localparam logic [2:0] PendingState = 3'b101;

  logic [      SfWays-1:0][  SfTagWidth-1:0] tags_q;
  logic [      SfWays-1:0]                   base_tag_en_d;
  logic [      SfWays-1:0]                   base_vec_en_d;
  logic [      SfWays-1:0]                   base_tag_en_q;
  logic [      SfWays-1:0]                   base_vec_en_q;
  logic [TagWordWidth-1:0]                   base_tag_word_q;
  logic [      SfWays-1:0][VecWordWidth-1:0] base_vec_word_q;
  logic [      SfWays-1:0]                   tag_double_q;
  logic [      SfWays-1:0]                   vec_double_q;
  logic [      SfWays-1:0]                   tag_live_q;  // valid and not LOST

  always_comb begin
    base_tag_en_d = '0;
    base_vec_en_d = '0;
    if (walk_l4) begin
      base_tag_en_d = pg_tag_en;
      base_vec_en_d = pg_vec_en;
    end else begin
      if (sf_wb_tag_en_d) base_tag_en_d[sf_wb_way_d] = 1'b1;
      if (sf_wb_vec_en_d) base_vec_en_d[sf_wb_way_d] = 1'b1;
    end
    if (!l4_valid) begin
      base_tag_en_d = '0;
      base_vec_en_d = '0;
    end

    // Every double-bit flag leads to a write of its way, and the decision's
    // write enables are taken before their way is decoded.
    sf_wb_any_d = l4_valid && ((walk_l4 ? (pg_sf_wb || pg_tag_en != '0 || pg_vec_en != '0) :
        (sf_wb_d || sf_wb_tag_en_d || sf_wb_vec_en_d)) ||
        sf_res_tag_single != '0 || sf_res_vec_single != '0 ||
        sf_res_tag_double != '0 || sf_res_vec_double != '0);
  end

  always_comb begin
    for (int w = 0; w < SfWays; w++) begin
      sf_wb_tag_en_q[w]   = base_tag_en_q[w];
      sf_wb_tag_word_q[w] = base_tag_en_q[w] ? base_tag_word_q : '0;
      sf_wb_vec_en_q[w]   = base_vec_en_q[w];
      sf_wb_vec_word_q[w] = base_vec_word_q[w];
      if (!base_tag_en_q[w] && tag_double_q[w]) begin
        sf_wb_tag_en_q[w]   = 1'b1;
        sf_wb_tag_word_q[w] = TagWordWidth'(LostState);
      end else if (!base_tag_en_q[w] && vec_double_q[w] && tag_live_q[w]) begin
        sf_wb_tag_en_q[w]   = 1'b1;
        sf_wb_tag_word_q[w] = {tags_q[w], PendingState};
        sf_wb_vec_en_q[w]   = 1'b1;
        sf_wb_vec_word_q[w] = '0;
      end else if (!base_vec_en_q[w] && vec_double_q[w]) begin
        sf_wb_vec_en_q[w]   = 1'b1;
        sf_wb_vec_word_q[w] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act             <= '0;
      sf_wb_q         <= 1'b0;
      sf_wb_set_q     <= '0;
      base_tag_en_q   <= '0;
      base_vec_en_q   <= '0;
      base_tag_word_q <= '0;
      base_vec_word_q <= '0;
      tag_double_q    <= '0;
      vec_double_q    <= '0;
      tag_live_q      <= '0;
      sf_touch_q      <= 1'b0;
      sf_touch_way_q  <= '0;
      tags_q          <= '0;
    end else begin
      // A poison pass of the walker sends the maintenance slot to memory.
      if (walk_l4) begin
        act        <= '0;
        act.valid  <= pg_poison;
        act.entry  <= entry_t'(Entries - 1);
        act.copy   <= 1'b1;
        act.memwr  <= 1'b1;
        act.poison <= 1'b1;
      end else begin
        act       <= act_d;
        act.valid <= l4_valid;
      end
      sf_wb_q         <= sf_wb_any_d;
      sf_wb_set_q     <= l4_line[SfSetWidth-1:0];
      base_tag_en_q   <= base_tag_en_d;
      base_vec_en_q   <= base_vec_en_d;
      base_tag_word_q <= walk_l4 ? '0 : sf_wb_tag_word_d;
      for (int w = 0; w < SfWays; w++) begin
        base_vec_word_q[w] <= walk_l4 ? pg_vec_new[w] : sf_wb_vec_word_d;
        tag_live_q[w]      <= sf_res_tag_word[w][0] && !sf_res_tag_word[w][1];
        tags_q[w]          <= sf_res_tag_word[w][TagWordWidth-1:3];
      end
      tag_double_q   <= l4_valid ? sf_res_tag_double : '0;
      vec_double_q   <= l4_valid ? sf_res_vec_double : '0;
      sf_touch_q     <= l4_valid && !walk_l4 && sf_touch_d;
      sf_touch_way_q <= sf_wb_way_d;
    end
  end

  // VICTIM CHECK, L+6 AND L+7
  typedef struct packed {
    logic       valid;
    entry_t     entry;
    logic       none;
    way_t       way;
    line_addr_t line;
  } vchk_t;

  vchk_t vchk_q;
  vchk_t vres_q;
  logic  vres_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vchk_q      <= '0;
      vres_q      <= '0;
      vres_busy_q <= 1'b0;
    end else begin
      vchk_q.valid <= act.valid && act.vchk;
      vchk_q.entry <= act.entry;
      vchk_q.none  <= !sf_vic_found;
      vchk_q.way   <= sf_vic_way;
      vchk_q.line  <= {tags_q[sf_vic_way], sf_wb_set_q};
      vres_q       <= vchk_q;
      vres_busy_q  <= vchk_busy;
    end
  end

  assign vchk_line  = vchk_q.line;
  assign vchk_entry = vchk_q.entry;
  assign vres_valid = vres_q.valid;
  assign vres_entry = vres_q.entry;
  assign vres_busy  = vres_busy_q;
  assign vres_none  = vres_q.none;
  assign vres_way   = vres_q.way;
  assign vres_line  = vres_q.line;

  logic unused;
  assign unused = ^l4_line;

endmodule
