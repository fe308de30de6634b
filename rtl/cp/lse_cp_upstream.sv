// Owed-response tables, request path and egress of the cluster port.
module lse_cp_upstream
  import lse_pkg::*;
  import lse_cp_pkg::*;
#(
    parameter node_id_t               NodeId     = '0,
    parameter int unsigned            Slices     = 2,
    parameter logic        [7:0][6:0] SliceIds   = '0,
    parameter node_id_t               MiscId     = '0,
    parameter node_id_t               IoHomeId   = '0,
    parameter int unsigned            ReqEntries = 64,
    parameter int unsigned            SnpEntries = 32
) (
    input  logic                                clk,
    input  logic                                rst_n,
    output req_chan_t                           cp_xp_req,
    output rsp_chan_t                           cp_xp_rsp,
    output dat_chan_t                           cp_xp_dat,
    input  cp_time_t                            now,
    input  cp_time_t                            timeout,
    input  logic                                isolated,
    input  logic                                forwarding,
    input  logic                                xp_req_available,
    input  logic                                xp_rsp_available,
    input  logic                                xp_dat_available,
    input  logic                                up_req_valid,
    input  logic                                up_rsp_valid,
    input  logic                                up_dat_valid,
    input  req_flit_t                           up_req_head,
    input  rsp_flit_t                           up_rsp_head,
    input  dat_flit_t                           up_dat_head,
    output logic                                up_req_pop,
    output logic                                up_rsp_pop,
    output logic                                up_dat_pop,
    input  logic                                xp_snp_valid,
    // the tables read a few fields of the fabric flits
    /* verilator lint_off UNUSEDSIGNAL */
    input  rsp_flit_t                           xp_rsp_head,
    input  dat_flit_t                           xp_dat_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input  snp_flit_t                           xp_snp_head,
    output logic       [  $clog2(SnpEntries):0] snp_busy,
    output logic                                xp_req_load,
    output logic                                xp_rsp_load,
    output logic                                xp_dat_load,
    output logic       [  $clog2(ReqEntries):0] req_busy,
    output logic                                req_empty,
    output logic                                req_expired,
    input  logic                                xp_rsp_update,
    output txn_id_t                             xp_rsp_lookup_txn,
    input  logic                                xp_dat_update,
    output txn_id_t                             xp_dat_lookup_txn,
    output logic                                xp_rsp_lookup_exp_ack,
    output logic                                xp_dat_lookup_exp_ack,
    input  logic                                xp_dat_home_ack,
    output logic                                snp_alloc_ready,
    output logic       [$clog2(SnpEntries)-1:0] snp_alloc_index,
    input  logic                                snp_alloc_valid,
    output logic                                snp_empty,
    output logic                                snp_expired,
    input  logic                                grant_add,
    output logic                                grant_tracked,
    output logic                                grants_held,
    output logic       [   GrantCountWidth-1:0] grants_unused,
    output logic                                grant_expired,
    input  cfg_req_t                            cfg_sam,
    output cfg_rsp_t                            sam_cfg,
    input  logic                                grant_return_valid,
    input  node_id_t                            grant_return_home,
    input  pcrd_type_t                          grant_return_class,
    output logic                                req_return_go,
    output logic                                req_hdr_bad,
    output logic                                rsp_hdr_bad,
    output logic                                dat_hdr_bad,
    output logic                                dat_bad_data,
    output logic                                snoop_proxy_pop
);

  localparam int unsigned ReqIndexWidth = $clog2(ReqEntries);
  localparam int unsigned SnpIndexWidth = $clog2(SnpEntries);

  typedef logic [ReqIndexWidth-1:0] req_index_t;

  // TABLES
  logic req_alloc_ready;
  req_index_t req_alloc_index;
  logic req_alloc_valid;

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

  req_class_t req_class;

  lse_cp_req_table #(
      .Entries(ReqEntries)
  ) u_req_table (
      .clk                 (clk),
      .rst_n               (rst_n),
      .now                 (now),
      .timeout             (timeout),
      .isolated            (isolated),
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
      .now                (now),
      .timeout            (timeout),
      .isolated           (isolated),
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

  logic grant_use;
  node_id_t grant_use_home;
  logic proxy_grant_valid;
  node_id_t proxy_grant_home;
  pcrd_type_t proxy_grant_class;
  logic proxy_grant_sent;

  lse_cp_grant_table #(
      .Slices  (Slices),
      .SliceIds(SliceIds),
      .MiscId  (MiscId),
      .IoHomeId(IoHomeId)
  ) u_grant_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .timeout      (timeout),
      .isolated     (isolated),
      .grant_valid  (grant_add),
      .grant_home   (xp_rsp_head.src_id),
      .grant_class  (xp_rsp_head.pcrd_type),
      .grant_tracked(grant_tracked),
      .use_valid    (grant_use),
      .use_home     (grant_use_home),
      .use_class    (up_req_head.pcrd_type),
      .proxy_valid  (proxy_grant_valid),
      .proxy_home   (proxy_grant_home),
      .proxy_class  (proxy_grant_class),
      .proxy_sent   (proxy_grant_sent),
      .held         (grants_held),
      .total        (grants_unused),
      .expired      (grant_expired)
  );

  // REQ: CLUSTER TO FABRIC

  lse_cp_req_path #(
      .NodeId    (NodeId),
      .Slices    (Slices),
      .SliceIds  (SliceIds),
      .MiscId    (MiscId),
      .IoHomeId  (IoHomeId),
      .ReqEntries(ReqEntries)
  ) u_req_path (
      .clk               (clk),
      .rst_n             (rst_n),
      .isolated          (isolated),
      .cfg_sam           (cfg_sam),
      .sam_cfg           (sam_cfg),
      .up_req_valid      (up_req_valid),
      .up_req_head       (up_req_head),
      .up_req_pop        (up_req_pop),
      .req_hdr_bad       (req_hdr_bad),
      .req_alloc_ready   (req_alloc_ready),
      .req_alloc_index   (req_alloc_index),
      .req_alloc_valid   (req_alloc_valid),
      .req_class         (req_class),
      .grant_return_valid(grant_return_valid),
      .grant_return_home (grant_return_home),
      .grant_return_class(grant_return_class),
      .req_return_go     (req_return_go),
      .proxy_grant_valid (proxy_grant_valid),
      .proxy_grant_home  (proxy_grant_home),
      .proxy_grant_class (proxy_grant_class),
      .proxy_grant_sent  (proxy_grant_sent),
      .grant_use         (grant_use),
      .grant_use_home    (grant_use_home),
      .xp_req_available  (xp_req_available),
      .xp_req_load       (xp_req_load),
      .cp_xp_req         (cp_xp_req)
  );

  // RSP AND DAT: CLUSTER TO FABRIC

  lse_cp_egress #(
      .NodeId(NodeId)
  ) u_egress (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .isolated               (isolated),
      .forwarding             (forwarding),
      .up_rsp_valid           (up_rsp_valid),
      .up_rsp_head            (up_rsp_head),
      .up_rsp_pop             (up_rsp_pop),
      .rsp_hdr_bad            (rsp_hdr_bad),
      .cl_ack_valid           (cl_ack_valid),
      .cl_ack_home            (cl_ack_home),
      .cl_ack_dbid            (cl_ack_dbid),
      .cl_snp_rsp_valid       (cl_snp_rsp_valid),
      .cl_snp_rsp_home        (cl_snp_rsp_home),
      .cl_snp_rsp_txn         (cl_snp_rsp_txn),
      .xp_snp_valid           (xp_snp_valid),
      .xp_snp_head            (xp_snp_head),
      .snoop_proxy_pop        (snoop_proxy_pop),
      .proxy_ack_valid        (proxy_ack_valid),
      .proxy_ack_home         (proxy_ack_home),
      .proxy_ack_dbid         (proxy_ack_dbid),
      .proxy_ack_qos          (proxy_ack_qos),
      .proxy_ack_sent         (proxy_ack_sent),
      .proxy_snp_rsp_valid    (proxy_snp_rsp_valid),
      .proxy_snp_rsp_home     (proxy_snp_rsp_home),
      .proxy_snp_rsp_txn      (proxy_snp_rsp_txn),
      .proxy_snp_rsp_qos      (proxy_snp_rsp_qos),
      .proxy_snp_rsp_forwarded(proxy_snp_rsp_forwarded),
      .proxy_snp_rsp_fwd_state(proxy_snp_rsp_fwd_state),
      .proxy_snp_rsp_sent     (proxy_snp_rsp_sent),
      .up_dat_valid           (up_dat_valid),
      .up_dat_head            (up_dat_head),
      .up_dat_pop             (up_dat_pop),
      .dat_hdr_bad            (dat_hdr_bad),
      .dat_bad_data           (dat_bad_data),
      .cl_write_valid         (cl_write_valid),
      .cl_write_home          (cl_write_home),
      .cl_write_dbid          (cl_write_dbid),
      .cl_snp_data_valid      (cl_snp_data_valid),
      .cl_snp_data_home       (cl_snp_data_home),
      .cl_snp_data_txn        (cl_snp_data_txn),
      .cl_fwd_valid           (cl_fwd_valid),
      .cl_fwd_home            (cl_fwd_home),
      .cl_fwd_txn             (cl_fwd_txn),
      .cl_fwd_nid             (cl_fwd_nid),
      .cl_fwd_fwd_txn         (cl_fwd_fwd_txn),
      .proxy_snp_data_valid   (proxy_snp_data_valid),
      .proxy_snp_data_to_home (proxy_snp_data_to_home),
      .proxy_snp_data_data_id (proxy_snp_data_data_id),
      .proxy_snp_data_opcode  (proxy_snp_data_opcode),
      .proxy_snp_data_resp    (proxy_snp_data_resp),
      .proxy_snp_data_home    (proxy_snp_data_home),
      .proxy_snp_data_txn     (proxy_snp_data_txn),
      .proxy_snp_data_fwd_nid (proxy_snp_data_fwd_nid),
      .proxy_snp_data_fwd_txn (proxy_snp_data_fwd_txn),
      .proxy_snp_data_qos     (proxy_snp_data_qos),
      .proxy_snp_data_sent    (proxy_snp_data_sent),
      .proxy_write_valid      (proxy_write_valid),
      .proxy_write_home       (proxy_write_home),
      .proxy_write_dbid       (proxy_write_dbid),
      .proxy_write_qos        (proxy_write_qos),
      .proxy_write_copyback   (proxy_write_copyback),
      .proxy_write_data_id    (proxy_write_data_id),
      .proxy_write_sent       (proxy_write_sent),
      .xp_rsp_available       (xp_rsp_available),
      .xp_dat_available       (xp_dat_available),
      .xp_rsp_load            (xp_rsp_load),
      .xp_dat_load            (xp_dat_load),
      .cp_xp_rsp              (cp_xp_rsp),
      .cp_xp_dat              (cp_xp_dat)
  );

endmodule
