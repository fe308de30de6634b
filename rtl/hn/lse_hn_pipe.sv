// Pipeline of the home slice.
module lse_hn_pipe
  import lse_pkg::*;
  import lse_hn_pkg::*;
  import lse_hn_pipe_pkg::*;
#(
    parameter int unsigned Entries = 64,
    parameter int unsigned Clusters = 16,
    parameter int unsigned ScSets = 1024,
    parameter int unsigned SfSets = SfSets,
    parameter int unsigned ScWays = lse_pkg::ScWays,
    parameter int unsigned SfWays = lse_pkg::SfWays,
    parameter int unsigned VbEntries = lse_hn_pkg::VbEntries,
    localparam int unsigned ScSetWidth = $clog2(ScSets),
    localparam int unsigned SfSetWidth = $clog2(SfSets),
    localparam int unsigned SfTagWidth = LineAddrWidth - SfSetWidth,
    localparam int unsigned TagWordWidth = SfTagWidth + 3,
    localparam int unsigned OwnerWidth = (Clusters > 1) ? $clog2(Clusters) : 1,
    localparam int unsigned VecWordWidth = Clusters + OwnerWidth + 2,
    localparam int unsigned SfTagCheckWidth = lse_secded_pkg::check_width(TagWordWidth),
    localparam int unsigned SfVecCheckWidth = lse_secded_pkg::check_width(VecWordWidth)
) (
    input logic clk,
    input logic rst_n,

    output logic sweep_done,

    // entries
    input logic [Entries-1:0] pass_req,
    input logic [Entries-1:0] vpass_req,
    input line_addr_t [Entries-1:0] victim_line,
    input pass_kind_e [Entries-1:0] pass_kind,
    input entry_req_t [Entries-1:0] entry_req,
    input wayvec_t [Entries-1:0] entry_sf_excl,
    input logic [Entries-1:0] entry_vic_claimed,
    input way_t [Entries-1:0] entry_vic_way,
    input logic [Entries-1:0] entry_flag,
    input snoop_sum_t [Entries-1:0] entry_snoop,
    input resp_e [Entries-1:0] entry_wb_state,
    input logic [Entries-1:0] entry_valid,
    input logic [Entries-1:0] vpoison,  // the victim goes to memory poisoned
    input vb_t [Entries-1:0] entry_vb,
    input logic vb_avail,
    input logic [VbEntries-1:0] vb_valid,
    input line_addr_t [VbEntries-1:0] vb_line,
    input vb_t vb_alloc_idx,
    output logic evict_valid,  // dirty cache victim to the victim buffer, L+5
    output line_addr_t evict_line,
    output logic vb_alloc_next,  // a victim buffer entry is taken at L+5
    input cvec_t isolate,
    output logic issue_valid,
    output entry_t issue_entry,
    output logic issue_victim,
    output logic issue_walk,
    output action_t act,

    // slot read for cache installs
    output logic                                          slot_rd_valid,
    output slot_t                                         slot_rd_slot,
    input  logic  [BeatsPerLine-1:0][      DataWidth-1:0] slot_rd_data,
    input  logic  [BeatsPerLine-1:0][GranulesPerBeat-1:0] slot_rd_poison,

    // cache line copied into an entry slot
    output logic                                          copy_valid,
    output slot_t                                         copy_slot,
    output logic  [BeatsPerLine-1:0][      DataWidth-1:0] copy_data,
    output logic  [BeatsPerLine-1:0][GranulesPerBeat-1:0] copy_poison,

    // atomic passes and results
    output logic                          atom_l3_valid,
    output entry_t                        atom_l3_entry,
    output pass_kind_e                    atom_l3_kind,
    output logic                          atom_room,
    input  logic                          atom_avail,
    input  logic                          atom_valid,
    input  entry_t                        atom_entry,
    input  logic                          atom_send,
    input  entry_req_t                    atom_req,
    input  logic       [   LineWidth-1:0] atom_line,
    input  logic       [LineGranules-1:0] atom_line_poison,
    input  logic       [   LineWidth-1:0] atom_old_line,
    input  logic       [LineGranules-1:0] atom_old_poison,
    input  resp_err_e                     atom_err,

    // hit data towards DAT egress
    output logic      hit_valid,
    output dat_flit_t hit_flit,
    input  logic      hit_ready,
    input  node_id_t  node_id,

    // victim check
    output line_addr_t vchk_line,
    output entry_t     vchk_entry,
    input  logic       vchk_busy,
    output logic       vres_valid,
    output entry_t     vres_entry,
    output logic       vres_busy,
    output logic       vres_none,
    output way_t       vres_way,
    output line_addr_t vres_line,

    // walker passes
    input  walk_req_t  walk_req,
    input  cvec_t      walk_purge,
    input  logic       walk_release,
    input  line_addr_t walk_hold_line,  // no pass to this line while its poison write is open
    input  logic       walk_hold,
    output logic       walk_take,
    output logic       walk_held,
    output line_addr_t walk_held_line,
    output logic       walk_issued,
    output walk_res_t  walk_res,
    input  logic       force_valid,
    input  line_addr_t force_set,

    // filter line waiting for a rebuild by the maintenance entry
    output logic       rebuild_valid,
    output line_addr_t rebuild_line,
    input  logic       rebuild_take,
    input  cvec_t      unpurged,       // isolated clusters whose purge is not done

    // array errors: cache tags, filter, cache data
    output err_event_t [2:0] arr_err,

    // array registers
    input  cfg_req_t tags_cfg_req,
    output cfg_rsp_t tags_cfg_rsp,
    input  cfg_req_t data_cfg_req,
    output cfg_rsp_t data_cfg_rsp,
    input  cfg_req_t sf_cfg_req,
    output cfg_rsp_t sf_cfg_rsp,
    input  cfg_req_t part_cfg_req,
    output cfg_rsp_t part_cfg_rsp
);

  // PASS ARBITER AND ISSUE
  pass_t                 issue_q;
  pass_t      [Stages:1] stage_q;
  logic       [     3:0] sf_bank_busy;
  logic       [     3:0] tag_bank_busy;
  logic                  sf_sweep_done;
  logic                  tag_sweep_done;
  logic                  data_sweep_done;
  logic                  sc_plru_done;
  logic                  sf_plru_done;
  logic                  wb_bank_next;
  logic       [     1:0] wb_bank;

  logic                  dwb_pending;
  logic       [     7:5] dread_valid_q;
  line_addr_t [     7:5] dread_line_q;

  // L+4 pass state
  logic                  walk_l4;  // a walker pass
  logic                  vb_hit_q;  // the line of the pass is in the victim buffer

  // The sweeps are joined in a register, because the joined flag fans out to
  // the pass arbiter and the slice's ready. Lookups start a cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_done <= 1'b0;
    end else begin
      sweep_done <= sf_sweep_done && tag_sweep_done && data_sweep_done && sc_plru_done &&
          sf_plru_done;
    end
  end

  // entries kept out of arbitration while the purge holds their set
  logic [Entries-1:0] entry_hold;

  lse_hn_pipe_issue #(
      .Entries(Entries),
      .ScSets (ScSets),
      .SfSets (SfSets)
  ) u_issue (
      .clk              (clk),
      .rst_n            (rst_n),
      .pass_req         (pass_req),
      .vpass_req        (vpass_req),
      .victim_line      (victim_line),
      .pass_kind        (pass_kind),
      .entry_req        (entry_req),
      .entry_sf_excl    (entry_sf_excl),
      .entry_vic_claimed(entry_vic_claimed),
      .entry_vic_way    (entry_vic_way),
      .entry_flag       (entry_flag),
      .entry_snoop      (entry_snoop),
      .entry_wb_state   (entry_wb_state),
      .vpoison          (vpoison),
      .entry_vb         (entry_vb),
      .entry_hold       (entry_hold),
      .walk_req         (walk_req),
      .walk_hold_line   (walk_hold_line),
      .walk_hold        (walk_hold),
      .walk_take        (walk_take),
      .walk_held        (walk_held),
      .walk_held_line   (walk_held_line),
      .walk_issued      (walk_issued),
      .sweep_done       (sweep_done),
      .sf_bank_busy     (sf_bank_busy),
      .tag_bank_busy    (tag_bank_busy),
      .dwb_pending      (dwb_pending),
      .dread_valid_q    (dread_valid_q),
      .dread_line_q     (dread_line_q),
      .wb_bank_next     (wb_bank_next),
      .wb_bank          (wb_bank),
      .issue_valid      (issue_valid),
      .issue_walk       (issue_walk),
      .issue_entry      (issue_entry),
      .issue_victim     (issue_victim),
      .issue_q          (issue_q),
      .stage_q          (stage_q)
  );

  // ARRAYS
  logic [    SfWays-1:0]                      sf_res_hit;
  logic [    SfWays-1:0][   TagWordWidth-1:0] sf_res_tag_word;
  logic [    SfWays-1:0][   VecWordWidth-1:0] sf_res_vec_word;
  logic [    SfWays-1:0]                      sf_res_tag_double;
  logic [    SfWays-1:0]                      sf_res_tag_single;
  logic [    SfWays-1:0]                      sf_res_vec_single;
  logic [    SfWays-1:0]                      sf_res_vec_double;
  logic [    SfWays-1:0][SfTagCheckWidth-1:0] sf_res_tag_syndrome;
  logic [    SfWays-1:0][SfVecCheckWidth-1:0] sf_res_vec_syndrome;
  logic                                       sf_res_hit_any;
  way_t                                       sf_res_hit_way;
  logic [  VecWordWidth-1:0]                  sf_res_hit_vec;
  logic                                       sf_res_free_any;
  way_t                                       sf_res_free_way;
  logic                                       sf_res_lost_any;
  way_t                                       sf_res_lost_way;
  logic                                       sf_res_pending_any;
  way_t                                       sf_res_pending_way;
  logic                                       sf_wb_q;
  logic [SfSetWidth-1:0]                      sf_wb_set_q;
  logic [    SfWays-1:0]                      sf_wb_tag_en_q;
  logic [    SfWays-1:0]                      sf_wb_vec_en_q;
  logic [    SfWays-1:0][   TagWordWidth-1:0] sf_wb_tag_word_q;
  logic [    SfWays-1:0][   VecWordWidth-1:0] sf_wb_vec_word_q;
  logic                                       sf_touch_q;
  way_t                                       sf_touch_way_q;

  lse_hn_sf_array #(
      .Sets    (SfSets),
      .Clusters(Clusters),
      .Ways    (SfWays)
  ) u_sf (
      .clk             (clk),
      .rst_n           (rst_n),
      .sweep_done      (sf_sweep_done),
      .bank_busy       (sf_bank_busy),
      .lkp_valid       (issue_valid),
      .lkp_addr        (issue_q.req.line),
      .res_valid       (),
      .res_tag_word    (sf_res_tag_word),
      .res_vec_word    (sf_res_vec_word),
      .res_hit         (sf_res_hit),
      .res_tag_single  (sf_res_tag_single),
      .res_tag_double  (sf_res_tag_double),
      .res_vec_single  (sf_res_vec_single),
      .res_vec_double  (sf_res_vec_double),
      .res_tag_syndrome(sf_res_tag_syndrome),
      .res_vec_syndrome(sf_res_vec_syndrome),
      .res_hit_any     (sf_res_hit_any),
      .res_hit_way     (sf_res_hit_way),
      .res_hit_vec     (sf_res_hit_vec),
      .res_free_any    (sf_res_free_any),
      .res_free_way    (sf_res_free_way),
      .res_lost_any    (sf_res_lost_any),
      .res_lost_way    (sf_res_lost_way),
      .res_pending_any (sf_res_pending_any),
      .res_pending_way (sf_res_pending_way),
      .wb_valid        (sf_wb_q),
      .wb_set          (sf_wb_set_q),
      .wb_tag_en       (sf_wb_tag_en_q),
      .wb_tag_word     (sf_wb_tag_word_q),
      .wb_vec_en       (sf_wb_vec_en_q),
      .wb_vec_word     (sf_wb_vec_word_q),
      .cfg_req         (sf_cfg_req),
      .cfg_rsp         (sf_cfg_rsp)
  );

  localparam int unsigned ScTagWidth = LineAddrWidth - ScSetWidth;
  localparam int unsigned ScTagCheckWidth = lse_secded_pkg::check_width(ScTagWidth + 2);
  localparam int unsigned DataCheckWidth = lse_secded_pkg::check_width(GranuleWidth + 1);

  logic [    ScWays-1:0][     ScTagWidth+1:0] sc_res_word;
  logic [    ScWays-1:0]                      sc_res_hit;
  logic [    ScWays-1:0]                      sc_res_single;
  logic [    ScWays-1:0]                      sc_res_double;
  logic [    ScWays-1:0]                      sc_early_valid;
  logic [    ScWays-1:0]                      sc_early_double;
  logic [    ScWays-1:0][ScTagCheckWidth-1:0] sc_res_syndrome;
  logic [    ScWays-1:0][     ScTagWidth+1:0] sc_wb_words;
  logic                                       sc_wb_q;
  logic [ScSetWidth-1:0]                      sc_wb_set_q;
  logic [    ScWays-1:0]                      sc_wb_way_en;
  logic                                       sc_data_wr_q;
  logic                                       sc_touch_q;
  way_t                                       sc_vic_way;

  lse_hn_sc_tags #(
      .Sets(ScSets),
      .Ways(ScWays)
  ) u_tags (
      .clk         (clk),
      .rst_n       (rst_n),
      .sweep_done  (tag_sweep_done),
      .bank_busy   (tag_bank_busy),
      .lkp_valid   (issue_valid),
      .lkp_addr    (issue_q.req.line),
      .res_valid   (),
      .res_word    (sc_res_word),
      .res_hit     (sc_res_hit),
      .res_single  (sc_res_single),
      .res_double  (sc_res_double),
      .res_syndrome(sc_res_syndrome),
      .early_valid (sc_early_valid),
      .early_double(sc_early_double),
      .wb_valid    (sc_wb_q),
      .wb_set      (sc_wb_set_q),
      .wb_way_en   (sc_wb_way_en),
      .wb_word     (sc_wb_words),
      .cfg_req     (tags_cfg_req),
      .cfg_rsp     (tags_cfg_rsp)
  );

  logic                                        data_rd_en;
  logic                                        data_rd;
  way_t                                        data_rd_way;
  way_t                                        sc_hit_way_d;
  logic [   LineWidth-1:0]                     data_res_line;
  logic [LineGranules-1:0]                     data_res_poison;
  logic [LineGranules-1:0]                     data_res_single;
  logic [LineGranules-1:0]                     data_res_double;
  logic [LineGranules-1:0][DataCheckWidth-1:0] data_res_syndrome;
  logic                                        dwb_valid;
  logic [  ScSetWidth-1:0]                     dwb_set;
  way_t                                        dwb_way;
  logic [   LineWidth-1:0]                     dwb_line;
  logic [LineGranules-1:0]                     dwb_poison;
  logic [   LineWidth-1:0]                     slot_line_q;
  logic [LineGranules-1:0]                     slot_poison_q;
  way_t                                        sc_wb_way;

  lse_hn_sc_data #(
      .Sets (ScSets),
      .Ways (ScWays),
      .Sweep(1'b0)
  ) u_data (
      .clk            (clk),
      .rst_n          (rst_n),
      .sweep_done     (data_sweep_done),
      .bank_busy      (),
      .rd_valid       (data_rd_en),
      .rd_keep        (data_rd),
      .rd_set         (stage_q[4].req.line[ScSetWidth-1:0]),
      .rd_way         (data_rd_way),
      .rd_res_valid   (),
      .rd_res_line    (data_res_line),
      .rd_res_poison  (data_res_poison),
      .rd_res_single  (data_res_single),
      .rd_res_double  (data_res_double),
      .rd_res_syndrome(data_res_syndrome),
      .wr_valid       (sc_data_wr_q || dwb_valid),
      .wr_set         (sc_data_wr_q ? sc_wb_set_q : dwb_set),
      .wr_way         (sc_data_wr_q ? sc_wb_way : dwb_way),
      .wr_line        (sc_data_wr_q ? slot_line_q : dwb_line),
      .wr_poison      (sc_data_wr_q ? slot_poison_q : dwb_poison),
      .cfg_req        (data_cfg_req),
      .cfg_rsp        (data_cfg_rsp)
  );

  // VICTIM CHOICE, WAY PARTITIONS AND EXCLUSIVE MONITOR
  logic [ScWays-1:0] sc_allowed;
  logic              excl_pass;
  logic              sc_vic_req_d;
  logic [ScWays-1:0] sc_vic_excluded_d;
  logic [ScWays-1:0] sc_vic_preferred_d;
  logic              sc_evict_d;
  way_t              sc_vic_early;
  logic              sf_vic_req;
  logic [SfWays-1:0] sf_vic_preferred;
  logic              sf_vic_found;
  way_t              sf_vic_way;

  lse_hn_pipe_victim #(
      .Entries (Entries),
      .Clusters(Clusters),
      .ScSets  (ScSets),
      .SfSets  (SfSets),
      .ScWays  (ScWays),
      .SfWays  (SfWays)
  ) u_victim (
      .clk               (clk),
      .rst_n             (rst_n),
      .issue_valid       (issue_valid),
      .issue_line        (issue_q.req.line),
      .l2                (stage_q[2]),
      .l3                (stage_q[3]),
      .l4_sf_excl        (stage_q[4].sf_excl),
      .act               (act),
      .entry_req         (entry_req),
      .isolate           (isolate),
      .part_cfg_req      (part_cfg_req),
      .part_cfg_rsp      (part_cfg_rsp),
      .sc_allowed        (sc_allowed),
      .excl_pass         (excl_pass),
      .sc_plru_done      (sc_plru_done),
      .sc_early_valid    (sc_early_valid),
      .sc_early_double   (sc_early_double),
      .sc_vic_req_d      (sc_vic_req_d),
      .sc_vic_excluded_d (sc_vic_excluded_d),
      .sc_vic_preferred_d(sc_vic_preferred_d),
      .sc_vic_way        (sc_vic_way),
      .sc_vic_early      (sc_vic_early),
      .sc_touch_q        (sc_touch_q),
      .sc_wb_set_q       (sc_wb_set_q),
      .sc_wb_way         (sc_wb_way),
      .sf_plru_done      (sf_plru_done),
      .sf_res_tag_word   (sf_res_tag_word),
      .sf_res_tag_double (sf_res_tag_double),
      .sf_res_vec_double (sf_res_vec_double),
      .sf_vic_req        (sf_vic_req),
      .sf_vic_preferred  (sf_vic_preferred),
      .sf_vic_found      (sf_vic_found),
      .sf_vic_way        (sf_vic_way),
      .sf_touch_q        (sf_touch_q),
      .sf_wb_set_q       (sf_wb_set_q),
      .sf_touch_way_q    (sf_touch_way_q)
  );

  // DECISION, WALKER AND REBUILD PASSES, WRITE-BACK
  action_t act_d;
  logic    sc_data_wr_d;
  logic    pg_poison;
  logic    hit_room;
  logic [ScWays-1:0] sc_valid;
  logic [ScWays-1:0] sc_dirty;

  always_comb begin
    for (int sc_way = 0; sc_way < ScWays; sc_way++) begin
      sc_valid[sc_way] = sc_res_word[sc_way][0];
      sc_dirty[sc_way] = sc_res_word[sc_way][1];
    end
  end

  lse_hn_pipe_decide #(
      .Entries (Entries),
      .Clusters(Clusters),
      .ScSets  (ScSets),
      .SfSets  (SfSets),
      .ScWays  (ScWays),
      .SfWays  (SfWays)
  ) u_decide (
      .clk               (clk),
      .rst_n             (rst_n),
      .l3                (stage_q[3]),
      .l4                (stage_q[4]),
      .walk_l4           (walk_l4),
      .vb_avail          (vb_avail),
      .atom_avail        (atom_avail),
      .hit_room          (hit_room),
      .isolate           (isolate),
      .vb_hit_q          (vb_hit_q),
      .unpurged          (unpurged),
      .entry_valid       (entry_valid),
      .entry_req         (entry_req),
      .sc_res_hit        (sc_res_hit),
      .sc_valid          (sc_valid),
      .sc_dirty          (sc_dirty),
      .sc_res_single     (sc_res_single),
      .sc_res_double     (sc_res_double),
      .sc_allowed        (sc_allowed),
      .excl_pass         (excl_pass),
      .sf_res_hit        (sf_res_hit),
      .sf_res_tag_word   (sf_res_tag_word),
      .sf_res_vec_word   (sf_res_vec_word),
      .sf_res_hit_any    (sf_res_hit_any),
      .sf_res_hit_way    (sf_res_hit_way),
      .sf_res_hit_vec    (sf_res_hit_vec),
      .sf_res_free_any   (sf_res_free_any),
      .sf_res_free_way   (sf_res_free_way),
      .sf_res_lost_any   (sf_res_lost_any),
      .sf_res_lost_way   (sf_res_lost_way),
      .sf_res_pending_any(sf_res_pending_any),
      .sf_res_pending_way(sf_res_pending_way),
      .sf_res_tag_single (sf_res_tag_single),
      .sf_res_tag_double (sf_res_tag_double),
      .sf_res_vec_single (sf_res_vec_single),
      .sf_res_vec_double (sf_res_vec_double),
      .sc_vic_way        (sc_vic_way),
      .sf_vic_found      (sf_vic_found),
      .sf_vic_way        (sf_vic_way),
      .sf_vic_req        (sf_vic_req),
      .sf_vic_preferred  (sf_vic_preferred),
      .sc_vic_req_d      (sc_vic_req_d),
      .sc_vic_excluded_d (sc_vic_excluded_d),
      .sc_vic_preferred_d(sc_vic_preferred_d),
      .sc_evict_d        (sc_evict_d),
      .act_d             (act_d),
      .sc_hit_way_d      (sc_hit_way_d),
      .sc_data_wr_d      (sc_data_wr_d),
      .pg_poison         (pg_poison),
      .act               (act),
      .sc_wb_q           (sc_wb_q),
      .sc_wb_set_q       (sc_wb_set_q),
      .sc_wb_way         (sc_wb_way),
      .sc_wb_way_en      (sc_wb_way_en),
      .sc_wb_words       (sc_wb_words),
      .sc_data_wr_q      (sc_data_wr_q),
      .sc_touch_q        (sc_touch_q),
      .sf_wb_q           (sf_wb_q),
      .sf_wb_set_q       (sf_wb_set_q),
      .sf_wb_tag_en_q    (sf_wb_tag_en_q),
      .sf_wb_vec_en_q    (sf_wb_vec_en_q),
      .sf_wb_tag_word_q  (sf_wb_tag_word_q),
      .sf_wb_vec_word_q  (sf_wb_vec_word_q),
      .sf_touch_q        (sf_touch_q),
      .sf_touch_way_q    (sf_touch_way_q),
      .wb_bank_next      (wb_bank_next),
      .wb_bank           (wb_bank),
      .vchk_line         (vchk_line),
      .vchk_entry        (vchk_entry),
      .vchk_busy         (vchk_busy),
      .vres_valid        (vres_valid),
      .vres_entry        (vres_entry),
      .vres_busy         (vres_busy),
      .vres_none         (vres_none),
      .vres_way          (vres_way),
      .vres_line         (vres_line),
      .issue_valid       (issue_valid),
      .issue_walk        (issue_walk),
      .issue_entry       (issue_entry),
      .force_valid       (force_valid),
      .force_set         (force_set),
      .walk_purge        (walk_purge),
      .walk_release      (walk_release),
      .entry_hold        (entry_hold),
      .walk_res          (walk_res),
      .rebuild_valid     (rebuild_valid),
      .rebuild_line      (rebuild_line),
      .rebuild_take      (rebuild_take)
  );

  // ATOMIC PASSES
  assign atom_l3_valid = stage_q[3].valid;
  assign atom_l3_entry = stage_q[3].entry;
  assign atom_l3_kind  = stage_q[3].kind;
  assign atom_room     = hit_room;

  assign walk_l4       = stage_q[4].valid && is_walk(stage_q[4].kind);

  // LOST WAYS OF ISOLATED OWNERS
  logic [SfWays-1:0] sf_lost_isolated;

  always_comb begin
    for (int w = 0; w < SfWays; w++) begin
      cidx_t owner;
      owner = cidx_t'(sf_res_vec_word[w][Clusters+:OwnerWidth]);
      sf_lost_isolated[w] =
          ((sf_res_tag_word[w][0] && sf_res_tag_word[w][1]) || sf_res_tag_double[w]) &&
          !sf_res_vec_double[w] && isolate[owner] &&
          (sf_res_vec_word[w][Clusters+OwnerWidth] || sf_res_vec_word[w][Clusters+OwnerWidth+1]);
    end
  end

  // CACHE DATA SIDE, L+4 TO L+7
  lse_hn_pipe_data #(
      .Entries(Entries),
      .Clusters(Clusters),
      .ScSets(ScSets),
      .SfSets(SfSets),
      .ScWays(ScWays),
      .SfWays(SfWays),
      .VbEntries(VbEntries)
  ) u_data_side (
      .clk                (clk),
      .rst_n              (rst_n),
      .node_id            (node_id),
      .l3                 (stage_q[3]),
      .l4                 (stage_q[4]),
      .walk_l4            (walk_l4),
      .act_d              (act_d),
      .pg_poison          (pg_poison),
      .sc_res_hit         (sc_res_hit),
      .sc_res_word        (sc_res_word),
      .sc_valid           (sc_valid),
      .sc_dirty           (sc_dirty),
      .sc_res_single      (sc_res_single),
      .sc_res_double      (sc_res_double),
      .sc_res_syndrome    (sc_res_syndrome),
      .sc_hit_way_d       (sc_hit_way_d),
      .sc_vic_req_d       (sc_vic_req_d),
      .sc_evict_d         (sc_evict_d),
      .sc_data_wr_d       (sc_data_wr_d),
      .sc_vic_early       (sc_vic_early),
      .sc_data_wr_q       (sc_data_wr_q),
      .sf_res_tag_single  (sf_res_tag_single),
      .sf_res_tag_double  (sf_res_tag_double),
      .sf_res_vec_single  (sf_res_vec_single),
      .sf_res_vec_double  (sf_res_vec_double),
      .sf_res_tag_syndrome(sf_res_tag_syndrome),
      .sf_res_vec_syndrome(sf_res_vec_syndrome),
      .sf_lost_isolated   (sf_lost_isolated),
      .vb_valid           (vb_valid),
      .vb_line            (vb_line),
      .vb_alloc_idx       (vb_alloc_idx),
      .evict_valid        (evict_valid),
      .evict_line         (evict_line),
      .vb_alloc_next      (vb_alloc_next),
      .vb_hit_q           (vb_hit_q),
      .data_rd_en         (data_rd_en),
      .data_rd            (data_rd),
      .data_rd_way        (data_rd_way),
      .data_res_line      (data_res_line),
      .data_res_poison    (data_res_poison),
      .data_res_single    (data_res_single),
      .data_res_double    (data_res_double),
      .data_res_syndrome  (data_res_syndrome),
      .dwb_pending        (dwb_pending),
      .dwb_valid          (dwb_valid),
      .dwb_set            (dwb_set),
      .dwb_way            (dwb_way),
      .dwb_line           (dwb_line),
      .dwb_poison         (dwb_poison),
      .dread_valid_q      (dread_valid_q),
      .dread_line_q       (dread_line_q),
      .arr_err            (arr_err),
      .slot_rd_valid      (slot_rd_valid),
      .slot_rd_slot       (slot_rd_slot),
      .slot_rd_data       (slot_rd_data),
      .slot_rd_poison     (slot_rd_poison),
      .slot_line_q        (slot_line_q),
      .slot_poison_q      (slot_poison_q),
      .atom_valid         (atom_valid),
      .atom_entry         (atom_entry),
      .atom_send          (atom_send),
      .atom_req           (atom_req),
      .atom_line          (atom_line),
      .atom_line_poison   (atom_line_poison),
      .atom_old_line      (atom_old_line),
      .atom_old_poison    (atom_old_poison),
      .atom_err           (atom_err),
      .hit_room           (hit_room),
      .hit_valid          (hit_valid),
      .hit_flit           (hit_flit),
      .hit_ready          (hit_ready),
      .copy_valid         (copy_valid),
      .copy_slot          (copy_slot),
      .copy_data          (copy_data),
      .copy_poison        (copy_poison)
  );

  // The stage registers carry the whole pass, and each step reads its own fields.
  logic unused;
  assign unused = ^{issue_q, stage_q};

endmodule
