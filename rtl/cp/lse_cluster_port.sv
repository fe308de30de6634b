// Cluster port with its link layer, address map, owed-response tables and isolation proxy.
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
    parameter node_id_t               IoHomeId     = '0,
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

  typedef logic [ReqIndexWidth-1:0] req_index_t;
  typedef logic [SnpIndexWidth-1:0] snp_index_t;

  // DECLARATIONS
  cp_time_t now;
  cp_time_t timeout;
  logic isolated;
  logic forwarding;
  domain_state_e domain_state;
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

  // BUFFERS AND CREDITS
  logic up_req_arrive;
  logic up_rsp_arrive;
  logic up_dat_arrive;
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
  logic [SnpIndexWidth:0] snp_busy;
  logic xp_req_load;
  logic xp_rsp_load;
  logic xp_dat_load;

  lse_cp_buffers #(
      .UpReqDepth(UpReqDepth),
      .UpRspDepth(UpRspDepth),
      .UpDatDepth(UpDatDepth),
      .XpRspDepth(XpRspDepth),
      .XpDatDepth(XpDatDepth),
      .XpSnpDepth(XpSnpDepth),
      .SnpEntries(SnpEntries)
  ) u_buffers (
      .clk             (clk),
      .rst_n           (rst_n),
      .isolated        (isolated),
      .cl_cp_req       (cl_cp_req),
      .cl_cp_rsp       (cl_cp_rsp),
      .cl_cp_dat       (cl_cp_dat),
      .up_req_held     (up_req_held),
      .up_rsp_held     (up_rsp_held),
      .up_dat_held     (up_dat_held),
      .up_req_arrive   (up_req_arrive),
      .up_rsp_arrive   (up_rsp_arrive),
      .up_dat_arrive   (up_dat_arrive),
      .up_req_valid    (up_req_valid),
      .up_rsp_valid    (up_rsp_valid),
      .up_dat_valid    (up_dat_valid),
      .up_req_head     (up_req_head),
      .up_rsp_head     (up_rsp_head),
      .up_dat_head     (up_dat_head),
      .up_req_pop      (up_req_pop),
      .up_rsp_pop      (up_rsp_pop),
      .up_dat_pop      (up_dat_pop),
      .up_req_fill     (up_req_fill),
      .up_rsp_fill     (up_rsp_fill),
      .up_dat_fill     (up_dat_fill),
      .xp_cp_rsp       (xp_cp_rsp),
      .xp_cp_dat       (xp_cp_dat),
      .xp_cp_snp       (xp_cp_snp),
      .cp_xp_rsp_crd   (cp_xp_rsp_crd),
      .cp_xp_dat_crd   (cp_xp_dat_crd),
      .cp_xp_snp_crd   (cp_xp_snp_crd),
      .xp_rsp_valid    (xp_rsp_valid),
      .xp_dat_valid    (xp_dat_valid),
      .xp_snp_valid    (xp_snp_valid),
      .xp_rsp_head     (xp_rsp_head),
      .xp_dat_head     (xp_dat_head),
      .xp_snp_head     (xp_snp_head),
      .xp_rsp_pop      (xp_rsp_pop),
      .xp_dat_pop      (xp_dat_pop),
      .xp_snp_pop      (xp_snp_pop),
      .xp_snp_fill     (xp_snp_fill),
      .snp_busy        (snp_busy),
      .xp_cp_req_crd   (xp_cp_req_crd),
      .xp_cp_rsp_crd   (xp_cp_rsp_crd),
      .xp_cp_dat_crd   (xp_cp_dat_crd),
      .xp_req_load     (xp_req_load),
      .xp_rsp_load     (xp_rsp_load),
      .xp_dat_load     (xp_dat_load),
      .xp_req_available(xp_req_available),
      .xp_rsp_available(xp_rsp_available),
      .xp_dat_available(xp_dat_available)
  );

  // the port takes no requests from the fabric and sends no snoops
  assign cp_xp_req_crd = 1'b0;
  assign cp_xp_snp = '0;

  // TABLES, REQUESTS AND EGRESS: CLUSTER TO FABRIC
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
  logic snp_alloc_ready;
  snp_index_t snp_alloc_index;
  logic snp_alloc_valid;
  logic snp_empty;
  logic snp_expired;
  logic grant_add;
  logic grant_tracked;
  logic grants_held;
  logic [GrantCountWidth-1:0] grants_unused;
  logic grant_expired;
  cfg_req_t cfg_sam;
  cfg_rsp_t sam_cfg;
  logic grant_return_valid;  // grant of no tracked pair, handed straight back
  node_id_t grant_return_home;
  pcrd_type_t grant_return_class;
  logic req_return_go;
  logic req_hdr_bad;
  logic rsp_hdr_bad;
  logic dat_hdr_bad;
  logic dat_bad_data;
  logic snoop_proxy_pop;

  lse_cp_upstream #(
      .NodeId    (NodeId),
      .Slices    (Slices),
      .SliceIds  (SliceIds),
      .MiscId    (MiscId),
      .IoHomeId  (IoHomeId),
      .ReqEntries(ReqEntries),
      .SnpEntries(SnpEntries)
  ) u_upstream (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cp_xp_req            (cp_xp_req),
      .cp_xp_rsp            (cp_xp_rsp),
      .cp_xp_dat            (cp_xp_dat),
      .now                  (now),
      .timeout              (timeout),
      .isolated             (isolated),
      .forwarding           (forwarding),
      .xp_req_available     (xp_req_available),
      .xp_rsp_available     (xp_rsp_available),
      .xp_dat_available     (xp_dat_available),
      .up_req_valid         (up_req_valid),
      .up_rsp_valid         (up_rsp_valid),
      .up_dat_valid         (up_dat_valid),
      .up_req_head          (up_req_head),
      .up_rsp_head          (up_rsp_head),
      .up_dat_head          (up_dat_head),
      .up_req_pop           (up_req_pop),
      .up_rsp_pop           (up_rsp_pop),
      .up_dat_pop           (up_dat_pop),
      .xp_snp_valid         (xp_snp_valid),
      .xp_rsp_head          (xp_rsp_head),
      .xp_dat_head          (xp_dat_head),
      .xp_snp_head          (xp_snp_head),
      .snp_busy             (snp_busy),
      .xp_req_load          (xp_req_load),
      .xp_rsp_load          (xp_rsp_load),
      .xp_dat_load          (xp_dat_load),
      .req_busy             (req_busy),
      .req_empty            (req_empty),
      .req_expired          (req_expired),
      .xp_rsp_update        (xp_rsp_update),
      .xp_rsp_lookup_txn    (xp_rsp_lookup_txn),
      .xp_dat_update        (xp_dat_update),
      .xp_dat_lookup_txn    (xp_dat_lookup_txn),
      .xp_rsp_lookup_exp_ack(xp_rsp_lookup_exp_ack),
      .xp_dat_lookup_exp_ack(xp_dat_lookup_exp_ack),
      .xp_dat_home_ack      (xp_dat_home_ack),
      .snp_alloc_ready      (snp_alloc_ready),
      .snp_alloc_index      (snp_alloc_index),
      .snp_alloc_valid      (snp_alloc_valid),
      .snp_empty            (snp_empty),
      .snp_expired          (snp_expired),
      .grant_add            (grant_add),
      .grant_tracked        (grant_tracked),
      .grants_held          (grants_held),
      .grants_unused        (grants_unused),
      .grant_expired        (grant_expired),
      .cfg_sam              (cfg_sam),
      .sam_cfg              (sam_cfg),
      .grant_return_valid   (grant_return_valid),
      .grant_return_home    (grant_return_home),
      .grant_return_class   (grant_return_class),
      .req_return_go        (req_return_go),
      .req_hdr_bad          (req_hdr_bad),
      .rsp_hdr_bad          (rsp_hdr_bad),
      .dat_hdr_bad          (dat_hdr_bad),
      .dat_bad_data         (dat_bad_data),
      .snoop_proxy_pop      (snoop_proxy_pop)
  );

  // RSP, DAT AND SNP: FABRIC TO CLUSTER
  logic xp_rsp_deliver;
  logic xp_rsp_hdr_bad;
  logic grant_untracked;
  logic [7:0] retries_waiting;
  logic xp_dat_deliver;
  logic xp_dat_hdr_bad;
  logic xp_dat_bad_data;
  logic xp_snp_hdr_bad;

  lse_cp_ingress #(
      .NodeId    (NodeId),
      .ReqEntries(ReqEntries),
      .SnpEntries(SnpEntries)
  ) u_ingress (
      .clk                  (clk),
      .rst_n                (rst_n),
      .isolated             (isolated),
      .forwarding           (forwarding),
      .xp_rsp_valid         (xp_rsp_valid),
      .xp_rsp_head          (xp_rsp_head),
      .xp_rsp_pop           (xp_rsp_pop),
      .xp_rsp_deliver       (xp_rsp_deliver),
      .xp_rsp_hdr_bad       (xp_rsp_hdr_bad),
      .xp_rsp_update        (xp_rsp_update),
      .xp_rsp_lookup_txn    (xp_rsp_lookup_txn),
      .xp_rsp_lookup_exp_ack(xp_rsp_lookup_exp_ack),
      .grant_tracked        (grant_tracked),
      .grant_add            (grant_add),
      .grant_untracked      (grant_untracked),
      .grant_return_valid   (grant_return_valid),
      .grant_return_home    (grant_return_home),
      .grant_return_class   (grant_return_class),
      .req_return_go        (req_return_go),
      .retries_waiting      (retries_waiting),
      .down_rsp_ready       (down_rsp_ready),
      .down_rsp_return      (down_rsp_return),
      .down_rsp_spend       (down_rsp_spend),
      .cp_cl_rsp            (cp_cl_rsp),
      .xp_dat_valid         (xp_dat_valid),
      .xp_dat_head          (xp_dat_head),
      .xp_dat_pop           (xp_dat_pop),
      .xp_dat_deliver       (xp_dat_deliver),
      .xp_dat_hdr_bad       (xp_dat_hdr_bad),
      .xp_dat_bad_data      (xp_dat_bad_data),
      .xp_dat_update        (xp_dat_update),
      .xp_dat_home_ack      (xp_dat_home_ack),
      .xp_dat_lookup_txn    (xp_dat_lookup_txn),
      .xp_dat_lookup_exp_ack(xp_dat_lookup_exp_ack),
      .down_dat_ready       (down_dat_ready),
      .down_dat_return      (down_dat_return),
      .down_dat_spend       (down_dat_spend),
      .cp_cl_dat            (cp_cl_dat),
      .xp_snp_valid         (xp_snp_valid),
      .xp_snp_head          (xp_snp_head),
      .xp_snp_pop           (xp_snp_pop),
      .xp_snp_hdr_bad       (xp_snp_hdr_bad),
      .snoop_proxy_pop      (snoop_proxy_pop),
      .snp_alloc_ready      (snp_alloc_ready),
      .snp_alloc_index      (snp_alloc_index),
      .snp_alloc_valid      (snp_alloc_valid),
      .down_snp_ready       (down_snp_ready),
      .down_snp_return      (down_snp_return),
      .down_snp_spend       (down_snp_spend),
      .cp_cl_snp            (cp_cl_snp)
  );

  // LINK
  assign nothing_owed = req_empty && snp_empty && !grants_held &&
      retries_waiting == '0 && domain_state == DOMAIN_OUT && !xp_rsp_valid && !xp_dat_valid;

  lse_cp_link #(
      .ReqDepth  (UpReqDepth),
      .RspDepth  (UpRspDepth),
      .DatDepth  (UpDatDepth),
      .ReqEntries(ReqEntries)
  ) u_link (
      .clk                  (clk),
      .rst_n                (rst_n),
      .noc_ready            (noc_ready),
      .isolated             (isolated),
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
      .domain_out           (domain_state == DOMAIN_OUT),
      .nothing_owed         (nothing_owed),
      .up_state             (up_state),
      .down_state           (down_state),
      .link_drop            (link_drop)
  );

  // DOMAIN, ISOLATION AND CONFIGURATION
  lse_cp_control #(
      .NodeId    (NodeId),
      .ReqEntries(ReqEntries),
      .SnpEntries(SnpEntries)
  ) u_control (
      .clk               (clk),
      .rst_n             (rst_n),
      .now               (now),
      .timeout           (timeout),
      .cl_cp_rst_n       (cl_cp_rst_n),
      .cl_cp_syscoreq    (cl_cp_syscoreq),
      .cp_cl_syscoack    (cp_cl_syscoack),
      .cp_hn_isolate     (cp_hn_isolate),
      .hn_cp_purge_busy  (hn_cp_purge_busy),
      .cp_mn_in_domain   (cp_mn_in_domain),
      .isolated          (isolated),
      .forwarding        (forwarding),
      .domain_state      (domain_state),
      .up_state          (up_state),
      .down_state        (down_state),
      .link_drop         (link_drop),
      .req_empty         (req_empty),
      .req_expired       (req_expired),
      .req_busy          (req_busy),
      .snp_empty         (snp_empty),
      .snp_expired       (snp_expired),
      .snp_busy          (snp_busy),
      .grant_expired     (grant_expired),
      .grants_held       (grants_held),
      .grants_unused     (grants_unused),
      .retries_waiting   (retries_waiting),
      .grant_return_valid(grant_return_valid),
      .xp_rsp_valid      (xp_rsp_valid),
      .xp_rsp_deliver    (xp_rsp_deliver),
      .grant_untracked   (grant_untracked),
      .xp_dat_valid      (xp_dat_valid),
      .xp_dat_deliver    (xp_dat_deliver),
      .xp_snp_valid      (xp_snp_valid),
      .snp_alloc_ready   (snp_alloc_ready),
      .down_snp_ready    (down_snp_ready),
      .up_req_pop        (up_req_pop),
      .req_hdr_bad       (req_hdr_bad),
      .req_opcode        (up_req_head.opcode),
      .req_addr          (up_req_head.addr),
      .up_rsp_pop        (up_rsp_pop),
      .rsp_hdr_bad       (rsp_hdr_bad),
      .up_dat_pop        (up_dat_pop),
      .dat_hdr_bad       (dat_hdr_bad),
      .dat_bad_data      (dat_bad_data),
      .xp_rsp_pop        (xp_rsp_pop),
      .xp_rsp_hdr_bad    (xp_rsp_hdr_bad),
      .xp_dat_pop        (xp_dat_pop),
      .xp_dat_hdr_bad    (xp_dat_hdr_bad),
      .xp_dat_bad_data   (xp_dat_bad_data),
      .xp_snp_pop        (xp_snp_pop),
      .xp_snp_hdr_bad    (xp_snp_hdr_bad),
      .xp_cp_cfg         (xp_cp_cfg),
      .cp_xp_cfg         (cp_xp_cfg),
      .cp_misc_irq       (cp_misc_irq),
      .cfg_sam           (cfg_sam),
      .sam_cfg           (sam_cfg)
  );

endmodule
