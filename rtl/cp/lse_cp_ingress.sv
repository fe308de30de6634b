// RSP, DAT and SNP from the fabric to the cluster.
module lse_cp_ingress
  import lse_pkg::*;
  import lse_cp_pkg::*;
#(
    parameter node_id_t NodeId = '0,
    parameter int unsigned ReqEntries = 64,
    parameter int unsigned SnpEntries = 32,
    localparam int unsigned ReqIndexWidth = $clog2(ReqEntries),
    localparam int unsigned SnpIndexWidth = $clog2(SnpEntries)
) (
    input logic clk,
    input logic rst_n,
    input logic isolated,
    input logic forwarding,

    // RSP
    input  logic             xp_rsp_valid,
    input  rsp_flit_t        xp_rsp_head,
    output logic             xp_rsp_pop,
    output logic             xp_rsp_deliver,
    output logic             xp_rsp_hdr_bad,
    output logic             xp_rsp_update,
    input  txn_id_t          xp_rsp_lookup_txn,
    input  logic             xp_rsp_lookup_exp_ack,
    input  logic             grant_tracked,
    output logic             grant_add,
    output logic             grant_untracked,
    output logic             grant_return_valid,
    output node_id_t         grant_return_home,
    output pcrd_type_t       grant_return_class,
    input  logic             req_return_go,
    output logic       [7:0] retries_waiting,
    input  logic             down_rsp_ready,
    input  logic             down_rsp_return,
    output logic             down_rsp_spend,
    output rsp_chan_t        cp_cl_rsp,

    // DAT
    input  logic      xp_dat_valid,
    input  dat_flit_t xp_dat_head,
    output logic      xp_dat_pop,
    output logic      xp_dat_deliver,
    output logic      xp_dat_hdr_bad,
    output logic      xp_dat_bad_data,
    output logic      xp_dat_update,
    output logic      xp_dat_home_ack,
    input  txn_id_t   xp_dat_lookup_txn,
    input  logic      xp_dat_lookup_exp_ack,
    input  logic      down_dat_ready,
    input  logic      down_dat_return,
    output logic      down_dat_spend,
    output dat_chan_t cp_cl_dat,

    // SNP
    input  logic                          xp_snp_valid,
    input  snp_flit_t                     xp_snp_head,
    output logic                          xp_snp_pop,
    output logic                          xp_snp_hdr_bad,
    input  logic                          snoop_proxy_pop,
    input  logic                          snp_alloc_ready,
    input  logic      [SnpIndexWidth-1:0] snp_alloc_index,
    output logic                          snp_alloc_valid,
    input  logic                          down_snp_ready,
    input  logic                          down_snp_return,
    output logic                          down_snp_spend,
    output snp_chan_t                     cp_cl_snp
);

  // RSP: FABRIC TO CLUSTER
  logic xp_rsp_is_request;
  logic xp_rsp_is_grant;
  logic xp_rsp_absorb;
  rsp_flit_t xp_rsp_out_flit;
  txn_id_t xp_rsp_new_txn;
  dbid_t xp_rsp_new_dbid;
  logic xp_rsp_new_ack;
  logic [7:0] retries_waiting_q;
  logic grant_blocked;
  logic req_grant_return_q;  // grant of no tracked pair, handed straight back
  node_id_t req_grant_return_home_q;
  pcrd_type_t req_grant_return_class_q;

  assign xp_rsp_is_request = xp_rsp_head.opcode inside {RSP_COMP, RSP_COMP_DBID_RESP,
      RSP_DBID_RESP, RSP_RETRY_ACK, RSP_READ_RECEIPT};
  assign xp_rsp_is_grant = xp_rsp_head.opcode == RSP_PCRD_GRANT;
  assign xp_rsp_hdr_bad = xp_rsp_head.hdr_par != rsp_hdr_parity(xp_rsp_head);

  // A grant goes either into the table or back to its sender, never also to
  // the cluster. One of no tracked pair waits while the one before it is
  // still being returned.
  assign grant_untracked = xp_rsp_is_grant && !grant_tracked;
  assign grant_blocked = grant_untracked && req_grant_return_q;
  assign xp_rsp_deliver = xp_rsp_valid && !isolated && !grant_untracked && down_rsp_ready;
  assign xp_rsp_absorb = xp_rsp_valid && (isolated || grant_untracked) && !grant_blocked;
  assign xp_rsp_pop = xp_rsp_deliver || xp_rsp_absorb;
  assign xp_rsp_update = xp_rsp_pop && xp_rsp_is_request;
  assign grant_add = xp_rsp_pop && xp_rsp_is_grant && grant_tracked;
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
      if (xp_rsp_pop && grant_untracked) begin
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

  assign grant_return_valid = req_grant_return_q;
  assign grant_return_home  = req_grant_return_home_q;
  assign grant_return_class = req_grant_return_class_q;
  assign retries_waiting    = retries_waiting_q;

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
  logic xp_dat_absorb;
  dat_flit_t xp_dat_rewritten_flit;
  dat_check_t xp_dat_check;
  txn_id_t xp_dat_new_txn;
  dbid_t xp_dat_new_dbid;
  logic xp_dat_new_ack;

  assign xp_dat_is_comp_data = xp_dat_head.opcode == DAT_COMP_DATA;
  assign xp_dat_hdr_bad = xp_dat_head.hdr_par != dat_hdr_parity(xp_dat_head);
  assign xp_dat_deliver = xp_dat_valid && !isolated && down_dat_ready;
  assign xp_dat_absorb = xp_dat_valid && isolated;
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
  assign xp_dat_bad_data = xp_dat_pop && xp_dat_check.bad_data;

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
  snp_flit_t xp_snp_out_flit;
  snp_flit_t snp_lcrd_flit;

  assign xp_snp_hdr_bad = xp_snp_head.hdr_par != snp_hdr_parity(xp_snp_head);
  assign xp_snp_forward = xp_snp_valid && forwarding && snp_alloc_ready && down_snp_ready;
  assign snp_alloc_valid = xp_snp_forward;
  assign xp_snp_pop = xp_snp_forward || snoop_proxy_pop;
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

endmodule
