// Cluster port: link layer, address map, owed-response tables and isolation proxy.
module lse_cluster_port
  import lse_pkg::*;
  import lse_cp_pkg::*;
#(
    parameter node_id_t               NodeId       = '0,
    // The node ID already names the cluster, so the index is unused.
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned            ClusterIndex = 0,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned            Slices       = 2,
    parameter logic        [7:0][6:0] SliceIds     = '0,
    parameter node_id_t               MiscId       = '0,
    parameter int unsigned            ReqEntries   = 64,
    parameter int unsigned            SnpEntries   = 32
) (
    input logic clk,
    input logic rst_n,
    input logic noc_ready,

    // device port
    output req_chan_t cp_xp_req,
    input  logic      xp_cp_req_crd,
    /* verilator lint_off UNUSEDSIGNAL */
    input  req_chan_t xp_cp_req,      // no request is ever routed to a cluster port
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      cp_xp_req_crd,
    output rsp_chan_t cp_xp_rsp,
    input  logic      xp_cp_rsp_crd,
    input  rsp_chan_t xp_cp_rsp,
    output logic      cp_xp_rsp_crd,
    output snp_chan_t cp_xp_snp,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      xp_cp_snp_crd,  // the port sends no snoops
    /* verilator lint_on UNUSEDSIGNAL */
    input  snp_chan_t xp_cp_snp,
    output logic      cp_xp_snp_crd,
    output dat_chan_t cp_xp_dat,
    input  logic      xp_cp_dat_crd,
    input  dat_chan_t xp_cp_dat,
    output logic      cp_xp_dat_crd,

    input  cfg_req_t xp_cp_cfg,
    output cfg_rsp_t cp_xp_cfg,
    output ras_irq_t cp_misc_irq,

    // cluster link
    input  logic      cl_cp_rst_n,
    input  req_chan_t cl_cp_req,
    input  rsp_chan_t cl_cp_rsp,
    input  dat_chan_t cl_cp_dat,
    output logic      cp_cl_req_crd,
    output logic      cp_cl_rsp_crd,
    output logic      cp_cl_dat_crd,
    output rsp_chan_t cp_cl_rsp,
    output dat_chan_t cp_cl_dat,
    output snp_chan_t cp_cl_snp,
    input  logic      cl_cp_rsp_crd,
    input  logic      cl_cp_dat_crd,
    input  logic      cl_cp_snp_crd,
    input  logic      cl_cp_up_active_req,
    output logic      cp_cl_up_active_ack,
    output logic      cp_cl_down_active_req,
    input  logic      cl_cp_down_active_ack,
    input  logic      cl_cp_syscoreq,
    output logic      cp_cl_syscoack,

    // sideband
    output logic cp_hn_isolate,
    input  logic hn_cp_purge_busy,
    output logic cp_mn_in_domain
);

  localparam int unsigned ReqIndexWidth = $clog2(ReqEntries);
  localparam int unsigned SnpIndexWidth = $clog2(SnpEntries);
  localparam int unsigned UpReqDepth = 8;
  localparam int unsigned UpRspDepth = 8;
  localparam int unsigned UpDatDepth = 8;
  localparam int unsigned XpRspDepth = 4;
  localparam int unsigned XpDatDepth = 4;
  localparam int unsigned XpSnpDepth = 4;
  localparam int unsigned XpCredits = 2 ** CreditCountWidth - 1;
  localparam int unsigned ErrSources = 3;

  typedef logic [ReqIndexWidth-1:0] req_index_t;
  typedef logic [SnpIndexWidth-1:0] snp_index_t;

  // DECLARATIONS
  cp_time_t now_q;
  cp_time_t timeout;
  logic isolated_q;
  logic isolation_clear;
  logic forwarding;
  domain_state_e domain_state_q;
  link_state_e up_state;
  link_state_e down_state;
  logic link_drop;
  logic nothing_owed;

  logic up_req_held;
  logic up_rsp_held;
  logic up_dat_held;
  logic down_rsp_ready;
  logic down_dat_ready;
  logic down_snp_ready;
  logic down_rsp_return;
  logic down_dat_return;
  logic down_snp_return;
  logic down_rsp_spend;
  logic down_dat_spend;
  logic down_snp_spend;

  logic xp_req_available;
  logic xp_rsp_available;
  logic xp_dat_available;

  // Credits bound every buffer and counter, so these outputs are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_up_req_fifo_wr_ready;
  logic unused_up_rsp_fifo_wr_ready;
  logic unused_up_dat_fifo_wr_ready;
  logic unused_xp_rsp_fifo_wr_ready;
  logic [$clog2(XpRspDepth+1)-1:0] unused_xp_rsp_fifo_count;
  logic unused_xp_dat_fifo_wr_ready;
  logic [$clog2(XpDatDepth+1)-1:0] unused_xp_dat_fifo_count;
  logic unused_xp_snp_fifo_wr_ready;
  logic [CreditCountWidth-1:0] unused_xp_req_credits_crd_count;
  logic [CreditCountWidth-1:0] unused_xp_rsp_credits_crd_count;
  logic [CreditCountWidth-1:0] unused_xp_dat_credits_crd_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // TIME BASE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now_q <= '0;
    else now_q <= now_q + 1'b1;
  end

  // CLUSTER INGRESS BUFFERS
  logic up_req_arrive;
  logic up_rsp_arrive;
  logic up_dat_arrive;
  logic up_req_push;
  logic up_rsp_push;
  logic up_dat_push;
  logic up_req_valid;
  logic up_rsp_valid;
  logic up_dat_valid;
  req_flit_t up_req_head;
  rsp_flit_t up_rsp_head;
  dat_flit_t up_dat_head;
  logic up_req_pop;
  logic up_rsp_pop;
  logic up_dat_pop;
  logic [$clog2(UpReqDepth+1)-1:0] up_req_fill;
  logic [$clog2(UpRspDepth+1)-1:0] up_rsp_fill;
  logic [$clog2(UpDatDepth+1)-1:0] up_dat_fill;

  // A flit counts only against a credit the cluster holds. LCrdReturn flits
  // hand the credit back and are not buffered.
  assign up_req_arrive = cl_cp_req.valid && up_req_held && !isolated_q;
  assign up_rsp_arrive = cl_cp_rsp.valid && up_rsp_held && !isolated_q;
  assign up_dat_arrive = cl_cp_dat.valid && up_dat_held && !isolated_q;
  assign up_req_push   = up_req_arrive && cl_cp_req.flit.opcode != REQ_LCRD_RETURN;
  assign up_rsp_push   = up_rsp_arrive && cl_cp_rsp.flit.opcode != RSP_LCRD_RETURN;
  assign up_dat_push   = up_dat_arrive && cl_cp_dat.flit.opcode != DAT_LCRD_RETURN;

  lse_fifo #(
      .Width($bits(req_flit_t)),
      .Depth(UpReqDepth)
  ) u_up_req_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(up_req_push),
      .wr_data (cl_cp_req.flit),
      .wr_ready(unused_up_req_fifo_wr_ready),
      .rd_valid(up_req_valid),
      .rd_data (up_req_head),
      .rd_ready(up_req_pop),
      .count   (up_req_fill)
  );

  lse_fifo #(
      .Width($bits(rsp_flit_t)),
      .Depth(UpRspDepth)
  ) u_up_rsp_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(up_rsp_push),
      .wr_data (cl_cp_rsp.flit),
      .wr_ready(unused_up_rsp_fifo_wr_ready),
      .rd_valid(up_rsp_valid),
      .rd_data (up_rsp_head),
      .rd_ready(up_rsp_pop),
      .count   (up_rsp_fill)
  );

  lse_cp_ram_fifo #(
      .Width($bits(dat_flit_t)),
      .Depth(UpDatDepth)
  ) u_up_dat_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(up_dat_push),
      .wr_data (cl_cp_dat.flit),
      .wr_ready(unused_up_dat_fifo_wr_ready),
      .rd_valid(up_dat_valid),
      .rd_data (up_dat_head),
      .rd_ready(up_dat_pop),
      .count   (up_dat_fill)
  );

  // FABRIC INGRESS BUFFERS
  logic xp_rsp_valid;
  logic xp_dat_valid;
  logic xp_snp_valid;
  rsp_flit_t xp_rsp_head;
  dat_flit_t xp_dat_head;
  snp_flit_t xp_snp_head;
  logic xp_rsp_pop;
  logic xp_dat_pop;
  logic xp_snp_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(XpSnpDepth+1)-1:0] xp_snp_fill;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  lse_fifo #(
      .Width($bits(rsp_flit_t)),
      .Depth(XpRspDepth)
  ) u_xp_rsp_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(xp_cp_rsp.valid),
      .wr_data (xp_cp_rsp.flit),
      .wr_ready(unused_xp_rsp_fifo_wr_ready),
      .rd_valid(xp_rsp_valid),
      .rd_data (xp_rsp_head),
      .rd_ready(xp_rsp_pop),
      .count   (unused_xp_rsp_fifo_count)
  );

  lse_cp_ram_fifo #(
      .Width($bits(dat_flit_t)),
      .Depth(XpDatDepth)
  ) u_xp_dat_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(xp_cp_dat.valid),
      .wr_data (xp_cp_dat.flit),
      .wr_ready(unused_xp_dat_fifo_wr_ready),
      .rd_valid(xp_dat_valid),
      .rd_data (xp_dat_head),
      .rd_ready(xp_dat_pop),
      .count   (unused_xp_dat_fifo_count)
  );

  lse_fifo #(
      .Width($bits(snp_flit_t)),
      .Depth(XpSnpDepth)
  ) u_xp_snp_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(xp_cp_snp.valid),
      .wr_data (xp_cp_snp.flit),
      .wr_ready(unused_xp_snp_fifo_wr_ready),
      .rd_valid(xp_snp_valid),
      .rd_data (xp_snp_head),
      .rd_ready(xp_snp_pop),
      .count   (xp_snp_fill)
  );

  lse_credit_grant #(
      .Depth(XpRspDepth)
  ) u_xp_rsp_grant (
      .clk         (clk),
      .rst_n       (rst_n),
      .grant_enable(1'b1),
      .slot_freed  (xp_rsp_pop),
      .crd_pulse   (cp_xp_rsp_crd)
  );

  lse_credit_grant #(
      .Depth(XpDatDepth)
  ) u_xp_dat_grant (
      .clk         (clk),
      .rst_n       (rst_n),
      .grant_enable(1'b1),
      .slot_freed  (xp_dat_pop),
      .crd_pulse   (cp_xp_dat_crd)
  );

  // Snoop credits are also held back while the snoop table could not take
  // every snoop already granted.
  logic [$clog2(XpSnpDepth+1)-1:0] snp_granted_q;
  logic [SnpIndexWidth:0] snp_busy;
  logic snp_grant;

  assign snp_grant = (32'(snp_granted_q) < XpSnpDepth) &&
      (32'(snp_granted_q) + 32'(snp_busy) < SnpEntries);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_granted_q <= '0;
      cp_xp_snp_crd <= 1'b0;
    end else begin
      snp_granted_q <= snp_granted_q + snp_grant - xp_snp_pop;
      cp_xp_snp_crd <= snp_grant;
    end
  end

  // the port takes no requests from the fabric and sends no snoops
  assign cp_xp_req_crd = 1'b0;
  assign cp_xp_snp = '0;

  // EGRESS CREDITS TO THE CROSSPOINT
  logic xp_req_load;
  logic xp_rsp_load;
  logic xp_dat_load;

  lse_credit_counter #(
      .MaxCredits(XpCredits)
  ) u_xp_req_credits (
      .clk          (clk),
      .rst_n        (rst_n),
      .crd_grant    (xp_cp_req_crd),
      .crd_spend    (xp_req_load),
      .crd_available(xp_req_available),
      .crd_count    (unused_xp_req_credits_crd_count)
  );

  lse_credit_counter #(
      .MaxCredits(XpCredits)
  ) u_xp_rsp_credits (
      .clk          (clk),
      .rst_n        (rst_n),
      .crd_grant    (xp_cp_rsp_crd),
      .crd_spend    (xp_rsp_load),
      .crd_available(xp_rsp_available),
      .crd_count    (unused_xp_rsp_credits_crd_count)
  );

  lse_credit_counter #(
      .MaxCredits(XpCredits)
  ) u_xp_dat_credits (
      .clk          (clk),
      .rst_n        (rst_n),
      .crd_grant    (xp_cp_dat_crd),
      .crd_spend    (xp_dat_load),
      .crd_available(xp_dat_available),
      .crd_count    (unused_xp_dat_credits_crd_count)
  );

  // TABLES
  logic req_alloc_ready;
  req_index_t req_alloc_index;
  logic req_alloc_valid;
  logic [ReqIndexWidth:0] req_busy;
  logic req_empty;
  logic req_expired;

  logic xp_rsp_update;
  txn_id_t xp_rsp_lookup_txn;
  logic xp_dat_update;
  txn_id_t xp_dat_lookup_txn;
  logic xp_rsp_lookup_exp_ack;
  logic xp_dat_lookup_exp_ack;
  logic xp_dat_home_ack;  // CompData from the home itself asks for a CompAck
  logic cl_ack_valid;
  node_id_t cl_ack_home;
  dbid_t cl_ack_dbid;
  logic cl_write_valid;
  node_id_t cl_write_home;
  dbid_t cl_write_dbid;

  logic proxy_ack_valid;
  node_id_t proxy_ack_home;
  dbid_t proxy_ack_dbid;
  qos_t proxy_ack_qos;
  logic proxy_ack_sent;
  logic proxy_write_valid;
  node_id_t proxy_write_home;
  dbid_t proxy_write_dbid;
  qos_t proxy_write_qos;
  logic proxy_write_copyback;
  logic proxy_write_data_id;
  logic proxy_write_sent;

  logic req_is_pcrd_return;
  req_class_t req_class;

  lse_cp_req_table #(
      .Entries(ReqEntries)
  ) u_req_table (
      .clk                 (clk),
      .rst_n               (rst_n),
      .now                 (now_q),
      .timeout             (timeout),
      .isolated            (isolated_q),
      .alloc_ready         (req_alloc_ready),
      .alloc_index         (req_alloc_index),
      .alloc_valid         (req_alloc_valid),
      .alloc_txn           (up_req_head.txn_id),
      .alloc_class         (req_class),
      .alloc_qos           (up_req_head.qos),
      .alloc_exp_ack       (up_req_head.exp_comp_ack),
      .rsp_update_valid    (xp_rsp_update),
      .rsp_update_index    (xp_rsp_head.txn_id[ReqIndexWidth-1:0]),
      .rsp_update_opcode   (xp_rsp_head.opcode),
      .rsp_update_home     (xp_rsp_head.src_id),
      .rsp_update_dbid     (xp_rsp_head.dbid),
      .rsp_update_comp_ack (xp_rsp_head.comp_ack_req),
      .rsp_lookup_txn      (xp_rsp_lookup_txn),
      .rsp_lookup_exp_ack  (xp_rsp_lookup_exp_ack),
      .dat_update_valid    (xp_dat_update),
      .dat_update_index    (xp_dat_head.txn_id[ReqIndexWidth-1:0]),
      .dat_update_data_id  (xp_dat_head.data_id),
      .dat_update_home     (xp_dat_head.home_nid),
      .dat_update_dbid     (xp_dat_head.dbid),
      .dat_update_comp_ack (xp_dat_home_ack),
      .dat_lookup_txn      (xp_dat_lookup_txn),
      .dat_lookup_exp_ack  (xp_dat_lookup_exp_ack),
      .ack_valid           (cl_ack_valid),
      .ack_index           (up_rsp_head.txn_id[ReqIndexWidth-1:0]),
      .ack_lookup_home     (cl_ack_home),
      .ack_lookup_dbid     (cl_ack_dbid),
      .write_valid         (cl_write_valid),
      .write_index         (up_dat_head.txn_id[ReqIndexWidth-1:0]),
      .write_data_id       (up_dat_head.data_id),
      .write_with_ack      (up_dat_head.opcode == DAT_NCB_WR_DATA_COMP_ACK),
      .write_lookup_home   (cl_write_home),
      .write_lookup_dbid   (cl_write_dbid),
      .proxy_ack_valid     (proxy_ack_valid),
      .proxy_ack_home      (proxy_ack_home),
      .proxy_ack_dbid      (proxy_ack_dbid),
      .proxy_ack_qos       (proxy_ack_qos),
      .proxy_ack_sent      (proxy_ack_sent),
      .proxy_write_valid   (proxy_write_valid),
      .proxy_write_home    (proxy_write_home),
      .proxy_write_dbid    (proxy_write_dbid),
      .proxy_write_qos     (proxy_write_qos),
      .proxy_write_copyback(proxy_write_copyback),
      .proxy_write_data_id (proxy_write_data_id),
      .proxy_write_sent    (proxy_write_sent),
      .busy_count          (req_busy),
      .empty               (req_empty),
      .expired             (req_expired)
  );

  logic snp_alloc_ready;
  snp_index_t snp_alloc_index;
  logic snp_alloc_valid;
  logic snp_empty;
  logic snp_expired;
  logic cl_snp_rsp_valid;
  node_id_t cl_snp_rsp_home;
  txn_id_t cl_snp_rsp_txn;
  logic cl_snp_data_valid;
  node_id_t cl_snp_data_home;
  txn_id_t cl_snp_data_txn;
  logic cl_fwd_valid;
  node_id_t cl_fwd_home;
  txn_id_t cl_fwd_txn;
  node_id_t cl_fwd_nid;
  txn_id_t cl_fwd_fwd_txn;

  logic proxy_snp_rsp_valid;
  node_id_t proxy_snp_rsp_home;
  txn_id_t proxy_snp_rsp_txn;
  qos_t proxy_snp_rsp_qos;
  logic proxy_snp_rsp_forwarded;
  resp_e proxy_snp_rsp_fwd_state;
  logic proxy_snp_rsp_sent;
  logic proxy_snp_data_valid;
  logic proxy_snp_data_to_home;
  logic proxy_snp_data_data_id;
  dat_op_e proxy_snp_data_opcode;
  resp_e proxy_snp_data_resp;
  node_id_t proxy_snp_data_home;
  txn_id_t proxy_snp_data_txn;
  node_id_t proxy_snp_data_fwd_nid;
  txn_id_t proxy_snp_data_fwd_txn;
  qos_t proxy_snp_data_qos;
  logic proxy_snp_data_sent;

  lse_cp_snp_table #(
      .Entries(SnpEntries)
  ) u_snp_table (
      .clk                (clk),
      .rst_n              (rst_n),
      .now                (now_q),
      .timeout            (timeout),
      .isolated           (isolated_q),
      .alloc_ready        (snp_alloc_ready),
      .alloc_index        (snp_alloc_index),
      .alloc_valid        (snp_alloc_valid),
      .alloc_snoop        (xp_snp_head),
      .rsp_valid          (cl_snp_rsp_valid),
      .rsp_index          (up_rsp_head.txn_id[SnpIndexWidth-1:0]),
      .rsp_forwarded      (up_rsp_head.opcode == RSP_SNP_RESP_FWDED),
      .rsp_fwd_state      (up_rsp_head.fwd_state),
      .rsp_lookup_home    (cl_snp_rsp_home),
      .rsp_lookup_txn     (cl_snp_rsp_txn),
      .data_valid         (cl_snp_data_valid),
      .data_index         (up_dat_head.txn_id[SnpIndexWidth-1:0]),
      .data_data_id       (up_dat_head.data_id),
      .data_opcode        (up_dat_head.opcode),
      .data_resp          (up_dat_head.resp),
      .data_fwd_state     (up_dat_head.fwd_state),
      .data_lookup_home   (cl_snp_data_home),
      .data_lookup_txn    (cl_snp_data_txn),
      .fwd_valid          (cl_fwd_valid),
      .fwd_index          (up_dat_head.dbid[SnpIndexWidth-1:0]),
      .fwd_data_id        (up_dat_head.data_id),
      .fwd_resp           (up_dat_head.resp),
      .fwd_lookup_home    (cl_fwd_home),
      .fwd_lookup_txn     (cl_fwd_txn),
      .fwd_lookup_nid     (cl_fwd_nid),
      .fwd_lookup_fwd_txn (cl_fwd_fwd_txn),
      .proxy_rsp_valid    (proxy_snp_rsp_valid),
      .proxy_rsp_home     (proxy_snp_rsp_home),
      .proxy_rsp_txn      (proxy_snp_rsp_txn),
      .proxy_rsp_qos      (proxy_snp_rsp_qos),
      .proxy_rsp_forwarded(proxy_snp_rsp_forwarded),
      .proxy_rsp_fwd_state(proxy_snp_rsp_fwd_state),
      .proxy_rsp_sent     (proxy_snp_rsp_sent),
      .proxy_data_valid   (proxy_snp_data_valid),
      .proxy_data_to_home (proxy_snp_data_to_home),
      .proxy_data_data_id (proxy_snp_data_data_id),
      .proxy_data_opcode  (proxy_snp_data_opcode),
      .proxy_data_resp    (proxy_snp_data_resp),
      .proxy_data_home    (proxy_snp_data_home),
      .proxy_data_txn     (proxy_snp_data_txn),
      .proxy_data_fwd_nid (proxy_snp_data_fwd_nid),
      .proxy_data_fwd_txn (proxy_snp_data_fwd_txn),
      .proxy_data_qos     (proxy_snp_data_qos),
      .proxy_data_sent    (proxy_snp_data_sent),
      .busy_count         (snp_busy),
      .empty              (snp_empty),
      .expired            (snp_expired)
  );

  logic grant_add;
  logic grant_slot_ready;
  logic grant_use;
  node_id_t grant_use_home;
  logic proxy_grant_valid;
  node_id_t proxy_grant_home;
  pcrd_type_t proxy_grant_class;
  logic proxy_grant_sent;
  logic [GrantCountWidth-1:0] grants_unused;
  logic grant_expired;

  lse_cp_grant_table u_grant_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .now        (now_q),
      .timeout    (timeout),
      .isolated   (isolated_q),
      .grant_valid(grant_add),
      .grant_home (xp_rsp_head.src_id),
      .grant_class(xp_rsp_head.pcrd_type),
      .grant_ready(grant_slot_ready),
      .use_valid  (grant_use),
      .use_home   (grant_use_home),
      .use_class  (up_req_head.pcrd_type),
      .proxy_valid(proxy_grant_valid),
      .proxy_home (proxy_grant_home),
      .proxy_class(proxy_grant_class),
      .proxy_sent (proxy_grant_sent),
      .total      (grants_unused),
      .expired    (grant_expired)
  );

  // ADDRESS MAP
  cfg_req_t page_unit_cfg;
  cfg_rsp_t unit_page_cfg;
  cfg_req_t cfg_sam;
  cfg_rsp_t sam_cfg;
  node_id_t sam_target;

  lse_rn_sam #(
      .Slices  (Slices),
      .SliceIds(SliceIds),
      .MiscId  (MiscId)
  ) u_sam (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_sam    (cfg_sam),
      .sam_cfg    (sam_cfg),
      .lookup_addr(up_req_head.addr),
      .lookup_dvm (up_req_head.opcode == REQ_DVM_OP),
      .sam_target (sam_target)
  );

  // REQ: CLUSTER TO FABRIC
  logic req_grant_return_q;  // grant with no slot, handed straight back
  node_id_t req_grant_return_home_q;
  pcrd_type_t req_grant_return_class_q;
  logic req_cluster_go;
  logic req_proxy_go;
  logic req_return_go;
  req_flit_t req_commit_flit;
  req_flit_t req_return_flit;
  node_id_t req_target;
  txn_id_t req_txn;
  logic req_hdr_bad;

  assign req_is_pcrd_return = up_req_head.opcode == REQ_PCRD_RETURN;
  assign req_class = classify_request(up_req_head.opcode);
  assign req_target = req_is_pcrd_return ? up_req_head.tgt_id : sam_target;
  assign req_txn = req_is_pcrd_return ? up_req_head.txn_id : txn_id_t'(req_alloc_index);
  assign req_hdr_bad = up_req_head.hdr_par != req_hdr_parity(up_req_head);

  always_comb begin
    req_commit_flit = up_req_head;
    req_commit_flit.age = '0;
    req_commit_flit.tgt_id = req_target;
    req_commit_flit.src_id = NodeId;
    req_commit_flit.txn_id = req_txn;
    req_commit_flit.hdr_par = up_req_head.hdr_par ^ parity_delta7(up_req_head.tgt_id, req_target) ^
        parity_delta7(up_req_head.src_id, NodeId) ^ parity_delta10(up_req_head.txn_id, req_txn);
  end

  // one source a cycle: the no-slot return, the isolation proxy, the cluster
  assign req_return_go = req_grant_return_q && xp_req_available;
  assign req_proxy_go = !req_return_go && proxy_grant_valid && xp_req_available;
  assign req_cluster_go = !req_return_go && !req_proxy_go && !isolated_q && up_req_valid &&
      xp_req_available && (req_is_pcrd_return || req_alloc_ready);

  assign req_alloc_valid = req_cluster_go && !req_is_pcrd_return;
  assign grant_use = req_cluster_go && (req_is_pcrd_return || !up_req_head.allow_retry);
  assign grant_use_home = req_target;
  assign up_req_pop = req_cluster_go || (isolated_q && up_req_valid);
  assign proxy_grant_sent = req_proxy_go;
  assign xp_req_load = req_return_go || req_proxy_go || req_cluster_go;

  always_comb begin
    req_return_flit = '0;
    req_return_flit.qos = {req_return_go ? req_grant_return_class_q : proxy_grant_class, 2'b00};
    req_return_flit.tgt_id = req_return_go ? req_grant_return_home_q : proxy_grant_home;
    req_return_flit.src_id = NodeId;
    req_return_flit.opcode = REQ_PCRD_RETURN;
    req_return_flit.pcrd_type = req_return_go ? req_grant_return_class_q : proxy_grant_class;
    req_return_flit.hdr_par = req_hdr_parity(req_return_flit);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_xp_req <= '0;
    end else begin
      cp_xp_req.valid <= xp_req_load;
      if (xp_req_load) cp_xp_req.flit <= req_cluster_go ? req_commit_flit : req_return_flit;
    end
  end

  // RSP: CLUSTER TO FABRIC
  logic rsp_cluster_is_ack;
  logic rsp_cluster_is_snoop;
  rsp_flit_t rsp_commit_flit;
  node_id_t rsp_commit_target;
  txn_id_t rsp_commit_txn;
  logic rsp_hdr_bad;

  assign rsp_cluster_is_ack = up_rsp_head.opcode == RSP_COMP_ACK;
  assign rsp_cluster_is_snoop = up_rsp_head.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED};
  assign rsp_hdr_bad = up_rsp_head.hdr_par != rsp_hdr_parity(up_rsp_head);

  always_comb begin
    rsp_commit_target = up_rsp_head.tgt_id;
    rsp_commit_txn = up_rsp_head.txn_id;
    if (rsp_cluster_is_ack) begin
      rsp_commit_target = cl_ack_home;
      rsp_commit_txn = txn_id_t'(cl_ack_dbid);
    end else if (rsp_cluster_is_snoop) begin
      rsp_commit_target = cl_snp_rsp_home;
      rsp_commit_txn = cl_snp_rsp_txn;
    end
    rsp_commit_flit = up_rsp_head;
    rsp_commit_flit.age = '0;
    rsp_commit_flit.tgt_id = rsp_commit_target;
    rsp_commit_flit.src_id = NodeId;
    rsp_commit_flit.txn_id = rsp_commit_txn;
    rsp_commit_flit.hdr_par = up_rsp_head.hdr_par ^ parity_delta7(
        up_rsp_head.tgt_id, rsp_commit_target) ^ parity_delta7(up_rsp_head.src_id, NodeId) ^
        parity_delta10(up_rsp_head.txn_id, rsp_commit_txn);
  end

  // proxy RSP sources
  rsp_flit_t rsp_snoop_proxy_flit;
  rsp_flit_t rsp_isolation_snoop_flit;
  rsp_flit_t rsp_isolation_ack_flit;
  logic snoop_proxy_request;

  always_comb begin
    rsp_snoop_proxy_flit = '0;
    rsp_snoop_proxy_flit.qos = xp_snp_head.qos;
    rsp_snoop_proxy_flit.tgt_id = xp_snp_head.src_id;
    rsp_snoop_proxy_flit.src_id = NodeId;
    rsp_snoop_proxy_flit.txn_id = xp_snp_head.txn_id;
    rsp_snoop_proxy_flit.opcode = RSP_SNP_RESP;
    rsp_snoop_proxy_flit.isolated = isolated_q;
    rsp_snoop_proxy_flit.hdr_par = rsp_hdr_parity(rsp_snoop_proxy_flit);

    rsp_isolation_snoop_flit = '0;
    rsp_isolation_snoop_flit.qos = proxy_snp_rsp_qos;
    rsp_isolation_snoop_flit.tgt_id = proxy_snp_rsp_home;
    rsp_isolation_snoop_flit.src_id = NodeId;
    rsp_isolation_snoop_flit.txn_id = proxy_snp_rsp_txn;
    rsp_isolation_snoop_flit.opcode = proxy_snp_rsp_forwarded ? RSP_SNP_RESP_FWDED : RSP_SNP_RESP;
    rsp_isolation_snoop_flit.fwd_state = proxy_snp_rsp_forwarded ? proxy_snp_rsp_fwd_state : RESP_I;
    rsp_isolation_snoop_flit.isolated = 1'b1;
    rsp_isolation_snoop_flit.hdr_par = rsp_hdr_parity(rsp_isolation_snoop_flit);

    rsp_isolation_ack_flit = '0;
    rsp_isolation_ack_flit.qos = proxy_ack_qos;
    rsp_isolation_ack_flit.tgt_id = proxy_ack_home;
    rsp_isolation_ack_flit.src_id = NodeId;
    rsp_isolation_ack_flit.txn_id = txn_id_t'(proxy_ack_dbid);
    rsp_isolation_ack_flit.opcode = RSP_COMP_ACK;
    rsp_isolation_ack_flit.isolated = 1'b1;
    rsp_isolation_ack_flit.hdr_par = rsp_hdr_parity(rsp_isolation_ack_flit);
  end

  logic [3:0] rsp_source_request;
  logic [3:0] rsp_source_grant;
  logic rsp_source_go;

  assign snoop_proxy_request = xp_snp_valid && !forwarding;
  assign rsp_source_request = {
    proxy_ack_valid, proxy_snp_rsp_valid, snoop_proxy_request, up_rsp_valid && !isolated_q
  };
  assign rsp_source_go = xp_rsp_available && (|rsp_source_request);

  lse_arb_rr #(
      .Requesters(4)
  ) u_rsp_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rsp_source_request),
      .grant  (rsp_source_grant),
      .advance(rsp_source_go)
  );

  assign cl_ack_valid = rsp_source_go && rsp_source_grant[0] && rsp_cluster_is_ack;
  assign cl_snp_rsp_valid = rsp_source_go && rsp_source_grant[0] && rsp_cluster_is_snoop;
  assign up_rsp_pop = (rsp_source_go && rsp_source_grant[0]) || (isolated_q && up_rsp_valid);
  assign proxy_snp_rsp_sent = rsp_source_go && rsp_source_grant[2];
  assign proxy_ack_sent = rsp_source_go && rsp_source_grant[3];
  assign xp_rsp_load = rsp_source_go;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_xp_rsp <= '0;
    end else begin
      cp_xp_rsp.valid <= rsp_source_go;
      if (rsp_source_go) begin
        unique case (1'b1)
          rsp_source_grant[0]: cp_xp_rsp.flit <= rsp_commit_flit;
          rsp_source_grant[1]: cp_xp_rsp.flit <= rsp_snoop_proxy_flit;
          rsp_source_grant[2]: cp_xp_rsp.flit <= rsp_isolation_snoop_flit;
          default: cp_xp_rsp.flit <= rsp_isolation_ack_flit;
        endcase
      end
    end
  end

  // DAT: CLUSTER TO FABRIC
  logic dat_cluster_is_write;
  logic dat_cluster_is_snoop;
  logic dat_cluster_is_forward;
  dat_flit_t dat_rewritten_flit;
  dat_check_t dat_commit_check;
  node_id_t dat_commit_target;
  txn_id_t dat_commit_txn;
  dbid_t dat_commit_dbid;
  node_id_t dat_commit_home;
  logic dat_hdr_bad;

  assign dat_cluster_is_write = up_dat_head.opcode inside {DAT_COPY_BACK_WR_DATA,
      DAT_NON_COPY_BACK_WR_DATA, DAT_NCB_WR_DATA_COMP_ACK, DAT_WRITE_DATA_CANCEL};
  assign dat_cluster_is_snoop = up_dat_head.opcode inside {DAT_SNP_RESP_DATA,
      DAT_SNP_RESP_DATA_PTL, DAT_SNP_RESP_DATA_FWDED};
  assign dat_cluster_is_forward = up_dat_head.opcode == DAT_COMP_DATA;
  assign dat_hdr_bad = up_dat_head.hdr_par != dat_hdr_parity(up_dat_head);

  always_comb begin
    dat_commit_target = up_dat_head.tgt_id;
    dat_commit_txn = up_dat_head.txn_id;
    dat_commit_dbid = up_dat_head.dbid;
    dat_commit_home = up_dat_head.home_nid;
    if (dat_cluster_is_write) begin
      dat_commit_target = cl_write_home;
      dat_commit_txn = txn_id_t'(cl_write_dbid);
    end else if (dat_cluster_is_snoop) begin
      dat_commit_target = cl_snp_data_home;
      dat_commit_txn = cl_snp_data_txn;
    end else if (dat_cluster_is_forward) begin
      dat_commit_target = cl_fwd_nid;
      dat_commit_txn = cl_fwd_fwd_txn;
      dat_commit_dbid = dbid_t'(cl_fwd_txn);
      dat_commit_home = cl_fwd_home;
    end
    dat_rewritten_flit = up_dat_head;
    dat_rewritten_flit.age = '0;
    dat_rewritten_flit.tgt_id = dat_commit_target;
    dat_rewritten_flit.src_id = NodeId;
    dat_rewritten_flit.txn_id = dat_commit_txn;
    dat_rewritten_flit.dbid = dat_commit_dbid;
    dat_rewritten_flit.home_nid = dat_commit_home;
    dat_rewritten_flit.hdr_par = up_dat_head.hdr_par ^ parity_delta7(
        up_dat_head.tgt_id, dat_commit_target) ^ parity_delta7(up_dat_head.src_id, NodeId) ^
        parity_delta10(up_dat_head.txn_id, dat_commit_txn) ^ parity_delta10(
        up_dat_head.dbid, dat_commit_dbid) ^ parity_delta7(up_dat_head.home_nid, dat_commit_home);
  end

  assign dat_commit_check = check_dat_data(dat_rewritten_flit);

  // proxy DAT sources, every granule poisoned
  dat_flit_t dat_snoop_proxy_flit;
  dat_flit_t dat_write_proxy_flit;

  always_comb begin
    dat_snoop_proxy_flit = '0;
    dat_snoop_proxy_flit.qos = proxy_snp_data_qos;
    dat_snoop_proxy_flit.src_id = NodeId;
    dat_snoop_proxy_flit.data_id = proxy_snp_data_data_id;
    dat_snoop_proxy_flit.opcode = proxy_snp_data_opcode;
    dat_snoop_proxy_flit.resp = proxy_snp_data_resp;
    dat_snoop_proxy_flit.byte_en = '1;
    dat_snoop_proxy_flit.poison = '1;
    if (proxy_snp_data_to_home) begin
      dat_snoop_proxy_flit.tgt_id = proxy_snp_data_home;
      dat_snoop_proxy_flit.txn_id = proxy_snp_data_txn;
    end else begin
      dat_snoop_proxy_flit.tgt_id = proxy_snp_data_fwd_nid;
      dat_snoop_proxy_flit.txn_id = proxy_snp_data_fwd_txn;
      dat_snoop_proxy_flit.dbid = dbid_t'(proxy_snp_data_txn);
      dat_snoop_proxy_flit.home_nid = proxy_snp_data_home;
      dat_snoop_proxy_flit.comp_ack_req = 1'b1;
    end
    dat_snoop_proxy_flit.hdr_par = dat_hdr_parity(dat_snoop_proxy_flit);

    dat_write_proxy_flit = '0;
    dat_write_proxy_flit.qos = proxy_write_qos;
    dat_write_proxy_flit.tgt_id = proxy_write_home;
    dat_write_proxy_flit.src_id = NodeId;
    dat_write_proxy_flit.txn_id = txn_id_t'(proxy_write_dbid);
    dat_write_proxy_flit.opcode = proxy_write_copyback ? DAT_COPY_BACK_WR_DATA :
        DAT_NON_COPY_BACK_WR_DATA;
    dat_write_proxy_flit.resp = proxy_write_copyback ? RESP_UD_PD : RESP_I;
    dat_write_proxy_flit.data_id = proxy_write_data_id;
    dat_write_proxy_flit.byte_en = '1;
    dat_write_proxy_flit.poison = '1;
    dat_write_proxy_flit.hdr_par = dat_hdr_parity(dat_write_proxy_flit);
  end

  logic dat_cluster_go;
  logic dat_snoop_proxy_go;
  logic dat_write_proxy_go;

  assign dat_cluster_go = xp_dat_available && !isolated_q && up_dat_valid;
  assign dat_snoop_proxy_go = xp_dat_available && proxy_snp_data_valid;
  assign dat_write_proxy_go = xp_dat_available && !dat_snoop_proxy_go && proxy_write_valid;

  assign cl_write_valid = dat_cluster_go && dat_cluster_is_write;
  assign cl_snp_data_valid = dat_cluster_go && dat_cluster_is_snoop;
  assign cl_fwd_valid = dat_cluster_go && dat_cluster_is_forward;
  assign up_dat_pop = dat_cluster_go || (isolated_q && up_dat_valid);
  assign proxy_snp_data_sent = dat_snoop_proxy_go;
  assign proxy_write_sent = dat_write_proxy_go;
  assign xp_dat_load = dat_cluster_go || dat_snoop_proxy_go || dat_write_proxy_go;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_xp_dat <= '0;
    end else begin
      cp_xp_dat.valid <= xp_dat_load;
      if (dat_cluster_go) cp_xp_dat.flit <= dat_commit_check.flit;
      else if (dat_snoop_proxy_go) cp_xp_dat.flit <= dat_snoop_proxy_flit;
      else if (dat_write_proxy_go) cp_xp_dat.flit <= dat_write_proxy_flit;
    end
  end

  // RSP: FABRIC TO CLUSTER
  logic xp_rsp_is_request;
  logic xp_rsp_is_grant;
  logic xp_rsp_deliver;
  logic xp_rsp_absorb;
  logic xp_rsp_hdr_bad;
  rsp_flit_t xp_rsp_out_flit;
  txn_id_t xp_rsp_new_txn;
  dbid_t xp_rsp_new_dbid;
  logic xp_rsp_new_ack;
  logic grant_blocked;
  logic [7:0] retries_waiting_q;

  assign xp_rsp_is_request = xp_rsp_head.opcode inside {RSP_COMP, RSP_COMP_DBID_RESP,
      RSP_DBID_RESP, RSP_RETRY_ACK, RSP_READ_RECEIPT};
  assign xp_rsp_is_grant = xp_rsp_head.opcode == RSP_PCRD_GRANT;
  assign xp_rsp_hdr_bad = xp_rsp_head.hdr_par != rsp_hdr_parity(xp_rsp_head);

  // a grant with no slot waits while the previous one is still being returned
  assign grant_blocked = xp_rsp_is_grant && !grant_slot_ready && req_grant_return_q;
  assign xp_rsp_deliver = xp_rsp_valid && !isolated_q && !grant_blocked && down_rsp_ready;
  assign xp_rsp_absorb = xp_rsp_valid && isolated_q && !grant_blocked;
  assign xp_rsp_pop = xp_rsp_deliver || xp_rsp_absorb;
  assign xp_rsp_update = xp_rsp_pop && xp_rsp_is_request;
  assign grant_add = xp_rsp_pop && xp_rsp_is_grant && grant_slot_ready;
  assign down_rsp_spend = xp_rsp_deliver || (down_rsp_return && !xp_rsp_deliver);

  // A completion asks for a CompAck when the home asks or the request did, so
  // the cluster sees the same rule the request table applies.
  always_comb begin
    xp_rsp_new_txn  = xp_rsp_head.txn_id;
    xp_rsp_new_dbid = xp_rsp_head.dbid;
    xp_rsp_new_ack  = xp_rsp_head.comp_ack_req;
    if (xp_rsp_is_request) begin
      xp_rsp_new_txn  = xp_rsp_lookup_txn;
      xp_rsp_new_dbid = dbid_t'(xp_rsp_head.txn_id[ReqIndexWidth-1:0]);
    end
    if (xp_rsp_head.opcode inside {RSP_COMP, RSP_COMP_DBID_RESP}) begin
      xp_rsp_new_ack = xp_rsp_head.comp_ack_req || xp_rsp_lookup_exp_ack;
    end
    xp_rsp_out_flit = xp_rsp_head;
    xp_rsp_out_flit.txn_id = xp_rsp_new_txn;
    xp_rsp_out_flit.dbid = xp_rsp_new_dbid;
    xp_rsp_out_flit.comp_ack_req = xp_rsp_new_ack;
    xp_rsp_out_flit.hdr_par = xp_rsp_head.hdr_par ^ parity_delta10(
        xp_rsp_head.txn_id, xp_rsp_new_txn) ^ parity_delta10(xp_rsp_head.dbid, xp_rsp_new_dbid) ^
        (xp_rsp_head.comp_ack_req ^ xp_rsp_new_ack);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_grant_return_q <= 1'b0;
      req_grant_return_home_q <= '0;
      req_grant_return_class_q <= '0;
      retries_waiting_q <= '0;
    end else begin
      if (xp_rsp_pop && xp_rsp_is_grant && !grant_slot_ready) begin
        req_grant_return_q <= 1'b1;
        req_grant_return_home_q <= xp_rsp_head.src_id;
        req_grant_return_class_q <= xp_rsp_head.pcrd_type;
      end else if (req_return_go) begin
        req_grant_return_q <= 1'b0;
      end
      if (xp_rsp_pop && xp_rsp_head.opcode == RSP_RETRY_ACK && retries_waiting_q != '1) begin
        retries_waiting_q <= retries_waiting_q + 1'b1;
      end else if (xp_rsp_pop && xp_rsp_is_grant && retries_waiting_q != '0) begin
        retries_waiting_q <= retries_waiting_q - 1'b1;
      end
    end
  end

  rsp_flit_t rsp_lcrd_flit;

  always_comb begin
    rsp_lcrd_flit = '0;
    rsp_lcrd_flit.src_id = NodeId;
    rsp_lcrd_flit.tgt_id = NodeId;
    rsp_lcrd_flit.opcode = RSP_LCRD_RETURN;
    rsp_lcrd_flit.hdr_par = rsp_hdr_parity(rsp_lcrd_flit);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_cl_rsp <= '0;
    end else begin
      cp_cl_rsp.valid <= down_rsp_spend;
      if (xp_rsp_deliver) cp_cl_rsp.flit <= xp_rsp_out_flit;
      else if (down_rsp_return) cp_cl_rsp.flit <= rsp_lcrd_flit;
    end
  end

  // DAT: FABRIC TO CLUSTER
  logic xp_dat_is_comp_data;
  logic xp_dat_deliver;
  logic xp_dat_absorb;
  logic xp_dat_hdr_bad;
  dat_flit_t xp_dat_rewritten_flit;
  dat_check_t xp_dat_check;
  txn_id_t xp_dat_new_txn;
  dbid_t xp_dat_new_dbid;
  logic xp_dat_new_ack;

  assign xp_dat_is_comp_data = xp_dat_head.opcode == DAT_COMP_DATA;
  assign xp_dat_hdr_bad = xp_dat_head.hdr_par != dat_hdr_parity(xp_dat_head);
  assign xp_dat_deliver = xp_dat_valid && !isolated_q && down_dat_ready;
  assign xp_dat_absorb = xp_dat_valid && isolated_q;
  assign xp_dat_pop = xp_dat_deliver || xp_dat_absorb;
  assign xp_dat_update = xp_dat_pop && xp_dat_is_comp_data;
  assign down_dat_spend = xp_dat_deliver || (down_dat_return && !xp_dat_deliver);

  // A forwarded CompData carries the owner's comp_ack_req, which it sets without
  // knowing the request. Only the home's bit and the request's ExpCompAck count.
  assign xp_dat_home_ack = xp_dat_head.comp_ack_req && (xp_dat_head.src_id == xp_dat_head.home_nid);

  always_comb begin
    xp_dat_new_txn  = xp_dat_head.txn_id;
    xp_dat_new_dbid = xp_dat_head.dbid;
    xp_dat_new_ack  = xp_dat_head.comp_ack_req;
    if (xp_dat_is_comp_data) begin
      xp_dat_new_txn  = xp_dat_lookup_txn;
      xp_dat_new_dbid = dbid_t'(xp_dat_head.txn_id[ReqIndexWidth-1:0]);
      xp_dat_new_ack  = xp_dat_home_ack || xp_dat_lookup_exp_ack;
    end
    xp_dat_rewritten_flit = xp_dat_head;
    xp_dat_rewritten_flit.txn_id = xp_dat_new_txn;
    xp_dat_rewritten_flit.dbid = xp_dat_new_dbid;
    xp_dat_rewritten_flit.comp_ack_req = xp_dat_new_ack;
    xp_dat_rewritten_flit.hdr_par = xp_dat_head.hdr_par ^ parity_delta10(
        xp_dat_head.txn_id, xp_dat_new_txn) ^ parity_delta10(xp_dat_head.dbid, xp_dat_new_dbid) ^
        (xp_dat_head.comp_ack_req ^ xp_dat_new_ack);
  end

  assign xp_dat_check = check_dat_data(xp_dat_rewritten_flit);

  dat_flit_t dat_lcrd_flit;

  always_comb begin
    dat_lcrd_flit = '0;
    dat_lcrd_flit.src_id = NodeId;
    dat_lcrd_flit.tgt_id = NodeId;
    dat_lcrd_flit.opcode = DAT_LCRD_RETURN;
    dat_lcrd_flit.hdr_par = dat_hdr_parity(dat_lcrd_flit);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_cl_dat <= '0;
    end else begin
      cp_cl_dat.valid <= down_dat_spend;
      if (xp_dat_deliver) cp_cl_dat.flit <= xp_dat_check.flit;
      else if (down_dat_return) cp_cl_dat.flit <= dat_lcrd_flit;
    end
  end

  // SNP: FABRIC TO CLUSTER
  logic xp_snp_forward;
  logic xp_snp_hdr_bad;
  snp_flit_t xp_snp_out_flit;
  snp_flit_t snp_lcrd_flit;

  assign xp_snp_hdr_bad = xp_snp_head.hdr_par != snp_hdr_parity(xp_snp_head);
  assign xp_snp_forward = xp_snp_valid && forwarding && snp_alloc_ready && down_snp_ready;
  assign snp_alloc_valid = xp_snp_forward;
  assign xp_snp_pop = xp_snp_forward || (rsp_source_go && rsp_source_grant[1]);
  assign down_snp_spend = xp_snp_forward || (down_snp_return && !xp_snp_forward);

  always_comb begin
    xp_snp_out_flit = xp_snp_head;
    xp_snp_out_flit.txn_id = txn_id_t'(snp_alloc_index);
    xp_snp_out_flit.hdr_par = xp_snp_head.hdr_par ^
        parity_delta10(xp_snp_head.txn_id, txn_id_t'(snp_alloc_index));

    snp_lcrd_flit = '0;
    snp_lcrd_flit.src_id = NodeId;
    snp_lcrd_flit.tgt_id = NodeId;
    snp_lcrd_flit.opcode = SNP_LCRD_RETURN;
    snp_lcrd_flit.hdr_par = snp_hdr_parity(snp_lcrd_flit);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_cl_snp <= '0;
    end else begin
      cp_cl_snp.valid <= down_snp_spend;
      if (xp_snp_forward) cp_cl_snp.flit <= xp_snp_out_flit;
      else if (down_snp_return) cp_cl_snp.flit <= snp_lcrd_flit;
    end
  end

  // LINK
  assign nothing_owed = req_empty && snp_empty && grants_unused == '0 &&
      retries_waiting_q == '0 && domain_state_q == DOMAIN_OUT && !xp_rsp_valid && !xp_dat_valid;

  lse_cp_link #(
      .ReqDepth  (UpReqDepth),
      .RspDepth  (UpRspDepth),
      .DatDepth  (UpDatDepth),
      .ReqEntries(ReqEntries)
  ) u_link (
      .clk                  (clk),
      .rst_n                (rst_n),
      .noc_ready            (noc_ready),
      .isolated             (isolated_q),
      .cl_cp_rst_n          (cl_cp_rst_n),
      .cl_cp_up_active_req  (cl_cp_up_active_req),
      .cp_cl_up_active_ack  (cp_cl_up_active_ack),
      .cp_cl_down_active_req(cp_cl_down_active_req),
      .cl_cp_down_active_ack(cl_cp_down_active_ack),
      .up_req_arrive        (up_req_arrive),
      .up_rsp_arrive        (up_rsp_arrive),
      .up_dat_arrive        (up_dat_arrive),
      .up_req_fill          (up_req_fill),
      .up_rsp_fill          (up_rsp_fill),
      .up_dat_fill          (up_dat_fill),
      .req_table_busy       (req_busy),
      .cp_cl_req_crd        (cp_cl_req_crd),
      .cp_cl_rsp_crd        (cp_cl_rsp_crd),
      .cp_cl_dat_crd        (cp_cl_dat_crd),
      .up_req_held          (up_req_held),
      .up_rsp_held          (up_rsp_held),
      .up_dat_held          (up_dat_held),
      .cl_cp_rsp_crd        (cl_cp_rsp_crd),
      .cl_cp_dat_crd        (cl_cp_dat_crd),
      .cl_cp_snp_crd        (cl_cp_snp_crd),
      .down_rsp_spend       (down_rsp_spend),
      .down_dat_spend       (down_dat_spend),
      .down_snp_spend       (down_snp_spend),
      .down_rsp_ready       (down_rsp_ready),
      .down_dat_ready       (down_dat_ready),
      .down_snp_ready       (down_snp_ready),
      .down_rsp_return      (down_rsp_return),
      .down_dat_return      (down_dat_return),
      .down_snp_return      (down_snp_return),
      .domain_out           (domain_state_q == DOMAIN_OUT),
      .nothing_owed         (nothing_owed),
      .up_state             (up_state),
      .down_state           (down_state),
      .link_drop            (link_drop)
  );

  // COHERENCY DOMAIN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      domain_state_q <= DOMAIN_OUT;
    end else if (isolated_q || link_drop) begin
      domain_state_q <= DOMAIN_OUT;
    end else begin
      case (domain_state_q)
        DOMAIN_OUT: begin
          if (cl_cp_syscoreq && up_state == LINK_RUN && down_state == LINK_RUN) begin
            domain_state_q <= DOMAIN_ENTER;
          end
        end
        DOMAIN_ENTER: domain_state_q <= DOMAIN_IN;
        DOMAIN_IN: if (!cl_cp_syscoreq) domain_state_q <= DOMAIN_EXIT;
        DOMAIN_EXIT: if (snp_empty) domain_state_q <= DOMAIN_OUT;
        default: domain_state_q <= DOMAIN_OUT;
      endcase
    end
  end

  // forwarding opens one cycle ahead of the acknowledge and closes with the request
  assign forwarding = !isolated_q && domain_state_q inside {DOMAIN_ENTER, DOMAIN_IN};
  assign cp_cl_syscoack = domain_state_q inside {DOMAIN_IN, DOMAIN_EXIT};
  assign cp_mn_in_domain = forwarding;

  // ISOLATION
  cp_time_t stall_count_q;
  logic delivery_stalled;
  logic stall_expired;
  logic isolate;
  logic timeout_cause_q;
  logic drop_cause_q;
  logic reset_seen_q;
  logic clear_allowed;

  // A cluster that stops taking flits would back up the mesh, so a delivery
  // held up for the timeout isolates the cluster too.
  assign delivery_stalled = !isolated_q &&
      ((xp_rsp_valid && !grant_blocked && !xp_rsp_deliver) || (xp_dat_valid && !xp_dat_deliver) ||
       (xp_snp_valid && forwarding && snp_alloc_ready && !down_snp_ready));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stall_count_q <= '0;
    else if (delivery_stalled) stall_count_q <= stall_count_q + 1'b1;
    else stall_count_q <= '0;
  end

  assign stall_expired = delivery_stalled && timeout != '0 && stall_count_q == timeout;
  assign isolate = !isolated_q &&
      (link_drop || req_expired || snp_expired || grant_expired || stall_expired);

  assign clear_allowed = isolated_q && reset_seen_q && !hn_cp_purge_busy && req_empty &&
      snp_empty && grants_unused == '0 && retries_waiting_q == '0 && !req_grant_return_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isolated_q <= 1'b0;
      timeout_cause_q <= 1'b0;
      drop_cause_q <= 1'b0;
      reset_seen_q <= 1'b0;
    end else if (isolate) begin
      isolated_q <= 1'b1;
      timeout_cause_q <= !link_drop;
      drop_cause_q <= link_drop;
      reset_seen_q <= !cl_cp_rst_n;
    end else if (isolated_q) begin
      if (!cl_cp_rst_n) reset_seen_q <= 1'b1;
      if (isolation_clear && clear_allowed) begin
        isolated_q   <= 1'b0;
        reset_seen_q <= 1'b0;
      end
    end
  end

  assign cp_hn_isolate = isolated_q;

  // CONFIGURATION AND ERRORS
  err_event_t [ErrSources-1:0] unit_page_err;
  logic [7:0] isolation_status;

  always_comb begin
    unit_page_err = '0;
    unit_page_err[0].valid = (up_req_pop && !isolated_q && req_hdr_bad) ||
        (up_rsp_pop && !isolated_q && rsp_hdr_bad) || (up_dat_pop && !isolated_q && dat_hdr_bad) ||
        (xp_rsp_pop && xp_rsp_hdr_bad) || (xp_dat_pop && xp_dat_hdr_bad) ||
        (xp_snp_pop && xp_snp_hdr_bad);
    unit_page_err[0].err_class = ERR_UNCONTAINABLE;
    unit_page_err[0].addr = up_req_head.addr;
    unit_page_err[0].addr_valid = up_req_pop && !isolated_q && req_hdr_bad;
    unit_page_err[1].valid = (dat_cluster_go && dat_commit_check.bad_data) ||
        (xp_dat_pop && xp_dat_check.bad_data);
    unit_page_err[1].err_class = ERR_DEFERRED;
    unit_page_err[2].valid = isolate;
    unit_page_err[2].err_class = ERR_UNCORRECTED;
    unit_page_err[2].syndrome = 16'({
      stall_expired, grant_expired, snp_expired, req_expired, link_drop
    });
  end

  assign isolation_status = {
    clear_allowed,
    grants_unused != '0 || retries_waiting_q != '0,
    !req_empty,
    hn_cp_purge_busy,
    reset_seen_q,
    drop_cause_q,
    timeout_cause_q,
    isolated_q
  };

  lse_cfg_page #(
      .NodeType  (NODE_CLUSTER),
      .NodeId    (NodeId),
      .ErrSources(ErrSources)
  ) u_page (
      .clk          (clk),
      .rst_n        (rst_n),
      .xp_dev_cfg   (xp_cp_cfg),
      .dev_xp_cfg   (cp_xp_cfg),
      .page_unit_cfg(page_unit_cfg),
      .unit_page_cfg(unit_page_cfg),
      .unit_page_err(unit_page_err),
      .page_misc_irq(cp_misc_irq)
  );

  lse_cp_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .page_unit_cfg   (page_unit_cfg),
      .unit_page_cfg   (unit_page_cfg),
      .cfg_sam         (cfg_sam),
      .sam_cfg         (sam_cfg),
      .timeout         (timeout),
      .isolation_clear (isolation_clear),
      .isolation_status(isolation_status),
      .req_busy        (7'(req_busy)),
      .snp_busy        (6'(snp_busy)),
      .grants_unused   (grants_unused),
      .retries_waiting (retries_waiting_q),
      .up_state        (up_state),
      .down_state      (down_state),
      .domain_state    (domain_state_q)
  );

endmodule
