// Unit registers of the misc node device page.
module lse_misc_regs (
    input  logic                      clk,
    input  logic                      rst_n,
    input  lse_pkg::cfg_req_t         page_unit_cfg,
    output lse_pkg::cfg_rsp_t         unit_page_cfg,
    input  logic                      req_stat_default,
    input  logic                      req_stat_retry,
    input  lse_pkg::req_flit_t        req_stat_flit,
    input  logic                      dvm_stat_done,
    input  logic               [31:0] dvm_status
);

  import lse_pkg::*;

  // WORD OFFSETS
  localparam logic [CfgOffsetWidth-1:0] OffsetDefaultCount = 10'h040;  // 0x100
  localparam logic [CfgOffsetWidth-1:0] OffsetDefaultAddrLo = 10'h041;  // 0x104
  localparam logic [CfgOffsetWidth-1:0] OffsetDefaultAddrHi = 10'h042;  // 0x108
  localparam logic [CfgOffsetWidth-1:0] OffsetRetryCount = 10'h043;  // 0x10C
  localparam logic [CfgOffsetWidth-1:0] OffsetDvmCount = 10'h044;  // 0x110
  localparam logic [CfgOffsetWidth-1:0] OffsetDvmStatus = 10'h045;  // 0x114

  logic [31:0] default_count_q;
  logic [31:0] retry_count_q;
  logic [31:0] dvm_count_q;
  pa_t default_addr_q;
  node_id_t default_src_q;
  req_op_e default_opcode_q;
  cfg_rsp_t rsp_q;

  // Every unit register is read-only, and only the identity of a request is kept.
  logic unused_bits;
  assign unused_bits = ^{page_unit_cfg, req_stat_flit};

  // COUNTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      default_count_q <= '0;
    end else if (req_stat_default) begin
      default_count_q <= default_count_q + 32'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_count_q <= '0;
    end else if (req_stat_retry) begin
      retry_count_q <= retry_count_q + 32'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dvm_count_q <= '0;
    end else if (dvm_stat_done) begin
      dvm_count_q <= dvm_count_q + 32'd1;
    end
  end

  // LAST DEFAULT TARGET REQUEST
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      default_addr_q <= '0;
      default_src_q <= '0;
      default_opcode_q <= REQ_LCRD_RETURN;
    end else if (req_stat_default) begin
      default_addr_q <= req_stat_flit.addr;
      default_src_q <= req_stat_flit.src_id;
      default_opcode_q <= req_stat_flit.opcode;
    end
  end

  // READ PORT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
    end else begin
      rsp_q.valid <= page_unit_cfg.valid;
      rsp_q.err   <= 1'b0;
      rsp_q.rdata <= '0;
      if (page_unit_cfg.valid && !page_unit_cfg.write) begin
        case (page_unit_cfg.offset)
          OffsetDefaultCount: rsp_q.rdata <= default_count_q;
          OffsetDefaultAddrLo: rsp_q.rdata <= default_addr_q[31:0];
          OffsetDefaultAddrHi:
          rsp_q.rdata <= {
            2'b0, default_opcode_q, 1'b0, default_src_q, default_addr_q[PaWidth-1:32]
          };
          OffsetRetryCount: rsp_q.rdata <= retry_count_q;
          OffsetDvmCount: rsp_q.rdata <= dvm_count_q;
          OffsetDvmStatus: rsp_q.rdata <= dvm_status;
          default: rsp_q.rdata <= '0;
        endcase
      end
    end
  end

  assign unit_page_cfg = rsp_q;

endmodule
