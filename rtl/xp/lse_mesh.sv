// Mesh of crosspoints with the configuration ring in index order.
module lse_mesh #(
    parameter int unsigned Dim = 2,
    parameter logic [15:0][3:0] DevPresent = '0,
    localparam int unsigned Xps = Dim * Dim
) (
    input logic clk,
    input logic rst_n,

    input  lse_pkg::req_chan_t [Xps-1:0][3:0] dev_xp_req,
    output logic               [Xps-1:0][3:0] xp_dev_req_crd,
    output lse_pkg::req_chan_t [Xps-1:0][3:0] xp_dev_req,
    input  logic               [Xps-1:0][3:0] dev_xp_req_crd,
    input  lse_pkg::rsp_chan_t [Xps-1:0][3:0] dev_xp_rsp,
    output logic               [Xps-1:0][3:0] xp_dev_rsp_crd,
    output lse_pkg::rsp_chan_t [Xps-1:0][3:0] xp_dev_rsp,
    input  logic               [Xps-1:0][3:0] dev_xp_rsp_crd,
    input  lse_pkg::snp_chan_t [Xps-1:0][3:0] dev_xp_snp,
    output logic               [Xps-1:0][3:0] xp_dev_snp_crd,
    output lse_pkg::snp_chan_t [Xps-1:0][3:0] xp_dev_snp,
    input  logic               [Xps-1:0][3:0] dev_xp_snp_crd,
    input  lse_pkg::dat_chan_t [Xps-1:0][3:0] dev_xp_dat,
    output logic               [Xps-1:0][3:0] xp_dev_dat_crd,
    output lse_pkg::dat_chan_t [Xps-1:0][3:0] xp_dev_dat,
    input  logic               [Xps-1:0][3:0] dev_xp_dat_crd,

    input  lse_pkg::cfg_flit_t mn_mesh_cfg,
    output lse_pkg::cfg_flit_t mesh_mn_cfg,

    output lse_pkg::cfg_req_t [Xps-1:0][3:0] xp_dev_cfg,
    input  lse_pkg::cfg_rsp_t [Xps-1:0][3:0] dev_xp_cfg,

    output lse_pkg::ras_irq_t [Xps-1:0] xp_misc_irq
);
  import lse_pkg::*;

  // MESH LINKS
  req_chan_t [Xps-1:0][3:0] xp_mesh_req;
  logic      [Xps-1:0][3:0] xp_mesh_req_crd;
  req_chan_t [Xps-1:0][3:0] mesh_xp_req;
  logic      [Xps-1:0][3:0] mesh_xp_req_crd;
  rsp_chan_t [Xps-1:0][3:0] xp_mesh_rsp;
  logic      [Xps-1:0][3:0] xp_mesh_rsp_crd;
  rsp_chan_t [Xps-1:0][3:0] mesh_xp_rsp;
  logic      [Xps-1:0][3:0] mesh_xp_rsp_crd;
  snp_chan_t [Xps-1:0][3:0] xp_mesh_snp;
  logic      [Xps-1:0][3:0] xp_mesh_snp_crd;
  snp_chan_t [Xps-1:0][3:0] mesh_xp_snp;
  logic      [Xps-1:0][3:0] mesh_xp_snp_crd;
  dat_chan_t [Xps-1:0][3:0] xp_mesh_dat;
  logic      [Xps-1:0][3:0] xp_mesh_dat_crd;
  dat_chan_t [Xps-1:0][3:0] mesh_xp_dat;
  logic      [Xps-1:0][3:0] mesh_xp_dat_crd;

  // RING
  cfg_flit_t [  Xps:0]      ring;

  assign ring[0] = mn_mesh_cfg;
  assign mesh_mn_cfg = ring[Xps];

  for (genvar i = 0; i < Xps; i++) begin : g_xp
    localparam int unsigned X = i % Dim;
    localparam int unsigned Y = i / Dim;
    localparam bit Corner = (X == 0 || X == Dim - 1) && (Y == 0 || Y == Dim - 1);
    localparam int unsigned DevPorts = Corner ? 4 : 2;
    localparam logic [3:0] PortMask = Corner ? 4'b1111 : 4'b0011;
    // neighbour index per direction (north, east, south, west), -1 at the edge
    localparam int Neighbour[4] = '{
        (Y + 1 < Dim) ? int'(i + Dim) : -1,
        (X + 1 < Dim) ? int'(i + 1) : -1,
        (Y > 0) ? int'(i - Dim) : -1,
        (X > 0) ? int'(i - 1) : -1
    };

    // pages of device ports 0 to 3 of this crosspoint
    localparam logic [3:0][7:0] DevPages = {
      dev_page(make_node_id(X, Y, 3)),
      dev_page(make_node_id(X, Y, 2)),
      dev_page(make_node_id(X, Y, 1)),
      dev_page(make_node_id(X, Y, 0))
    };

    for (genvar d = 0; d < 4; d++) begin : g_dir
      if (Neighbour[d] >= 0) begin : g_req_link
        assign mesh_xp_req[i][d] = xp_mesh_req[Neighbour[d]][(d+2)%4];
        assign mesh_xp_req_crd[i][d] = xp_mesh_req_crd[Neighbour[d]][(d+2)%4];
      end else begin : g_req_edge
        assign mesh_xp_req[i][d] = '0;
        assign mesh_xp_req_crd[i][d] = 1'b0;
      end
      if (Neighbour[d] >= 0) begin : g_rsp_link
        assign mesh_xp_rsp[i][d] = xp_mesh_rsp[Neighbour[d]][(d+2)%4];
        assign mesh_xp_rsp_crd[i][d] = xp_mesh_rsp_crd[Neighbour[d]][(d+2)%4];
      end else begin : g_rsp_edge
        assign mesh_xp_rsp[i][d] = '0;
        assign mesh_xp_rsp_crd[i][d] = 1'b0;
      end
      if (Neighbour[d] >= 0) begin : g_snp_link
        assign mesh_xp_snp[i][d] = xp_mesh_snp[Neighbour[d]][(d+2)%4];
        assign mesh_xp_snp_crd[i][d] = xp_mesh_snp_crd[Neighbour[d]][(d+2)%4];
      end else begin : g_snp_edge
        assign mesh_xp_snp[i][d] = '0;
        assign mesh_xp_snp_crd[i][d] = 1'b0;
      end
      if (Neighbour[d] >= 0) begin : g_dat_link
        assign mesh_xp_dat[i][d] = xp_mesh_dat[Neighbour[d]][(d+2)%4];
        assign mesh_xp_dat_crd[i][d] = xp_mesh_dat_crd[Neighbour[d]][(d+2)%4];
      end else begin : g_dat_edge
        assign mesh_xp_dat[i][d] = '0;
        assign mesh_xp_dat_crd[i][d] = 1'b0;
      end
    end

    lse_xp #(
        .X(X),
        .Y(Y),
        .Dim(Dim),
        .DevPorts(DevPorts),
        .DevPresent(DevPresent[i] & PortMask),
        .DevPages(DevPages)
    ) u_xp (
        .clk(clk),
        .rst_n(rst_n),
        .mesh_xp_req(mesh_xp_req[i]),
        .xp_mesh_req_crd(xp_mesh_req_crd[i]),
        .xp_mesh_req(xp_mesh_req[i]),
        .mesh_xp_req_crd(mesh_xp_req_crd[i]),
        .mesh_xp_rsp(mesh_xp_rsp[i]),
        .xp_mesh_rsp_crd(xp_mesh_rsp_crd[i]),
        .xp_mesh_rsp(xp_mesh_rsp[i]),
        .mesh_xp_rsp_crd(mesh_xp_rsp_crd[i]),
        .mesh_xp_snp(mesh_xp_snp[i]),
        .xp_mesh_snp_crd(xp_mesh_snp_crd[i]),
        .xp_mesh_snp(xp_mesh_snp[i]),
        .mesh_xp_snp_crd(mesh_xp_snp_crd[i]),
        .mesh_xp_dat(mesh_xp_dat[i]),
        .xp_mesh_dat_crd(xp_mesh_dat_crd[i]),
        .xp_mesh_dat(xp_mesh_dat[i]),
        .mesh_xp_dat_crd(mesh_xp_dat_crd[i]),
        .dev_xp_req(dev_xp_req[i][DevPorts-1:0]),
        .xp_dev_req_crd(xp_dev_req_crd[i][DevPorts-1:0]),
        .xp_dev_req(xp_dev_req[i][DevPorts-1:0]),
        .dev_xp_req_crd(dev_xp_req_crd[i][DevPorts-1:0]),
        .dev_xp_rsp(dev_xp_rsp[i][DevPorts-1:0]),
        .xp_dev_rsp_crd(xp_dev_rsp_crd[i][DevPorts-1:0]),
        .xp_dev_rsp(xp_dev_rsp[i][DevPorts-1:0]),
        .dev_xp_rsp_crd(dev_xp_rsp_crd[i][DevPorts-1:0]),
        .dev_xp_snp(dev_xp_snp[i][DevPorts-1:0]),
        .xp_dev_snp_crd(xp_dev_snp_crd[i][DevPorts-1:0]),
        .xp_dev_snp(xp_dev_snp[i][DevPorts-1:0]),
        .dev_xp_snp_crd(dev_xp_snp_crd[i][DevPorts-1:0]),
        .dev_xp_dat(dev_xp_dat[i][DevPorts-1:0]),
        .xp_dev_dat_crd(xp_dev_dat_crd[i][DevPorts-1:0]),
        .xp_dev_dat(xp_dev_dat[i][DevPorts-1:0]),
        .dev_xp_dat_crd(dev_xp_dat_crd[i][DevPorts-1:0]),
        .ring_xp_cfg(ring[i]),
        .xp_ring_cfg(ring[i+1]),
        .xp_dev_cfg(xp_dev_cfg[i][DevPorts-1:0]),
        .dev_xp_cfg(dev_xp_cfg[i][DevPorts-1:0]),
        .xp_misc_irq(xp_misc_irq[i])
    );

    // ports 2 and 3 exist only at corners
    if (!Corner) begin : g_unused_ports
      assign xp_dev_req_crd[i][3:2] = '0;
      assign xp_dev_req[i][3:2] = '0;
      assign xp_dev_rsp_crd[i][3:2] = '0;
      assign xp_dev_rsp[i][3:2] = '0;
      assign xp_dev_snp_crd[i][3:2] = '0;
      assign xp_dev_snp[i][3:2] = '0;
      assign xp_dev_dat_crd[i][3:2] = '0;
      assign xp_dev_dat[i][3:2] = '0;
      assign xp_dev_cfg[i][3:2] = '0;
    end
  end

endmodule
