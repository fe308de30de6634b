// Home slice of the interconnect.
module lse_hn_slice
  import lse_pkg::*;
  import lse_hn_pkg::*;
#(
    parameter node_id_t NodeId = '0,
    parameter int unsigned SliceIndex = 0,
    parameter int unsigned Clusters = 16,
    parameter logic [15:0][6:0] ClusterIds = '0,
    parameter int unsigned ScSets = 1024,
    parameter int unsigned MemPorts = 6,
    parameter logic [5:0][6:0] MemIds = '0,
    parameter int unsigned Slices = 8,
    parameter int unsigned TrackerEntries = lse_pkg::TrackerEntries,
    parameter int unsigned SfSets = lse_pkg::SfSets,
    parameter int unsigned ScWays = lse_pkg::ScWays,
    parameter int unsigned SfWays = lse_pkg::SfWays,
    parameter int unsigned VbEntries = lse_hn_pkg::VbEntries,
    parameter int unsigned AtomOperands = 8,
    parameter int unsigned Requesters = 32
) (
    input logic clk,
    input logic rst_n,
    input logic noc_ready,

    output lse_pkg::req_chan_t hn_xp_req,
    input  logic               xp_hn_req_crd,
    input  lse_pkg::req_chan_t xp_hn_req,
    output logic               hn_xp_req_crd,
    output lse_pkg::rsp_chan_t hn_xp_rsp,
    input  logic               xp_hn_rsp_crd,
    input  lse_pkg::rsp_chan_t xp_hn_rsp,
    output logic               hn_xp_rsp_crd,
    output lse_pkg::snp_chan_t hn_xp_snp,
    input  logic               xp_hn_snp_crd,
    input  lse_pkg::snp_chan_t xp_hn_snp,
    output logic               hn_xp_snp_crd,
    output lse_pkg::dat_chan_t hn_xp_dat,
    input  logic               xp_hn_dat_crd,
    input  lse_pkg::dat_chan_t xp_hn_dat,
    output logic               hn_xp_dat_crd,

    input  lse_pkg::cfg_req_t xp_hn_cfg,
    output lse_pkg::cfg_rsp_t hn_xp_cfg,
    output lse_pkg::ras_irq_t hn_misc_irq,

    output logic                hn_ready,
    input  logic [Clusters-1:0] cp_hn_isolate,
    output logic [Clusters-1:0] hn_cp_purge_busy
);

  localparam int unsigned Entries = TrackerEntries;
  localparam int unsigned Slots = Entries + VbEntries;
  localparam int unsigned CountWidth = EntryWidth + 1;
  localparam int unsigned LimitWidth = 7;
  localparam int unsigned InDepth = 4;
  localparam int unsigned ErrSources = 6;

  // PARAMETER CHECKS
  // Way and victim buffer indices keep the encodings of the largest slice,
  // which bound these sizes from above. Arrays are banked four ways by set.
  if (ScWays < 1 || ScWays > 16 || (ScWays & (ScWays - 1)) != 0) begin : g_bad_sc_ways
    $error("lse_hn_slice: ScWays must be 1, 2, 4, 8 or 16");
  end

  if (SfWays < 1 || SfWays > 16 || (SfWays & (SfWays - 1)) != 0) begin : g_bad_sf_ways
    $error("lse_hn_slice: SfWays must be 1, 2, 4, 8 or 16");
  end

  if (ScSets < 4 || (ScSets & (ScSets - 1)) != 0) begin : g_bad_sc_sets
    $error("lse_hn_slice: ScSets must be a power of two of at least 4");
  end

  if (SfSets < 4 || (SfSets & (SfSets - 1)) != 0) begin : g_bad_sf_sets
    $error("lse_hn_slice: SfSets must be a power of two of at least 4");
  end

  if (TrackerEntries < 2 || TrackerEntries > 2 ** EntryWidth) begin : g_bad_entries
    $error("lse_hn_slice: TrackerEntries must be 2 to 64");
  end

  if (VbEntries < 1 || VbEntries > 2 ** VbWidth) begin : g_bad_vb_entries
    $error("lse_hn_slice: VbEntries must be 1 to 8");
  end

  if (AtomOperands < 1) begin : g_bad_atom_operands
    $error("lse_hn_slice: AtomOperands must be at least 1");
  end

  if (Requesters < 1) begin : g_bad_requesters
    $error("lse_hn_slice: Requesters must be at least 1");
  end

  logic credit_enable;
  assign credit_enable = noc_ready && hn_ready;

  // SIGNALS BETWEEN THE SIDES
  rsp_chan_t                                          rsp_in_q;
  logic                                               req_q_valid;
  req_flit_t                                          req_q_flit;
  logic                                               req_pop;
  dat_chan_t                                          dat_head;
  logic                                               dat_pop;
  logic                                               req_hdr_bad;
  logic                                               rsp_hdr_bad;
  logic                                               dat_hdr_bad;
  logic                                               snp_in_bad;
  byte_en_t                                           dat_byte_bad;
  poison_t                                            dat_par_poison;
  logic                                               rsp_snoop;
  logic                                               rsp_ack;
  logic                                               rsp_mem_comp;
  logic                                               rsp_unknown;
  cidx_t                                              rsp_cluster;
  entry_t                                             rsp_entry;
  logic                                               dat_fill_head;
  logic                                               dat_snoop_head;
  logic                                               dat_wrdata_head;
  logic                                               dat_snoop;
  logic                                               dat_unknown;
  logic                                               dat_victim;
  entry_t                                             dat_entry;
  cidx_t                                              dat_cluster;
  slot_t                                              dat_slot;
  vb_t        [     Entries-1:0]                      entry_vb;
  resp_e                                              dat_resp;
  logic       [     Entries-1:0]                      atom_route;
  logic                                               atom_wr_head;
  logic                                               data_in_ready;
  resp_e      [     Entries-1:0]                      entry_wb_state;
  line_addr_t [     Entries-1:0]                      victim_line;
  entry_req_t [     Entries-1:0]                      unit_req;
  logic                                               slot_rd_valid;
  slot_t                                              slot_rd_slot;
  logic       [BeatsPerLine-1:0][      DataWidth-1:0] slot_rd_data;
  logic       [BeatsPerLine-1:0][GranulesPerBeat-1:0] slot_rd_poison;
  logic                                               copy_valid;
  slot_t                                              copy_slot;
  logic       [BeatsPerLine-1:0][      DataWidth-1:0] copy_data;
  logic       [BeatsPerLine-1:0][GranulesPerBeat-1:0] copy_poison;
  logic                                               hit_valid;
  dat_flit_t                                          hit_flit;
  logic                                               hit_ready;
  action_t                                            act;
  logic       [     Entries-1:0]                      unique_pending;
  logic       [     Entries-1:0]                      fill_done;
  logic       [     Entries-1:0]                      wrdata_done;
  logic       [       Slots-1:0]                      data_busy;
  logic       [       Slots-1:0]                      mem_busy;
  logic                                               vb_avail;
  vb_t                                                vb_alloc_idx;
  logic       [   VbEntries-1:0]                      vb_valid;
  line_addr_t [   VbEntries-1:0]                      vb_line;
  logic       [   VbEntries-1:0]                      vb_free;
  logic                                               vb_write_valid;
  vb_t                                                vb_write_idx;
  logic                                               vb_cancel_valid;
  vb_t                                                vb_cancel_idx;
  logic                                               req_bad_credit;
  logic       [  QosClasses-1:0][     CountWidth-1:0] class_min;
  logic       [  QosClasses-1:0][     CountWidth-1:0] class_used;
  logic       [  QosClasses-1:0][     CountWidth-1:0] class_granted;
  logic       [  CountWidth-1:0]                      free_count;
  logic       [ MaxMemPorts-1:0][     LimitWidth-1:0] read_limit;
  logic       [ MaxMemPorts-1:0][     LimitWidth-1:0] write_limit;
  logic       [ MaxMemPorts-1:0][     LimitWidth-1:0] reads_out;
  logic       [ MaxMemPorts-1:0][     LimitWidth-1:0] writes_out;
  logic                                               trk_rsp_valid;
  rsp_flit_t                                          trk_rsp_flit;
  logic                                               trk_rsp_ready;
  logic                                               retry_valid;
  rsp_flit_t                                          retry_flit;
  logic                                               retry_ready;
  logic                                               snp_out_valid;
  snp_flit_t                                          snp_out_flit;
  logic                                               snp_out_ready;
  logic                                               dat_out_valid;
  dat_flit_t                                          dat_out_flit;
  logic                                               dat_out_ready;
  logic                                               req_out_valid;
  req_flit_t                                          req_out_flit;
  logic                                               req_out_ready;

  err_event_t [             2:0]                      arr_err;
  logic       [            15:0]                      scrub_interval;
  logic                                               evict_valid;
  line_addr_t                                         evict_line;
  logic                                               vb_alloc_next;
  logic                                               release_req;
  logic                                               release_busy;
  cfg_req_t                                           tags_cfg_req;
  cfg_rsp_t                                           tags_cfg_rsp;
  cfg_req_t                                           data_cfg_req;
  cfg_rsp_t                                           data_cfg_rsp;
  cfg_req_t                                           sf_cfg_req;
  cfg_rsp_t                                           sf_cfg_rsp;
  cfg_req_t                                           part_cfg_req;
  cfg_rsp_t                                           part_cfg_rsp;
  err_event_t                                         atom_cancel;
  cfg_req_t                                           sam_cfg_req;
  cfg_rsp_t                                           sam_cfg_rsp;

  // CHANNELS
  lse_hn_channels #(
      .Entries   (Entries),
      .Clusters  (Clusters),
      .ClusterIds(ClusterIds),
      .InDepth   (InDepth)
  ) u_channels (
      .clk            (clk),
      .rst_n          (rst_n),
      .hn_xp_req      (hn_xp_req),
      .xp_hn_req_crd  (xp_hn_req_crd),
      .xp_hn_req      (xp_hn_req),
      .hn_xp_req_crd  (hn_xp_req_crd),
      .hn_xp_rsp      (hn_xp_rsp),
      .xp_hn_rsp_crd  (xp_hn_rsp_crd),
      .xp_hn_rsp      (xp_hn_rsp),
      .hn_xp_rsp_crd  (hn_xp_rsp_crd),
      .hn_xp_snp      (hn_xp_snp),
      .xp_hn_snp_crd  (xp_hn_snp_crd),
      .xp_hn_snp      (xp_hn_snp),
      .hn_xp_snp_crd  (hn_xp_snp_crd),
      .hn_xp_dat      (hn_xp_dat),
      .xp_hn_dat_crd  (xp_hn_dat_crd),
      .xp_hn_dat      (xp_hn_dat),
      .hn_xp_dat_crd  (hn_xp_dat_crd),
      .credit_enable  (credit_enable),
      .rsp_in_q       (rsp_in_q),
      .req_q_valid    (req_q_valid),
      .req_q_flit     (req_q_flit),
      .req_pop        (req_pop),
      .dat_head       (dat_head),
      .dat_pop        (dat_pop),
      .req_hdr_bad    (req_hdr_bad),
      .rsp_hdr_bad    (rsp_hdr_bad),
      .dat_hdr_bad    (dat_hdr_bad),
      .snp_in_bad     (snp_in_bad),
      .dat_byte_bad   (dat_byte_bad),
      .dat_par_poison (dat_par_poison),
      .rsp_snoop      (rsp_snoop),
      .rsp_ack        (rsp_ack),
      .rsp_mem_comp   (rsp_mem_comp),
      .rsp_unknown    (rsp_unknown),
      .rsp_cluster    (rsp_cluster),
      .rsp_entry      (rsp_entry),
      .dat_fill_head  (dat_fill_head),
      .dat_snoop_head (dat_snoop_head),
      .dat_wrdata_head(dat_wrdata_head),
      .dat_snoop      (dat_snoop),
      .dat_unknown    (dat_unknown),
      .dat_victim     (dat_victim),
      .dat_entry      (dat_entry),
      .dat_cluster    (dat_cluster),
      .dat_slot       (dat_slot),
      .entry_vb       (entry_vb),
      .dat_resp       (dat_resp),
      .atom_route     (atom_route),
      .atom_wr_head   (atom_wr_head),
      .data_in_ready  (data_in_ready),
      .hit_valid      (hit_valid),
      .hit_flit       (hit_flit),
      .hit_ready      (hit_ready),
      .trk_rsp_valid  (trk_rsp_valid),
      .trk_rsp_flit   (trk_rsp_flit),
      .trk_rsp_ready  (trk_rsp_ready),
      .retry_valid    (retry_valid),
      .retry_flit     (retry_flit),
      .retry_ready    (retry_ready),
      .snp_out_valid  (snp_out_valid),
      .snp_out_flit   (snp_out_flit),
      .snp_out_ready  (snp_out_ready),
      .dat_out_valid  (dat_out_valid),
      .dat_out_flit   (dat_out_flit),
      .dat_out_ready  (dat_out_ready),
      .req_out_valid  (req_out_valid),
      .req_out_flit   (req_out_flit),
      .req_out_ready  (req_out_ready)
  );

  // REQUEST SIDE
  lse_hn_req_side #(
      .NodeId      (NodeId),
      .Entries     (Entries),
      .Clusters    (Clusters),
      .ClusterIds  (ClusterIds),
      .ScSets      (ScSets),
      .SfSets      (SfSets),
      .ScWays      (ScWays),
      .SfWays      (SfWays),
      .VbEntries   (VbEntries),
      .AtomOperands(AtomOperands),
      .Requesters  (Requesters),
      .Slots       (Slots),
      .CountWidth  (CountWidth)
  ) u_req_side (
      .clk             (clk),
      .rst_n           (rst_n),
      .hn_ready        (hn_ready),
      .cp_hn_isolate   (cp_hn_isolate),
      .hn_cp_purge_busy(hn_cp_purge_busy),
      .rsp_in_q        (rsp_in_q),
      .req_q_valid     (req_q_valid),
      .req_q_flit      (req_q_flit),
      .req_pop         (req_pop),
      .dat_head        (dat_head),
      .dat_pop         (dat_pop),
      .dat_par_poison  (dat_par_poison),
      .rsp_snoop       (rsp_snoop),
      .rsp_ack         (rsp_ack),
      .rsp_cluster     (rsp_cluster),
      .rsp_entry       (rsp_entry),
      .dat_snoop       (dat_snoop),
      .dat_victim      (dat_victim),
      .dat_entry       (dat_entry),
      .dat_cluster     (dat_cluster),
      .entry_vb        (entry_vb),
      .dat_resp        (dat_resp),
      .atom_route      (atom_route),
      .atom_wr_head    (atom_wr_head),
      .entry_wb_state  (entry_wb_state),
      .victim_line     (victim_line),
      .unit_req        (unit_req),
      .slot_rd_valid   (slot_rd_valid),
      .slot_rd_slot    (slot_rd_slot),
      .slot_rd_data    (slot_rd_data),
      .slot_rd_poison  (slot_rd_poison),
      .copy_valid      (copy_valid),
      .copy_slot       (copy_slot),
      .copy_data       (copy_data),
      .copy_poison     (copy_poison),
      .hit_valid       (hit_valid),
      .hit_flit        (hit_flit),
      .hit_ready       (hit_ready),
      .act             (act),
      .unique_pending  (unique_pending),
      .fill_done       (fill_done),
      .wrdata_done     (wrdata_done),
      .data_busy       (data_busy),
      .mem_busy        (mem_busy),
      .vb_avail        (vb_avail),
      .vb_alloc_idx    (vb_alloc_idx),
      .vb_valid        (vb_valid),
      .vb_line         (vb_line),
      .vb_free         (vb_free),
      .vb_write_valid  (vb_write_valid),
      .vb_write_idx    (vb_write_idx),
      .vb_cancel_valid (vb_cancel_valid),
      .vb_cancel_idx   (vb_cancel_idx),
      .req_bad_credit  (req_bad_credit),
      .class_min       (class_min),
      .class_used      (class_used),
      .class_granted   (class_granted),
      .free_count      (free_count),
      .trk_rsp_valid   (trk_rsp_valid),
      .trk_rsp_flit    (trk_rsp_flit),
      .trk_rsp_ready   (trk_rsp_ready),
      .retry_valid     (retry_valid),
      .retry_flit      (retry_flit),
      .retry_ready     (retry_ready),
      .snp_out_valid   (snp_out_valid),
      .snp_out_flit    (snp_out_flit),
      .snp_out_ready   (snp_out_ready),
      .arr_err         (arr_err),
      .scrub_interval  (scrub_interval),
      .evict_valid     (evict_valid),
      .evict_line      (evict_line),
      .vb_alloc_next   (vb_alloc_next),
      .release_req     (release_req),
      .release_busy    (release_busy),
      .tags_cfg_req    (tags_cfg_req),
      .tags_cfg_rsp    (tags_cfg_rsp),
      .data_cfg_req    (data_cfg_req),
      .data_cfg_rsp    (data_cfg_rsp),
      .sf_cfg_req      (sf_cfg_req),
      .sf_cfg_rsp      (sf_cfg_rsp),
      .part_cfg_req    (part_cfg_req),
      .part_cfg_rsp    (part_cfg_rsp),
      .atom_cancel     (atom_cancel)
  );

  // MEMORY SIDE
  lse_hn_mem_side #(
      .NodeId    (NodeId),
      .Entries   (Entries),
      .MemPorts  (MemPorts),
      .MemIds    (MemIds),
      .VbEntries (VbEntries),
      .LimitWidth(LimitWidth),
      .Slots     (Slots)
  ) u_mem_side (
      .clk            (clk),
      .rst_n          (rst_n),
      .rsp_in_q       (rsp_in_q),
      .dat_head       (dat_head),
      .dat_par_poison (dat_par_poison),
      .rsp_mem_comp   (rsp_mem_comp),
      .dat_fill_head  (dat_fill_head),
      .dat_snoop_head (dat_snoop_head),
      .dat_wrdata_head(dat_wrdata_head),
      .dat_slot       (dat_slot),
      .dat_resp       (dat_resp),
      .atom_wr_head   (atom_wr_head),
      .data_in_ready  (data_in_ready),
      .entry_wb_state (entry_wb_state),
      .victim_line    (victim_line),
      .unit_req       (unit_req),
      .slot_rd_valid  (slot_rd_valid),
      .slot_rd_slot   (slot_rd_slot),
      .slot_rd_data   (slot_rd_data),
      .slot_rd_poison (slot_rd_poison),
      .copy_valid     (copy_valid),
      .copy_slot      (copy_slot),
      .copy_data      (copy_data),
      .copy_poison    (copy_poison),
      .act            (act),
      .fill_done      (fill_done),
      .wrdata_done    (wrdata_done),
      .data_busy      (data_busy),
      .mem_busy       (mem_busy),
      .vb_avail       (vb_avail),
      .vb_alloc_idx   (vb_alloc_idx),
      .vb_valid       (vb_valid),
      .vb_line        (vb_line),
      .vb_free        (vb_free),
      .vb_write_valid (vb_write_valid),
      .vb_write_idx   (vb_write_idx),
      .vb_cancel_valid(vb_cancel_valid),
      .vb_cancel_idx  (vb_cancel_idx),
      .read_limit     (read_limit),
      .write_limit    (write_limit),
      .reads_out      (reads_out),
      .writes_out     (writes_out),
      .dat_out_valid  (dat_out_valid),
      .dat_out_flit   (dat_out_flit),
      .dat_out_ready  (dat_out_ready),
      .req_out_valid  (req_out_valid),
      .req_out_flit   (req_out_flit),
      .req_out_ready  (req_out_ready),
      .evict_valid    (evict_valid),
      .evict_line     (evict_line),
      .vb_alloc_next  (vb_alloc_next),
      .sam_cfg_req    (sam_cfg_req),
      .sam_cfg_rsp    (sam_cfg_rsp)
  );

  // CONFIGURATION AND ERRORS
  cfg_req_t                    page_cfg_req;
  cfg_rsp_t                    page_cfg_rsp;
  err_event_t [ErrSources-1:0] errors;
  logic                        protocol_error;

  assign protocol_error = rsp_unknown || dat_unknown || snp_in_bad ||
      (req_q_valid && req_pop && req_bad_credit);

  // syndrome codes: header parity channel, protocol error cause
  localparam logic [15:0] HdrReq = 16'd1;
  localparam logic [15:0] HdrRsp = 16'd2;
  localparam logic [15:0] HdrDat = 16'd3;
  localparam logic [15:0] CauseRsp = 16'd1;
  localparam logic [15:0] CauseDat = 16'd2;
  localparam logic [15:0] CauseSnp = 16'd3;
  localparam logic [15:0] CauseNoGrant = 16'd4;

  // Ingress and protocol errors are recorded a cycle after their flit leaves
  // its queue, because the pop is decided late in the cycle.
  err_event_t [2:0] ingress_err;
  err_event_t [2:0] ingress_err_q;

  always_comb begin
    ingress_err              = '0;
    ingress_err[0].valid     = req_hdr_bad || rsp_hdr_bad || dat_hdr_bad;
    ingress_err[0].err_class = ERR_UNCONTAINABLE;
    ingress_err[0].addr      = req_q_flit.addr;
    ingress_err[0].addr_valid = req_hdr_bad;
    ingress_err[0].syndrome  = req_hdr_bad ? HdrReq : rsp_hdr_bad ? HdrRsp : HdrDat;
    ingress_err[1].valid     = dat_pop && dat_byte_bad != '0;
    ingress_err[1].err_class = ERR_DEFERRED;
    ingress_err[1].syndrome  = {7'b0, dat_head.flit.data_id, 4'b0, dat_par_poison};
    ingress_err[2]           = atom_cancel;
    if (protocol_error) begin
      ingress_err[2].valid      = 1'b1;
      ingress_err[2].err_class  = ERR_UNCONTAINABLE;
      ingress_err[2].addr_valid = 1'b0;
      ingress_err[2].syndrome   = rsp_unknown ? CauseRsp : dat_unknown ? CauseDat :
          snp_in_bad ? CauseSnp : CauseNoGrant;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ingress_err_q <= '0;
    else ingress_err_q <= ingress_err;
  end

  assign errors = {arr_err, ingress_err_q};

  // The ring holds a request until the page answers, so it is registered
  // here, because the port delay and the page's record update together missed
  // the clock.
  cfg_req_t cfg_in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_in_q <= '0;
    end else begin
      cfg_in_q <= xp_hn_cfg;
    end
  end

  lse_cfg_page #(
      .NodeType  (NODE_SLICE),
      .NodeId    (NodeId),
      .ErrSources(ErrSources)
  ) u_page (
      .clk          (clk),
      .rst_n        (rst_n),
      .xp_dev_cfg   (cfg_in_q),
      .dev_xp_cfg   (hn_xp_cfg),
      .page_unit_cfg(page_cfg_req),
      .unit_page_cfg(page_cfg_rsp),
      .unit_page_err(errors),
      .page_misc_irq(hn_misc_irq)
  );

  lse_hn_regs #(
      .Entries(Entries),
      .Slices (Slices)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .page_cfg_req  (page_cfg_req),
      .page_cfg_rsp  (page_cfg_rsp),
      .sam_cfg_req   (sam_cfg_req),
      .sam_cfg_rsp   (sam_cfg_rsp),
      .tags_cfg_req  (tags_cfg_req),
      .tags_cfg_rsp  (tags_cfg_rsp),
      .data_cfg_req  (data_cfg_req),
      .data_cfg_rsp  (data_cfg_rsp),
      .sf_cfg_req    (sf_cfg_req),
      .sf_cfg_rsp    (sf_cfg_rsp),
      .part_cfg_req  (part_cfg_req),
      .part_cfg_rsp  (part_cfg_rsp),
      .class_min     (class_min),
      .read_limit    (read_limit),
      .write_limit   (write_limit),
      .hn_ready      (hn_ready),
      .free_count    (free_count),
      .class_used    (class_used),
      .class_granted (class_granted),
      .reads_out     (reads_out),
      .writes_out    (writes_out),
      .protocol_error(protocol_error || atom_cancel.valid),
      .scrub_interval(scrub_interval),
      .release_req   (release_req),
      .release_busy  (release_busy)
  );

  logic unused;
  assign unused = ^{unique_pending, SliceIndex};

endmodule
