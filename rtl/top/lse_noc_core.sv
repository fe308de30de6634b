// Fabric core shared by both builds.
module lse_noc_core #(
    parameter lse_pkg::build_e Build = lse_pkg::BUILD_SMALL,
    localparam int unsigned Clusters = lse_pkg::num_clusters(Build),
    localparam int unsigned MemPorts = lse_pkg::num_mem_ports(Build),
    localparam int unsigned IoPorts = lse_pkg::IoBridges * lse_pkg::IoBridgeAxiPorts
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    output logic                                           noc_ready,
    // cluster links
    input  logic               [             Clusters-1:0] cl_noc_rst_n,
    input  lse_pkg::req_chan_t [             Clusters-1:0] cl_noc_req,
    input  lse_pkg::rsp_chan_t [             Clusters-1:0] cl_noc_rsp,
    input  lse_pkg::dat_chan_t [             Clusters-1:0] cl_noc_dat,
    output logic               [             Clusters-1:0] noc_cl_req_crd,
    output logic               [             Clusters-1:0] noc_cl_rsp_crd,
    output logic               [             Clusters-1:0] noc_cl_dat_crd,
    output lse_pkg::rsp_chan_t [             Clusters-1:0] noc_cl_rsp,
    output lse_pkg::dat_chan_t [             Clusters-1:0] noc_cl_dat,
    output lse_pkg::snp_chan_t [             Clusters-1:0] noc_cl_snp,
    input  logic               [             Clusters-1:0] cl_noc_rsp_crd,
    input  logic               [             Clusters-1:0] cl_noc_dat_crd,
    input  logic               [             Clusters-1:0] cl_noc_snp_crd,
    input  logic               [             Clusters-1:0] cl_noc_up_active_req,
    output logic               [             Clusters-1:0] noc_cl_up_active_ack,
    output logic               [             Clusters-1:0] noc_cl_down_active_req,
    input  logic               [             Clusters-1:0] cl_noc_down_active_ack,
    input  logic               [             Clusters-1:0] cl_noc_syscoreq,
    output logic               [             Clusters-1:0] noc_cl_syscoack,
    // memory ports
    output lse_pkg::axi_ax_t   [             MemPorts-1:0] noc_mem_aw,
    output logic               [             MemPorts-1:0] noc_mem_awvalid,
    input  logic               [             MemPorts-1:0] mem_noc_awready,
    output lse_pkg::axi_w_t    [             MemPorts-1:0] noc_mem_w,
    output logic               [             MemPorts-1:0] noc_mem_wvalid,
    input  logic               [             MemPorts-1:0] mem_noc_wready,
    input  lse_pkg::axi_b_t    [             MemPorts-1:0] mem_noc_b,
    input  logic               [             MemPorts-1:0] mem_noc_bvalid,
    output logic               [             MemPorts-1:0] noc_mem_bready,
    output lse_pkg::axi_ax_t   [             MemPorts-1:0] noc_mem_ar,
    output logic               [             MemPorts-1:0] noc_mem_arvalid,
    input  logic               [             MemPorts-1:0] mem_noc_arready,
    input  lse_pkg::axi_r_t    [             MemPorts-1:0] mem_noc_r,
    input  logic               [             MemPorts-1:0] mem_noc_rvalid,
    output logic               [             MemPorts-1:0] noc_mem_rready,
    // I/O subordinate ports
    input  lse_pkg::axi_ax_t   [              IoPorts-1:0] io_noc_aw,
    input  logic               [              IoPorts-1:0] io_noc_awvalid,
    output logic               [              IoPorts-1:0] noc_io_awready,
    input  lse_pkg::axi_w_t    [              IoPorts-1:0] io_noc_w,
    input  logic               [              IoPorts-1:0] io_noc_wvalid,
    output logic               [              IoPorts-1:0] noc_io_wready,
    output lse_pkg::axi_b_t    [              IoPorts-1:0] noc_io_b,
    output logic               [              IoPorts-1:0] noc_io_bvalid,
    input  logic               [              IoPorts-1:0] io_noc_bready,
    input  lse_pkg::axi_ax_t   [              IoPorts-1:0] io_noc_ar,
    input  logic               [              IoPorts-1:0] io_noc_arvalid,
    output logic               [              IoPorts-1:0] noc_io_arready,
    output lse_pkg::axi_r_t    [              IoPorts-1:0] noc_io_r,
    output logic               [              IoPorts-1:0] noc_io_rvalid,
    input  logic               [              IoPorts-1:0] io_noc_rready,
    // peripheral manager
    output lse_pkg::axi_ax_t                               noc_per_aw,
    output logic                                           noc_per_awvalid,
    input  logic                                           per_noc_awready,
    output lse_pkg::axi_w_t                                noc_per_w,
    output logic                                           noc_per_wvalid,
    input  logic                                           per_noc_wready,
    input  lse_pkg::axi_b_t                                per_noc_b,
    input  logic                                           per_noc_bvalid,
    output logic                                           noc_per_bready,
    output lse_pkg::axi_ax_t                               noc_per_ar,
    output logic                                           noc_per_arvalid,
    input  logic                                           per_noc_arready,
    input  lse_pkg::axi_r_t                                per_noc_r,
    input  logic                                           per_noc_rvalid,
    output logic                                           noc_per_rready,
    // configuration
    input  logic                                           apb_noc_psel,
    input  logic                                           apb_noc_penable,
    input  logic                                           apb_noc_pwrite,
    input  logic               [lse_pkg::ApbAddrWidth-1:0] apb_noc_paddr,
    input  logic               [                     31:0] apb_noc_pwdata,
    input  logic               [                      3:0] apb_noc_pstrb,
    input  logic               [                      2:0] apb_noc_pprot,
    output logic               [                     31:0] noc_apb_prdata,
    output logic                                           noc_apb_pready,
    output logic                                           noc_apb_pslverr,
    // RAS interrupts
    output logic                                           noc_irq_fault,
    output logic                                           noc_irq_recovery,
    output logic                                           noc_irq_critical
);

  import lse_pkg::*;

  localparam int unsigned Dim = mesh_dim(Build);
  localparam int unsigned Xps = num_xps(Build);
  localparam int unsigned Slices = num_slices(Build);
  localparam node_id_t MiscId = misc_node_id(Build);

  // PLACEMENT
  function automatic logic [15:0][6:0] cluster_ids();
    logic [15:0][6:0] ids = '0;
    for (int unsigned i = 0; i < Clusters; i++) ids[i] = cluster_node_id(Build, i);
    return ids;
  endfunction

  function automatic logic [7:0][6:0] slice_ids();
    logic [7:0][6:0] ids = '0;
    for (int unsigned i = 0; i < Slices; i++) ids[i] = slice_node_id(Build, i);
    return ids;
  endfunction

  function automatic int unsigned slice_index(node_id_t id);
    for (int unsigned i = 0; i < Slices; i++) if (slice_node_id(Build, i) == id) return i;
    return 0;
  endfunction

  function automatic logic [5:0][6:0] mem_ids();
    logic [5:0][6:0] ids = '0;
    for (int unsigned i = 0; i < MemPorts; i++) ids[i] = mem_node_id(Build, i);
    return ids;
  endfunction

  function automatic int unsigned mem_index(node_id_t id);
    for (int unsigned i = 0; i < MemPorts; i++) if (mem_node_id(Build, i) == id) return i;
    return 0;
  endfunction

  function automatic int unsigned io_bridge_index(node_id_t id);
    for (int unsigned i = 0; i < IoBridges; i++) if (io_bridge_node_id(Build, i) == id) return i;
    return 0;
  endfunction

  function automatic logic [15:0][3:0] dev_present();
    logic [15:0][3:0] present = '0;
    for (int unsigned xp = 0; xp < Xps; xp++) begin
      for (int unsigned port = 0; port < DevPortsMax; port++) begin
        present[xp][port] = (dev_type(Build, xp, port) != NODE_NONE);
      end
    end
    return present;
  endfunction

  // RAS sources: every XP in index order, then every device in XP and port
  // order, which is the order of a walk of the discovery tree.
  function automatic int unsigned irq_source(int unsigned xp_index, int unsigned port);
    int unsigned source = Xps;
    for (int unsigned xp = 0; xp < Xps; xp++) begin
      for (int unsigned p = 0; p < DevPortsMax; p++) begin
        if (xp == xp_index && p == port) return source;
        if (dev_type(Build, xp, p) != NODE_NONE) source++;
      end
    end
    return source;
  endfunction

  localparam logic [15:0][6:0] ClusterIds = cluster_ids();
  localparam logic [7:0][6:0] SliceIds = slice_ids();
  localparam logic [15:0][3:0] DevPresent = dev_present();
  localparam int unsigned IrqSources = irq_source(Xps, 0);

  // RESET
  logic rst_n_sync;

  lse_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_sync(rst_n_sync)
  );

  // READY
  logic [Slices-1:0] hn_ready;
  logic noc_ready_q;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      noc_ready_q <= 1'b0;
    end else begin
      noc_ready_q <= &hn_ready;
    end
  end

  assign noc_ready = noc_ready_q;

  // MESH
  req_chan_t [Xps-1:0][3:0] dev_xp_req;
  logic [Xps-1:0][3:0] xp_dev_req_crd;
  req_chan_t [Xps-1:0][3:0] xp_dev_req;
  logic [Xps-1:0][3:0] dev_xp_req_crd;
  rsp_chan_t [Xps-1:0][3:0] dev_xp_rsp;
  logic [Xps-1:0][3:0] xp_dev_rsp_crd;
  rsp_chan_t [Xps-1:0][3:0] xp_dev_rsp;
  logic [Xps-1:0][3:0] dev_xp_rsp_crd;
  snp_chan_t [Xps-1:0][3:0] dev_xp_snp;
  logic [Xps-1:0][3:0] xp_dev_snp_crd;
  snp_chan_t [Xps-1:0][3:0] xp_dev_snp;
  logic [Xps-1:0][3:0] dev_xp_snp_crd;
  dat_chan_t [Xps-1:0][3:0] dev_xp_dat;
  logic [Xps-1:0][3:0] xp_dev_dat_crd;
  dat_chan_t [Xps-1:0][3:0] xp_dev_dat;
  logic [Xps-1:0][3:0] dev_xp_dat_crd;
  cfg_req_t [Xps-1:0][3:0] xp_dev_cfg;
  cfg_rsp_t [Xps-1:0][3:0] dev_xp_cfg;
  ras_irq_t [Xps-1:0] xp_misc_irq;
  ras_irq_t [Xps-1:0][3:0] dev_misc_irq;
  cfg_flit_t mn_mesh_cfg;
  cfg_flit_t mesh_mn_cfg;

  lse_mesh #(
      .Dim(Dim),
      .DevPresent(DevPresent)
  ) u_mesh (
      .clk(clk),
      .rst_n(rst_n_sync),
      .dev_xp_req(dev_xp_req),
      .xp_dev_req_crd(xp_dev_req_crd),
      .xp_dev_req(xp_dev_req),
      .dev_xp_req_crd(dev_xp_req_crd),
      .dev_xp_rsp(dev_xp_rsp),
      .xp_dev_rsp_crd(xp_dev_rsp_crd),
      .xp_dev_rsp(xp_dev_rsp),
      .dev_xp_rsp_crd(dev_xp_rsp_crd),
      .dev_xp_snp(dev_xp_snp),
      .xp_dev_snp_crd(xp_dev_snp_crd),
      .xp_dev_snp(xp_dev_snp),
      .dev_xp_snp_crd(dev_xp_snp_crd),
      .dev_xp_dat(dev_xp_dat),
      .xp_dev_dat_crd(xp_dev_dat_crd),
      .xp_dev_dat(xp_dev_dat),
      .dev_xp_dat_crd(dev_xp_dat_crd),
      .mn_mesh_cfg(mn_mesh_cfg),
      .mesh_mn_cfg(mesh_mn_cfg),
      .xp_dev_cfg(xp_dev_cfg),
      .dev_xp_cfg(dev_xp_cfg),
      .xp_misc_irq(xp_misc_irq)
  );

  // SIDEBAND
  logic [Clusters-1:0] cp_mn_in_domain;
  logic [Clusters-1:0] cp_hn_isolate;
  logic [Clusters-1:0] hn_cp_purge_busy;
  logic [Slices-1:0][Clusters-1:0] slice_purge_busy;

  // DEVICES
  for (genvar xp = 0; xp < Xps; xp++) begin : g_xp
    for (genvar port = 0; port < DevPortsMax; port++) begin : g_port
      localparam node_type_e Type = dev_type(Build, xp, port);
      localparam node_id_t Id = make_node_id(xp_x(Build, xp), xp_y(Build, xp), port);

      if (Type == NODE_CLUSTER) begin : g_cluster
        localparam int unsigned Index = int'(cluster_index(Build, Id));

        lse_cluster_port #(
            .NodeId(Id),
            .ClusterIndex(Index),
            .Slices(Slices),
            .SliceIds(SliceIds),
            .MiscId(MiscId),
            .IoHomeId(io_home_node_id(Build))
        ) u_cluster_port (
            .clk(clk),
            .rst_n(rst_n_sync),
            .noc_ready(noc_ready_q),
            .cp_xp_req(dev_xp_req[xp][port]),
            .xp_cp_req_crd(xp_dev_req_crd[xp][port]),
            .xp_cp_req(xp_dev_req[xp][port]),
            .cp_xp_req_crd(dev_xp_req_crd[xp][port]),
            .cp_xp_rsp(dev_xp_rsp[xp][port]),
            .xp_cp_rsp_crd(xp_dev_rsp_crd[xp][port]),
            .xp_cp_rsp(xp_dev_rsp[xp][port]),
            .cp_xp_rsp_crd(dev_xp_rsp_crd[xp][port]),
            .cp_xp_snp(dev_xp_snp[xp][port]),
            .xp_cp_snp_crd(xp_dev_snp_crd[xp][port]),
            .xp_cp_snp(xp_dev_snp[xp][port]),
            .cp_xp_snp_crd(dev_xp_snp_crd[xp][port]),
            .cp_xp_dat(dev_xp_dat[xp][port]),
            .xp_cp_dat_crd(xp_dev_dat_crd[xp][port]),
            .xp_cp_dat(xp_dev_dat[xp][port]),
            .cp_xp_dat_crd(dev_xp_dat_crd[xp][port]),
            .xp_cp_cfg(xp_dev_cfg[xp][port]),
            .cp_xp_cfg(dev_xp_cfg[xp][port]),
            .cp_misc_irq(dev_misc_irq[xp][port]),
            .cl_cp_rst_n(cl_noc_rst_n[Index]),
            .cl_cp_req(cl_noc_req[Index]),
            .cl_cp_rsp(cl_noc_rsp[Index]),
            .cl_cp_dat(cl_noc_dat[Index]),
            .cp_cl_req_crd(noc_cl_req_crd[Index]),
            .cp_cl_rsp_crd(noc_cl_rsp_crd[Index]),
            .cp_cl_dat_crd(noc_cl_dat_crd[Index]),
            .cp_cl_rsp(noc_cl_rsp[Index]),
            .cp_cl_dat(noc_cl_dat[Index]),
            .cp_cl_snp(noc_cl_snp[Index]),
            .cl_cp_rsp_crd(cl_noc_rsp_crd[Index]),
            .cl_cp_dat_crd(cl_noc_dat_crd[Index]),
            .cl_cp_snp_crd(cl_noc_snp_crd[Index]),
            .cl_cp_up_active_req(cl_noc_up_active_req[Index]),
            .cp_cl_up_active_ack(noc_cl_up_active_ack[Index]),
            .cp_cl_down_active_req(noc_cl_down_active_req[Index]),
            .cl_cp_down_active_ack(cl_noc_down_active_ack[Index]),
            .cl_cp_syscoreq(cl_noc_syscoreq[Index]),
            .cp_cl_syscoack(noc_cl_syscoack[Index]),
            .cp_hn_isolate(cp_hn_isolate[Index]),
            .hn_cp_purge_busy(hn_cp_purge_busy[Index]),
            .cp_mn_in_domain(cp_mn_in_domain[Index])
        );

      end else if (Type == NODE_MEM_PORT) begin : g_mem_port
        localparam int unsigned Index = mem_index(Id);

        lse_mem_port #(
            .NodeId(Id)
        ) u_mem_port (
            .clk(clk),
            .rst_n(rst_n_sync),
            .noc_ready(noc_ready_q),
            .mp_xp_req(dev_xp_req[xp][port]),
            .xp_mp_req_crd(xp_dev_req_crd[xp][port]),
            .xp_mp_req(xp_dev_req[xp][port]),
            .mp_xp_req_crd(dev_xp_req_crd[xp][port]),
            .mp_xp_rsp(dev_xp_rsp[xp][port]),
            .xp_mp_rsp_crd(xp_dev_rsp_crd[xp][port]),
            .xp_mp_rsp(xp_dev_rsp[xp][port]),
            .mp_xp_rsp_crd(dev_xp_rsp_crd[xp][port]),
            .mp_xp_snp(dev_xp_snp[xp][port]),
            .xp_mp_snp_crd(xp_dev_snp_crd[xp][port]),
            .xp_mp_snp(xp_dev_snp[xp][port]),
            .mp_xp_snp_crd(dev_xp_snp_crd[xp][port]),
            .mp_xp_dat(dev_xp_dat[xp][port]),
            .xp_mp_dat_crd(xp_dev_dat_crd[xp][port]),
            .xp_mp_dat(xp_dev_dat[xp][port]),
            .mp_xp_dat_crd(dev_xp_dat_crd[xp][port]),
            .xp_mp_cfg(xp_dev_cfg[xp][port]),
            .mp_xp_cfg(dev_xp_cfg[xp][port]),
            .mp_misc_irq(dev_misc_irq[xp][port]),
            .mp_mem_aw(noc_mem_aw[Index]),
            .mp_mem_awvalid(noc_mem_awvalid[Index]),
            .mem_mp_awready(mem_noc_awready[Index]),
            .mp_mem_w(noc_mem_w[Index]),
            .mp_mem_wvalid(noc_mem_wvalid[Index]),
            .mem_mp_wready(mem_noc_wready[Index]),
            .mem_mp_b(mem_noc_b[Index]),
            .mem_mp_bvalid(mem_noc_bvalid[Index]),
            .mp_mem_bready(noc_mem_bready[Index]),
            .mp_mem_ar(noc_mem_ar[Index]),
            .mp_mem_arvalid(noc_mem_arvalid[Index]),
            .mem_mp_arready(mem_noc_arready[Index]),
            .mem_mp_r(mem_noc_r[Index]),
            .mem_mp_rvalid(mem_noc_rvalid[Index]),
            .mp_mem_rready(noc_mem_rready[Index])
        );

      end else if (Type == NODE_MISC) begin : g_misc_node
        ras_irq_t [IrqSources-1:0] node_mn_irq;

        lse_misc_node #(
            .NodeId(Id),
            .Clusters(Clusters),
            .ClusterIds(ClusterIds),
            .Xps(Xps),
            .IrqSources(IrqSources)
        ) u_misc_node (
            .clk(clk),
            .rst_n(rst_n_sync),
            .noc_ready(noc_ready_q),
            .mn_xp_req(dev_xp_req[xp][port]),
            .xp_mn_req_crd(xp_dev_req_crd[xp][port]),
            .xp_mn_req(xp_dev_req[xp][port]),
            .mn_xp_req_crd(dev_xp_req_crd[xp][port]),
            .mn_xp_rsp(dev_xp_rsp[xp][port]),
            .xp_mn_rsp_crd(xp_dev_rsp_crd[xp][port]),
            .xp_mn_rsp(xp_dev_rsp[xp][port]),
            .mn_xp_rsp_crd(dev_xp_rsp_crd[xp][port]),
            .mn_xp_snp(dev_xp_snp[xp][port]),
            .xp_mn_snp_crd(xp_dev_snp_crd[xp][port]),
            .xp_mn_snp(xp_dev_snp[xp][port]),
            .mn_xp_snp_crd(dev_xp_snp_crd[xp][port]),
            .mn_xp_dat(dev_xp_dat[xp][port]),
            .xp_mn_dat_crd(xp_dev_dat_crd[xp][port]),
            .xp_mn_dat(xp_dev_dat[xp][port]),
            .mn_xp_dat_crd(dev_xp_dat_crd[xp][port]),
            .xp_mn_cfg(xp_dev_cfg[xp][port]),
            .mn_xp_cfg(dev_xp_cfg[xp][port]),
            .mn_misc_irq(dev_misc_irq[xp][port]),
            .apb_mn_psel(apb_noc_psel),
            .apb_mn_penable(apb_noc_penable),
            .apb_mn_pwrite(apb_noc_pwrite),
            .apb_mn_paddr(apb_noc_paddr),
            .apb_mn_pwdata(apb_noc_pwdata),
            .apb_mn_pstrb(apb_noc_pstrb),
            .apb_mn_pprot(apb_noc_pprot),
            .mn_apb_prdata(noc_apb_prdata),
            .mn_apb_pready(noc_apb_pready),
            .mn_apb_pslverr(noc_apb_pslverr),
            .mn_mesh_cfg(mn_mesh_cfg),
            .mesh_mn_cfg(mesh_mn_cfg),
            .node_mn_irq(node_mn_irq),
            .cp_mn_in_domain(cp_mn_in_domain),
            .mn_irq_fault(noc_irq_fault),
            .mn_irq_recovery(noc_irq_recovery),
            .mn_irq_critical(noc_irq_critical)
        );

        for (genvar x = 0; x < Xps; x++) begin : g_xp_irq
          assign node_mn_irq[x] = xp_misc_irq[x];
        end

        for (genvar d = 0; d < Xps * DevPortsMax; d++) begin : g_dev_irq
          if (dev_type(Build, d / DevPortsMax, d % DevPortsMax) != NODE_NONE) begin : g_source
            assign node_mn_irq[irq_source(
                d/DevPortsMax, d%DevPortsMax
            )] = dev_misc_irq[d/DevPortsMax][d%DevPortsMax];
          end
        end

      end else if (Type == NODE_SLICE) begin : g_slice
        localparam int unsigned Index = slice_index(Id);

        lse_hn_slice #(
            .NodeId(Id),
            .SliceIndex(Index),
            .Clusters(Clusters),
            .ClusterIds(cluster_ids()),
            .ScSets(sc_sets(Build)),
            .MemPorts(MemPorts),
            .MemIds(mem_ids()),
            .Slices(Slices)
        ) u_slice (
            .clk(clk),
            .rst_n(rst_n_sync),
            .noc_ready(noc_ready_q),
            .hn_xp_req(dev_xp_req[xp][port]),
            .xp_hn_req_crd(xp_dev_req_crd[xp][port]),
            .xp_hn_req(xp_dev_req[xp][port]),
            .hn_xp_req_crd(dev_xp_req_crd[xp][port]),
            .hn_xp_rsp(dev_xp_rsp[xp][port]),
            .xp_hn_rsp_crd(xp_dev_rsp_crd[xp][port]),
            .xp_hn_rsp(xp_dev_rsp[xp][port]),
            .hn_xp_rsp_crd(dev_xp_rsp_crd[xp][port]),
            .hn_xp_snp(dev_xp_snp[xp][port]),
            .xp_hn_snp_crd(xp_dev_snp_crd[xp][port]),
            .xp_hn_snp(xp_dev_snp[xp][port]),
            .hn_xp_snp_crd(dev_xp_snp_crd[xp][port]),
            .hn_xp_dat(dev_xp_dat[xp][port]),
            .xp_hn_dat_crd(xp_dev_dat_crd[xp][port]),
            .xp_hn_dat(xp_dev_dat[xp][port]),
            .hn_xp_dat_crd(dev_xp_dat_crd[xp][port]),
            .xp_hn_cfg(xp_dev_cfg[xp][port]),
            .hn_xp_cfg(dev_xp_cfg[xp][port]),
            .hn_misc_irq(dev_misc_irq[xp][port]),
            .hn_ready(hn_ready[Index]),
            .cp_hn_isolate(cp_hn_isolate),
            .hn_cp_purge_busy(slice_purge_busy[Index])
        );

      end else if (Type == NODE_IO_BRIDGE) begin : g_io_bridge
        localparam int unsigned Index = io_bridge_index(Id);
        localparam int unsigned First = Index * IoBridgeAxiPorts;

        lse_io_bridge #(
            .NodeId  (Id),
            .Slices  (Slices),
            .SliceIds(SliceIds),
            .MiscId  (MiscId),
            .IoHomeId(io_home_node_id(Build))
        ) u_io_bridge (
            .clk(clk),
            .rst_n(rst_n_sync),
            .noc_ready(noc_ready_q),
            .ib_xp_req(dev_xp_req[xp][port]),
            .xp_ib_req_crd(xp_dev_req_crd[xp][port]),
            .xp_ib_req(xp_dev_req[xp][port]),
            .ib_xp_req_crd(dev_xp_req_crd[xp][port]),
            .ib_xp_rsp(dev_xp_rsp[xp][port]),
            .xp_ib_rsp_crd(xp_dev_rsp_crd[xp][port]),
            .xp_ib_rsp(xp_dev_rsp[xp][port]),
            .ib_xp_rsp_crd(dev_xp_rsp_crd[xp][port]),
            .ib_xp_snp(dev_xp_snp[xp][port]),
            .xp_ib_snp_crd(xp_dev_snp_crd[xp][port]),
            .xp_ib_snp(xp_dev_snp[xp][port]),
            .ib_xp_snp_crd(dev_xp_snp_crd[xp][port]),
            .ib_xp_dat(dev_xp_dat[xp][port]),
            .xp_ib_dat_crd(xp_dev_dat_crd[xp][port]),
            .xp_ib_dat(xp_dev_dat[xp][port]),
            .ib_xp_dat_crd(dev_xp_dat_crd[xp][port]),
            .xp_ib_cfg(xp_dev_cfg[xp][port]),
            .ib_xp_cfg(dev_xp_cfg[xp][port]),
            .ib_misc_irq(dev_misc_irq[xp][port]),
            .io_ib_aw(io_noc_aw[First+:IoBridgeAxiPorts]),
            .io_ib_awvalid(io_noc_awvalid[First+:IoBridgeAxiPorts]),
            .ib_io_awready(noc_io_awready[First+:IoBridgeAxiPorts]),
            .io_ib_w(io_noc_w[First+:IoBridgeAxiPorts]),
            .io_ib_wvalid(io_noc_wvalid[First+:IoBridgeAxiPorts]),
            .ib_io_wready(noc_io_wready[First+:IoBridgeAxiPorts]),
            .ib_io_b(noc_io_b[First+:IoBridgeAxiPorts]),
            .ib_io_bvalid(noc_io_bvalid[First+:IoBridgeAxiPorts]),
            .io_ib_bready(io_noc_bready[First+:IoBridgeAxiPorts]),
            .io_ib_ar(io_noc_ar[First+:IoBridgeAxiPorts]),
            .io_ib_arvalid(io_noc_arvalid[First+:IoBridgeAxiPorts]),
            .ib_io_arready(noc_io_arready[First+:IoBridgeAxiPorts]),
            .ib_io_r(noc_io_r[First+:IoBridgeAxiPorts]),
            .ib_io_rvalid(noc_io_rvalid[First+:IoBridgeAxiPorts]),
            .io_ib_rready(io_noc_rready[First+:IoBridgeAxiPorts])
        );

      end else if (Type == NODE_IO_HOME) begin : g_io_home
        lse_io_home #(
            .NodeId(Id)
        ) u_io_home (
            .clk(clk),
            .rst_n(rst_n_sync),
            .noc_ready(noc_ready_q),
            .ioh_xp_req(dev_xp_req[xp][port]),
            .xp_ioh_req_crd(xp_dev_req_crd[xp][port]),
            .xp_ioh_req(xp_dev_req[xp][port]),
            .ioh_xp_req_crd(dev_xp_req_crd[xp][port]),
            .ioh_xp_rsp(dev_xp_rsp[xp][port]),
            .xp_ioh_rsp_crd(xp_dev_rsp_crd[xp][port]),
            .xp_ioh_rsp(xp_dev_rsp[xp][port]),
            .ioh_xp_rsp_crd(dev_xp_rsp_crd[xp][port]),
            .ioh_xp_snp(dev_xp_snp[xp][port]),
            .xp_ioh_snp_crd(xp_dev_snp_crd[xp][port]),
            .xp_ioh_snp(xp_dev_snp[xp][port]),
            .ioh_xp_snp_crd(dev_xp_snp_crd[xp][port]),
            .ioh_xp_dat(dev_xp_dat[xp][port]),
            .xp_ioh_dat_crd(xp_dev_dat_crd[xp][port]),
            .xp_ioh_dat(xp_dev_dat[xp][port]),
            .ioh_xp_dat_crd(dev_xp_dat_crd[xp][port]),
            .xp_ioh_cfg(xp_dev_cfg[xp][port]),
            .ioh_xp_cfg(dev_xp_cfg[xp][port]),
            .ioh_misc_irq(dev_misc_irq[xp][port]),
            .ioh_per_aw(noc_per_aw),
            .ioh_per_awvalid(noc_per_awvalid),
            .per_ioh_awready(per_noc_awready),
            .ioh_per_w(noc_per_w),
            .ioh_per_wvalid(noc_per_wvalid),
            .per_ioh_wready(per_noc_wready),
            .per_ioh_b(per_noc_b),
            .per_ioh_bvalid(per_noc_bvalid),
            .ioh_per_bready(noc_per_bready),
            .ioh_per_ar(noc_per_ar),
            .ioh_per_arvalid(noc_per_arvalid),
            .per_ioh_arready(per_noc_arready),
            .per_ioh_r(per_noc_r),
            .per_ioh_rvalid(per_noc_rvalid),
            .ioh_per_rready(noc_per_rready)
        );

      end else begin : g_no_device
        assign dev_xp_req[xp][port] = '0;
        assign dev_xp_req_crd[xp][port] = 1'b0;
        assign dev_xp_rsp[xp][port] = '0;
        assign dev_xp_rsp_crd[xp][port] = 1'b0;
        assign dev_xp_snp[xp][port] = '0;
        assign dev_xp_snp_crd[xp][port] = 1'b0;
        assign dev_xp_dat[xp][port] = '0;
        assign dev_xp_dat_crd[xp][port] = 1'b0;
        assign dev_xp_cfg[xp][port] = '0;
        assign dev_misc_irq[xp][port] = '0;
      end
    end
  end

  // SLICE SIDEBAND TIE-OFF
  // A cluster's purge is busy while any slice still purges it.
  for (genvar c = 0; c < Clusters; c++) begin : g_purge_busy
    always_comb begin
      hn_cp_purge_busy[c] = 1'b0;
      for (int unsigned s = 0; s < Slices; s++) hn_cp_purge_busy[c] |= slice_purge_busy[s][c];
    end
  end

endmodule
