// Unit registers of the home slice.
module lse_hn_regs
  import lse_pkg::*;
  import lse_hn_pkg::*;
#(
    parameter int unsigned Entries = 64,
    parameter int unsigned Slices = 8,
    localparam int unsigned CountWidth = EntryWidth + 1,
    localparam int unsigned LimitWidth = 7
) (
    input logic clk,
    input logic rst_n,

    input  cfg_req_t page_cfg_req,
    output cfg_rsp_t page_cfg_rsp,

    output cfg_req_t sam_cfg_req,
    input  cfg_rsp_t sam_cfg_rsp,
    output cfg_req_t tags_cfg_req,
    input  cfg_rsp_t tags_cfg_rsp,
    output cfg_req_t data_cfg_req,
    input  cfg_rsp_t data_cfg_rsp,
    output cfg_req_t sf_cfg_req,
    input  cfg_rsp_t sf_cfg_rsp,
    output cfg_req_t part_cfg_req,
    input  cfg_rsp_t part_cfg_rsp,

    output logic [ QosClasses-1:0][CountWidth-1:0] class_min,
    output logic [MaxMemPorts-1:0][LimitWidth-1:0] read_limit,
    output logic [MaxMemPorts-1:0][LimitWidth-1:0] write_limit,

    input  logic                                   hn_ready,
    input  logic [ CountWidth-1:0]                 free_count,
    input  logic [ QosClasses-1:0][CountWidth-1:0] class_used,
    input  logic [ QosClasses-1:0][CountWidth-1:0] class_granted,
    input  logic [MaxMemPorts-1:0][LimitWidth-1:0] reads_out,
    input  logic [MaxMemPorts-1:0][LimitWidth-1:0] writes_out,
    input  logic                                   protocol_error,
    output logic [           15:0]                 scrub_interval,
    output logic                                   release_req,
    input  logic                                   release_busy
);

  // word offsets
  localparam logic [CfgOffsetWidth-1:0] SamBase = 10'h040;
  localparam logic [CfgOffsetWidth-1:0] TagsBase = 10'h050;
  localparam logic [CfgOffsetWidth-1:0] DataBase = 10'h058;
  localparam logic [CfgOffsetWidth-1:0] SfBase = 10'h060;
  localparam logic [CfgOffsetWidth-1:0] PartBase = 10'h0C0;
  localparam logic [CfgOffsetWidth-1:0] ClassMinReg = 10'h080;
  localparam logic [CfgOffsetWidth-1:0] LimitBase = 10'h081;
  localparam logic [CfgOffsetWidth-1:0] StatusReg = 10'h090;
  localparam logic [CfgOffsetWidth-1:0] UsedReg = 10'h091;
  localparam logic [CfgOffsetWidth-1:0] GrantedReg = 10'h092;
  localparam logic [CfgOffsetWidth-1:0] ProtocolReg = 10'h093;
  localparam logic [CfgOffsetWidth-1:0] OutBase = 10'h094;
  localparam logic [CfgOffsetWidth-1:0] ScrubReg = 10'h09C;
  localparam logic [CfgOffsetWidth-1:0] ReleaseReg = 10'h09D;

  localparam logic [CountWidth-1:0] ClassMinReset = (Entries >= 32) ? CountWidth'(4) : '0;
  localparam logic [LimitWidth-1:0] ReadLimitReset = LimitWidth'(64 / Slices);
  localparam logic [LimitWidth-1:0] WriteLimitReset = LimitWidth'(32 / Slices);

  // ROUTING
  logic in_sam;
  logic in_tags;
  logic in_data;
  logic in_sf;
  logic in_part;

  assign in_sam  = page_cfg_req.offset[CfgOffsetWidth-1:3] == SamBase[CfgOffsetWidth-1:3];
  assign in_tags = page_cfg_req.offset[CfgOffsetWidth-1:3] == TagsBase[CfgOffsetWidth-1:3];
  assign in_data = page_cfg_req.offset[CfgOffsetWidth-1:3] == DataBase[CfgOffsetWidth-1:3];
  assign in_sf   = page_cfg_req.offset[CfgOffsetWidth-1:3] == SfBase[CfgOffsetWidth-1:3];
  assign in_part = page_cfg_req.offset[CfgOffsetWidth-1:3] == PartBase[CfgOffsetWidth-1:3];

  always_comb begin
    sam_cfg_req        = page_cfg_req;
    sam_cfg_req.valid  = page_cfg_req.valid && in_sam;
    tags_cfg_req       = page_cfg_req;
    tags_cfg_req.valid = page_cfg_req.valid && in_tags;
    data_cfg_req       = page_cfg_req;
    data_cfg_req.valid = page_cfg_req.valid && in_data;
    sf_cfg_req         = page_cfg_req;
    sf_cfg_req.valid   = page_cfg_req.valid && in_sf;
    part_cfg_req       = page_cfg_req;
    part_cfg_req.valid = page_cfg_req.valid && in_part;
  end

  // OWN REGISTERS
  logic            own;
  logic            own_write;
  logic     [31:0] protocol_count_q;
  cfg_rsp_t        own_rsp_q;
  logic     [31:0] read_value;

  assign own       = page_cfg_req.valid && !in_sam && !in_tags && !in_data && !in_sf && !in_part;
  assign own_write = own && page_cfg_req.write;

  always_comb begin
    read_value = '0;
    if (page_cfg_req.offset == ClassMinReg) begin
      for (int c = 0; c < QosClasses; c++) read_value[8*c+:8] = 8'(class_min[c]);
    end else if (page_cfg_req.offset == StatusReg) begin
      read_value[7:0] = 8'(CountWidth'(Entries - 1) - free_count);
      read_value[16]  = hn_ready;
    end else if (page_cfg_req.offset == UsedReg) begin
      for (int c = 0; c < QosClasses; c++) read_value[8*c+:8] = 8'(class_used[c]);
    end else if (page_cfg_req.offset == GrantedReg) begin
      for (int c = 0; c < QosClasses; c++) read_value[8*c+:8] = 8'(class_granted[c]);
    end else if (page_cfg_req.offset == ProtocolReg) begin
      read_value = protocol_count_q;
    end else if (page_cfg_req.offset == ScrubReg) begin
      read_value[15:0] = scrub_interval;
    end else if (page_cfg_req.offset == ReleaseReg) begin
      read_value[0] = release_busy;
    end
    for (int p = 0; p < MaxMemPorts; p++) begin
      if (page_cfg_req.offset == LimitBase + CfgOffsetWidth'(p)) begin
        read_value[6:0]  = read_limit[p];
        read_value[14:8] = write_limit[p];
      end
      if (page_cfg_req.offset == OutBase + CfgOffsetWidth'(p)) begin
        read_value[6:0]  = reads_out[p];
        read_value[14:8] = writes_out[p];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_min        <= {QosClasses{ClassMinReset}};
      read_limit       <= {MaxMemPorts{ReadLimitReset}};
      write_limit      <= {MaxMemPorts{WriteLimitReset}};
      protocol_count_q <= '0;
      own_rsp_q        <= '0;
      scrub_interval   <= '0;
    end else begin
      own_rsp_q.valid <= own;
      own_rsp_q.err   <= 1'b0;
      own_rsp_q.rdata <= (own && !page_cfg_req.write) ? read_value : '0;
      if (own_write && page_cfg_req.offset == ClassMinReg) begin
        for (int c = 0; c < QosClasses; c++)
        if (page_cfg_req.strb[c]) class_min[c] <= CountWidth'(page_cfg_req.wdata[8*c+:7]);
      end
      for (int p = 0; p < MaxMemPorts; p++) begin
        if (own_write && page_cfg_req.offset == LimitBase + CfgOffsetWidth'(p)) begin
          if (page_cfg_req.strb[0]) read_limit[p] <= page_cfg_req.wdata[6:0];
          if (page_cfg_req.strb[1]) write_limit[p] <= page_cfg_req.wdata[14:8];
        end
      end
      if (own_write && page_cfg_req.offset == ScrubReg) begin
        if (page_cfg_req.strb[0]) scrub_interval[7:0] <= page_cfg_req.wdata[7:0];
        if (page_cfg_req.strb[1]) scrub_interval[15:8] <= page_cfg_req.wdata[15:8];
      end
      if (own_write && page_cfg_req.offset == ProtocolReg) protocol_count_q <= '0;
      else if (protocol_error && protocol_count_q != '1)
        protocol_count_q <= protocol_count_q + 1'b1;
    end
  end

  assign release_req = own_write && page_cfg_req.offset == ReleaseReg && page_cfg_req.strb[0] &&
      page_cfg_req.wdata[0];

  // The map holds its last answer, which is unknown until its first access,
  // so every answer is gated by its own valid before the merge.
  assign page_cfg_rsp.valid = own_rsp_q.valid || sam_cfg_rsp.valid || tags_cfg_rsp.valid ||
      data_cfg_rsp.valid || sf_cfg_rsp.valid || part_cfg_rsp.valid;
  assign page_cfg_rsp.err = 1'b0;
  assign page_cfg_rsp.rdata = (own_rsp_q.valid ? own_rsp_q.rdata : '0) |
      (sam_cfg_rsp.valid ? sam_cfg_rsp.rdata : '0) | (tags_cfg_rsp.valid ? tags_cfg_rsp.rdata : '0) |
      (data_cfg_rsp.valid ? data_cfg_rsp.rdata : '0) | (sf_cfg_rsp.valid ? sf_cfg_rsp.rdata : '0) |
      (part_cfg_rsp.valid ? part_cfg_rsp.rdata : '0);

endmodule
