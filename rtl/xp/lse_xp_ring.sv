// Configuration ring hop of a crosspoint.
module lse_xp_ring #(
    parameter int unsigned DevPorts = 2,
    parameter logic [3:0] DevPresent = 4'b0011,
    parameter logic [3:0][7:0] DevPages = '0,
    parameter logic [lse_pkg::CfgPageWidth-1:0] OwnPage = lse_pkg::CfgXpPageBase
) (
    input logic clk,
    input logic rst_n,

    input  lse_pkg::cfg_flit_t ring_xp_cfg,
    output lse_pkg::cfg_flit_t xp_ring_cfg,

    output lse_pkg::cfg_req_t xp_page_cfg,
    input  lse_pkg::cfg_rsp_t page_xp_cfg,

    output lse_pkg::cfg_req_t [DevPorts-1:0] xp_dev_cfg,
    input  lse_pkg::cfg_rsp_t [DevPorts-1:0] dev_xp_cfg
);
  import lse_pkg::*;

  typedef enum logic [1:0] {
    RingIdle,
    RingWaitPage,
    RingWaitDevice
  } ring_state_e;

  ring_state_e                state_q;
  cfg_flit_t                  held_q;
  logic        [DevPorts-1:0] dev_select_q;

  // PAGE DECODE
  logic                       request;
  logic                       own_hit;
  logic        [DevPorts-1:0] dev_hit;
  logic                       take;

  assign request = ring_xp_cfg.valid && !ring_xp_cfg.is_rsp;
  assign own_hit = request && ring_xp_cfg.page == OwnPage;

  for (genvar p = 0; p < DevPorts; p++) begin : g_dev_hit
    assign dev_hit[p] = request && DevPresent[p] && ring_xp_cfg.page == DevPages[p];
  end

  assign take = state_q == RingIdle && (own_hit || |dev_hit);

  // ANSWER SELECT
  logic     answer_valid;
  cfg_rsp_t answer;

  always_comb begin
    answer = '0;
    if (state_q == RingWaitPage) answer = page_xp_cfg;
    for (int unsigned p = 0; p < DevPorts; p++) begin
      if (state_q == RingWaitDevice && dev_select_q[p]) answer = dev_xp_cfg[p];
    end
  end

  assign answer_valid = answer.valid;

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RingIdle;
      dev_select_q <= '0;
    end else if (take) begin
      state_q <= own_hit ? RingWaitPage : RingWaitDevice;
      dev_select_q <= dev_hit;
    end else if (answer_valid) begin
      state_q <= RingIdle;
      dev_select_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      held_q <= ring_xp_cfg;
    end
  end

  // RING OUTPUT
  // A flit that arrives while an access is held goes on unchanged. Only one
  // access is in flight, so it can only be a stray, and dropping it would hide
  // that from the misc node.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xp_ring_cfg <= '0;
    end else if (answer_valid) begin
      xp_ring_cfg <= held_q;
      xp_ring_cfg.is_rsp <= 1'b1;
      xp_ring_cfg.err <= answer.err;
      xp_ring_cfg.data <= answer.rdata;
    end else if (take) begin
      xp_ring_cfg <= '0;
    end else begin
      xp_ring_cfg <= ring_xp_cfg;
    end
  end

  // PAGE REQUESTS
  cfg_req_t request_next;

  always_comb begin
    request_next.valid  = 1'b1;
    request_next.write  = ring_xp_cfg.write;
    request_next.offset = ring_xp_cfg.offset;
    request_next.strb   = ring_xp_cfg.strb;
    request_next.wdata  = ring_xp_cfg.data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xp_page_cfg <= '0;
      xp_dev_cfg  <= '0;
    end else begin
      xp_page_cfg <= (take && own_hit) ? request_next : '0;
      for (int unsigned p = 0; p < DevPorts; p++) begin
        xp_dev_cfg[p] <= (take && dev_hit[p]) ? request_next : '0;
      end
    end
  end

endmodule
