// Top-level testbench of either build, with cluster, memory and APB models.
`ifndef LSE_TB_TOP
`define LSE_TB_TOP lse_noc_small
`endif

module tb;
  timeunit 1ns; timeprecision 1ps;
  import lse_pkg::*;
  import lse_dv_pkg::*;

`ifdef LSE_TB_LARGE
  localparam build_e Build = BUILD_LARGE;
`else
  localparam build_e Build = BUILD_SMALL;
`endif
  localparam int unsigned Clusters = num_clusters(Build);
  localparam int unsigned MemPorts = num_mem_ports(Build);
  localparam int unsigned IoPorts = IoBridges * IoBridgeAxiPorts;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;
  logic noc_ready;
  always #5 clk = ~clk;
  always @(negedge clk) dv_cycle++;

  // CLUSTER LINKS
  lse_cluster_if cl_if[Clusters] (clk);

  logic      [Clusters-1:0] cl_noc_rst_n;
  req_chan_t [Clusters-1:0] cl_noc_req;
  logic      [Clusters-1:0] noc_cl_req_crd;
  rsp_chan_t [Clusters-1:0] cl_noc_rsp;
  logic      [Clusters-1:0] noc_cl_rsp_crd;
  dat_chan_t [Clusters-1:0] cl_noc_dat;
  logic      [Clusters-1:0] noc_cl_dat_crd;
  rsp_chan_t [Clusters-1:0] noc_cl_rsp;
  logic      [Clusters-1:0] cl_noc_rsp_crd;
  dat_chan_t [Clusters-1:0] noc_cl_dat;
  logic      [Clusters-1:0] cl_noc_dat_crd;
  snp_chan_t [Clusters-1:0] noc_cl_snp;
  logic      [Clusters-1:0] cl_noc_snp_crd;
  logic      [Clusters-1:0] cl_noc_up_active_req;
  logic      [Clusters-1:0] noc_cl_up_active_ack;
  logic      [Clusters-1:0] noc_cl_down_active_req;
  logic      [Clusters-1:0] cl_noc_down_active_ack;
  logic      [Clusters-1:0] cl_noc_syscoreq;
  logic      [Clusters-1:0] noc_cl_syscoack;

  for (genvar i = 0; i < Clusters; i++) begin : g_cluster
    assign cl_noc_rst_n[i] = cl_if[i].cl_noc_rst_n;
    assign cl_noc_req[i] = cl_if[i].cl_noc_req;
    assign cl_noc_rsp[i] = cl_if[i].cl_noc_rsp;
    assign cl_noc_dat[i] = cl_if[i].cl_noc_dat;
    assign cl_noc_rsp_crd[i] = cl_if[i].cl_noc_rsp_crd;
    assign cl_noc_dat_crd[i] = cl_if[i].cl_noc_dat_crd;
    assign cl_noc_snp_crd[i] = cl_if[i].cl_noc_snp_crd;
    assign cl_noc_up_active_req[i] = cl_if[i].cl_noc_up_active_req;
    assign cl_noc_down_active_ack[i] = cl_if[i].cl_noc_down_active_ack;
    assign cl_noc_syscoreq[i] = cl_if[i].cl_noc_syscoreq;
    assign cl_if[i].noc_cl_req_crd = noc_cl_req_crd[i];
    assign cl_if[i].noc_cl_rsp_crd = noc_cl_rsp_crd[i];
    assign cl_if[i].noc_cl_dat_crd = noc_cl_dat_crd[i];
    assign cl_if[i].noc_cl_rsp = noc_cl_rsp[i];
    assign cl_if[i].noc_cl_dat = noc_cl_dat[i];
    assign cl_if[i].noc_cl_snp = noc_cl_snp[i];
    assign cl_if[i].noc_cl_up_active_ack = noc_cl_up_active_ack[i];
    assign cl_if[i].noc_cl_down_active_req = noc_cl_down_active_req[i];
    assign cl_if[i].noc_cl_syscoack = noc_cl_syscoack[i];
  end

  // MEMORY PORTS
  lse_axi_if mem_if[MemPorts] (clk);

  axi_ax_t [MemPorts-1:0] noc_mem_aw;
  logic    [MemPorts-1:0] noc_mem_awvalid;
  logic    [MemPorts-1:0] mem_noc_awready;
  axi_w_t  [MemPorts-1:0] noc_mem_w;
  logic    [MemPorts-1:0] noc_mem_wvalid;
  logic    [MemPorts-1:0] mem_noc_wready;
  axi_b_t  [MemPorts-1:0] mem_noc_b;
  logic    [MemPorts-1:0] mem_noc_bvalid;
  logic    [MemPorts-1:0] noc_mem_bready;
  axi_ax_t [MemPorts-1:0] noc_mem_ar;
  logic    [MemPorts-1:0] noc_mem_arvalid;
  logic    [MemPorts-1:0] mem_noc_arready;
  axi_r_t  [MemPorts-1:0] mem_noc_r;
  logic    [MemPorts-1:0] mem_noc_rvalid;
  logic    [MemPorts-1:0] noc_mem_rready;

  for (genvar i = 0; i < MemPorts; i++) begin : g_mem
    assign mem_if[i].aw = noc_mem_aw[i];
    assign mem_if[i].awvalid = noc_mem_awvalid[i];
    assign mem_noc_awready[i] = mem_if[i].awready;
    assign mem_if[i].w = noc_mem_w[i];
    assign mem_if[i].wvalid = noc_mem_wvalid[i];
    assign mem_noc_wready[i] = mem_if[i].wready;
    assign mem_noc_b[i] = mem_if[i].b;
    assign mem_noc_bvalid[i] = mem_if[i].bvalid;
    assign mem_if[i].bready = noc_mem_bready[i];
    assign mem_if[i].ar = noc_mem_ar[i];
    assign mem_if[i].arvalid = noc_mem_arvalid[i];
    assign mem_noc_arready[i] = mem_if[i].arready;
    assign mem_noc_r[i] = mem_if[i].r;
    assign mem_noc_rvalid[i] = mem_if[i].rvalid;
    assign mem_if[i].rready = noc_mem_rready[i];
  end

  // PERIPHERAL PORT
  lse_axi_if per_if (clk);

  axi_ax_t noc_per_aw;
  logic    noc_per_awvalid;
  axi_w_t  noc_per_w;
  logic    noc_per_wvalid;
  logic    noc_per_bready;
  axi_ax_t noc_per_ar;
  logic    noc_per_arvalid;
  logic    noc_per_rready;

  assign per_if.aw = noc_per_aw;
  assign per_if.awvalid = noc_per_awvalid;
  assign per_if.w = noc_per_w;
  assign per_if.wvalid = noc_per_wvalid;
  assign per_if.bready = noc_per_bready;
  assign per_if.ar = noc_per_ar;
  assign per_if.arvalid = noc_per_arvalid;
  assign per_if.rready = noc_per_rready;

  // I/O SUBORDINATE PORTS
  lse_axi_if io_if[IoPorts] (clk);

  axi_ax_t [IoPorts-1:0] io_noc_aw;
  logic    [IoPorts-1:0] io_noc_awvalid;
  logic    [IoPorts-1:0] noc_io_awready;
  axi_w_t  [IoPorts-1:0] io_noc_w;
  logic    [IoPorts-1:0] io_noc_wvalid;
  logic    [IoPorts-1:0] noc_io_wready;
  axi_b_t  [IoPorts-1:0] noc_io_b;
  logic    [IoPorts-1:0] noc_io_bvalid;
  logic    [IoPorts-1:0] io_noc_bready;
  axi_ax_t [IoPorts-1:0] io_noc_ar;
  logic    [IoPorts-1:0] io_noc_arvalid;
  logic    [IoPorts-1:0] noc_io_arready;
  axi_r_t  [IoPorts-1:0] noc_io_r;
  logic    [IoPorts-1:0] noc_io_rvalid;
  logic    [IoPorts-1:0] io_noc_rready;

  for (genvar i = 0; i < IoPorts; i++) begin : g_io
    assign io_noc_aw[i] = io_if[i].aw;
    assign io_noc_awvalid[i] = io_if[i].awvalid;
    assign io_if[i].awready = noc_io_awready[i];
    assign io_noc_w[i] = io_if[i].w;
    assign io_noc_wvalid[i] = io_if[i].wvalid;
    assign io_if[i].wready = noc_io_wready[i];
    assign io_if[i].b = noc_io_b[i];
    assign io_if[i].bvalid = noc_io_bvalid[i];
    assign io_noc_bready[i] = io_if[i].bready;
    assign io_noc_ar[i] = io_if[i].ar;
    assign io_noc_arvalid[i] = io_if[i].arvalid;
    assign io_if[i].arready = noc_io_arready[i];
    assign io_if[i].r = noc_io_r[i];
    assign io_if[i].rvalid = noc_io_rvalid[i];
    assign io_noc_rready[i] = io_if[i].rready;
  end

  // APB AND INTERRUPTS
  lse_apb_if apb_if (clk);
  logic noc_irq_fault;
  logic noc_irq_recovery;
  logic noc_irq_critical;

  // DUT
  `LSE_TB_TOP dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .noc_ready             (noc_ready),
      .cl_noc_rst_n          (cl_noc_rst_n),
      .cl_noc_req            (cl_noc_req),
      .noc_cl_req_crd        (noc_cl_req_crd),
      .cl_noc_rsp            (cl_noc_rsp),
      .noc_cl_rsp_crd        (noc_cl_rsp_crd),
      .cl_noc_dat            (cl_noc_dat),
      .noc_cl_dat_crd        (noc_cl_dat_crd),
      .noc_cl_rsp            (noc_cl_rsp),
      .cl_noc_rsp_crd        (cl_noc_rsp_crd),
      .noc_cl_dat            (noc_cl_dat),
      .cl_noc_dat_crd        (cl_noc_dat_crd),
      .noc_cl_snp            (noc_cl_snp),
      .cl_noc_snp_crd        (cl_noc_snp_crd),
      .cl_noc_up_active_req  (cl_noc_up_active_req),
      .noc_cl_up_active_ack  (noc_cl_up_active_ack),
      .noc_cl_down_active_req(noc_cl_down_active_req),
      .cl_noc_down_active_ack(cl_noc_down_active_ack),
      .cl_noc_syscoreq       (cl_noc_syscoreq),
      .noc_cl_syscoack       (noc_cl_syscoack),
      .noc_mem_aw            (noc_mem_aw),
      .noc_mem_awvalid       (noc_mem_awvalid),
      .mem_noc_awready       (mem_noc_awready),
      .noc_mem_w             (noc_mem_w),
      .noc_mem_wvalid        (noc_mem_wvalid),
      .mem_noc_wready        (mem_noc_wready),
      .mem_noc_b             (mem_noc_b),
      .mem_noc_bvalid        (mem_noc_bvalid),
      .noc_mem_bready        (noc_mem_bready),
      .noc_mem_ar            (noc_mem_ar),
      .noc_mem_arvalid       (noc_mem_arvalid),
      .mem_noc_arready       (mem_noc_arready),
      .mem_noc_r             (mem_noc_r),
      .mem_noc_rvalid        (mem_noc_rvalid),
      .noc_mem_rready        (noc_mem_rready),
      .io_noc_aw             (io_noc_aw),
      .io_noc_awvalid        (io_noc_awvalid),
      .noc_io_awready        (noc_io_awready),
      .io_noc_w              (io_noc_w),
      .io_noc_wvalid         (io_noc_wvalid),
      .noc_io_wready         (noc_io_wready),
      .noc_io_b              (noc_io_b),
      .noc_io_bvalid         (noc_io_bvalid),
      .io_noc_bready         (io_noc_bready),
      .io_noc_ar             (io_noc_ar),
      .io_noc_arvalid        (io_noc_arvalid),
      .noc_io_arready        (noc_io_arready),
      .noc_io_r              (noc_io_r),
      .noc_io_rvalid         (noc_io_rvalid),
      .io_noc_rready         (io_noc_rready),
      .noc_per_aw            (noc_per_aw),
      .noc_per_awvalid       (noc_per_awvalid),
      .per_noc_awready       (per_if.awready),
      .noc_per_w             (noc_per_w),
      .noc_per_wvalid        (noc_per_wvalid),
      .per_noc_wready        (per_if.wready),
      .per_noc_b             (per_if.b),
      .per_noc_bvalid        (per_if.bvalid),
      .noc_per_bready        (noc_per_bready),
      .noc_per_ar            (noc_per_ar),
      .noc_per_arvalid       (noc_per_arvalid),
      .per_noc_arready       (per_if.arready),
      .per_noc_r             (per_if.r),
      .per_noc_rvalid        (per_if.rvalid),
      .noc_per_rready        (noc_per_rready),
      .apb_noc_psel          (apb_if.psel),
      .apb_noc_penable       (apb_if.penable),
      .apb_noc_pwrite        (apb_if.pwrite),
      .apb_noc_paddr         (apb_if.paddr),
      .apb_noc_pwdata        (apb_if.pwdata),
      .apb_noc_pstrb         (apb_if.pstrb),
      .apb_noc_pprot         (apb_if.pprot),
      .noc_apb_prdata        (apb_if.prdata),
      .noc_apb_pready        (apb_if.pready),
      .noc_apb_pslverr       (apb_if.pslverr),
      .noc_irq_fault         (noc_irq_fault),
      .noc_irq_recovery      (noc_irq_recovery),
      .noc_irq_critical      (noc_irq_critical)
  );

  // MODELS
  lse_ref_model ref_model;
  lse_cluster_model cluster[Clusters];
  lse_axi_mem_model mem[MemPorts];
  lse_axi_per_model per;
  lse_axi_io_master io[IoPorts];
  lse_apb_driver apb;
  virtual lse_cluster_if cl_vif[Clusters];
  virtual lse_axi_if mem_vif[MemPorts];
  virtual lse_axi_if io_vif[IoPorts];

  for (genvar i = 0; i < Clusters; i++) begin : g_cluster_vif
    initial cl_vif[i] = cl_if[i];
  end
  for (genvar i = 0; i < MemPorts; i++) begin : g_mem_vif
    initial mem_vif[i] = mem_if[i];
  end
  for (genvar i = 0; i < IoPorts; i++) begin : g_io_vif
    initial io_vif[i] = io_if[i];
  end

  // I/O BRIDGE REQUESTS
  // Each bridge's channels to its crosspoint, watched inside the top. A
  // synthesized netlist keeps no hierarchy to watch, so the gate-level build
  // (LSE_GLS) leaves the watch out and runs no I/O test.
  lse_io_req_monitor io_monitor;

`ifndef LSE_GLS
  for (genvar b = 0; b < IoBridges; b++) begin : g_bridge_watch
    localparam node_id_fields_t Node = node_id_fields_t'(io_bridge_node_id(Build, b));
    localparam int unsigned Xp = int'(Node.y) * mesh_dim(Build) + int'(Node.x);
    localparam int unsigned Port = int'(Node.port);
    req_chan_t req;
    rsp_chan_t rsp;
    dat_chan_t dat;
    assign req = dut.u_core.g_xp[Xp].g_port[Port].g_io_bridge.u_io_bridge.ib_xp_req;
    assign rsp = dut.u_core.g_xp[Xp].g_port[Port].g_io_bridge.u_io_bridge.xp_ib_rsp;
    assign dat = dut.u_core.g_xp[Xp].g_port[Port].g_io_bridge.u_io_bridge.ib_xp_dat;
    always @(posedge clk) begin
      if (rst_n === 1'b1 && io_monitor != null && io_monitor.active) begin
        if (req.valid === 1'b1) io_monitor.observe_req(b, req.flit);
        if (rsp.valid === 1'b1) io_monitor.observe_rsp(b, rsp.flit);
        if (dat.valid === 1'b1) io_monitor.observe_dat(b, dat.flit);
      end
    end
  end
`endif

  // SNOOPS AT THE CLUSTER PORTS
  always @(posedge clk)
    if (rst_n === 1'b1 && ref_model != null)
      for (int i = 0; i < Clusters; i++)
        if (noc_cl_snp[i].valid === 1'b1) ref_model.note_port_snoop(i, noc_cl_snp[i].flit);

  // PORT WATCH
  // Nothing may be granted, acknowledged or requested before noc_ready.
  bit in_fabric_reset;
  bit ready_seen;
  longint unsigned ready_cycle;
  // Flops of a random start hold random values until the first edge in
  // reset, so the watch starts two edges later.
  int unsigned reset_edges = 0;
  always @(posedge clk) begin
    if (rst_n === 1'b0 && reset_edges < 2) reset_edges++;
    if (reset_edges < 2) begin
    end else if (rst_n !== 1'b1 || noc_ready !== 1'b1) begin
      if (rst_n === 1'b1 && noc_ready === 1'b0 && ready_seen)
        lse_report::fail("noc_ready fell without a reset");
      for (int i = 0; i < Clusters; i++) begin
        if (noc_cl_req_crd[i] === 1'b1 || noc_cl_rsp_crd[i] === 1'b1 || noc_cl_dat_crd[i] === 1'b1)
          lse_report::fail($sformatf("cluster %0d got a credit before noc_ready", i));
        if (noc_cl_up_active_ack[i] === 1'b1 || noc_cl_down_active_req[i] === 1'b1)
          lse_report::fail($sformatf(
                           "cluster %0d link acknowledged or requested before noc_ready", i));
      end
      for (int i = 0; i < MemPorts; i++)
      if (noc_mem_arvalid[i] === 1'b1 || noc_mem_awvalid[i] === 1'b1 || noc_mem_wvalid[i] === 1'b1)
        lse_report::fail($sformatf("memory port %0d requested before noc_ready", i));
      if (noc_per_arvalid === 1'b1 || noc_per_awvalid === 1'b1 || noc_per_wvalid === 1'b1)
        lse_report::fail("peripheral port requested before noc_ready");
      if (|noc_io_awready === 1'b1 || |noc_io_wready === 1'b1 || |noc_io_arready === 1'b1)
        lse_report::fail("I/O port READY before noc_ready");
      if (|noc_io_bvalid === 1'b1 || |noc_io_rvalid === 1'b1)
        lse_report::fail("I/O port response before noc_ready");
      if (noc_per_bready === 1'b1 || noc_per_rready === 1'b1)
        lse_report::fail("peripheral port BREADY or RREADY before noc_ready");
      if (apb_if.psel === 1'b1 && apb_if.penable === 1'b1 && apb_if.pready === 1'b1)
        lse_report::fail("APB access completed before noc_ready");
      if (rst_n !== 1'b1) ready_seen = 0;
    end else if (!ready_seen) begin
      ready_seen  = 1;
      ready_cycle = dv_cycle;
    end
    if (rst_n === 1'b1 && ready_seen) begin
      if ($isunknown(
              {
                noc_cl_req_crd,
                noc_cl_rsp_crd,
                noc_cl_dat_crd,
                noc_cl_up_active_ack,
                noc_cl_down_active_req,
                noc_cl_syscoack,
                noc_mem_arvalid,
                noc_mem_awvalid,
                noc_mem_wvalid,
                noc_apb_pready_known()
              }
          ))
        lse_report::fail("control output unknown after noc_ready");
      if ($isunknown({noc_io_awready, noc_io_wready, noc_io_arready, noc_io_bvalid, noc_io_rvalid}))
        lse_report::fail("I/O port control output unknown after noc_ready");
      if ($isunknown({noc_per_awvalid, noc_per_wvalid, noc_per_arvalid, noc_per_bready,
                      noc_per_rready}))
        lse_report::fail("peripheral port control output unknown after noc_ready");
      if (noc_per_bready !== 1'b1) lse_report::fail("peripheral port BREADY low after noc_ready");
    end
  end

  function automatic logic noc_apb_pready_known();
    return apb_if.psel === 1'b1 ? apb_if.pready : 1'b0;
  endfunction

  // TESTS
  string test_name;
  longint unsigned seed;
  longint unsigned max_cycles;

  `include "lse_top_tests.svh"
  `include "lse_top_io_tests.svh"
  `include "lse_top_ras_tests.svh"
  `include "lse_top_atomic_tests.svh"
  `include "lse_top_cov_tests.svh"
  `include "lse_top_pressure_tests.svh"
  `include "lse_top_home_tests.svh"
  `include "lse_top_credit_tests.svh"
  `include "lse_top_rule_tests.svh"

  initial begin
    rst_n = 1'b0;
    // the interface handles are set by the generate blocks at time zero
    #1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "startup";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    lse_report::verbose = $test$plusargs("verbose");
    lse_dv_cov::inst = new();
    build_env();
    lse_report::info($sformatf("test %s on %m, seed %0d", test_name, seed));
    hold_models();
    start_models();
    fork
      run_test(test_name);
      begin
        wait (dv_cycle >= max_cycles);
        lse_report::fail($sformatf("watchdog: test ran past %0d cycles", max_cycles));
      end
    join_any
    end_of_test();
  end

endmodule

// PURGE SIDEBAND
// Each slice's purge busy bits, watched through a bind. A netlist that keeps
// no slice module leaves the bind without a target and the watch unused.
module lse_tb_purge_watch #(
    parameter int unsigned Clusters = 4
) (
    input logic clk,
    input logic [Clusters-1:0] busy
);
  import lse_pkg::*;
  import lse_dv_pkg::*;
  bit [Clusters-1:0] busy_before = '0;
  int slice = -1;

  initial slice = lse_ref_model::slice_of_path($sformatf("%m"),
                                               Clusters > 4 ? BUILD_LARGE : BUILD_SMALL);

  always @(posedge clk) begin
    for (int c = 0; c < Clusters; c++)
      if (!$isunknown(busy[c]) && busy[c] != busy_before[c]) begin
        lse_ref_model::purge_event(slice, c, busy[c]);
        busy_before[c] = busy[c];
      end
  end
endmodule

bind lse_hn_slice lse_tb_purge_watch #(.Clusters(Clusters)) u_tb_purge_watch (
    .clk (clk),
    .busy(hn_cp_purge_busy)
);
