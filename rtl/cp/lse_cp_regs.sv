// Cluster port registers above offset 0x100 and the address map window.
module lse_cp_regs
  import lse_pkg::*;
  import lse_cp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  cfg_req_t page_unit_cfg,
    output cfg_rsp_t unit_page_cfg,
    output cfg_req_t cfg_sam,
    input  cfg_rsp_t sam_cfg,

    output cp_time_t timeout,
    output logic     isolation_clear,

    input logic [7:0]    isolation_status,
    input logic [6:0]    req_busy,
    input logic [5:0]    snp_busy,
    input logic [6:0]    grants_unused,
    input logic [7:0]    retries_waiting,
    input link_state_e   up_state,
    input link_state_e   down_state,
    input domain_state_e domain_state
);

  localparam logic [CfgOffsetWidth-1:0] SamFirst = 10'h040;
  localparam logic [CfgOffsetWidth-1:0] SamLast = 10'h0BF;
  localparam logic [CfgOffsetWidth-1:0] TimeoutWord = 10'h0C0;
  localparam logic [CfgOffsetWidth-1:0] IsolationWord = 10'h0C1;
  localparam logic [CfgOffsetWidth-1:0] OccupancyWord = 10'h0C2;
  localparam logic [CfgOffsetWidth-1:0] LinkWord = 10'h0C3;

  logic sam_select;
  logic sam_pending_q;
  cfg_rsp_t own_rsp_q;
  cp_time_t timeout_q;
  logic [31:0] read_word;
  logic own_write;

  assign sam_select = page_unit_cfg.offset >= SamFirst && page_unit_cfg.offset <= SamLast;

  always_comb begin
    cfg_sam = page_unit_cfg;
    cfg_sam.valid = page_unit_cfg.valid && sam_select;
    cfg_sam.offset = page_unit_cfg.offset - SamFirst;
  end

  // READ
  always_comb begin
    case (page_unit_cfg.offset)
      TimeoutWord: read_word = 32'(timeout_q);
      IsolationWord: read_word = {24'd0, isolation_status};
      OccupancyWord:
      read_word = {retries_waiting, 1'b0, grants_unused, 2'd0, snp_busy, 1'b0, req_busy};
      LinkWord: read_word = {26'd0, domain_state, down_state, up_state};
      default: read_word = '0;
    endcase
  end

  assign own_write = page_unit_cfg.valid && page_unit_cfg.write && !sam_select;

  // WRITE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_q <= cp_time_t'(TimeoutReset);
      isolation_clear <= 1'b0;
    end else begin
      isolation_clear <= own_write && page_unit_cfg.offset == IsolationWord &&
          page_unit_cfg.strb[3] && page_unit_cfg.wdata[31];
      if (own_write && page_unit_cfg.offset == TimeoutWord) begin
        if (page_unit_cfg.strb[0]) timeout_q[7:0] <= page_unit_cfg.wdata[7:0];
        if (page_unit_cfg.strb[1]) timeout_q[15:8] <= page_unit_cfg.wdata[15:8];
        if (page_unit_cfg.strb[2]) timeout_q[19:16] <= page_unit_cfg.wdata[19:16];
      end
    end
  end

  assign timeout = timeout_q;

  // ANSWER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sam_pending_q <= 1'b0;
      own_rsp_q <= '0;
    end else begin
      sam_pending_q   <= page_unit_cfg.valid && sam_select;
      own_rsp_q.valid <= page_unit_cfg.valid && !sam_select;
      own_rsp_q.err   <= 1'b0;
      own_rsp_q.rdata <= page_unit_cfg.write ? 32'd0 : read_word;
    end
  end

  assign unit_page_cfg = sam_pending_q ? sam_cfg : own_rsp_q;

endmodule
