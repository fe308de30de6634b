// Slice pipeline decision at L+4, with the walker and rebuild passes and the write-back stage.
module lse_hn_pipe_decide
  import lse_pkg::*;
  import lse_hn_pkg::*;
  import lse_hn_pipe_pkg::*;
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

    // passes at L+3 and L+4
    input pass_t l3,
    input pass_t l4,
    input logic  walk_l4,

    // slice state
    input logic                     vb_avail,
    input logic                     atom_avail,
    input logic                     hit_room,
    input cvec_t                    isolate,
    input logic                     vb_hit_q,
    input cvec_t                    unpurged,
    input logic       [Entries-1:0] entry_valid,
    input entry_req_t [Entries-1:0] entry_req,

    // cache lookup
    input logic [ScWays-1:0] sc_res_hit,
    input logic [ScWays-1:0] sc_valid,
    input logic [ScWays-1:0] sc_dirty,
    input logic [ScWays-1:0] sc_res_single,
    input logic [ScWays-1:0] sc_res_double,
    input logic [ScWays-1:0] sc_allowed,
    input logic    excl_pass,

    // filter lookup
    input logic [SfWays-1:0]                   sf_res_hit,
    input logic [SfWays-1:0][TagWordWidth-1:0] sf_res_tag_word,
    input logic [SfWays-1:0][VecWordWidth-1:0] sf_res_vec_word,
    input logic [SfWays-1:0]                   sf_res_tag_single,
    input logic [SfWays-1:0]                   sf_res_tag_double,
    input logic [SfWays-1:0]                   sf_res_vec_single,
    input logic [SfWays-1:0]                   sf_res_vec_double,
    input logic                                sf_res_hit_any,
    input way_t                                sf_res_hit_way,
    input logic [VecWordWidth-1:0]             sf_res_hit_vec,
    input logic                                sf_res_free_any,
    input way_t                                sf_res_free_way,
    input logic                                sf_res_lost_any,
    input way_t                                sf_res_lost_way,
    input logic                                sf_res_pending_any,
    input way_t                                sf_res_pending_way,

    // victim choice
    input  way_t    sc_vic_way,
    input  logic    sf_vic_found,
    input  way_t    sf_vic_way,
    output logic    sf_vic_req,
    output logic [SfWays-1:0] sf_vic_preferred,
    output logic    sc_vic_req_d,
    output logic [ScWays-1:0] sc_vic_excluded_d,
    output logic [ScWays-1:0] sc_vic_preferred_d,
    output logic    sc_evict_d,

    // decision towards the data side
    output action_t act_d,
    output way_t    sc_hit_way_d,
    output logic    sc_data_wr_d,
    output logic    pg_poison,

    // action and array write-back, L+5
    output action_t                                    act,
    output logic                                       sc_wb_q,
    output logic    [ScSetWidth-1:0]                   sc_wb_set_q,
    output way_t                                       sc_wb_way,
    output logic    [    ScWays-1:0]                   sc_wb_way_en,
    output logic    [    ScWays-1:0][  ScTagWidth+1:0] sc_wb_words,
    output logic                                       sc_data_wr_q,
    output logic                                       sc_touch_q,
    output logic                                       sf_wb_q,
    output logic    [SfSetWidth-1:0]                   sf_wb_set_q,
    output logic    [    SfWays-1:0]                   sf_wb_tag_en_q,
    output logic    [    SfWays-1:0]                   sf_wb_vec_en_q,
    output logic    [    SfWays-1:0][TagWordWidth-1:0] sf_wb_tag_word_q,
    output logic    [    SfWays-1:0][VecWordWidth-1:0] sf_wb_vec_word_q,
    output logic                                       sf_touch_q,
    output way_t                                       sf_touch_way_q,
    output logic                                       wb_bank_next,
    output logic    [           1:0]                   wb_bank,

    // victim check
    output line_addr_t       vchk_line,
    output entry_t           vchk_entry,
    input  logic             vchk_busy,
    output logic             vres_valid,
    output entry_t           vres_entry,
    output logic             vres_busy,
    output logic             vres_none,
    output way_t             vres_way,
    output line_addr_t       vres_line,

    // walker and rebuild
    input  logic                     issue_valid,
    input  logic                     issue_walk,
    input  entry_t                   issue_entry,
    input  logic                     force_valid,
    input  line_addr_t               force_set,
    input  cvec_t                    walk_purge,
    input  logic                     walk_release,
    output logic       [Entries-1:0] entry_hold,
    output walk_res_t                walk_res,
    output logic                     rebuild_valid,
    output line_addr_t               rebuild_line,
    input  logic                     rebuild_take
);

  // DECISION, L+4
  // The maintenance entry's own passes rebuild a filter way. Walker passes
  // carry its number as well and are told apart by their kind.
  logic maint_l4;

  logic walk_kind_l4;

  assign walk_kind_l4 = is_walk(l4.kind);
  assign maint_l4 = l4.entry == entry_t'(Entries - 1) && !walk_kind_l4 && !l4.victim;

  logic                    sf_wb_d;
  way_t                    sf_wb_way_d;
  logic                    sf_wb_tag_en_d;
  logic [TagWordWidth-1:0] sf_wb_tag_word_d;
  logic                    sf_wb_vec_en_d;
  logic [VecWordWidth-1:0] sf_wb_vec_word_d;
  logic                    sf_touch_d;

  logic                    sc_wb_d;
  logic                    sc_wb_hit_way_d;
  logic [  ScTagWidth+1:0] sc_wb_word_d;
  logic                    sc_touch_d;

  lse_hn_decide #(
      .Clusters(Clusters),
      .SfSets  (SfSets),
      .ScSets  (ScSets),
      .ScWays  (ScWays),
      .SfWays  (SfWays)
  ) u_decide (
      .valid           (l4.valid),
      .entry           (l4.entry),
      .kind            (l4.kind),
      .req             (l4.req),
      .vic_claimed     (l4.vic_claimed),
      .flag            (l4.flag),
      .vic_way         (l4.vic_way),
      .snoop           (l4.snoop),
      .wb_state        (l4.wb_state),
      .vb_avail        (vb_avail),
      .atom_avail      (atom_avail),
      .hit_room        (hit_room),
      .isolate         (isolate),
      .vb_line_hit     (vb_hit_q),
      .maint           (maint_l4),
      .unpurged        (unpurged),
      .sc_hit          (sc_res_hit),
      .sc_valid        (sc_valid),
      .sc_dirty        (sc_dirty),
      .sc_double       (sc_res_double),
      .sc_allowed      (sc_allowed),
      .excl_pass       (excl_pass),
      .sf_tag_word     (sf_res_tag_word),
      .sf_vec_word     (sf_res_vec_word),
      .sf_tag_double   (sf_res_tag_double),
      .sf_vec_double   (sf_res_vec_double),
      .sf_hit_any      (sf_res_hit_any),
      .sf_hit_way      (sf_res_hit_way),
      .sf_hit_vec      (sf_res_hit_vec),
      .sf_free_any     (sf_res_free_any),
      .sf_free_way     (sf_res_free_way),
      .sf_lost_any     (sf_res_lost_any),
      .sf_lost_way     (sf_res_lost_way),
      .sf_pending_any  (sf_res_pending_any),
      .sf_pending_way  (sf_res_pending_way),
      .act             (act_d),
      .sf_wb           (sf_wb_d),
      .sf_wb_way       (sf_wb_way_d),
      .sf_wb_tag_en    (sf_wb_tag_en_d),
      .sf_wb_tag_word  (sf_wb_tag_word_d),
      .sf_wb_vec_en    (sf_wb_vec_en_d),
      .sf_wb_vec_word  (sf_wb_vec_word_d),
      .sf_touch        (sf_touch_d),
      .sf_vic_req      (sf_vic_req),
      .sf_vic_preferred(sf_vic_preferred),
      .sc_wb           (sc_wb_d),
      .sc_wb_hit_way   (sc_wb_hit_way_d),
      .sc_hit_way      (sc_hit_way_d),
      .sc_wb_word      (sc_wb_word_d),
      .sc_data_wr      (sc_data_wr_d),
      .sc_touch        (sc_touch_d),
      .sc_vic_req      (sc_vic_req_d),
      .sc_vic_excluded (sc_vic_excluded_d),
      .sc_vic_preferred(sc_vic_preferred_d),
      .sc_evict        (sc_evict_d)
  );

  // WALKER PASSES, L+4
  logic                                pg_sf_wb;
  logic [SfWays-1:0]                   pg_tag_en;
  logic [SfWays-1:0]                   pg_vec_en;
  logic [SfWays-1:0][VecWordWidth-1:0] pg_vec_new;
  logic                                pg_sc_drop;

  lse_hn_purge #(
      .Entries (Entries),
      .Clusters(Clusters),
      .SfSets  (SfSets),
      .Ways    (SfWays)
  ) u_purge (
      .clk          (clk),
      .rst_n        (rst_n),
      .entry_valid  (entry_valid),
      .entry_req    (entry_req),
      .l3_set       (l3.req.line[SfSetWidth-1:0]),
      .issue_valid  (issue_valid),
      .issue_walk   (issue_walk),
      .issue_entry  (issue_entry),
      .force_valid  (force_valid),
      .force_set    (force_set),
      .entry_hold   (entry_hold),
      .valid        (walk_l4),
      .kind         (l4.kind),
      .line         (l4.req.line),
      .epoch        (l4.epoch),
      .vb_hit       (vb_hit_q),
      .purge        (walk_purge),
      .release_lost (walk_release),
      .sf_hit       (sf_res_hit),
      .sf_tag_word  (sf_res_tag_word),
      .sf_vec_word  (sf_res_vec_word),
      .sf_tag_double(sf_res_tag_double),
      .sf_vec_double(sf_res_vec_double),
      .sf_wb        (pg_sf_wb),
      .sf_tag_en    (pg_tag_en),
      .sf_vec_en    (pg_vec_en),
      .sf_vec_new   (pg_vec_new),
      .sc_drop      (pg_sc_drop),
      .poison       (pg_poison),
      .walk_res     (walk_res)
  );



  // FILTER REBUILD
  lse_hn_rebuild #(
      .SfSets(SfSets),
      .Ways  (SfWays)
  ) u_rebuild (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid        (l4.valid),
      .line         (l4.req.line),
      .sf_tag_word  (sf_res_tag_word),
      .sf_tag_double(sf_res_tag_double),
      .sf_vec_double(sf_res_vec_double),
      .rebuild_valid(rebuild_valid),
      .rebuild_line (rebuild_line),
      .rebuild_take (rebuild_take)
  );

  // WRITE-BACK AND VICTIM CHECK, L+5 TO L+7
  lse_hn_pipe_wb #(
      .Entries (Entries),
      .Clusters(Clusters),
      .ScSets  (ScSets),
      .SfSets  (SfSets),
      .ScWays  (ScWays),
      .SfWays  (SfWays)
  ) u_wb (
      .clk              (clk),
      .rst_n            (rst_n),
      .l4_valid         (l4.valid),
      .l4_line          (l4.req.line),
      .walk_l4          (walk_l4),
      .act_d            (act_d),
      .sf_wb_d          (sf_wb_d),
      .sf_wb_way_d      (sf_wb_way_d),
      .sf_wb_tag_en_d   (sf_wb_tag_en_d),
      .sf_wb_tag_word_d (sf_wb_tag_word_d),
      .sf_wb_vec_en_d   (sf_wb_vec_en_d),
      .sf_wb_vec_word_d (sf_wb_vec_word_d),
      .sf_touch_d       (sf_touch_d),
      .sc_wb_d          (sc_wb_d),
      .sc_wb_hit_way_d  (sc_wb_hit_way_d),
      .sc_hit_way_d     (sc_hit_way_d),
      .sc_wb_word_d     (sc_wb_word_d),
      .sc_data_wr_d     (sc_data_wr_d),
      .sc_touch_d       (sc_touch_d),
      .pg_sf_wb         (pg_sf_wb),
      .pg_tag_en        (pg_tag_en),
      .pg_vec_en        (pg_vec_en),
      .pg_vec_new       (pg_vec_new),
      .pg_sc_drop       (pg_sc_drop),
      .pg_poison        (pg_poison),
      .sc_res_hit       (sc_res_hit),
      .sc_res_single    (sc_res_single),
      .sc_res_double    (sc_res_double),
      .sf_res_tag_word  (sf_res_tag_word),
      .sf_res_tag_single(sf_res_tag_single),
      .sf_res_tag_double(sf_res_tag_double),
      .sf_res_vec_single(sf_res_vec_single),
      .sf_res_vec_double(sf_res_vec_double),
      .sc_vic_way       (sc_vic_way),
      .sf_vic_found     (sf_vic_found),
      .sf_vic_way       (sf_vic_way),
      .act              (act),
      .sc_wb_q          (sc_wb_q),
      .sc_wb_set_q      (sc_wb_set_q),
      .sc_wb_way        (sc_wb_way),
      .sc_wb_way_en     (sc_wb_way_en),
      .sc_wb_words      (sc_wb_words),
      .sc_data_wr_q     (sc_data_wr_q),
      .sc_touch_q       (sc_touch_q),
      .sf_wb_q          (sf_wb_q),
      .sf_wb_set_q      (sf_wb_set_q),
      .sf_wb_tag_en_q   (sf_wb_tag_en_q),
      .sf_wb_vec_en_q   (sf_wb_vec_en_q),
      .sf_wb_tag_word_q (sf_wb_tag_word_q),
      .sf_wb_vec_word_q (sf_wb_vec_word_q),
      .sf_touch_q       (sf_touch_q),
      .sf_touch_way_q   (sf_touch_way_q),
      .wb_bank_next     (wb_bank_next),
      .wb_bank          (wb_bank),
      .vchk_line        (vchk_line),
      .vchk_entry       (vchk_entry),
      .vchk_busy        (vchk_busy),
      .vres_valid       (vres_valid),
      .vres_entry       (vres_entry),
      .vres_busy        (vres_busy),
      .vres_none        (vres_none),
      .vres_way         (vres_way),
      .vres_line        (vres_line)
  );

  // Each step reads its own fields of the passes.
  logic unused;
  assign unused = ^{l3, l4};

endmodule
