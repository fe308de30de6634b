// One crosspoint with legal random traffic on all four channels.
module formal_sva_xp #(
    parameter int unsigned X = 0,
    parameter int unsigned Y = 0,
    parameter int unsigned Dim = 2,
    parameter int unsigned DevPorts = 4,
    parameter logic [3:0] DevPresent = 4'b0111,
    localparam int unsigned Ports = 4 + DevPorts
) (
    input logic       clk,
    input logic       rst_n,
    input logic       live,
    input logic [7:0] send_rate,
    input logic [7:0] drain_rate
);

  lse_pkg::req_chan_t [3:0] mesh_xp_req;
  logic [3:0] xp_mesh_req_crd;
  lse_pkg::req_chan_t [3:0] xp_mesh_req;
  logic [3:0] mesh_xp_req_crd;
  lse_pkg::req_chan_t [DevPorts-1:0] dev_xp_req;
  logic [DevPorts-1:0] xp_dev_req_crd;
  lse_pkg::req_chan_t [DevPorts-1:0] xp_dev_req;
  logic [DevPorts-1:0] dev_xp_req_crd;
  lse_pkg::rsp_chan_t [3:0] mesh_xp_rsp;
  logic [3:0] xp_mesh_rsp_crd;
  lse_pkg::rsp_chan_t [3:0] xp_mesh_rsp;
  logic [3:0] mesh_xp_rsp_crd;
  lse_pkg::rsp_chan_t [DevPorts-1:0] dev_xp_rsp;
  logic [DevPorts-1:0] xp_dev_rsp_crd;
  lse_pkg::rsp_chan_t [DevPorts-1:0] xp_dev_rsp;
  logic [DevPorts-1:0] dev_xp_rsp_crd;
  lse_pkg::snp_chan_t [3:0] mesh_xp_snp;
  logic [3:0] xp_mesh_snp_crd;
  lse_pkg::snp_chan_t [3:0] xp_mesh_snp;
  logic [3:0] mesh_xp_snp_crd;
  lse_pkg::snp_chan_t [DevPorts-1:0] dev_xp_snp;
  logic [DevPorts-1:0] xp_dev_snp_crd;
  lse_pkg::snp_chan_t [DevPorts-1:0] xp_dev_snp;
  logic [DevPorts-1:0] dev_xp_snp_crd;
  lse_pkg::dat_chan_t [3:0] mesh_xp_dat;
  logic [3:0] xp_mesh_dat_crd;
  lse_pkg::dat_chan_t [3:0] xp_mesh_dat;
  logic [3:0] mesh_xp_dat_crd;
  lse_pkg::dat_chan_t [DevPorts-1:0] dev_xp_dat;
  logic [DevPorts-1:0] xp_dev_dat_crd;
  lse_pkg::dat_chan_t [DevPorts-1:0] xp_dev_dat;
  logic [DevPorts-1:0] dev_xp_dat_crd;

  lse_pkg::cfg_flit_t xp_ring_cfg;
  lse_pkg::cfg_req_t [DevPorts-1:0] xp_dev_cfg;
  lse_pkg::ras_irq_t xp_misc_irq;

  lse_xp #(
      .X(X),
      .Y(Y),
      .Dim(Dim),
      .DevPorts(DevPorts),
      .DevPresent(DevPresent),
      .DevPages('0)
  ) u_xp (
      .clk(clk),
      .rst_n(rst_n),
      .mesh_xp_req(mesh_xp_req),
      .xp_mesh_req_crd(xp_mesh_req_crd),
      .xp_mesh_req(xp_mesh_req),
      .mesh_xp_req_crd(mesh_xp_req_crd),
      .dev_xp_req(dev_xp_req),
      .xp_dev_req_crd(xp_dev_req_crd),
      .xp_dev_req(xp_dev_req),
      .dev_xp_req_crd(dev_xp_req_crd),
      .mesh_xp_rsp(mesh_xp_rsp),
      .xp_mesh_rsp_crd(xp_mesh_rsp_crd),
      .xp_mesh_rsp(xp_mesh_rsp),
      .mesh_xp_rsp_crd(mesh_xp_rsp_crd),
      .dev_xp_rsp(dev_xp_rsp),
      .xp_dev_rsp_crd(xp_dev_rsp_crd),
      .xp_dev_rsp(xp_dev_rsp),
      .dev_xp_rsp_crd(dev_xp_rsp_crd),
      .mesh_xp_snp(mesh_xp_snp),
      .xp_mesh_snp_crd(xp_mesh_snp_crd),
      .xp_mesh_snp(xp_mesh_snp),
      .mesh_xp_snp_crd(mesh_xp_snp_crd),
      .dev_xp_snp(dev_xp_snp),
      .xp_dev_snp_crd(xp_dev_snp_crd),
      .xp_dev_snp(xp_dev_snp),
      .dev_xp_snp_crd(dev_xp_snp_crd),
      .mesh_xp_dat(mesh_xp_dat),
      .xp_mesh_dat_crd(xp_mesh_dat_crd),
      .xp_mesh_dat(xp_mesh_dat),
      .mesh_xp_dat_crd(mesh_xp_dat_crd),
      .dev_xp_dat(dev_xp_dat),
      .xp_dev_dat_crd(xp_dev_dat_crd),
      .xp_dev_dat(xp_dev_dat),
      .dev_xp_dat_crd(dev_xp_dat_crd),
      .ring_xp_cfg('0),
      .xp_ring_cfg(xp_ring_cfg),
      .xp_dev_cfg(xp_dev_cfg),
      .dev_xp_cfg('0),
      .xp_misc_irq(xp_misc_irq)
  );

  // REQ CHANNEL
  logic [Ports-1:0]                            req_in_valid;
  logic [Ports-1:0][lse_pkg::ReqFlitWidth-1:0] req_in_flit;
  logic [Ports-1:0]                            req_in_crd;
  logic [Ports-1:0]                            req_out_valid;
  logic [Ports-1:0][lse_pkg::ReqFlitWidth-1:0] req_out_flit;
  logic [Ports-1:0]                            req_out_crd;

  for (genvar d = 0; d < 4; d++) begin : g_req_mesh
    assign mesh_xp_req[d] = {req_in_valid[d], req_in_flit[d]};
    assign req_in_crd[d] = xp_mesh_req_crd[d];
    assign req_out_valid[d] = xp_mesh_req[d].valid;
    assign req_out_flit[d] = xp_mesh_req[d].flit;
    assign mesh_xp_req_crd[d] = req_out_crd[d];
  end

  for (genvar p = 0; p < DevPorts; p++) begin : g_req_dev
    assign dev_xp_req[p] = {req_in_valid[4+p], req_in_flit[4+p]};
    assign req_in_crd[4+p] = xp_dev_req_crd[p];
    assign req_out_valid[4+p] = xp_dev_req[p].valid;
    assign req_out_flit[4+p] = xp_dev_req[p].flit;
    assign dev_xp_req_crd[p] = req_out_crd[4+p];
  end

  formal_sva_traffic #(
      .Width(lse_pkg::ReqFlitWidth),
      .IsData(1'b0),
      .X(X),
      .Y(Y),
      .Dim(Dim),
      .DevPorts(DevPorts),
      .DevPresent(DevPresent)
  ) u_req_traffic (
      .clk(clk),
      .rst_n(rst_n),
      .live(live),
      .send_rate(send_rate),
      .drain_rate(drain_rate),
      .in_valid(req_in_valid),
      .in_flit(req_in_flit),
      .in_crd(req_in_crd),
      .out_valid(req_out_valid),
      .out_flit(req_out_flit),
      .out_crd(req_out_crd)
  );

  // RSP CHANNEL
  logic [Ports-1:0]                            rsp_in_valid;
  logic [Ports-1:0][lse_pkg::RspFlitWidth-1:0] rsp_in_flit;
  logic [Ports-1:0]                            rsp_in_crd;
  logic [Ports-1:0]                            rsp_out_valid;
  logic [Ports-1:0][lse_pkg::RspFlitWidth-1:0] rsp_out_flit;
  logic [Ports-1:0]                            rsp_out_crd;

  for (genvar d = 0; d < 4; d++) begin : g_rsp_mesh
    assign mesh_xp_rsp[d] = {rsp_in_valid[d], rsp_in_flit[d]};
    assign rsp_in_crd[d] = xp_mesh_rsp_crd[d];
    assign rsp_out_valid[d] = xp_mesh_rsp[d].valid;
    assign rsp_out_flit[d] = xp_mesh_rsp[d].flit;
    assign mesh_xp_rsp_crd[d] = rsp_out_crd[d];
  end

  for (genvar p = 0; p < DevPorts; p++) begin : g_rsp_dev
    assign dev_xp_rsp[p] = {rsp_in_valid[4+p], rsp_in_flit[4+p]};
    assign rsp_in_crd[4+p] = xp_dev_rsp_crd[p];
    assign rsp_out_valid[4+p] = xp_dev_rsp[p].valid;
    assign rsp_out_flit[4+p] = xp_dev_rsp[p].flit;
    assign dev_xp_rsp_crd[p] = rsp_out_crd[4+p];
  end

  formal_sva_traffic #(
      .Width(lse_pkg::RspFlitWidth),
      .IsData(1'b0),
      .X(X),
      .Y(Y),
      .Dim(Dim),
      .DevPorts(DevPorts),
      .DevPresent(DevPresent)
  ) u_rsp_traffic (
      .clk(clk),
      .rst_n(rst_n),
      .live(live),
      .send_rate(send_rate),
      .drain_rate(drain_rate),
      .in_valid(rsp_in_valid),
      .in_flit(rsp_in_flit),
      .in_crd(rsp_in_crd),
      .out_valid(rsp_out_valid),
      .out_flit(rsp_out_flit),
      .out_crd(rsp_out_crd)
  );

  // SNP CHANNEL
  logic [Ports-1:0]                            snp_in_valid;
  logic [Ports-1:0][lse_pkg::SnpFlitWidth-1:0] snp_in_flit;
  logic [Ports-1:0]                            snp_in_crd;
  logic [Ports-1:0]                            snp_out_valid;
  logic [Ports-1:0][lse_pkg::SnpFlitWidth-1:0] snp_out_flit;
  logic [Ports-1:0]                            snp_out_crd;

  for (genvar d = 0; d < 4; d++) begin : g_snp_mesh
    assign mesh_xp_snp[d] = {snp_in_valid[d], snp_in_flit[d]};
    assign snp_in_crd[d] = xp_mesh_snp_crd[d];
    assign snp_out_valid[d] = xp_mesh_snp[d].valid;
    assign snp_out_flit[d] = xp_mesh_snp[d].flit;
    assign mesh_xp_snp_crd[d] = snp_out_crd[d];
  end

  for (genvar p = 0; p < DevPorts; p++) begin : g_snp_dev
    assign dev_xp_snp[p] = {snp_in_valid[4+p], snp_in_flit[4+p]};
    assign snp_in_crd[4+p] = xp_dev_snp_crd[p];
    assign snp_out_valid[4+p] = xp_dev_snp[p].valid;
    assign snp_out_flit[4+p] = xp_dev_snp[p].flit;
    assign dev_xp_snp_crd[p] = snp_out_crd[4+p];
  end

  formal_sva_traffic #(
      .Width(lse_pkg::SnpFlitWidth),
      .IsData(1'b0),
      .X(X),
      .Y(Y),
      .Dim(Dim),
      .DevPorts(DevPorts),
      .DevPresent(DevPresent)
  ) u_snp_traffic (
      .clk(clk),
      .rst_n(rst_n),
      .live(live),
      .send_rate(send_rate),
      .drain_rate(drain_rate),
      .in_valid(snp_in_valid),
      .in_flit(snp_in_flit),
      .in_crd(snp_in_crd),
      .out_valid(snp_out_valid),
      .out_flit(snp_out_flit),
      .out_crd(snp_out_crd)
  );

  // DAT CHANNEL
  logic [Ports-1:0]                            dat_in_valid;
  logic [Ports-1:0][lse_pkg::DatFlitWidth-1:0] dat_in_flit;
  logic [Ports-1:0]                            dat_in_crd;
  logic [Ports-1:0]                            dat_out_valid;
  logic [Ports-1:0][lse_pkg::DatFlitWidth-1:0] dat_out_flit;
  logic [Ports-1:0]                            dat_out_crd;

  for (genvar d = 0; d < 4; d++) begin : g_dat_mesh
    assign mesh_xp_dat[d] = {dat_in_valid[d], dat_in_flit[d]};
    assign dat_in_crd[d] = xp_mesh_dat_crd[d];
    assign dat_out_valid[d] = xp_mesh_dat[d].valid;
    assign dat_out_flit[d] = xp_mesh_dat[d].flit;
    assign mesh_xp_dat_crd[d] = dat_out_crd[d];
  end

  for (genvar p = 0; p < DevPorts; p++) begin : g_dat_dev
    assign dev_xp_dat[p] = {dat_in_valid[4+p], dat_in_flit[4+p]};
    assign dat_in_crd[4+p] = xp_dev_dat_crd[p];
    assign dat_out_valid[4+p] = xp_dev_dat[p].valid;
    assign dat_out_flit[4+p] = xp_dev_dat[p].flit;
    assign dev_xp_dat_crd[p] = dat_out_crd[4+p];
  end

  formal_sva_traffic #(
      .Width(lse_pkg::DatFlitWidth),
      .IsData(1'b1),
      .X(X),
      .Y(Y),
      .Dim(Dim),
      .DevPorts(DevPorts),
      .DevPresent(DevPresent)
  ) u_dat_traffic (
      .clk(clk),
      .rst_n(rst_n),
      .live(live),
      .send_rate(send_rate),
      .drain_rate(drain_rate),
      .in_valid(dat_in_valid),
      .in_flit(dat_in_flit),
      .in_crd(dat_in_crd),
      .out_valid(dat_out_valid),
      .out_flit(dat_out_flit),
      .out_crd(dat_out_crd)
  );

endmodule
