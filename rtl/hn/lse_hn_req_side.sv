// Request side of the home slice, from the tracker to the snoop engine.
module lse_hn_req_side
  import lse_pkg::*;
  import lse_hn_pkg::*;
#(
    parameter node_id_t                NodeId       = '0,
    parameter int unsigned             Entries      = lse_pkg::TrackerEntries,
    parameter int unsigned             Clusters     = 16,
    parameter logic        [15:0][6:0] ClusterIds   = '0,
    parameter int unsigned             ScSets       = 1024,
    parameter int unsigned             SfSets       = lse_pkg::SfSets,
    parameter int unsigned             ScWays       = lse_pkg::ScWays,
    parameter int unsigned             SfWays       = lse_pkg::SfWays,
    parameter int unsigned             VbEntries    = lse_hn_pkg::VbEntries,
    parameter int unsigned             AtomOperands = 8,
    parameter int unsigned             Requesters   = 32,
    parameter int unsigned             Slots        = Entries + VbEntries,
    parameter int unsigned             CountWidth   = EntryWidth + 1
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    output logic                                             hn_ready,
    input  logic       [  Clusters-1:0]                      cp_hn_isolate,
    output logic       [  Clusters-1:0]                      hn_cp_purge_busy,
    // the channels decode the valid flags
    /* verilator lint_off UNUSEDSIGNAL */
    input  rsp_chan_t                                        rsp_in_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                             req_q_valid,
    input  req_flit_t                                        req_q_flit,
    output logic                                             req_pop,
    // the channels decode the valid flags
    /* verilator lint_off UNUSEDSIGNAL */
    input  dat_chan_t                                        dat_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                             dat_pop,
    input  poison_t                                          dat_par_poison,
    input  logic                                             rsp_snoop,
    input  logic                                             rsp_ack,
    input  cidx_t                                            rsp_cluster,
    input  entry_t                                           rsp_entry,
    input  logic                                             dat_snoop,
    input  logic                                             dat_victim,
    input  entry_t                                           dat_entry,
    input  cidx_t                                            dat_cluster,
    output vb_t        [   Entries-1:0]                      entry_vb,
    input  resp_e                                            dat_resp,
    output logic       [   Entries-1:0]                      atom_route,
    input  logic                                             atom_wr_head,
    input  resp_e      [   Entries-1:0]                      entry_wb_state,
    output line_addr_t [   Entries-1:0]                      victim_line,
    output entry_req_t [   Entries-1:0]                      unit_req,
    output logic                                             slot_rd_valid,
    output slot_t                                            slot_rd_slot,
    input  logic       [           1:0][      DataWidth-1:0] slot_rd_data,
    input  logic       [           1:0][GranulesPerBeat-1:0] slot_rd_poison,
    output logic                                             copy_valid,
    output slot_t                                            copy_slot,
    output logic       [           1:0][      DataWidth-1:0] copy_data,
    output logic       [           1:0][GranulesPerBeat-1:0] copy_poison,
    output logic                                             hit_valid,
    output dat_flit_t                                        hit_flit,
    input  logic                                             hit_ready,
    output action_t                                          act,
    output logic       [   Entries-1:0]                      unique_pending,
    input  logic       [   Entries-1:0]                      fill_done,
    input  logic       [   Entries-1:0]                      wrdata_done,
    // the victim buffer slots are read by the memory side
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [     Slots-1:0]                      data_busy,
    input  logic       [     Slots-1:0]                      mem_busy,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                             vb_avail,
    input  vb_t                                              vb_alloc_idx,
    input  logic       [ VbEntries-1:0]                      vb_valid,
    input  line_addr_t [ VbEntries-1:0]                      vb_line,
    input  logic       [ VbEntries-1:0]                      vb_free,
    output logic                                             vb_write_valid,
    output vb_t                                              vb_write_idx,
    output logic                                             vb_cancel_valid,
    output vb_t                                              vb_cancel_idx,
    output logic                                             req_bad_credit,
    input  logic       [QosClasses-1:0][     CountWidth-1:0] class_min,
    output logic       [QosClasses-1:0][     CountWidth-1:0] class_used,
    output logic       [QosClasses-1:0][     CountWidth-1:0] class_granted,
    output logic       [CountWidth-1:0]                      free_count,
    output logic                                             trk_rsp_valid,
    output rsp_flit_t                                        trk_rsp_flit,
    input  logic                                             trk_rsp_ready,
    output logic                                             retry_valid,
    output rsp_flit_t                                        retry_flit,
    input  logic                                             retry_ready,
    output logic                                             snp_out_valid,
    output snp_flit_t                                        snp_out_flit,
    input  logic                                             snp_out_ready,
    output err_event_t [           2:0]                      arr_err,
    input  logic       [          15:0]                      scrub_interval,
    output logic                                             evict_valid,
    output line_addr_t                                       evict_line,
    output logic                                             vb_alloc_next,
    input  logic                                             release_req,
    output logic                                             release_busy,
    input  cfg_req_t                                         tags_cfg_req,
    output cfg_rsp_t                                         tags_cfg_rsp,
    input  cfg_req_t                                         data_cfg_req,
    output cfg_rsp_t                                         data_cfg_rsp,
    input  cfg_req_t                                         sf_cfg_req,
    output cfg_rsp_t                                         sf_cfg_rsp,
    input  cfg_req_t                                         part_cfg_req,
    output cfg_rsp_t                                         part_cfg_rsp,
    output err_event_t                                       atom_cancel
);

  logic       [Entries-1:0] pass_req;
  pass_kind_e [Entries-1:0] pass_kind;
  entry_req_t [Entries-1:0] entry_req;
  wayvec_t    [Entries-1:0] entry_sf_excl;
  logic       [Entries-1:0] entry_vic_claimed;
  way_t       [Entries-1:0] entry_vic_way;
  logic       [Entries-1:0] entry_flag;
  snoop_sum_t [Entries-1:0] entry_snoop;
  logic       [Entries-1:0] entry_valid;
  logic                     issue_valid;
  logic                     issue_victim;
  logic                     issue_walk;
  logic       [Entries-1:0] vpass_req;
  line_addr_t               vchk_line;
  entry_t                   vchk_entry;
  logic                     vchk_busy;
  logic                     vres_valid;
  entry_t                   vres_entry;
  logic                     vres_busy;
  logic                     vres_none;
  way_t                     vres_way;
  line_addr_t               vres_line;
  logic       [Entries-1:0] snp_done;
  logic       [Entries-1:0] vsnp_done;
  logic       [Entries-1:0] vsnp_dirty;
  logic       [Entries-1:0] vpoison;
  logic       [Entries-1:0] snp_busy;
  logic       [Entries-1:0] unit_busy;
  logic       [Entries-1:0] atom_busy;
  logic       [Entries-1:0] atom_ready;
  logic                     rebuild_valid;
  line_addr_t               rebuild_line;
  logic                     maint_start;
  logic                     maint_alloc;
  logic                     vrelease_valid;
  entry_t                   vrelease_entry;
  entry_t                   issue_entry;

  assign unit_busy = snp_busy | data_busy[Entries-1:0] | mem_busy[Entries-1:0] | atom_busy;

  // TRACKER
  lse_hn_tracker #(
      .NodeId    (NodeId),
      .Entries   (Entries),
      .Clusters  (Clusters),
      .ClusterIds(ClusterIds),
      .Requesters(Requesters),
      .VbEntries (VbEntries),
      .SfSets    (SfSets)
  ) u_tracker (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_class_min    (class_min),
      .req_valid        (req_q_valid),
      .req_flit         (req_q_flit),
      .req_pop          (req_pop),
      .req_bad_credit   (req_bad_credit),
      .maint_start      (maint_start),
      .maint_line       (rebuild_line),
      .maint_alloc      (maint_alloc),
      .pass_req         (pass_req),
      .pass_kind        (pass_kind),
      .entry_req        (entry_req),
      .entry_sf_excl    (entry_sf_excl),
      .entry_vic_claimed(entry_vic_claimed),
      .entry_flag       (entry_flag),
      .entry_vic_way    (entry_vic_way),
      .vpass_req        (vpass_req),
      .issue_valid      (issue_valid && !issue_walk),
      .issue_entry      (issue_entry),
      .issue_victim     (issue_victim),
      .fill_done        (fill_done),
      .act              (act),
      .vres_valid       (vres_valid),
      .vres_entry       (vres_entry),
      .vres_busy        (vres_busy),
      .vres_way         (vres_way),
      .vres_line        (vres_line),
      .vres_none        (vres_none),
      .vchk_busy        (vchk_busy),
      .vchk_line        (vchk_line),
      .vchk_entry       (vchk_entry),
      .snp_done         (snp_done),
      .vsnp_done        (vsnp_done),
      .vsnp_dirty       (vsnp_dirty | vpoison),
      .wrdata_done      (wrdata_done),
      .atom_ready       (atom_ready),
      .ack_valid        (rsp_ack),
      .ack_entry        (rsp_entry),
      .unit_busy        (unit_busy),
      .vb_valid         (vb_valid),
      .vb_line          (vb_line),
      .vb_free          (vb_free),
      .vb_alloc_idx     (vb_alloc_idx),
      .vb_write_valid   (vb_write_valid),
      .vb_write_idx     (vb_write_idx),
      .vb_cancel_valid  (vb_cancel_valid),
      .vb_cancel_idx    (vb_cancel_idx),
      .entry_vb         (entry_vb),
      .victim_line      (victim_line),
      .vrelease_valid   (vrelease_valid),
      .vrelease_entry   (vrelease_entry),
      .rsp_valid        (trk_rsp_valid),
      .rsp_flit         (trk_rsp_flit),
      .rsp_ready        (trk_rsp_ready),
      .retry_rsp_valid  (retry_valid),
      .retry_rsp_flit   (retry_flit),
      .retry_rsp_ready  (retry_ready),
      .entry_valid      (entry_valid),
      .class_used       (class_used),
      .class_granted    (class_granted),
      .free_count       (free_count)
  );

  walk_req_t          walk_req;
  cvec_t              walk_purge;
  line_addr_t         walk_hold_line;
  logic               walk_hold;
  logic               walk_take;
  logic               walk_held;
  line_addr_t         walk_held_line;
  logic               walk_issued;
  walk_res_t          walk_res;
  logic               walk_release;
  logic               force_valid;
  line_addr_t         force_set;
  logic               poison_busy;
  cvec_t              unpurged;

  logic               atom_l3_valid;
  entry_t             atom_l3_entry;
  pass_kind_e         atom_l3_kind;
  logic               atom_room;
  logic               atom_avail;
  logic               atom_res_valid;
  entry_t             atom_res_entry;
  logic               atom_res_send;
  entry_req_t         atom_res_req;
  logic       [511:0] atom_res_line;
  logic       [  7:0] atom_res_line_poison;
  logic       [511:0] atom_res_old_line;
  logic       [  7:0] atom_res_old_poison;
  resp_err_e          atom_res_err;

  // LOOKUP PIPELINE
  // The pipeline sees an isolation a cycle after the port raises it, because
  // the input arrives late and the decision is deep. Snoop answers made by
  // proxy for the cluster reach the slice over the mesh later than that.
  cvec_t isolate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) isolate_q <= '0;
    else isolate_q <= cvec_t'(cp_hn_isolate);
  end

  lse_hn_pipe #(
      .Entries  (Entries),
      .Clusters (Clusters),
      .ScSets   (ScSets),
      .SfSets   (SfSets),
      .ScWays   (ScWays),
      .SfWays   (SfWays),
      .VbEntries(VbEntries)
  ) u_pipe (
      .clk              (clk),
      .rst_n            (rst_n),
      .sweep_done       (hn_ready),
      .pass_req         (pass_req),
      .vpass_req        (vpass_req),
      .victim_line      (victim_line),
      .pass_kind        (pass_kind),
      .entry_req        (unit_req),
      .entry_sf_excl    (entry_sf_excl),
      .entry_vic_claimed(entry_vic_claimed),
      .entry_vic_way    (entry_vic_way),
      .entry_flag       (entry_flag),
      .entry_snoop      (entry_snoop),
      .entry_wb_state   (entry_wb_state),
      .entry_valid      (entry_valid),
      .vpoison          (vpoison),
      .entry_vb         (entry_vb),
      .vb_avail         (vb_avail),
      .vb_valid         (vb_valid),
      .vb_line          (vb_line),
      .vb_alloc_idx     (vb_alloc_idx),
      .evict_valid      (evict_valid),
      .evict_line       (evict_line),
      .vb_alloc_next    (vb_alloc_next),
      .isolate          (isolate_q),
      .issue_valid      (issue_valid),
      .issue_entry      (issue_entry),
      .issue_victim     (issue_victim),
      .issue_walk       (issue_walk),
      .act              (act),
      .slot_rd_valid    (slot_rd_valid),
      .slot_rd_slot     (slot_rd_slot),
      .slot_rd_data     (slot_rd_data),
      .slot_rd_poison   (slot_rd_poison),
      .copy_valid       (copy_valid),
      .copy_slot        (copy_slot),
      .copy_data        (copy_data),
      .copy_poison      (copy_poison),
      .atom_l3_valid    (atom_l3_valid),
      .atom_l3_entry    (atom_l3_entry),
      .atom_l3_kind     (atom_l3_kind),
      .atom_room        (atom_room),
      .atom_avail       (atom_avail),
      .atom_valid       (atom_res_valid),
      .atom_entry       (atom_res_entry),
      .atom_send        (atom_res_send),
      .atom_req         (atom_res_req),
      .atom_line        (atom_res_line),
      .atom_line_poison (atom_res_line_poison),
      .atom_old_line    (atom_res_old_line),
      .atom_old_poison  (atom_res_old_poison),
      .atom_err         (atom_res_err),
      .hit_valid        (hit_valid),
      .hit_flit         (hit_flit),
      .hit_ready        (hit_ready),
      .node_id          (NodeId),
      .vchk_line        (vchk_line),
      .vchk_entry       (vchk_entry),
      .vchk_busy        (vchk_busy),
      .vres_valid       (vres_valid),
      .vres_entry       (vres_entry),
      .vres_busy        (vres_busy),
      .vres_none        (vres_none),
      .vres_way         (vres_way),
      .vres_line        (vres_line),
      .walk_req         (walk_req),
      .walk_purge       (walk_purge),
      .walk_release     (walk_release),
      .walk_hold_line   (walk_hold_line),
      .walk_hold        (walk_hold),
      .walk_take        (walk_take),
      .walk_held        (walk_held),
      .walk_held_line   (walk_held_line),
      .walk_issued      (walk_issued),
      .walk_res         (walk_res),
      .force_valid      (force_valid),
      .force_set        (force_set),
      .rebuild_valid    (rebuild_valid),
      .rebuild_line     (rebuild_line),
      .rebuild_take     (maint_alloc),
      .unpurged         (unpurged),
      .arr_err          (arr_err),
      .tags_cfg_req     (tags_cfg_req),
      .tags_cfg_rsp     (tags_cfg_rsp),
      .data_cfg_req     (data_cfg_req),
      .data_cfg_rsp     (data_cfg_rsp),
      .sf_cfg_req       (sf_cfg_req),
      .sf_cfg_rsp       (sf_cfg_rsp),
      .part_cfg_req     (part_cfg_req),
      .part_cfg_rsp     (part_cfg_rsp)
  );

  // FAR ATOMICS
  lse_hn_atom #(
      .Entries (Entries),
      .Operands(AtomOperands)
  ) u_atom (
      .clk            (clk),
      .rst_n          (rst_n),
      .act            (act),
      .entry_req      (unit_req),
      .data_busy      (data_busy[Entries-1:0]),
      .route          (atom_route),
      .wr_valid       (dat_pop && atom_wr_head),
      .wr_cancel      (dat_head.flit.opcode == DAT_WRITE_DATA_CANCEL),
      .wr_entry       (dat_entry),
      .wr_beat        (dat_head.flit.data_id),
      .wr_data        (dat_head.flit.data),
      .wr_poison      (dat_head.flit.poison | dat_par_poison),
      .avail          (atom_avail),
      .ready          (atom_ready),
      .busy           (atom_busy),
      .l3_valid       (atom_l3_valid),
      .l3_entry       (atom_l3_entry),
      .l3_kind        (atom_l3_kind),
      .slot_rd_data   (slot_rd_data),
      .slot_rd_poison (slot_rd_poison),
      .hit_room       (atom_room),
      .res_valid      (atom_res_valid),
      .res_entry      (atom_res_entry),
      .res_send       (atom_res_send),
      .res_req        (atom_res_req),
      .res_line       (atom_res_line),
      .res_line_poison(atom_res_line_poison),
      .res_old_line   (atom_res_old_line),
      .res_old_poison (atom_res_old_poison),
      .res_err        (atom_res_err),
      .cancel_event   (atom_cancel)
  );

  // ISOLATED VICTIM OWNERS
  lse_hn_vpoison #(
      .Entries(Entries)
  ) u_vpoison (
      .clk           (clk),
      .rst_n         (rst_n),
      .act           (act),
      .rsp_valid     (rsp_snoop && rsp_in_q.flit.txn_id[EntryWidth]),
      .rsp_entry     (rsp_entry),
      .rsp_cluster   (rsp_cluster),
      .rsp_isolated  (rsp_in_q.flit.isolated),
      .vrelease_valid(vrelease_valid),
      .vrelease_entry(vrelease_entry),
      .vpoison       (vpoison)
  );

  // WALKER
  // Purge and poison passes use the maintenance entry's slot, which no request
  // takes, and the memory unit sees the line being poisoned as its request.
  // A filter rebuild holds the entry itself, and the two take turns.
  always_comb begin
    unit_req = entry_req;
    if (!entry_valid[Entries-1]) begin
      unit_req[Entries-1] = '0;
      unit_req[Entries-1].line = walk_hold_line;
    end
  end

  // The start is registered, because the unit busy flags and the walker
  // state otherwise lead the tracker's allocation and CAM. A start a cycle
  // late is safe, because the walker's poison wait also waits for the
  // allocation.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) maint_start <= 1'b0;
    else maint_start <= rebuild_valid && !poison_busy && !unit_busy[Entries-1];
  end

  lse_hn_walk #(
      .Clusters(Clusters),
      .SfSets  (SfSets),
      .ScWays  (ScWays)
  ) u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .ready         (hn_ready),
      .isolate       (cp_hn_isolate),
      .purge_busy    (hn_cp_purge_busy),
      .unpurged      (unpurged),
      .scrub_interval(scrub_interval),
      .release_req   (release_req),
      .release_busy  (release_busy),
      .walk_req      (walk_req),
      .walk_purge    (walk_purge),
      .walk_release  (walk_release),
      .walk_hold     (walk_hold),
      .walk_hold_line(walk_hold_line),
      .walk_take     (walk_take),
      .walk_held     (walk_held),
      .walk_held_line(walk_held_line),
      .walk_issued   (walk_issued),
      .walk_res      (walk_res),
      .maint_busy    (unit_busy[Entries-1] || entry_valid[Entries-1] || maint_alloc),
      .rebuild_busy  (rebuild_valid || entry_valid[Entries-1]),
      .poison_busy   (poison_busy),
      .force_valid   (force_valid),
      .force_set     (force_set)
  );

  // SNOOP ENGINE
  lse_hn_snoop #(
      .NodeId    (NodeId),
      .Entries   (Entries),
      .Clusters  (Clusters),
      .ClusterIds(ClusterIds)
  ) u_snoop (
      .clk           (clk),
      .rst_n         (rst_n),
      .act           (act),
      .entry_req     (unit_req),
      .victim_line   (victim_line),
      .rsp_valid     (rsp_snoop),
      .rsp_entry     (rsp_entry),
      .rsp_victim    (rsp_in_q.flit.txn_id[EntryWidth]),
      .rsp_cluster   (rsp_cluster),
      .rsp_fwded     (rsp_in_q.flit.opcode == RSP_SNP_RESP_FWDED),
      .rsp_resp      (rsp_in_q.flit.resp),
      .dat_valid     (dat_snoop),
      .dat_entry     (dat_entry),
      .dat_victim    (dat_victim),
      .dat_cluster   (dat_cluster),
      .dat_fwded     (dat_head.flit.opcode == DAT_SNP_RESP_DATA_FWDED),
      .dat_resp      (dat_resp),
      .dat_beat      (dat_head.flit.data_id),
      .snp_valid     (snp_out_valid),
      .snp_flit      (snp_out_flit),
      .snp_ready     (snp_out_ready),
      .snp_done      (snp_done),
      .vsnp_done     (vsnp_done),
      .vsnp_dirty    (vsnp_dirty),
      .vrelease_valid(vrelease_valid),
      .vrelease_entry(vrelease_entry),
      .busy          (snp_busy),
      .summary       (entry_snoop),
      .unique_pending(unique_pending)
  );

  logic unused;
  assign unused = ^{issue_entry};

endmodule
