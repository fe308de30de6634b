// Checks that the small build's control outputs are known once it leaves reset.
module lse_gls_xcheck
  import lse_pkg::*;
#(
    parameter int unsigned Clusters = 4,
    parameter int unsigned MemPorts = 2,
    parameter int unsigned IoPorts = 6
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          noc_ready,
    input logic       [Clusters-1:0]     noc_cl_req_crd,
    input logic       [Clusters-1:0]     noc_cl_rsp_crd,
    input logic       [Clusters-1:0]     noc_cl_dat_crd,
    input rsp_chan_t  [Clusters-1:0]     noc_cl_rsp,
    input dat_chan_t  [Clusters-1:0]     noc_cl_dat,
    input snp_chan_t  [Clusters-1:0]     noc_cl_snp,
    input logic       [Clusters-1:0]     noc_cl_up_active_ack,
    input logic       [Clusters-1:0]     noc_cl_down_active_req,
    input logic       [Clusters-1:0]     noc_cl_syscoack,
    input logic       [MemPorts-1:0]     noc_mem_awvalid,
    input logic       [MemPorts-1:0]     noc_mem_wvalid,
    input logic       [MemPorts-1:0]     noc_mem_bready,
    input logic       [MemPorts-1:0]     noc_mem_arvalid,
    input logic       [MemPorts-1:0]     noc_mem_rready,
    input logic       [ IoPorts-1:0]     noc_io_awready,
    input logic       [ IoPorts-1:0]     noc_io_wready,
    input logic       [ IoPorts-1:0]     noc_io_bvalid,
    input logic       [ IoPorts-1:0]     noc_io_arready,
    input logic       [ IoPorts-1:0]     noc_io_rvalid,
    input logic                          noc_per_awvalid,
    input logic                          noc_per_wvalid,
    input logic                          noc_per_bready,
    input logic                          noc_per_arvalid,
    input logic                          noc_per_rready,
    input logic       [            31:0] noc_apb_prdata,
    input logic                          noc_apb_pready,
    input logic                          noc_apb_pslverr,
    input logic                          noc_irq_fault,
    input logic                          noc_irq_recovery,
    input logic                          noc_irq_critical
);

  // CONTROL OUTPUTS
  logic [Clusters-1:0] rsp_valid;
  logic [Clusters-1:0] dat_valid;
  logic [Clusters-1:0] snp_valid;

  for (genvar i = 0; i < Clusters; i++) begin : g_valid
    assign rsp_valid[i] = noc_cl_rsp[i].valid;
    assign dat_valid[i] = noc_cl_dat[i].valid;
    assign snp_valid[i] = noc_cl_snp[i].valid;
  end

  wire [Clusters*9-1:0] cluster_controls = {
    noc_cl_req_crd, noc_cl_rsp_crd, noc_cl_dat_crd, rsp_valid, dat_valid, snp_valid,
    noc_cl_up_active_ack, noc_cl_down_active_req, noc_cl_syscoack
  };
  wire [MemPorts*5-1:0] mem_controls = {
    noc_mem_awvalid, noc_mem_wvalid, noc_mem_bready, noc_mem_arvalid, noc_mem_rready
  };
  wire [IoPorts*5-1:0] io_controls = {
    noc_io_awready, noc_io_wready, noc_io_bvalid, noc_io_arready, noc_io_rvalid
  };
  wire [10:0] other_controls = {
    noc_ready, noc_per_awvalid, noc_per_wvalid, noc_per_bready, noc_per_arvalid,
    noc_per_rready, noc_apb_pready, noc_apb_pslverr, noc_irq_fault, noc_irq_recovery,
    noc_irq_critical
  };

  // CHECKS
  // Every edge after the reset input is released counts, from the first one.
  int unsigned checked_edges = 0;
  int unsigned failed_edges = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      checked_edges++;
      if ($isunknown({cluster_controls, mem_controls, io_controls, other_controls}) ||
          (noc_apb_pready === 1'b1 && $isunknown(noc_apb_prdata)))
        failed_edges++;
    end
  end

  a_cluster_known : assert property (@(posedge clk) rst_n === 1'b1 |-> !$isunknown(cluster_controls))
  else $error("unknown cluster link control %b", cluster_controls);
  a_mem_known : assert property (@(posedge clk) rst_n === 1'b1 |-> !$isunknown(mem_controls))
  else $error("unknown memory port control %b", mem_controls);
  a_io_known : assert property (@(posedge clk) rst_n === 1'b1 |-> !$isunknown(io_controls))
  else $error("unknown I/O port control %b", io_controls);
  a_other_known : assert property (@(posedge clk) rst_n === 1'b1 |-> !$isunknown(other_controls))
  else $error("unknown ready, peripheral, APB or interrupt output %b", other_controls);
  a_prdata_known : assert property (@(posedge clk) rst_n === 1'b1 && noc_apb_pready === 1'b1
                                    |-> !$isunknown(noc_apb_prdata))
  else $error("unknown APB read data with pready");

endmodule
