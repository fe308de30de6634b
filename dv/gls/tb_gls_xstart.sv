// Starts the small build from unknown flops and runs it idle through reset.
module tb_gls_xstart;
  timeunit 1ns; timeprecision 1ps;
  import lse_pkg::*;

  localparam int unsigned Clusters = num_clusters(BUILD_SMALL);
  localparam int unsigned MemPorts = num_mem_ports(BUILD_SMALL);
  localparam int unsigned IoPorts = IoBridges * IoBridgeAxiPorts;
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned ReadyLimit = 20000;  // cycles for the array sweeps to finish
  localparam int unsigned RunCycles = 200;  // checked cycles once noc_ready is asserted

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // IDLE INPUTS
  // Every input other than the resets is held at zero: no valid, no ready.
  logic      [Clusters-1:0] cl_noc_rst_n;
  req_chan_t [Clusters-1:0] cl_noc_req = '0;
  rsp_chan_t [Clusters-1:0] cl_noc_rsp = '0;
  dat_chan_t [Clusters-1:0] cl_noc_dat = '0;
  logic      [Clusters-1:0] cl_quiet = '0;
  axi_b_t    [MemPorts-1:0] mem_noc_b = '0;
  axi_r_t    [MemPorts-1:0] mem_noc_r = '0;
  logic      [MemPorts-1:0] mem_quiet = '0;
  axi_ax_t   [ IoPorts-1:0] io_noc_ax = '0;
  axi_w_t    [ IoPorts-1:0] io_noc_w = '0;
  logic      [ IoPorts-1:0] io_quiet = '0;
  axi_b_t                   per_noc_b = '0;
  axi_r_t                   per_noc_r = '0;

  assign cl_noc_rst_n = {Clusters{rst_n}};

  // DUT
  lse_noc_small dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .noc_ready             (),
      .cl_noc_rst_n          (cl_noc_rst_n),
      .cl_noc_req            (cl_noc_req),
      .noc_cl_req_crd        (),
      .cl_noc_rsp            (cl_noc_rsp),
      .noc_cl_rsp_crd        (),
      .cl_noc_dat            (cl_noc_dat),
      .noc_cl_dat_crd        (),
      .noc_cl_rsp            (),
      .cl_noc_rsp_crd        (cl_quiet),
      .noc_cl_dat            (),
      .cl_noc_dat_crd        (cl_quiet),
      .noc_cl_snp            (),
      .cl_noc_snp_crd        (cl_quiet),
      .cl_noc_up_active_req  (cl_quiet),
      .noc_cl_up_active_ack  (),
      .noc_cl_down_active_req(),
      .cl_noc_down_active_ack(cl_quiet),
      .cl_noc_syscoreq       (cl_quiet),
      .noc_cl_syscoack       (),
      .noc_mem_aw            (),
      .noc_mem_awvalid       (),
      .mem_noc_awready       (mem_quiet),
      .noc_mem_w             (),
      .noc_mem_wvalid        (),
      .mem_noc_wready        (mem_quiet),
      .mem_noc_b             (mem_noc_b),
      .mem_noc_bvalid        (mem_quiet),
      .noc_mem_bready        (),
      .noc_mem_ar            (),
      .noc_mem_arvalid       (),
      .mem_noc_arready       (mem_quiet),
      .mem_noc_r             (mem_noc_r),
      .mem_noc_rvalid        (mem_quiet),
      .noc_mem_rready        (),
      .io_noc_aw             (io_noc_ax),
      .io_noc_awvalid        (io_quiet),
      .noc_io_awready        (),
      .io_noc_w              (io_noc_w),
      .io_noc_wvalid         (io_quiet),
      .noc_io_wready         (),
      .noc_io_b              (),
      .noc_io_bvalid         (),
      .io_noc_bready         (io_quiet),
      .io_noc_ar             (io_noc_ax),
      .io_noc_arvalid        (io_quiet),
      .noc_io_arready        (),
      .noc_io_r              (),
      .noc_io_rvalid         (),
      .io_noc_rready         (io_quiet),
      .noc_per_aw            (),
      .noc_per_awvalid       (),
      .per_noc_awready       (1'b0),
      .noc_per_w             (),
      .noc_per_wvalid        (),
      .per_noc_wready        (1'b0),
      .per_noc_b             (per_noc_b),
      .per_noc_bvalid        (1'b0),
      .noc_per_bready        (),
      .noc_per_ar            (),
      .noc_per_arvalid       (),
      .per_noc_arready       (1'b0),
      .per_noc_r             (per_noc_r),
      .per_noc_rvalid        (1'b0),
      .noc_per_rready        (),
      .apb_noc_psel          (1'b0),
      .apb_noc_penable       (1'b0),
      .apb_noc_pwrite        (1'b0),
      .apb_noc_paddr         ('0),
      .apb_noc_pwdata        ('0),
      .apb_noc_pstrb         ('0),
      .apb_noc_pprot         ('0),
      .noc_apb_prdata        (),
      .noc_apb_pready        (),
      .noc_apb_pslverr       (),
      .noc_irq_fault         (),
      .noc_irq_recovery      (),
      .noc_irq_critical      ()
  );

  // RUN
  // The reset input itself starts unknown for a cycle, as at power-up.
  int unsigned cycles = 0;
  int unsigned checked;
  int unsigned failed;

  initial begin
    rst_n = 1'bx;
    repeat (1) @(negedge clk);
    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    while (dut.noc_ready !== 1'b1 && cycles < ReadyLimit) begin
      @(negedge clk);
      cycles++;
    end
    $display("noc_ready %b after %0d cycles", dut.noc_ready, cycles);
    repeat (RunCycles) @(negedge clk);

    checked = dut.u_gls_xcheck.checked_edges;
    failed = dut.u_gls_xcheck.failed_edges;
    if (checked != cycles + RunCycles) begin
      $error("checked %0d edges after reset, expected %0d", checked, cycles + RunCycles);
      failed++;
    end
    if (dut.noc_ready !== 1'b1) begin
      $error("noc_ready not asserted within %0d cycles", ReadyLimit);
      failed++;
    end
    $display("%0d passed, %0d failed", checked - dut.u_gls_xcheck.failed_edges, failed);
    $finish;
  end
endmodule
