// One AXI4 link between a fabric manager and a testbench subordinate, or back.
interface lse_axi_if (
    input logic clk
);
  import lse_pkg::*;

  axi_ax_t aw;
  logic    awvalid;
  logic    awready;
  axi_w_t  w;
  logic    wvalid;
  logic    wready;
  axi_b_t  b;
  logic    bvalid;
  logic    bready;
  axi_ax_t ar;
  logic    arvalid;
  logic    arready;
  axi_r_t  r;
  logic    rvalid;
  logic    rready;

endinterface
