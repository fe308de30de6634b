// Home address map: picks the memory port for a physical address.
module lse_hn_sam
  import lse_pkg::*;
#(
    parameter int unsigned MemPorts = 6,
    parameter logic [MaxMemPorts-1:0][NodeIdWidth-1:0] MemIds = '0,
    parameter logic [CfgOffsetWidth-1:0] CfgBase = 10'h040,
    localparam int unsigned PortWidth = 3
) (
    input logic clk,
    input logic rst_n,

    // registers
    input  cfg_req_t hn_sam_cfg,
    output cfg_rsp_t sam_hn_cfg,

    // lookup
    input  logic                     hn_sam_valid,
    input  pa_t                      hn_sam_addr,
    input  logic                     hn_sam_advance,    // low holds both stages
    output logic                     sam_hn_valid,
    output node_id_t                 sam_hn_target,
    output logic     [PortWidth-1:0] sam_hn_port,
    output logic                     sam_hn_port_valid  // target is one of MemIds
);

  localparam int unsigned BaseLow = 16;  // regions are aligned to 64 KiB at least
  localparam int unsigned BaseWidth = PaWidth - BaseLow;
  localparam int unsigned PositionWidth = 6;
  localparam int unsigned Stripes = MaxMemPorts;

  // MODULO TABLES
  function automatic logic [7:0][PortWidth-1:0] modulo_table(int unsigned divisor);
    logic [7:0][PortWidth-1:0] table_value;
    for (int unsigned x = 0; x < 8; x++) table_value[x] = PortWidth'(x % divisor);
    return table_value;
  endfunction

  // Address bits of the line that fold into each bit of the four-way stripe.
  function automatic logic [PaWidth-1:0] fold_mask(int unsigned phase);
    logic [PaWidth-1:0] mask = '0;
    for (int j = LineOffsetWidth; j < PaWidth; j++) mask[j] = (j - LineOffsetWidth) % 2 == phase;
    return mask;
  endfunction

  localparam logic [PaWidth-1:0] FoldEven = fold_mask(0);
  localparam logic [PaWidth-1:0] FoldOdd = fold_mask(1);

  localparam logic [7:0][PortWidth-1:0] Modulo3 = modulo_table(3);
  localparam logic [7:0][PortWidth-1:0] Modulo5 = modulo_table(5);
  localparam logic [7:0][PortWidth-1:0] Modulo6 = modulo_table(6);

  // REGISTER MAP (word offsets from CfgBase)
  localparam logic [CfgOffsetWidth-1:0] OffControl = CfgBase + 10'd0;
  localparam logic [CfgOffsetWidth-1:0] OffTopBits = CfgBase + 10'd1;
  localparam logic [CfgOffsetWidth-1:0] OffStripeMap = CfgBase + 10'd2;
  localparam logic [CfgOffsetWidth-1:0] OffRegion0Base = CfgBase + 10'd4;
  localparam logic [CfgOffsetWidth-1:0] OffRegion0Ctrl = CfgBase + 10'd5;
  localparam logic [CfgOffsetWidth-1:0] OffRegion1Base = CfgBase + 10'd6;
  localparam logic [CfgOffsetWidth-1:0] OffRegion1Ctrl = CfgBase + 10'd7;
  localparam logic [CfgOffsetWidth-1:0] OffEnd = CfgBase + 10'd8;

  // RESET VALUES
  function automatic logic [Stripes-1:0][PortWidth-1:0] identity_map();
    logic [Stripes-1:0][PortWidth-1:0] map;
    for (int unsigned i = 0; i < Stripes; i++) map[i] = PortWidth'(i);
    return map;
  endfunction

  localparam logic [PortWidth-1:0] ResetCount = PortWidth'(MemPorts);
  localparam logic [Stripes-1:0][PortWidth-1:0] ResetMap = identity_map();

  // REGISTERS
  logic [PortWidth-1:0] stripe_count_q;
  logic [2:0][PositionWidth-1:0] top_bit_q;
  logic [Stripes-1:0][PortWidth-1:0] stripe_map_q;
  logic [1:0] region_enable_q;
  logic [1:0][BaseWidth-1:0] region_base_q;
  logic [1:0][PositionWidth-1:0] region_size_q;  // log2 of the size in bytes
  logic [1:0][BaseWidth-1:0] region_mask_q;  // base bits that take part
  node_id_t [1:0] region_target_q;
  logic [1:0][PortWidth-1:0] region_port_q;
  logic [1:0] region_port_valid_q;

  logic cfg_hit;
  logic cfg_write;
  logic [31:0] cfg_mask;
  logic [31:0] cfg_rdata;
  logic [31:0] control_word;
  logic [31:0] top_bits_word;
  logic [31:0] stripe_map_word;
  logic [1:0][31:0] region_ctrl_word;

  assign cfg_hit = hn_sam_cfg.valid && (hn_sam_cfg.offset >= CfgBase) &&
      (hn_sam_cfg.offset < OffEnd);
  assign cfg_write = cfg_hit && hn_sam_cfg.write;

  always_comb begin
    for (int b = 0; b < 4; b++) cfg_mask[8*b+:8] = {8{hn_sam_cfg.strb[b]}};
  end

  always_comb begin
    control_word = '0;
    control_word[PortWidth-1:0] = stripe_count_q;
    top_bits_word = '0;
    for (int i = 0; i < 3; i++) top_bits_word[8*i+:PositionWidth] = top_bit_q[i];
    stripe_map_word = '0;
    stripe_map_word[Stripes*PortWidth-1:0] = stripe_map_q;
    for (int r = 0; r < 2; r++) begin
      region_ctrl_word[r] = '0;
      region_ctrl_word[r][0] = region_enable_q[r];
      region_ctrl_word[r][8+:PositionWidth] = region_size_q[r];
      region_ctrl_word[r][16+:NodeIdWidth] = region_target_q[r];
    end
  end

  always_comb begin
    case (hn_sam_cfg.offset)
      OffControl: cfg_rdata = control_word;
      OffTopBits: cfg_rdata = top_bits_word;
      OffStripeMap: cfg_rdata = stripe_map_word;
      OffRegion0Base: cfg_rdata = region_base_q[0];
      OffRegion0Ctrl: cfg_rdata = region_ctrl_word[0];
      OffRegion1Base: cfg_rdata = region_base_q[1];
      OffRegion1Ctrl: cfg_rdata = region_ctrl_word[1];
      default: cfg_rdata = '0;
    endcase
  end

  // merged write values
  // Reserved bits of a merged word are dropped, so lint sees them unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] control_next;
  logic [31:0] top_bits_next;
  logic [31:0] stripe_map_next;
  logic [31:0] base_next;
  logic [31:0] region_ctrl_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PositionWidth-1:0] size_next;
  logic [BaseWidth-1:0] mask_next;
  logic [PortWidth-1:0] port_next;
  logic port_valid_next;
  logic region_select;

  assign region_select = (hn_sam_cfg.offset == OffRegion1Base) ||
      (hn_sam_cfg.offset == OffRegion1Ctrl);
  assign control_next = (control_word & ~cfg_mask) | (hn_sam_cfg.wdata & cfg_mask);
  assign top_bits_next = (top_bits_word & ~cfg_mask) | (hn_sam_cfg.wdata & cfg_mask);
  assign stripe_map_next = (stripe_map_word & ~cfg_mask) | (hn_sam_cfg.wdata & cfg_mask);
  assign base_next = (region_base_q[region_select] & ~cfg_mask) | (hn_sam_cfg.wdata & cfg_mask);
  assign region_ctrl_next = (region_ctrl_word[region_select] & ~cfg_mask) |
      (hn_sam_cfg.wdata & cfg_mask);

  // Sizes are kept within 64 KiB and the whole address space, and the mask and
  // the port of the target are worked out here, once per write.
  always_comb begin
    size_next = region_ctrl_next[8+:PositionWidth];
    if (size_next < PositionWidth'(BaseLow)) size_next = PositionWidth'(BaseLow);
    if (size_next > PositionWidth'(PaWidth)) size_next = PositionWidth'(PaWidth);
    for (int k = 0; k < BaseWidth; k++) begin
      mask_next[k] = (k + BaseLow) >= int'(size_next);
    end
    port_next = '0;
    port_valid_next = 1'b0;
    for (int i = MemPorts - 1; i >= 0; i--) begin
      if (MemIds[i] == region_ctrl_next[16+:NodeIdWidth]) begin
        port_next = PortWidth'(i);
        port_valid_next = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stripe_count_q <= ResetCount;
      top_bit_q[0] <= PositionWidth'(30);
      top_bit_q[1] <= PositionWidth'(31);
      top_bit_q[2] <= PositionWidth'(32);
      stripe_map_q <= ResetMap;
      region_enable_q <= '0;
      region_base_q <= '0;
      region_size_q <= {2{PositionWidth'(BaseLow)}};
      region_mask_q <= '1;
      region_target_q <= '0;
      region_port_q <= '0;
      region_port_valid_q <= '0;
    end else if (cfg_write) begin
      case (hn_sam_cfg.offset)
        OffControl: begin
          // a count of zero or above six is ignored
          if ((control_next[PortWidth-1:0] != '0) &&
              (control_next[PortWidth-1:0] <= PortWidth'(Stripes))) begin
            stripe_count_q <= control_next[PortWidth-1:0];
          end
        end
        OffTopBits: begin
          for (int i = 0; i < 3; i++) top_bit_q[i] <= top_bits_next[8*i+:PositionWidth];
        end
        OffStripeMap: stripe_map_q <= stripe_map_next[Stripes*PortWidth-1:0];
        OffRegion0Base, OffRegion1Base: region_base_q[region_select] <= base_next;
        OffRegion0Ctrl, OffRegion1Ctrl: begin
          region_enable_q[region_select] <= region_ctrl_next[0];
          region_size_q[region_select] <= size_next;
          region_mask_q[region_select] <= mask_next;
          region_target_q[region_select] <= region_ctrl_next[16+:NodeIdWidth];
          region_port_q[region_select] <= port_next;
          region_port_valid_q[region_select] <= port_valid_next;
        end
        default: ;
      endcase
    end
  end

  // register answer, only for this window
  logic cfg_valid_q;
  logic [31:0] cfg_rdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_valid_q <= 1'b0;
    end else begin
      cfg_valid_q <= cfg_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_hit) cfg_rdata_q <= hn_sam_cfg.write ? '0 : cfg_rdata;
  end

  assign sam_hn_cfg.valid = cfg_valid_q;
  assign sam_hn_cfg.err   = 1'b0;
  assign sam_hn_cfg.rdata = cfg_rdata_q;

  // STAGE 1: REGION COMPARE AND ADDRESS FOLDS
  logic [1:0] region_hit;
  logic fold_1;
  logic [1:0] fold_2;
  logic [2:0] top_value;
  logic [2:0] hash_value;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      region_hit[r] = region_enable_q[r] &&
          (((hn_sam_addr[PaWidth-1:BaseLow] ^ region_base_q[r]) & region_mask_q[r]) == '0);
    end
    fold_1 = ^hn_sam_addr[PaWidth-1:LineOffsetWidth];
    fold_2 = {^(hn_sam_addr & FoldOdd), ^(hn_sam_addr & FoldEven)};
    for (int i = 0; i < 3; i++) begin
      top_value[i] = (top_bit_q[i] < PositionWidth'(PaWidth)) ? hn_sam_addr[top_bit_q[i]] : 1'b0;
    end
    if (stripe_count_q == 3'd3) top_value[2] = 1'b0;
    hash_value = hn_sam_addr[10:8] ^ hn_sam_addr[13:11] ^ hn_sam_addr[16:14] ^ top_value;
  end

  logic valid_s1;
  logic [1:0] region_hit_s1;
  logic fold_1_s1;
  logic [1:0] fold_2_s1;
  logic [2:0] hash_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (hn_sam_advance) begin
      valid_s1 <= hn_sam_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (hn_sam_advance && hn_sam_valid) begin
      region_hit_s1 <= region_hit;
      fold_1_s1 <= fold_1;
      fold_2_s1 <= fold_2;
      hash_s1 <= hash_value;
    end
  end

  // STAGE 2: STRIPE INDEX AND TARGET
  logic [PortWidth-1:0] stripe_index;
  logic [PortWidth-1:0] stripe_port;
  node_id_t target;
  logic [PortWidth-1:0] port;
  logic port_valid;

  always_comb begin
    case (stripe_count_q)
      3'd2: stripe_index = {2'b00, fold_1_s1};
      3'd3: stripe_index = Modulo3[hash_s1];
      3'd4: stripe_index = {1'b0, fold_2_s1};
      3'd5: stripe_index = Modulo5[hash_s1];
      3'd6: stripe_index = Modulo6[hash_s1];
      default: stripe_index = '0;
    endcase
    stripe_port = '0;
    if (stripe_index < PortWidth'(Stripes)) stripe_port = stripe_map_q[stripe_index];
    // a map entry naming no port falls back to port 0
    if (stripe_port >= PortWidth'(MemPorts)) stripe_port = '0;
  end

  always_comb begin
    if (region_hit_s1[0]) begin
      target = region_target_q[0];
      port = region_port_q[0];
      port_valid = region_port_valid_q[0];
    end else if (region_hit_s1[1]) begin
      target = region_target_q[1];
      port = region_port_q[1];
      port_valid = region_port_valid_q[1];
    end else begin
      target = MemIds[stripe_port];
      port = stripe_port;
      port_valid = 1'b1;
    end
  end

  logic valid_s2;
  node_id_t target_s2;
  logic [PortWidth-1:0] port_s2;
  logic port_valid_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else if (hn_sam_advance) begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (hn_sam_advance && valid_s1) begin
      target_s2 <= target;
      port_s2 <= port;
      port_valid_s2 <= port_valid;
    end
  end

  assign sam_hn_valid = valid_s2;
  assign sam_hn_target = target_s2;
  assign sam_hn_port = port_s2;
  assign sam_hn_port_valid = port_valid_s2;

endmodule
