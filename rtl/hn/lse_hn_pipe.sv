// Slice pipeline: pass arbiter, array lookups, decision and victim check.
module lse_hn_pipe
  import lse_pkg::*;
  import lse_hn_pkg::*;
#(
    parameter int unsigned Entries = 64,
    parameter int unsigned Clusters = 16,
    parameter int unsigned ScSets = 1024,
    parameter int unsigned SfSets = SfSets,
    localparam int unsigned ScSetWidth = $clog2(ScSets),
    localparam int unsigned SfSetWidth = $clog2(SfSets),
    localparam int unsigned HazardWidth = (ScSetWidth < SfSetWidth) ? ScSetWidth : SfSetWidth,
    localparam int unsigned SfTagWidth = LineAddrWidth - SfSetWidth,
    localparam int unsigned TagWordWidth = SfTagWidth + 3,
    localparam int unsigned OwnerWidth = (Clusters > 1) ? $clog2(Clusters) : 1,
    localparam int unsigned VecWordWidth = Clusters + OwnerWidth + 2
) (
    input logic clk,
    input logic rst_n,

    output logic sweep_done,

    // entries
    input  logic       [Entries-1:0] pass_req,
    input  logic       [Entries-1:0] vpass_req,
    input  line_addr_t [Entries-1:0] victim_line,
    input  pass_kind_e [Entries-1:0] pass_kind,
    input  entry_req_t [Entries-1:0] entry_req,
    input  wayvec_t    [Entries-1:0] entry_sf_excl,
    input  logic       [Entries-1:0] entry_vic_claimed,
    input  way_t       [Entries-1:0] entry_vic_way,
    input  logic       [Entries-1:0] entry_flag,
    input  snoop_sum_t [Entries-1:0] entry_snoop,
    input  resp_e      [Entries-1:0] entry_wb_state,
    input  logic                     vb_avail,
    output logic                     issue_valid,
    output entry_t                   issue_entry,
    output logic                     issue_victim,
    output action_t                  act,

    // slot read for cache installs
    output logic                             slot_rd_valid,
    output slot_t                            slot_rd_slot,
    input  logic  [1:0][      DataWidth-1:0] slot_rd_data,
    input  logic  [1:0][GranulesPerBeat-1:0] slot_rd_poison,

    // cache line copied into an entry slot
    output logic                             copy_valid,
    output slot_t                            copy_slot,
    output logic  [1:0][      DataWidth-1:0] copy_data,
    output logic  [1:0][GranulesPerBeat-1:0] copy_poison,

    // hit data towards DAT egress
    output logic      hit_valid,
    output dat_flit_t hit_flit,
    input  logic      hit_ready,
    input  node_id_t  node_id,

    // victim check
    output line_addr_t       vchk_line,
    input  logic             vchk_busy,
    output logic             vres_valid,
    output entry_t           vres_entry,
    output logic             vres_busy,
    output logic             vres_none,
    output way_t             vres_way,
    output line_addr_t       vres_line,
    output logic       [1:0] pend_valid,
    output line_addr_t [1:0] pend_line,
    output entry_t     [1:0] pend_entry,

    // array registers
    input  cfg_req_t tags_cfg_req,
    output cfg_rsp_t tags_cfg_rsp,
    input  cfg_req_t data_cfg_req,
    output cfg_rsp_t data_cfg_rsp,
    input  cfg_req_t sf_cfg_req,
    output cfg_rsp_t sf_cfg_rsp
);

  localparam int unsigned Stages = 5;

  typedef struct packed {
    logic       valid;
    entry_t     entry;
    logic       victim;
    pass_kind_e kind;
    entry_req_t req;
    wayvec_t    sf_excl;
    logic       vic_claimed;
    way_t       vic_way;
    logic       flag;
    snoop_sum_t snoop;
    resp_e      wb_state;
  } pass_t;

  // PASS ARBITER
  // Requests of entries come first in the vector, victim passes after them.
  logic  [2*Entries-1:0] arb_req;
  logic  [2*Entries-1:0] arb_grant;
  pass_t                 issue_q;
  pass_t                 pick;

  // A pass whose bank is written back in its lookup cycle is left out of this
  // round, which would otherwise cost a held pass on about one write in four.
  logic                  wb_bank_next;
  logic  [          1:0] wb_bank;

  always_comb begin
    arb_req = {vpass_req, pass_req};
    if (issue_q.valid) arb_req[{issue_q.victim, issue_q.entry}] = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      if (wb_bank_next && entry_req[e].line[1:0] == wb_bank) arb_req[e] = 1'b0;
      if (wb_bank_next && victim_line[e][1:0] == wb_bank) arb_req[Entries+e] = 1'b0;
    end
  end

  lse_arb_rr #(
      .Requesters(2 * Entries)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (arb_req),
      .grant  (arb_grant),
      .advance(arb_req != '0)
  );

  always_comb begin
    pick = '0;
    for (int e = 0; e < Entries; e++) begin
      if (arb_grant[e]) begin
        pick.valid       = 1'b1;
        pick.entry       = entry_t'(e);
        pick.kind        = pass_kind[e];
        pick.req         = entry_req[e];
        pick.sf_excl     = entry_sf_excl[e];
        pick.vic_claimed = entry_vic_claimed[e];
        pick.vic_way     = entry_vic_way[e];
        pick.flag        = entry_flag[e];
        pick.snoop       = entry_snoop[e];
        pick.wb_state    = entry_wb_state[e];
      end
      if (arb_grant[Entries+e]) begin
        pick.valid    = 1'b1;
        pick.entry    = entry_t'(e);
        pick.victim   = 1'b1;
        pick.kind     = PASS_VICTIM;
        pick.req      = entry_req[e];
        pick.req.line = victim_line[e];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) issue_q <= '0;
    else issue_q <= pick;
  end

  // ISSUE
  // A pass waits while an older pass of its set may still write the arrays.
  pass_t [Stages:1] stage_q;
  logic  [     3:0] sf_bank_busy;
  logic  [     3:0] tag_bank_busy;
  logic             sf_sweep_done;
  logic             tag_sweep_done;
  logic             data_sweep_done;
  logic             sc_plru_done;
  logic             sf_plru_done;
  logic             hazard;
  logic  [     1:0] issue_bank;

  assign issue_bank = issue_q.req.line[1:0];

  // A cache install writes data at L+5, which blocks a read at L+4 of the
  // pass two behind it in the same bank.
  function automatic logic may_install(pass_kind_e kind);
    return kind == PASS_WBDATA || kind == PASS_INSTALL;
  endfunction

  always_comb begin
    hazard = !sweep_done || sf_bank_busy[issue_bank] || tag_bank_busy[issue_bank];
    if (stage_q[2].valid && may_install(stage_q[2].kind) && stage_q[2].req.line[1:0] == issue_bank)
      hazard = 1'b1;
    for (int s = 1; s <= Stages; s++) begin
      if (stage_q[s].valid &&
          stage_q[s].req.line[HazardWidth-1:0] == issue_q.req.line[HazardWidth-1:0])
        hazard = 1'b1;
    end
  end

  assign sweep_done  = sf_sweep_done && tag_sweep_done && data_sweep_done && sc_plru_done && sf_plru_done;
  assign issue_valid = issue_q.valid && !hazard;
  assign issue_entry = issue_q.entry;
  assign issue_victim = issue_q.victim;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q[1]       <= issue_q;
      stage_q[1].valid <= issue_valid;
      for (int s = 2; s <= Stages; s++) stage_q[s] <= stage_q[s-1];
    end
  end

  // ARRAYS
  logic    [      SfWays-1:0]                   sf_res_hit;
  logic    [      SfWays-1:0][TagWordWidth-1:0] sf_res_tag_word;
  logic    [      SfWays-1:0][VecWordWidth-1:0] sf_res_vec_word;
  logic    [      SfWays-1:0]                   sf_res_tag_double;
  logic                                         sf_wb_q;
  logic    [  SfSetWidth-1:0]                   sf_wb_set_q;
  wayvec_t                                      sf_wb_tag_en_q;
  wayvec_t                                      sf_wb_vec_en_q;
  logic    [TagWordWidth-1:0]                   sf_wb_tag_word_q;
  logic    [VecWordWidth-1:0]                   sf_wb_vec_word_q;
  logic                                         sf_touch_q;
  way_t                                         sf_touch_way_q;

  lse_hn_sf_array #(
      .Sets    (SfSets),
      .Clusters(Clusters)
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
      .res_tag_single  (),
      .res_tag_double  (sf_res_tag_double),
      .res_vec_single  (),
      .res_vec_double  (),
      .res_tag_syndrome(),
      .res_vec_syndrome(),
      .wb_valid        (sf_wb_q),
      .wb_set          (sf_wb_set_q),
      .wb_tag_en       (sf_wb_tag_en_q),
      .wb_tag_word     ({SfWays{sf_wb_tag_word_q}}),
      .wb_vec_en       (sf_wb_vec_en_q),
      .wb_vec_word     ({SfWays{sf_wb_vec_word_q}}),
      .cfg_req         (sf_cfg_req),
      .cfg_rsp         (sf_cfg_rsp)
  );

  localparam int unsigned ScTagWidth = LineAddrWidth - ScSetWidth;

  logic    [    ScWays-1:0][ScTagWidth+1:0] sc_res_word;
  wayvec_t                                  sc_res_hit;
  wayvec_t                                  sc_res_double;
  logic                                     sc_wb_q;
  logic    [ScSetWidth-1:0]                 sc_wb_set_q;
  logic                                     sc_wb_hit_way_q;
  way_t                                     sc_hit_way_q;
  logic    [ScTagWidth+1:0]                 sc_wb_word_q;
  wayvec_t                                  sc_wb_way_en;
  logic                                     sc_data_wr_q;
  logic                                     sc_touch_q;
  way_t                                     sc_vic_way;
  logic    [           3:0]                 data_bank_busy;

  lse_hn_sc_tags #(
      .Sets(ScSets)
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
      .res_single  (),
      .res_double  (sc_res_double),
      .res_syndrome(),
      .wb_valid    (sc_wb_q),
      .wb_set      (sc_wb_set_q),
      .wb_way_en   (sc_wb_way_en),
      .wb_word     ({ScWays{sc_wb_word_q}}),
      .cfg_req     (tags_cfg_req),
      .cfg_rsp     (tags_cfg_rsp)
  );

  logic         data_rd;
  way_t         sc_hit_way_d;
  logic [511:0] data_res_line;
  logic [  7:0] data_res_poison;
  logic [511:0] slot_line_q;
  logic [  7:0] slot_poison_q;
  way_t         sc_wb_way;

  lse_hn_sc_data #(
      .Sets (ScSets),
      .Sweep(1'b0)
  ) u_data (
      .clk            (clk),
      .rst_n          (rst_n),
      .sweep_done     (data_sweep_done),
      .bank_busy      (data_bank_busy),
      .rd_valid       (data_rd),
      .rd_set         (stage_q[4].req.line[ScSetWidth-1:0]),
      .rd_way         (sc_hit_way_d),
      .rd_res_valid   (),
      .rd_res_line    (data_res_line),
      .rd_res_poison  (data_res_poison),
      .rd_res_single  (),
      .rd_res_double  (),
      .rd_res_syndrome(),
      .wr_valid       (sc_data_wr_q),
      .wr_set         (sc_wb_set_q),
      .wr_way         (sc_wb_way),
      .wr_line        (slot_line_q),
      .wr_poison      (slot_poison_q),
      .cfg_req        (data_cfg_req),
      .cfg_rsp        (data_cfg_rsp)
  );

  logic    sc_vic_req_d;
  wayvec_t sc_vic_excluded_d;
  wayvec_t sc_vic_preferred_d;

  lse_hn_plru #(
      .Sets(ScSets)
  ) u_sc_plru (
      .clk          (clk),
      .rst_n        (rst_n),
      .sweep_done   (sc_plru_done),
      .rd_valid     (issue_valid),
      .rd_set       (issue_q.req.line[ScSetWidth-1:0]),
      .vic_req      (sc_vic_req_d),
      .vic_allowed  ('1),
      .vic_excluded (sc_vic_excluded_d),
      .vic_preferred(sc_vic_preferred_d),
      .vic_valid    (),
      .vic_found    (),
      .vic_way      (sc_vic_way),
      .upd_valid    (sc_touch_q),
      .upd_set      (sc_wb_set_q),
      .upd_way      (sc_wb_way)
  );

  logic              sf_vic_req;
  logic [SfWays-1:0] sf_vic_preferred;
  logic [SfWays-1:0] sf_vic_excluded;
  logic              sf_vic_found;
  way_t              sf_vic_way;

  always_comb begin
    sf_vic_excluded = stage_q[4].sf_excl | sf_res_tag_double;
    for (int w = 0; w < SfWays; w++) begin
      if (sf_res_tag_word[w][1] || sf_res_tag_word[w][2]) sf_vic_excluded[w] = 1'b1;
    end
  end

  lse_hn_plru #(
      .Sets(SfSets)
  ) u_sf_plru (
      .clk          (clk),
      .rst_n        (rst_n),
      .sweep_done   (sf_plru_done),
      .rd_valid     (issue_valid),
      .rd_set       (issue_q.req.line[SfSetWidth-1:0]),
      .vic_req      (sf_vic_req),
      .vic_allowed  ('1),
      .vic_excluded (sf_vic_excluded),
      .vic_preferred(sf_vic_preferred),
      .vic_valid    (),
      .vic_found    (sf_vic_found),
      .vic_way      (sf_vic_way),
      .upd_valid    (sf_touch_q),
      .upd_set      (sf_wb_set_q),
      .upd_way      (sf_touch_way_q)
  );

  // DECISION, L+4
  action_t                    act_d;
  logic                       sf_wb_d;
  way_t                       sf_wb_way_d;
  logic                       sf_wb_tag_en_d;
  logic    [TagWordWidth-1:0] sf_wb_tag_word_d;
  logic                       sf_wb_vec_en_d;
  logic    [VecWordWidth-1:0] sf_wb_vec_word_d;
  logic                       sf_touch_d;

  logic                       hit_room;
  logic                       sc_wb_d;
  logic                       sc_wb_hit_way_d;
  logic    [  ScTagWidth+1:0] sc_wb_word_d;
  logic                       sc_data_wr_d;
  logic                       sc_touch_d;
  wayvec_t                    sc_valid;
  wayvec_t                    sc_dirty;

  always_comb begin
    for (int w = 0; w < ScWays; w++) begin
      sc_valid[w] = sc_res_word[w][0];
      sc_dirty[w] = sc_res_word[w][1];
    end
  end

  lse_hn_decide #(
      .Clusters(Clusters),
      .SfSets  (SfSets),
      .ScSets  (ScSets)
  ) u_decide (
      .valid           (stage_q[4].valid),
      .entry           (stage_q[4].entry),
      .kind            (stage_q[4].kind),
      .req             (stage_q[4].req),
      .vic_claimed     (stage_q[4].vic_claimed),
      .flag            (stage_q[4].flag),
      .vic_way         (stage_q[4].vic_way),
      .snoop           (stage_q[4].snoop),
      .wb_state        (stage_q[4].wb_state),
      .vb_avail        (vb_avail),
      .hit_room        (hit_room),
      .sc_hit          (sc_res_hit),
      .sc_valid        (sc_valid),
      .sc_dirty        (sc_dirty),
      .sc_double       (sc_res_double),
      .sf_hit          (sf_res_hit),
      .sf_tag_word     (sf_res_tag_word),
      .sf_vec_word     (sf_res_vec_word),
      .sf_tag_double   (sf_res_tag_double),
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
      .sc_vic_preferred(sc_vic_preferred_d)
  );

  // The line is read on every tag hit of a pass that may send it, and used
  // only if the decision says so.
  assign data_rd = stage_q[4].valid && sc_res_hit != '0 &&
      (stage_q[4].kind == PASS_DECIDE || stage_q[4].kind == PASS_COMPLETE);

  // the bank busy in the next lookup cycle
  assign wb_bank_next = sf_wb_q || sc_wb_q;
  assign wb_bank = sf_wb_q ? sf_wb_set_q[1:0] : sc_wb_set_q[1:0];

  // CACHE WRITE-BACK, L+5
  assign sc_wb_way = sc_wb_hit_way_q ? sc_hit_way_q : sc_vic_way;
  assign sc_wb_way_en = wayvec_t'(1) << sc_wb_way;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_wb_q         <= 1'b0;
      sc_wb_set_q     <= '0;
      sc_wb_hit_way_q <= 1'b0;
      sc_hit_way_q    <= '0;
      sc_wb_word_q    <= '0;
      sc_data_wr_q    <= 1'b0;
      sc_touch_q      <= 1'b0;
    end else begin
      sc_wb_q         <= stage_q[4].valid && sc_wb_d;
      sc_wb_set_q     <= stage_q[4].req.line[ScSetWidth-1:0];
      sc_wb_hit_way_q <= sc_wb_hit_way_d;
      sc_hit_way_q    <= sc_hit_way_d;
      sc_wb_word_q    <= sc_wb_word_d;
      sc_data_wr_q    <= stage_q[4].valid && sc_data_wr_d;
      sc_touch_q      <= stage_q[4].valid && sc_touch_d;
    end
  end

  // SLOT READ FOR INSTALLS, L+3 AND L+4
  assign slot_rd_valid = stage_q[3].valid && may_install(stage_q[3].kind);
  assign slot_rd_slot  = slot_t'(stage_q[3].entry);

  always_ff @(posedge clk) begin
    slot_line_q   <= slot_rd_data;
    slot_poison_q <= slot_rd_poison;
  end

  // HIT DATA, L+5 TO L+7
  typedef struct packed {
    logic       valid;
    entry_t     entry;
    entry_req_t req;
    resp_e      resp;
    logic       ack_req;
  } hit_t;

  localparam int unsigned HitDepth = 4;

  hit_t [                   7:5] hit_q;
  logic                          hit_fifo_ready;
  logic [$clog2(HitDepth+1)-1:0] hit_count;
  hit_t                          hit_head;
  logic                          hit_head_valid;
  logic [                 511:0] hit_head_line;
  logic [                   7:0] hit_head_poison;
  logic                          hit_beat_q;

  assign hit_room = 32'(hit_count) + 32'(hit_q[5].valid) + 32'(hit_q[6].valid) + 32'(hit_q[7].valid) <
      HitDepth;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q <= '0;
    end else begin
      hit_q[5].valid   <= stage_q[4].valid && act_d.hit_send;
      hit_q[5].entry   <= stage_q[4].entry;
      hit_q[5].req     <= stage_q[4].req;
      hit_q[5].resp    <= act_d.send_resp;
      hit_q[5].ack_req <= act_d.send_ack_req;
      hit_q[6]         <= hit_q[5];
      hit_q[7]         <= hit_q[6];
    end
  end

  lse_fifo #(
      .Width($bits(hit_t) + 512 + 8),
      .Depth(HitDepth)
  ) u_hit_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(hit_q[7].valid),
      .wr_data ({hit_q[7], data_res_line, data_res_poison}),
      .wr_ready(hit_fifo_ready),
      .rd_valid(hit_head_valid),
      .rd_data ({hit_head, hit_head_line, hit_head_poison}),
      .rd_ready(hit_head_valid && hit_ready && hit_beat_q),
      .count   (hit_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hit_beat_q <= 1'b0;
    else if (hit_head_valid && hit_ready) hit_beat_q <= !hit_beat_q;
  end

  always_comb begin
    hit_valid             = hit_head_valid;
    hit_flit              = '0;
    hit_flit.qos          = hit_head.req.qos;
    hit_flit.tgt_id       = hit_head.req.src_id;
    hit_flit.src_id       = node_id;
    hit_flit.txn_id       = hit_head.req.txn_id;
    hit_flit.home_nid     = node_id;
    hit_flit.opcode       = DAT_COMP_DATA;
    hit_flit.resp         = hit_head.resp;
    hit_flit.dbid         = dbid_t'(hit_head.entry);
    hit_flit.data_id      = hit_beat_q;
    hit_flit.comp_ack_req = hit_head.ack_req;
    hit_flit.byte_en      = '1;
    hit_flit.poison       = hit_beat_q ? hit_head_poison[7:4] : hit_head_poison[3:0];
    hit_flit.data         = hit_beat_q ? hit_head_line[511:256] : hit_head_line[255:0];
  end

  // LINE COPY, L+5 TO L+7
  // The cache line of a partial write or a clean request goes into the
  // entry's slot, where write data is merged over it or memory reads it.
  logic   [7:5] copy_q;
  entry_t [7:5] copy_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_q       <= '0;
      copy_entry_q <= '0;
    end else begin
      copy_q[5]         <= stage_q[4].valid && act_d.copy;
      copy_entry_q[5]   <= stage_q[4].entry;
      copy_q[7:6]       <= copy_q[6:5];
      copy_entry_q[7:6] <= copy_entry_q[6:5];
    end
  end

  assign copy_valid     = copy_q[7];
  assign copy_slot      = slot_t'(copy_entry_q[7]);
  assign copy_data[0]   = data_res_line[255:0];
  assign copy_data[1]   = data_res_line[511:256];
  assign copy_poison[0] = data_res_poison[3:0];
  assign copy_poison[1] = data_res_poison[7:4];

  // WRITE-BACK, L+5
  logic [SfWays-1:0][SfTagWidth-1:0] tags_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act              <= '0;
      sf_wb_q          <= 1'b0;
      sf_wb_set_q      <= '0;
      sf_wb_tag_en_q   <= '0;
      sf_wb_vec_en_q   <= '0;
      sf_wb_tag_word_q <= '0;
      sf_wb_vec_word_q <= '0;
      sf_touch_q       <= 1'b0;
      sf_touch_way_q   <= '0;
      tags_q           <= '0;
    end else begin
      act              <= act_d;
      act.valid        <= stage_q[4].valid;
      sf_wb_q          <= stage_q[4].valid && sf_wb_d;
      sf_wb_set_q      <= stage_q[4].req.line[SfSetWidth-1:0];
      sf_wb_tag_en_q   <= (stage_q[4].valid && sf_wb_tag_en_d) ? wayvec_t'(1) << sf_wb_way_d : '0;
      sf_wb_vec_en_q   <= (stage_q[4].valid && sf_wb_vec_en_d) ? wayvec_t'(1) << sf_wb_way_d : '0;
      sf_wb_tag_word_q <= sf_wb_tag_word_d;
      sf_wb_vec_word_q <= sf_wb_vec_word_d;
      sf_touch_q       <= stage_q[4].valid && sf_touch_d;
      sf_touch_way_q   <= sf_wb_way_d;
      for (int w = 0; w < SfWays; w++) tags_q[w] <= sf_res_tag_word[w][TagWordWidth-1:3];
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

  assign vchk_line = vchk_q.line;
  assign vres_valid = vres_q.valid;
  assign vres_entry = vres_q.entry;
  assign vres_busy = vres_busy_q;
  assign vres_none = vres_q.none;
  assign vres_way = vres_q.way;
  assign vres_line = vres_q.line;

  assign pend_valid[0] = vchk_q.valid && !vchk_q.none;
  assign pend_line[0] = vchk_q.line;
  assign pend_entry[0] = vchk_q.entry;
  assign pend_valid[1] = vres_q.valid && !vres_q.none && !vres_busy_q;
  assign pend_line[1] = vres_q.line;
  assign pend_entry[1] = vres_q.entry;

endmodule
