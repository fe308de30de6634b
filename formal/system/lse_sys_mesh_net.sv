// The 2x2 mesh carrying the proof's four nodes on ports 0 and 1 of XP (0, 0) and XP (1, 0).
module lse_sys_mesh_net #(
    parameter logic [15:0][3:0] DevPresent = '0,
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
    input  logic               [Nodes-1:0] net_dat_crd_in
);
  import lse_pkg::*;

  localparam int unsigned Dim = 2;
  localparam int unsigned Xps = Dim * Dim;

  req_chan_t [Xps-1:0][3:0] dev_xp_req;
  logic      [Xps-1:0][3:0] xp_dev_req_crd;
  req_chan_t [Xps-1:0][3:0] xp_dev_req;
  logic      [Xps-1:0][3:0] dev_xp_req_crd;
  rsp_chan_t [Xps-1:0][3:0] dev_xp_rsp;
  logic      [Xps-1:0][3:0] xp_dev_rsp_crd;
  rsp_chan_t [Xps-1:0][3:0] xp_dev_rsp;
  logic      [Xps-1:0][3:0] dev_xp_rsp_crd;
  snp_chan_t [Xps-1:0][3:0] dev_xp_snp;
  logic      [Xps-1:0][3:0] xp_dev_snp_crd;
  snp_chan_t [Xps-1:0][3:0] xp_dev_snp;
  logic      [Xps-1:0][3:0] dev_xp_snp_crd;
  dat_chan_t [Xps-1:0][3:0] dev_xp_dat;
  logic      [Xps-1:0][3:0] xp_dev_dat_crd;
  dat_chan_t [Xps-1:0][3:0] xp_dev_dat;
  logic      [Xps-1:0][3:0] dev_xp_dat_crd;
  cfg_flit_t                mesh_mn_cfg;
  cfg_req_t  [Xps-1:0][3:0] xp_dev_cfg;
  ras_irq_t  [Xps-1:0]      xp_misc_irq;

  // NODE PLACES
  // node n sits on port n / 2 of XP n % 2
  always_comb begin
    dev_xp_req = '0;
    dev_xp_rsp = '0;
    dev_xp_snp = '0;
    dev_xp_dat = '0;
    dev_xp_req_crd = '0;
    dev_xp_rsp_crd = '0;
    dev_xp_snp_crd = '0;
    dev_xp_dat_crd = '0;
    for (int unsigned n = 0; n < Nodes; n++) begin
      dev_xp_req[n%2][n/2] = node_req[n];
      dev_xp_rsp[n%2][n/2] = node_rsp[n];
      dev_xp_snp[n%2][n/2] = node_snp[n];
      dev_xp_dat[n%2][n/2] = node_dat[n];
      dev_xp_req_crd[n%2][n/2] = net_req_crd_in[n];
      dev_xp_rsp_crd[n%2][n/2] = net_rsp_crd_in[n];
      dev_xp_snp_crd[n%2][n/2] = net_snp_crd_in[n];
      dev_xp_dat_crd[n%2][n/2] = net_dat_crd_in[n];
      node_req_crd_in[n] = xp_dev_req_crd[n%2][n/2];
      node_rsp_crd_in[n] = xp_dev_rsp_crd[n%2][n/2];
      node_snp_crd_in[n] = xp_dev_snp_crd[n%2][n/2];
      node_dat_crd_in[n] = xp_dev_dat_crd[n%2][n/2];
      net_req[n] = xp_dev_req[n%2][n/2];
      net_rsp[n] = xp_dev_rsp[n%2][n/2];
      net_snp[n] = xp_dev_snp[n%2][n/2];
      net_dat[n] = xp_dev_dat[n%2][n/2];
    end
  end

  lse_mesh #(
      .Dim       (Dim),
      .DevPresent(DevPresent)
  ) u_mesh (
      .clk           (clk),
      .rst_n         (rst_n),
      .dev_xp_req    (dev_xp_req),
      .xp_dev_req_crd(xp_dev_req_crd),
      .xp_dev_req    (xp_dev_req),
      .dev_xp_req_crd(dev_xp_req_crd),
      .dev_xp_rsp    (dev_xp_rsp),
      .xp_dev_rsp_crd(xp_dev_rsp_crd),
      .xp_dev_rsp    (xp_dev_rsp),
      .dev_xp_rsp_crd(dev_xp_rsp_crd),
      .dev_xp_snp    (dev_xp_snp),
      .xp_dev_snp_crd(xp_dev_snp_crd),
      .xp_dev_snp    (xp_dev_snp),
      .dev_xp_snp_crd(dev_xp_snp_crd),
      .dev_xp_dat    (dev_xp_dat),
      .xp_dev_dat_crd(xp_dev_dat_crd),
      .xp_dev_dat    (xp_dev_dat),
      .dev_xp_dat_crd(dev_xp_dat_crd),
      .mn_mesh_cfg   ('0),
      .mesh_mn_cfg   (mesh_mn_cfg),
      .xp_dev_cfg    (xp_dev_cfg),
      .dev_xp_cfg    ('0),
      .xp_misc_irq   (xp_misc_irq)
  );

endmodule
