// Assertions for the cluster port.
module lse_cluster_port_chk
  import lse_pkg::*;
  import lse_cp_pkg::*;
#(
    parameter int unsigned ReqEntries = 64,
    parameter int unsigned SnpEntries = 32,
    parameter int unsigned UpReqDepth = 8,
    parameter int unsigned UpRspDepth = 8,
    parameter int unsigned UpDatDepth = 8,
    parameter int unsigned XpSnpDepth = 4
) (
    input logic clk,
    input logic rst_n,

    input logic isolated,
    input logic forwarding,
    input logic link_open,

    input req_chan_t                            cl_cp_req,
    input rsp_chan_t                            cl_cp_rsp,
    input dat_chan_t                            cl_cp_dat,
    input logic                                 up_req_held,
    input logic                                 up_rsp_held,
    input logic                                 up_dat_held,
    input logic      [    CreditCountWidth-1:0] up_req_held_count,
    input logic      [    CreditCountWidth-1:0] up_rsp_held_count,
    input logic      [    CreditCountWidth-1:0] up_dat_held_count,
    input logic      [$clog2(UpReqDepth+1)-1:0] up_req_fill,
    input logic      [$clog2(UpRspDepth+1)-1:0] up_rsp_fill,
    input logic      [$clog2(UpDatDepth+1)-1:0] up_dat_fill,
    input logic                                 cp_cl_req_crd,
    input logic      [    CreditCountWidth-1:0] down_rsp_count,
    input logic      [    CreditCountWidth-1:0] down_dat_count,
    input logic      [    CreditCountWidth-1:0] down_snp_count,
    input logic                                 cl_cp_rsp_crd,
    input logic                                 cl_cp_dat_crd,
    input logic                                 cl_cp_snp_crd,

    input rsp_chan_t cp_cl_rsp,
    input dat_chan_t cp_cl_dat,
    input snp_chan_t cp_cl_snp,
    input logic      down_rsp_ok,  // run with a credit, or deactivating with one to return
    input logic      down_dat_ok,
    input logic      down_snp_ok,

    input req_chan_t cp_xp_req,
    input rsp_chan_t cp_xp_rsp,
    input dat_chan_t cp_xp_dat,
    input logic      xp_req_available,
    input logic      xp_rsp_available,
    input logic      xp_dat_available,

    input logic [$clog2(ReqEntries):0] req_busy,
    input logic [$clog2(SnpEntries):0] snp_busy,
    input logic [$clog2(XpSnpDepth+1)-1:0] snp_granted,
    input logic [$clog2(XpSnpDepth+1)-1:0] xp_snp_fill,

    input logic grant_popped,
    input logic grant_delivered,
    input logic grant_add,
    input logic grant_untracked,
    input logic proxy_grant_valid,
    input logic proxy_grant_held
);

  // CREDITS FROM THE PORT TO THE CLUSTER
  a_up_req_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(up_req_held_count) + 32'(up_req_fill) <= UpReqDepth);

  a_up_rsp_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(up_rsp_held_count) + 32'(up_rsp_fill) <= UpRspDepth);

  a_up_dat_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(up_dat_held_count) + 32'(up_dat_fill) <= UpDatDepth);

  // the cluster never holds a REQ credit it could not get a table entry for
  a_req_reservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(req_busy) + 32'(up_req_held_count) + 32'(up_req_fill) <= ReqEntries);

  a_no_credit_while_closed :
  assert property (@(posedge clk) disable iff (!rst_n) !link_open |=> !cp_cl_req_crd);

  // CREDITS FROM THE CLUSTER
  a_down_rsp_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (down_rsp_count == '1) |-> !cl_cp_rsp_crd);

  a_down_dat_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (down_dat_count == '1) |-> !cl_cp_dat_crd);

  a_down_snp_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (down_snp_count == '1) |-> !cl_cp_snp_crd);

  // CLUSTER KEEPS TO ITS CREDITS
  a_cluster_req_credit :
  assert property (@(posedge clk) disable iff (!rst_n) (link_open && cl_cp_req.valid) |-> up_req_held);

  a_cluster_rsp_credit :
  assert property (@(posedge clk) disable iff (!rst_n) (link_open && cl_cp_rsp.valid) |-> up_rsp_held);

  a_cluster_dat_credit :
  assert property (@(posedge clk) disable iff (!rst_n) (link_open && cl_cp_dat.valid) |-> up_dat_held);

  // NO FLIT WITHOUT A CREDIT
  a_cl_rsp_credit :
  assert property (@(posedge clk) disable iff (!rst_n) cp_cl_rsp.valid |-> $past(down_rsp_ok));

  a_cl_dat_credit :
  assert property (@(posedge clk) disable iff (!rst_n) cp_cl_dat.valid |-> $past(down_dat_ok));

  a_cl_snp_credit :
  assert property (@(posedge clk) disable iff (!rst_n) cp_cl_snp.valid |-> $past(down_snp_ok));

  a_xp_req_credit :
  assert property (@(posedge clk) disable iff (!rst_n) cp_xp_req.valid |-> $past(xp_req_available));

  a_xp_rsp_credit :
  assert property (@(posedge clk) disable iff (!rst_n) cp_xp_rsp.valid |-> $past(xp_rsp_available));

  a_xp_dat_credit :
  assert property (@(posedge clk) disable iff (!rst_n) cp_xp_dat.valid |-> $past(xp_dat_available));

  // TABLES
  a_req_table_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(req_busy) <= ReqEntries);

  a_snp_table_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(snp_busy) + 32'(snp_granted) <= SnpEntries);

  a_snp_granted_covers_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_granted >= xp_snp_fill && 32'(snp_granted) <= XpSnpDepth);

  // GRANTS
  a_grant_kept_or_returned :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_popped |-> grant_add != grant_untracked);

  a_grant_delivered_is_counted :
  assert property (@(posedge clk) disable iff (!rst_n) grant_delivered |-> grant_add);

  a_proxy_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n) proxy_grant_valid |-> proxy_grant_held);

  // DOMAIN AND ISOLATION
  logic forwarding_q;
  logic isolated_q;
  logic snoop_to_cluster;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forwarding_q <= 1'b0;
      isolated_q   <= 1'b0;
    end else begin
      forwarding_q <= forwarding;
      isolated_q   <= isolated;
    end
  end

  assign snoop_to_cluster = cp_cl_snp.valid && cp_cl_snp.flit.opcode != SNP_LCRD_RETURN;

  a_no_snoop_out_of_domain :
  assert property (@(posedge clk) disable iff (!rst_n) snoop_to_cluster |-> forwarding_q);

  a_nothing_to_isolated_cluster :
  assert property (@(posedge clk) disable iff (!rst_n)
      isolated_q |-> !cp_cl_rsp.valid && !cp_cl_dat.valid && !cp_cl_snp.valid);

  a_isolated_closes_link :
  assert property (@(posedge clk) disable iff (!rst_n) isolated |-> !link_open);

endmodule
