// Direct network of the slice proof: every node reaches every other through one register.
module lse_sys_direct_net #(
    parameter logic [3:0][6:0] NodeIds = '0,
    localparam int unsigned Nodes = 4
) (
    input logic clk,
    input logic rst_n,

    input  lse_pkg::req_chan_t [Nodes-1:0] node_req,
    output logic               [Nodes-1:0] node_req_crd_in,
    output lse_pkg::req_chan_t [Nodes-1:0] net_req,
    input  logic               [Nodes-1:0] net_req_crd_in,
    input  lse_pkg::rsp_chan_t [Nodes-1:0] node_rsp,
    output logic               [Nodes-1:0] node_rsp_crd_in,
    output lse_pkg::rsp_chan_t [Nodes-1:0] net_rsp,
    input  logic               [Nodes-1:0] net_rsp_crd_in,
    input  lse_pkg::snp_chan_t [Nodes-1:0] node_snp,
    output logic               [Nodes-1:0] node_snp_crd_in,
    output lse_pkg::snp_chan_t [Nodes-1:0] net_snp,
    input  logic               [Nodes-1:0] net_snp_crd_in,
    input  lse_pkg::dat_chan_t [Nodes-1:0] node_dat,
    output logic               [Nodes-1:0] node_dat_crd_in,
    output lse_pkg::dat_chan_t [Nodes-1:0] net_dat,
    input  logic               [Nodes-1:0] net_dat_crd_in,

    output logic misrouted
);
  import lse_pkg::*;

  localparam int unsigned ReqTgtLsb = ReqFlitWidth - 1 - AgeWidth - QosWidth - NodeIdWidth;
  localparam int unsigned RspTgtLsb = RspFlitWidth - 1 - AgeWidth - QosWidth - NodeIdWidth;
  localparam int unsigned SnpTgtLsb = SnpFlitWidth - 1 - AgeWidth - QosWidth - NodeIdWidth;
  localparam int unsigned DatTgtLsb = DatFlitWidth - 1 - AgeWidth - QosWidth - NodeIdWidth;

  logic [3:0] channel_misrouted;

  assign misrouted = channel_misrouted != '0;

  // CHANNELS
  logic [Nodes-1:0]                   req_valid;
  logic [Nodes-1:0][ReqFlitWidth-1:0] req_flit;
  logic [Nodes-1:0]                   req_take_valid;
  logic [Nodes-1:0][ReqFlitWidth-1:0] req_take_flit;
  logic [Nodes-1:0]                   rsp_valid;
  logic [Nodes-1:0][RspFlitWidth-1:0] rsp_flit;
  logic [Nodes-1:0]                   rsp_take_valid;
  logic [Nodes-1:0][RspFlitWidth-1:0] rsp_take_flit;
  logic [Nodes-1:0]                   snp_valid;
  logic [Nodes-1:0][SnpFlitWidth-1:0] snp_flit;
  logic [Nodes-1:0]                   snp_take_valid;
  logic [Nodes-1:0][SnpFlitWidth-1:0] snp_take_flit;
  logic [Nodes-1:0]                   dat_valid;
  logic [Nodes-1:0][DatFlitWidth-1:0] dat_flit;
  logic [Nodes-1:0]                   dat_take_valid;
  logic [Nodes-1:0][DatFlitWidth-1:0] dat_take_flit;

  for (genvar n = 0; n < Nodes; n++) begin : g_node
    assign req_valid[n] = node_req[n].valid;
    assign req_flit[n]  = node_req[n].flit;
    assign rsp_valid[n] = node_rsp[n].valid;
    assign rsp_flit[n]  = node_rsp[n].flit;
    assign snp_valid[n] = node_snp[n].valid;
    assign snp_flit[n]  = node_snp[n].flit;
    assign dat_valid[n] = node_dat[n].valid;
    assign dat_flit[n]  = node_dat[n].flit;
    assign net_req[n]   = {req_take_valid[n], req_take_flit[n]};
    assign net_rsp[n]   = {rsp_take_valid[n], rsp_take_flit[n]};
    assign net_snp[n]   = {snp_take_valid[n], snp_take_flit[n]};
    assign net_dat[n]   = {dat_take_valid[n], dat_take_flit[n]};
  end

  lse_sys_direct_chan #(
      .Width  (ReqFlitWidth),
      .TgtLsb (ReqTgtLsb),
      .NodeIds(NodeIds)
  ) u_req (
      .clk       (clk),
      .rst_n     (rst_n),
      .send_valid(req_valid),
      .send_flit (req_flit),
      .send_crd  (node_req_crd_in),
      .take_valid(req_take_valid),
      .take_flit (req_take_flit),
      .take_crd  (net_req_crd_in),
      .misrouted (channel_misrouted[0])
  );

  lse_sys_direct_chan #(
      .Width  (RspFlitWidth),
      .TgtLsb (RspTgtLsb),
      .NodeIds(NodeIds)
  ) u_rsp (
      .clk       (clk),
      .rst_n     (rst_n),
      .send_valid(rsp_valid),
      .send_flit (rsp_flit),
      .send_crd  (node_rsp_crd_in),
      .take_valid(rsp_take_valid),
      .take_flit (rsp_take_flit),
      .take_crd  (net_rsp_crd_in),
      .misrouted (channel_misrouted[1])
  );

  lse_sys_direct_chan #(
      .Width  (SnpFlitWidth),
      .TgtLsb (SnpTgtLsb),
      .NodeIds(NodeIds)
  ) u_snp (
      .clk       (clk),
      .rst_n     (rst_n),
      .send_valid(snp_valid),
      .send_flit (snp_flit),
      .send_crd  (node_snp_crd_in),
      .take_valid(snp_take_valid),
      .take_flit (snp_take_flit),
      .take_crd  (net_snp_crd_in),
      .misrouted (channel_misrouted[2])
  );

  lse_sys_direct_chan #(
      .Width  (DatFlitWidth),
      .TgtLsb (DatTgtLsb),
      .NodeIds(NodeIds)
  ) u_dat (
      .clk       (clk),
      .rst_n     (rst_n),
      .send_valid(dat_valid),
      .send_flit (dat_flit),
      .send_crd  (node_dat_crd_in),
      .take_valid(dat_take_valid),
      .take_flit (dat_take_flit),
      .take_crd  (net_dat_crd_in),
      .misrouted (channel_misrouted[3])
  );

endmodule
