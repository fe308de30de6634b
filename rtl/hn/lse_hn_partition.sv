// Way partitions of the system cache.
module lse_hn_partition
  import lse_pkg::*;
  import lse_hn_pkg::*;
#(
    parameter  int unsigned Clusters   = 16,
    parameter  int unsigned ScWays     = lse_pkg::ScWays,
    localparam int unsigned Partitions = 4,
    localparam int unsigned PartWidth  = $clog2(Partitions)
) (
    input logic clk,
    input logic rst_n,

    input  cfg_req_t part_cfg_req,  // accesses inside the block only
    output cfg_rsp_t part_cfg_rsp,

    input logic  lookup_valid,
    input logic  lookup_is_cluster,
    input cidx_t lookup_cluster,

    output logic                 allowed_valid,
    output logic [PartWidth-1:0] allowed_partition,
    output logic [   ScWays-1:0] allowed_ways,
    output logic                 allowed_none        // mask of zero: do not allocate
);

  // word offsets within the block
  localparam logic [2:0] MapClusterReg = 3'd0;
  localparam logic [2:0] MapOtherReg = 3'd1;
  localparam logic MaskBlock = 1'b1;  // words 4 to 7

  // REGISTERS
  // A mask keeps the 16-bit layout. Ways the build lacks are not stored and
  // read as zero.
  logic [  Clusters-1:0][PartWidth-1:0] map_cluster_q;
  logic [ PartWidth-1:0]                map_other_q;
  logic [Partitions-1:0][   ScWays-1:0] mask_q;
  logic [           2:0]                word;
  logic                                 write;
  logic [          31:0]                read_value;

  assign word  = part_cfg_req.offset[2:0];
  assign write = part_cfg_req.valid && part_cfg_req.write;

  always_comb begin
    read_value = '0;
    if (word == MapClusterReg) begin
      for (int unsigned c = 0; c < Clusters; c++)
      read_value[PartWidth*c+:PartWidth] = map_cluster_q[c];
    end else if (word == MapOtherReg) begin
      read_value[PartWidth-1:0] = map_other_q;
    end else if (word[2] == MaskBlock) begin
      read_value[ScWays-1:0] = mask_q[word[1:0]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_cluster_q <= '0;
      map_other_q   <= '0;
      mask_q        <= '1;
    end else if (write) begin
      if (word == MapClusterReg) begin
        for (int unsigned c = 0; c < Clusters; c++) begin
          if (part_cfg_req.strb[c/4])
            map_cluster_q[c] <= part_cfg_req.wdata[PartWidth*c+:PartWidth];
        end
      end
      if (word == MapOtherReg && part_cfg_req.strb[0])
        map_other_q <= part_cfg_req.wdata[PartWidth-1:0];
      if (word[2] == MaskBlock) begin
        for (int unsigned w = 0; w < ScWays; w++) begin
          if (part_cfg_req.strb[w/8]) mask_q[word[1:0]][w] <= part_cfg_req.wdata[w];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_cfg_rsp <= '0;
    end else begin
      part_cfg_rsp.valid <= part_cfg_req.valid;
      part_cfg_rsp.err   <= 1'b0;
      part_cfg_rsp.rdata <= (part_cfg_req.valid && !part_cfg_req.write) ? read_value : '0;
    end
  end

  // LOOKUP
  logic [PartWidth-1:0] partition;

  always_comb begin
    partition = map_other_q;
    for (int unsigned c = 0; c < Clusters; c++) begin
      if (lookup_is_cluster && lookup_cluster == cidx_t'(c)) partition = map_cluster_q[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) allowed_valid <= 1'b0;
    else allowed_valid <= lookup_valid;
  end

  always_ff @(posedge clk) begin
    if (lookup_valid) begin
      allowed_partition <= partition;
      allowed_ways      <= mask_q[partition];
      allowed_none      <= mask_q[partition] == '0;
    end
  end

endmodule
