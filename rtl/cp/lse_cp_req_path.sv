// REQ path from the cluster to the fabric.
module lse_cp_req_path
  import lse_pkg::*;
  import lse_cp_pkg::*;
#(
    parameter  node_id_t               NodeId        = '0,
    parameter  int unsigned            Slices        = 2,
    parameter  logic        [7:0][6:0] SliceIds      = '0,
    parameter  node_id_t               MiscId        = '0,
    parameter  node_id_t               IoHomeId      = '0,
    parameter  int unsigned            ReqEntries    = 64,
    localparam int unsigned            ReqIndexWidth = $clog2(ReqEntries)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           isolated,
    // address map registers
    input  cfg_req_t                       cfg_sam,
    output cfg_rsp_t                       sam_cfg,
    // cluster REQ buffer
    input  logic                           up_req_valid,
    input  req_flit_t                      up_req_head,
    output logic                           up_req_pop,
    output logic                           req_hdr_bad,
    // request table
    input  logic                           req_alloc_ready,
    input  logic       [ReqIndexWidth-1:0] req_alloc_index,
    output logic                           req_alloc_valid,
    output req_class_t                     req_class,
    // grants handed back
    input  logic                           grant_return_valid,
    input  node_id_t                       grant_return_home,
    input  pcrd_type_t                     grant_return_class,
    output logic                           req_return_go,
    input  logic                           proxy_grant_valid,
    input  node_id_t                       proxy_grant_home,
    input  pcrd_type_t                     proxy_grant_class,
    output logic                           proxy_grant_sent,
    output logic                           grant_use,
    output node_id_t                       grant_use_home,
    // fabric REQ
    input  logic                           xp_req_available,
    output logic                           xp_req_load,
    output req_chan_t                      cp_xp_req
);

  logic req_is_pcrd_return;
  logic req_cluster_go;
  logic req_proxy_go;
  req_flit_t req_commit_flit;
  req_flit_t req_return_flit;
  node_id_t sam_target;
  node_id_t req_target;
  txn_id_t req_txn;

  // ADDRESS MAP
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

  // COMMITTED FLIT
  assign req_is_pcrd_return = up_req_head.opcode == REQ_PCRD_RETURN;
  assign req_class = classify_request(
      up_req_head.opcode, up_req_head.order, sam_target == IoHomeId
  );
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

  // SOURCE CHOICE
  // A returned grant goes first, then the isolation proxy, then the cluster.
  assign req_return_go = grant_return_valid && xp_req_available;
  assign req_proxy_go = !req_return_go && proxy_grant_valid && xp_req_available;
  assign req_cluster_go = !req_return_go && !req_proxy_go && !isolated && up_req_valid &&
      xp_req_available && (req_is_pcrd_return || req_alloc_ready);

  assign req_alloc_valid = req_cluster_go && !req_is_pcrd_return;
  assign grant_use = req_cluster_go && (req_is_pcrd_return || !up_req_head.allow_retry);
  assign grant_use_home = req_target;
  assign up_req_pop = req_cluster_go || (isolated && up_req_valid);
  assign proxy_grant_sent = req_proxy_go;
  assign xp_req_load = req_return_go || req_proxy_go || req_cluster_go;

  // RETURNED GRANT
  always_comb begin
    req_return_flit = '0;
    req_return_flit.qos = {req_return_go ? grant_return_class : proxy_grant_class, 2'b00};
    req_return_flit.tgt_id = req_return_go ? grant_return_home : proxy_grant_home;
    req_return_flit.src_id = NodeId;
    req_return_flit.opcode = REQ_PCRD_RETURN;
    req_return_flit.pcrd_type = req_return_go ? grant_return_class : proxy_grant_class;
    req_return_flit.hdr_par = req_hdr_parity(req_return_flit);
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_xp_req <= '0;
    end else begin
      cp_xp_req.valid <= xp_req_load;
      if (xp_req_load) cp_xp_req.flit <= req_cluster_go ? req_commit_flit : req_return_flit;
    end
  end

endmodule
