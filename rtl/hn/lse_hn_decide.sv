// Decision of one pipeline pass from the filter and cache lookups.
module lse_hn_decide
  import lse_pkg::*;
  import lse_hn_pkg::*;
  import lse_hn_decide_pkg::*;
#(
    parameter int unsigned Clusters = 16,
    parameter int unsigned SfSets = 2048,
    parameter int unsigned ScWays = lse_pkg::ScWays,
    parameter int unsigned SfWays = lse_pkg::SfWays,
    localparam int unsigned Ways = SfWays,
    localparam int unsigned SfSetWidth = $clog2(SfSets),
    localparam int unsigned SfTagWidth = LineAddrWidth - SfSetWidth,
    localparam int unsigned TagWordWidth = SfTagWidth + 3,
    localparam int unsigned OwnerWidth = (Clusters > 1) ? $clog2(Clusters) : 1,
    localparam int unsigned VecWordWidth = Clusters + OwnerWidth + 2,
    parameter int unsigned ScSets = 1024,
    localparam int unsigned ScSetWidth = $clog2(ScSets),
    localparam int unsigned ScTagWidth = LineAddrWidth - ScSetWidth
) (
    // pass at L+4
    input logic       valid,
    input entry_t     entry,
    input pass_kind_e kind,
    input entry_req_t req,
    input logic       vic_claimed,
    input logic       flag,
    input way_t       vic_way,
    input snoop_sum_t snoop,
    input resp_e      wb_state,
    input logic       vb_avail,
    input logic       atom_avail,  // an operand entry is free
    input logic       hit_room,
    input cvec_t      isolate,
    input logic       vb_line_hit,  // the line is in the victim buffer on its way to memory
    input logic       maint,        // a pass of the maintenance entry
    input cvec_t      unpurged,     // isolated clusters whose purge is not done

    // cache tag results
    input logic [ScWays-1:0] sc_hit,
    input logic [ScWays-1:0] sc_valid,
    input logic [ScWays-1:0] sc_dirty,
    input logic [ScWays-1:0] sc_double,
    input logic [ScWays-1:0] sc_allowed,
    input logic    excl_pass,   // the exclusive CleanUnique holds its monitor entry

    // filter results
    input logic [Ways-1:0][TagWordWidth-1:0] sf_tag_word,
    input logic [Ways-1:0][VecWordWidth-1:0] sf_vec_word,
    input logic [Ways-1:0]                   sf_tag_double,
    input logic [Ways-1:0]                   sf_vec_double,
    input logic                              sf_hit_any,
    input way_t                              sf_hit_way,
    input logic [VecWordWidth-1:0]           sf_hit_vec,
    input logic                              sf_free_any,
    input way_t                              sf_free_way,
    input logic                              sf_lost_any,
    input way_t                              sf_lost_way,
    input logic                              sf_pending_any,
    input way_t                              sf_pending_way,

    output action_t act,

    // filter write-back of one way
    output logic                    sf_wb,
    output way_t                    sf_wb_way,
    output logic                    sf_wb_tag_en,
    output logic [TagWordWidth-1:0] sf_wb_tag_word,
    output logic                    sf_wb_vec_en,
    output logic [VecWordWidth-1:0] sf_wb_vec_word,
    output logic                    sf_touch,

    // filter victim choice
    output logic            sf_vic_req,
    output logic [Ways-1:0] sf_vic_preferred,

    // cache write-back of the hit way or of the victim way
    output logic                     sc_wb,
    output logic                     sc_wb_hit_way,
    output way_t                     sc_hit_way,
    output logic    [ScTagWidth+1:0] sc_wb_word,
    output logic                     sc_data_wr,
    output logic                     sc_touch,
    output logic                     sc_vic_req,
    output logic [ScWays-1:0]        sc_vic_excluded,
    output logic [ScWays-1:0]        sc_vic_preferred,
    output logic                     sc_evict           // the victim may be dirty
);

  function automatic logic [VecWordWidth-1:0] pack_vec(vec_t vec);
    logic [VecWordWidth-1:0] word;
    word                        = '0;
    word[Clusters-1:0]          = vec.pres[Clusters-1:0];
    word[Clusters+:OwnerWidth]  = vec.owner[OwnerWidth-1:0];
    word[Clusters+OwnerWidth]   = vec.own_u;
    word[Clusters+OwnerWidth+1] = vec.own_d;
    return word;
  endfunction

  // LOOKUP DECODE
  logic            hit;
  way_t            hit_way;
  logic [Ways-1:0] way_valid;
  logic            inv_any;
  way_t            inv_way;
  logic            lost_any;
  logic            bcast_take;
  logic            bcast_replay;
  vec_t            cur;
  vec_t            vic;
  logic            sc_any;
  logic            sc_hit_dirty;
  logic            sc_can_install;

  lse_hn_decide_lookup #(
      .Clusters(Clusters),
      .SfSets  (SfSets),
      .ScWays  (ScWays),
      .SfWays  (SfWays)
  ) u_lookup (
      .kind            (kind),
      .flag            (flag),
      .snoop_data      (snoop.data),
      .vic_way         (vic_way),
      .vb_avail        (vb_avail),
      .sf_tag_word     (sf_tag_word),
      .sf_vec_word     (sf_vec_word),
      .sf_tag_double   (sf_tag_double),
      .sf_vec_double   (sf_vec_double),
      .sf_hit_any      (sf_hit_any),
      .sf_hit_way      (sf_hit_way),
      .sf_hit_vec      (sf_hit_vec),
      .sf_free_any     (sf_free_any),
      .sf_free_way     (sf_free_way),
      .sf_lost_any     (sf_lost_any),
      .sf_lost_way     (sf_lost_way),
      .sf_pending_any  (sf_pending_any),
      .sf_pending_way  (sf_pending_way),
      .sc_hit          (sc_hit),
      .sc_valid        (sc_valid),
      .sc_dirty        (sc_dirty),
      .sc_double       (sc_double),
      .sc_allowed      (sc_allowed),
      .hit             (hit),
      .hit_way         (hit_way),
      .way_valid       (way_valid),
      .inv_any         (inv_any),
      .inv_way         (inv_way),
      .lost_any        (lost_any),
      .bcast_take      (bcast_take),
      .bcast_replay    (bcast_replay),
      .cur             (cur),
      .vic             (vic),
      .sc_any          (sc_any),
      .sc_hit_way      (sc_hit_way),
      .sc_hit_dirty    (sc_hit_dirty),
      .sc_can_install  (sc_can_install),
      .sc_vic_excluded (sc_vic_excluded),
      .sc_vic_preferred(sc_vic_preferred),
      .sc_evict        (sc_evict)
  );

  // REQUESTER VIEW
  cvec_t rbit;
  cvec_t pres_o;
  cvec_t owner_bit;
  logic  owner_o;
  logic  others;
  logic  r_present;

  assign rbit = req.is_cluster ? cvec_t'(1) << req.cluster : '0;
  assign pres_o = cur.pres & ~rbit;
  assign owner_bit = cvec_t'(1) << cur.owner;
  assign owner_o = hit && (cur.own_u || cur.own_d) && !(req.is_cluster && cur.owner == req.cluster);
  assign others = pres_o != '0;
  assign r_present = hit && (cur.pres & rbit) != '0;

  // OPCODE CLASSES
  op_class_t op;

  lse_hn_decide_op u_op (
      .opcode    (req.opcode),
      .is_cluster(req.is_cluster),
      .atomic_bad(req.atomic_bad),
      .op        (op)
  );

  // Requests that add the requester to the filter need a way on a miss.
  logic needs_way;
  logic clean_unique_lost;

  // STASH TARGET
  // A target that was isolated since the request came in loses its stash.
  cvec_t stash_bit;

  assign stash_bit = (req.stash && !isolate[req.stash_cluster]) ? cvec_t'(1) << req.stash_cluster :
      '0;

  // EXCLUSIVES
  // A failed exclusive CleanUnique gets Comp I and changes nothing else.
  logic excl_fail;
  logic exok;

  assign excl_fail = kind == PASS_DECIDE && op.clean_unique && req.excl && !excl_pass;
  assign exok = req.excl && (op.read_shared || (op.clean_unique && excl_pass));

  assign clean_unique_lost = op.clean_unique && (!r_present || flag);
  assign needs_way = (op.read_shared || op.read_unique || op.clean_unique || op.make_unique) &&
      !hit && !excl_fail;

  logic  lost_bcast;
  logic  lost_copy;  // a CopyBack that may be the lost line's only copy
  cvec_t all_clusters;

  assign all_clusters = cvec_t'((1 << Clusters) - 1);
  assign lost_bcast = kind == PASS_DECIDE && !hit && lost_any && !flag && !excl_fail &&
      (op.read_shared || op.read_unique || op.clean_unique || op.make_unique || op.read_once ||
       op.write_unique || op.clean_shared || op.invalidate || op.atomic);
  assign lost_copy = !hit && lost_any;

  // DECISION
  cvec_t    holders;
  verdict_t base;
  verdict_t first_verdict;
  verdict_t later_verdict;
  vec_t     nv;
  logic     tag_invalidate;
  logic     home;
  resp_e    home_resp;
  logic     home_ack;
  logic     sc_drop;
  logic     sc_put;
  logic     sc_put_dirty;
  logic     sc_clean;
  logic     ptl_base;
  logic     cmo_done;

  assign holders = pres_o | (owner_o ? owner_bit : '0);

  // An owner that the filter shows unique or dirty and that was isolated
  // without returning data may have held the only valid copy. Its line is
  // written to memory poisoned and the requester gets poison. A partial write
  // takes the poisoned line as its base instead.
  logic iso_owner;

  assign iso_owner = kind == PASS_COMPLETE && !maint && owner_o && (isolate & owner_bit) != '0 &&
      !snoop.data && !(op.write_unique && !op.ptl) && !op.make_unique && !op.stash_once;

  // OWN PENDING WAY
  // A broadcast for the line's own pending way that got no dirty data while an
  // isolated cluster is unpurged may have missed the only copy, so the line is
  // served as for an isolated owner. A request that got no data is served on
  // its second decision pass, and an atomic or a request given clean data on
  // its completion pass.
  logic lost_poison;
  logic lost_serve;
  logic pending_free;

  assign lost_serve = (kind == PASS_DECIDE &&
                       (first_verdict.home || first_verdict.ptl_base || first_verdict.cmo_done)) ||
      (kind == PASS_COMPLETE && !snoop.data_dirty && (snoop.data || op.atomic));
  assign lost_poison = !maint && flag && sf_pending_any && (unpurged & all_clusters) != '0 &&
      lost_serve && !(op.write_unique && !op.ptl) && !op.make_unique && !op.stash_once;

  // A write-unique or an atomic leaves no copy once its broadcast is answered.
  // Its pending way is freed here when no data came back, because a rebuild
  // after it would poison the new line while a purge runs.
  assign pending_free = !maint && flag && sf_pending_any &&
      ((kind == PASS_DECIDE && op.write_unique) ||
       (kind == PASS_COMPLETE && op.atomic && !snoop.data));

  always_comb begin
    base                  = '0;
    base.act.valid        = valid;
    base.act.entry        = entry;
    base.act.send_ack_req = 1'b1;
    base.sf_wb_way        = hit_way;
    base.nv               = cur;
    base.home_resp        = RESP_I;
    base.home_ack         = 1'b1;
  end

  lse_hn_decide_first u_first (
      .base             (base),
      .req              (req),
      .op               (op),
      .vic_claimed      (vic_claimed),
      .vic_way          (vic_way),
      .vb_avail         (vb_avail),
      .atom_avail       (atom_avail),
      .hit_way          (hit_way),
      .inv_any          (inv_any),
      .inv_way          (inv_way),
      .cur              (cur),
      .vic              (vic),
      .lost_bcast       (lost_bcast),
      .needs_way        (needs_way),
      .clean_unique_lost(clean_unique_lost),
      .excl_fail        (excl_fail),
      .stash_bit        (stash_bit),
      .all_clusters     (all_clusters),
      .rbit             (rbit),
      .pres_o           (pres_o),
      .owner_bit        (owner_bit),
      .owner_o          (owner_o),
      .others           (others),
      .r_present        (r_present),
      .holders          (holders),
      .verdict          (first_verdict)
  );

  lse_hn_decide_later u_later (
      .base             (base),
      .kind             (kind),
      .req              (req),
      .op               (op),
      .snoop            (snoop),
      .wb_state         (wb_state),
      .isolate          (isolate),
      .hit              (hit),
      .cur              (cur),
      .lost_copy        (lost_copy),
      .clean_unique_lost(clean_unique_lost),
      .sc_any           (sc_any),
      .sc_hit_dirty     (sc_hit_dirty),
      .sc_can_install   (sc_can_install),
      .rbit             (rbit),
      .pres_o           (pres_o),
      .owner_bit        (owner_bit),
      .r_present        (r_present),
      .verdict          (later_verdict)
  );

  verdict_t rebuild_verdict;

  lse_hn_decide_rebuild u_rebuild (
      .base          (base),
      .kind          (kind),
      .snoop         (snoop),
      .unpurged      (unpurged),
      .all_clusters  (all_clusters),
      .pending_any   (sf_pending_any),
      .pending_way   (sf_pending_way),
      .sc_any        (sc_any),
      .sc_can_install(sc_can_install),
      .verdict       (rebuild_verdict)
  );

  verdict_t chosen_verdict;

  assign chosen_verdict = maint ? rebuild_verdict :
      (kind == PASS_DECIDE) ? first_verdict : later_verdict;

  // COMMON STEPS
  always_comb begin
    verdict_t verdict;
    verdict          = chosen_verdict;
    act              = verdict.act;
    sf_wb            = verdict.sf_wb;
    sf_wb_way        = verdict.sf_wb_way;
    sf_wb_tag_en     = verdict.sf_wb_tag_en;
    sf_wb_vec_en     = verdict.sf_wb_vec_en;
    sf_touch         = verdict.sf_touch;
    sf_vic_req       = verdict.sf_vic_req;
    sf_vic_preferred = ~way_valid;
    nv               = verdict.nv;
    tag_invalidate   = verdict.tag_invalidate;
    home             = verdict.home;
    home_resp        = verdict.home_resp;
    home_ack         = verdict.home_ack;
    sc_drop          = verdict.sc_drop;
    sc_put           = verdict.sc_put;
    sc_put_dirty     = verdict.sc_put_dirty;
    sc_clean         = 1'b0;
    ptl_base         = verdict.ptl_base;
    cmo_done         = verdict.cmo_done;

    // PARTIAL WRITE BASE
    // The write data is asked for once the current line is in the slot: the
    // cache copy at L+7, or a memory fill that ends in an install pass.
    if (ptl_base) begin
      if (sc_any) begin
        act.copy        = 1'b1;
        act.rsp         = 1'b1;
        act.rsp_op      = RSP_COMP_DBID_RESP;
        act.rsp_resp    = RESP_I;
        act.wait_wrdata = 1'b1;
      end else begin
        act.fill    = 1'b1;
        act.install = 1'b1;
      end
    end

    // ATOMIC BASE
    // Snoop data already in the slot is the line, else the cache copy or a
    // memory read that is not installed.
    if (verdict.atom_base) begin
      act.atom_base = 1'b1;
      if (kind == PASS_DECIDE || !snoop.data) begin
        if (sc_any) act.copy = 1'b1;
        else act.fill = 1'b1;
      end
    end

    // ATOMIC OPERATION
    // The ALU pass goes on to install the new line, once the hit queue can
    // take its CompData.
    if (kind == PASS_ATOMIC) begin
      act.replay      = 1'b1;
      act.replay_kind = (req.opcode == REQ_ATOMIC_STORE || hit_room) ? PASS_INSTALL : PASS_ATOMIC;
    end

    // CACHE MAINTENANCE
    // Dirty data goes to memory before the Comp: snoop data from the slot, or
    // else a dirty cache copy through the slot.
    if (cmo_done) begin
      act.rsp      = 1'b1;
      act.rsp_op   = RSP_COMP;
      act.rsp_resp = RESP_I;
      if (!act.memwr && sc_any && sc_hit_dirty && req.opcode != REQ_MAKE_INVALID) begin
        act.copy  = 1'b1;
        act.memwr = 1'b1;
      end
      if (op.invalidate || (act.memwr && !act.copy)) sc_drop = 1'b1;
      else if (act.copy) sc_clean = 1'b1;
    end

    // home data: a cache hit goes straight out, a miss reads memory and fills
    if (home) begin
      act.send_resp    = home_resp;
      act.send_ack_req = home_ack;
      if (sc_any) begin
        act.hit_send = 1'b1;
      end else begin
        act.fill    = 1'b1;
        act.send    = 1'b1;
        act.install = 1'b1;
      end
    end

    if (pending_free) begin
      sf_wb          = 1'b1;
      sf_wb_way      = sf_pending_way;
      sf_wb_tag_en   = 1'b1;
      sf_wb_vec_en   = 1'b1;
      tag_invalidate = 1'b1;
      nv             = '0;
    end

    sf_wb_vec_word = pack_vec(nv);
    sf_wb_tag_word = tag_invalidate ? '0 : {req.line[LineAddrWidth-1:SfSetWidth], 3'b001};

    // cache update
    sc_wb          = 1'b0;
    sc_wb_hit_way  = 1'b1;
    sc_wb_word     = '0;
    sc_data_wr     = 1'b0;
    sc_touch       = sc_any && (home || act.hit_send);
    sc_vic_req     = 1'b0;
    if (sc_drop && sc_any) begin
      sc_wb = 1'b1;
    end else if (sc_clean && sc_any) begin
      sc_wb      = 1'b1;
      sc_wb_word = {req.line[LineAddrWidth-1:ScSetWidth], 1'b0, 1'b1};
    end else if (sc_put) begin
      sc_wb         = 1'b1;
      sc_wb_hit_way = sc_any;
      sc_wb_word    = {req.line[LineAddrWidth-1:ScSetWidth], sc_put_dirty, 1'b1};
      sc_data_wr    = 1'b1;
      sc_touch      = 1'b1;
      sc_vic_req    = !sc_any;
    end

    // a LOST way becomes the entry of the line found
    if (bcast_take) sf_wb_tag_en = 1'b1;

    if (exok) begin
      act.rsp_err  = RESP_ERR_EXOK;
      act.send_err = RESP_ERR_EXOK;
    end

    // isolated owner, or a lost line that one may have owned
    if (iso_owner || lost_poison) begin
      act.copy      = 1'b1;
      act.poison    = 1'b1;
      act.memwr     = !op.write_unique && !op.atomic;
      act.fill      = act.fill && !op.atomic;
      sc_wb         = sc_any;
      sc_wb_hit_way = 1'b1;
      sc_wb_word    = '0;
      sc_data_wr    = 1'b0;
      sc_touch      = 1'b0;
      sc_vic_req    = 1'b0;
      if (op.write_unique) begin
        act.fill        = 1'b0;
        act.install     = 1'b0;
        act.rsp         = 1'b1;
        act.rsp_op      = RSP_COMP_DBID_RESP;
        act.rsp_resp    = RESP_I;
        act.wait_wrdata = 1'b1;
      end else if (act.send || act.hit_send) begin
        act.send      = 1'b1;
        act.send_now  = 1'b1;
        act.send_zero = 1'b1;
        act.send_err  = RESP_ERR_OK;
        act.hit_send  = 1'b0;
        act.fill      = 1'b0;
        act.install   = 1'b0;
      end
    end

    // no room for hit data, a broadcast that found no dirty copy, or memory
    // to be read or written, or the line installed, while the victim buffer
    // still holds it: the pass goes again. An atomic needs no filter way, so
    // after a broadcast without dirty data it goes straight on to its ALU pass.
    if ((act.hit_send && !hit_room) || (bcast_replay && !op.atomic) ||
        (vb_line_hit && (act.fill || act.memwr || sc_data_wr))) begin
      act             = '0;
      act.valid       = valid;
      act.entry       = entry;
      act.replay      = 1'b1;
      act.replay_kind = (bcast_replay && !op.atomic) ? PASS_DECIDE : kind;
      sf_wb           = 1'b0;
      sf_wb_tag_en    = 1'b0;
      sf_wb_vec_en    = 1'b0;
      sf_touch        = 1'b0;
      sc_wb           = 1'b0;
      sc_data_wr      = 1'b0;
      sc_touch        = 1'b0;
      sc_vic_req      = 1'b0;
    end
  end

  logic unused;
  assign unused = ^{snoop, sf_tag_word[0][2:1], vic.owner, vic.own_u, vic.own_d, wb_state[1:0]};

endmodule
