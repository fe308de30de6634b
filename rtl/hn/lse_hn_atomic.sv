// Far-atomic ALU over a whole line.
module lse_hn_atomic
  import lse_pkg::*;
#(
    parameter int unsigned TagWidth = 6,
    localparam int unsigned LineBytes = 64,
    localparam int unsigned LineWidth = 8 * LineBytes,
    localparam int unsigned LineGranules = LineBytes / 8,
    localparam int unsigned BeatBytes = ByteEnWidth,
    localparam int unsigned ValueWidth = GranuleWidth + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                             op_valid,
    input logic       [       TagWidth-1:0] op_tag,
    input req_op_e                          op_opcode,
    input atomic_op_e                       op_atomic,
    input logic       [                2:0] op_size,
    input logic       [LineOffsetWidth-1:0] op_offset,
    input logic                             op_endian,
    input logic       [      LineWidth-1:0] op_line,
    input logic       [   LineGranules-1:0] op_line_poison,
    input data_t                            op_operand,        // beat holding the operand
    input poison_t                          op_operand_poison,

    output logic res_valid,
    output logic [TagWidth-1:0] res_tag,
    output logic res_error,  // size or alignment refused, line unchanged
    output logic res_match,  // AtomicCompare found its compare value
    output logic res_poisoned,
    output logic [LineWidth-1:0] res_line,
    output logic [LineGranules-1:0] res_line_poison,
    output logic res_beat,  // data_id of the old value
    output data_t res_old,  // old value in its own lanes, zero elsewhere
    output poison_t res_old_poison
);

  localparam int unsigned BeatIndexBit = LineOffsetWidth - 1;

  // BYTE ORDER
  // Reverses the low 2^size bytes of a value and clears the bytes above them.
  function automatic logic [GranuleWidth-1:0] swap_bytes(logic [GranuleWidth-1:0] value,
                                                         logic [1:0] size);
    logic [GranuleWidth-1:0] swapped;
    swapped = '0;
    unique case (size)
      2'd0: swapped[7:0] = value[7:0];
      2'd1: for (int unsigned b = 0; b < 2; b++) swapped[8*b+:8] = value[8*(1-b)+:8];
      2'd2: for (int unsigned b = 0; b < 4; b++) swapped[8*b+:8] = value[8*(3-b)+:8];
      default: for (int unsigned b = 0; b < 8; b++) swapped[8*b+:8] = value[8*(7-b)+:8];
    endcase
    return swapped;
  endfunction

  // Widens the low 2^size bytes of a value to 65 bits. The bytes above them
  // take the sign for signed operations and zero otherwise.
  function automatic logic [ValueWidth-1:0] widen(logic [GranuleWidth-1:0] value, logic [1:0] size,
                                                  logic is_signed);
    logic                  sign;
    logic [ValueWidth-1:0] wide;
    unique case (size)
      2'd0: sign = value[7];
      2'd1: sign = value[15];
      2'd2: sign = value[31];
      default: sign = value[63];
    endcase
    sign = sign && is_signed;
    wide = {sign, value};
    for (int unsigned b = 1; b < 8; b++) begin
      if (b >= (1 << size)) wide[8*b+:8] = {8{sign}};
    end
    return wide;
  endfunction

  // STAGE 1: INPUT REGISTER
  logic                             valid_s1;
  logic       [       TagWidth-1:0] tag_s1;
  req_op_e                          opcode_s1;
  atomic_op_e                       atomic_s1;
  logic       [                2:0] size_s1;
  logic       [LineOffsetWidth-1:0] offset_s1;
  logic                             endian_s1;
  logic       [      LineWidth-1:0] line_s1;
  logic       [   LineGranules-1:0] line_poison_s1;
  data_t                            operand_s1;
  poison_t                          operand_poison_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= op_valid;
  end

  always_ff @(posedge clk) begin
    if (op_valid) begin
      tag_s1            <= op_tag;
      opcode_s1         <= op_opcode;
      atomic_s1         <= op_atomic;
      size_s1           <= op_size;
      offset_s1         <= op_offset;
      endian_s1         <= op_endian;
      line_s1           <= op_line;
      line_poison_s1    <= op_line_poison;
      operand_s1        <= op_operand;
      operand_poison_s1 <= op_operand_poison;
    end
  end

  // STAGE 1: DECODE, MASKS AND OPERANDS
  logic                        compare_s1;
  logic                        arith_s1;
  logic  [                2:0] target_size_s1;
  logic                        size_ok_s1;
  logic                        aligned_s1;
  logic                        error_s1;
  logic  [LineOffsetWidth-1:0] target_align_s1;
  logic  [                4:0] window_align_s1;
  logic  [      LineBytes-1:0] target_mask_s1;
  logic  [      BeatBytes-1:0] window_mask_s1;
  logic  [   LineGranules-1:0] target_granules_s1;
  logic  [GranulesPerBeat-1:0] operand_granules_s1;
  logic                        poisoned_s1;
  logic                        beat_s1;
  data_t                       line_beat_s1;
  logic  [      BeatBytes-1:0] byte_equal_s1;
  data_t                       swap_lanes_s1;
  logic  [   GranuleWidth-1:0] line_granule_s1;
  logic  [   GranuleWidth-1:0] operand_granule_s1;
  logic                        signed_s1;
  logic                        min_max_s1;
  logic  [     ValueWidth-1:0] old_value_s1;
  logic  [     ValueWidth-1:0] operand_value_s1;

  assign compare_s1 = opcode_s1 == REQ_ATOMIC_COMPARE;
  assign arith_s1 = opcode_s1 == REQ_ATOMIC_STORE || opcode_s1 == REQ_ATOMIC_LOAD;
  assign signed_s1 = arith_s1 && (atomic_s1 == ATOMIC_SMAX || atomic_s1 == ATOMIC_SMIN);
  assign min_max_s1 = atomic_s1 == ATOMIC_SMAX || atomic_s1 == ATOMIC_SMIN ||
                      atomic_s1 == ATOMIC_UMAX || atomic_s1 == ATOMIC_UMIN;

  always_comb begin
    target_size_s1 = compare_s1 ? size_s1 - 3'd1 : size_s1;
    unique case (opcode_s1)
      REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP: size_ok_s1 = size_s1 <= 3'd3;
      REQ_ATOMIC_COMPARE: size_ok_s1 = size_s1 != 3'd0 && size_s1 <= 3'd5;
      default: size_ok_s1 = 1'b0;
    endcase
  end

  // Offset bits below the target size must be zero, and the masks keep the bits above it.
  assign target_align_s1 = LineOffsetWidth'('1) << target_size_s1;
  assign window_align_s1 = compare_s1 ? 5'h1f << size_s1 : target_align_s1[4:0];
  assign aligned_s1      = (offset_s1 & ~target_align_s1) == '0;
  assign error_s1        = !size_ok_s1 || !aligned_s1;

  always_comb begin
    for (int unsigned i = 0; i < LineBytes; i++) begin
      target_mask_s1[i] = ((LineOffsetWidth'(i) ^ offset_s1) & target_align_s1) == '0;
    end
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      window_mask_s1[i] = ((5'(i) ^ offset_s1[4:0]) & window_align_s1) == '0;
    end
    for (int unsigned g = 0; g < LineGranules; g++) begin
      target_granules_s1[g] = |target_mask_s1[8*g+:8];
    end
    for (int unsigned g = 0; g < GranulesPerBeat; g++) begin
      operand_granules_s1[g] = |window_mask_s1[8*g+:8];
    end
  end

  assign poisoned_s1 = |(line_poison_s1 & target_granules_s1) ||
                       |(operand_poison_s1 & operand_granules_s1);

  // compare and swap lanes
  assign beat_s1 = offset_s1[BeatIndexBit];
  assign line_beat_s1 = beat_s1 ? line_s1[LineWidth-1-:DataWidth] : line_s1[DataWidth-1:0];

  always_comb begin
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      byte_equal_s1[i] = line_beat_s1[8*i+:8] == operand_s1[8*i+:8];
    end
  end

  // The swap value sits in the other half of the compare block, so the operand
  // byte for target lane i is lane i XOR the half size.
  always_comb begin
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      unique case (target_size_s1)
        3'd0: swap_lanes_s1[8*i+:8] = operand_s1[8*(i^1)+:8];
        3'd1: swap_lanes_s1[8*i+:8] = operand_s1[8*(i^2)+:8];
        3'd2: swap_lanes_s1[8*i+:8] = operand_s1[8*(i^4)+:8];
        3'd3: swap_lanes_s1[8*i+:8] = operand_s1[8*(i^8)+:8];
        default: swap_lanes_s1[8*i+:8] = operand_s1[8*(i^16)+:8];
      endcase
    end
  end

  // arithmetic values, brought down to bit 0 in the requested byte order
  always_comb begin
    logic [GranuleWidth-1:0] line_shifted;
    logic [GranuleWidth-1:0] operand_shifted;
    line_granule_s1    = line_s1[GranuleWidth*offset_s1[5:3]+:GranuleWidth];
    operand_granule_s1 = operand_s1[GranuleWidth*offset_s1[4:3]+:GranuleWidth];
    line_shifted       = line_granule_s1 >> (8 * offset_s1[2:0]);
    operand_shifted    = operand_granule_s1 >> (8 * offset_s1[2:0]);
    if (endian_s1) begin
      line_shifted    = swap_bytes(line_shifted, size_s1[1:0]);
      operand_shifted = swap_bytes(operand_shifted, size_s1[1:0]);
    end
    old_value_s1     = widen(line_shifted, size_s1[1:0], signed_s1);
    operand_value_s1 = widen(operand_shifted, size_s1[1:0], signed_s1);
  end

  // STAGE 2 REGISTERS
  logic                          valid_s2;
  logic       [    TagWidth-1:0] tag_s2;
  logic                          compare_s2;
  logic                          arith_s2;
  atomic_op_e                    atomic_s2;
  logic       [             1:0] size_s2;
  logic       [             2:0] byte_offset_s2;
  logic                          endian_s2;
  logic                          error_s2;
  logic                          poisoned_s2;
  logic                          beat_s2;
  logic       [   LineBytes-1:0] target_mask_s2;
  logic       [LineGranules-1:0] target_granules_s2;
  logic       [   BeatBytes-1:0] byte_equal_s2;
  data_t                         swap_lanes_s2;
  logic       [GranuleWidth-1:0] old_value_s2;
  logic       [  ValueWidth-1:0] augend_s2;
  logic       [  ValueWidth-1:0] operand_value_s2;
  logic       [   LineWidth-1:0] line_s2;
  logic       [LineGranules-1:0] line_poison_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s2 <= 1'b0;
    else valid_s2 <= valid_s1;
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      tag_s2             <= tag_s1;
      compare_s2         <= compare_s1;
      arith_s2           <= arith_s1;
      atomic_s2          <= atomic_s1;
      size_s2            <= size_s1[1:0];
      byte_offset_s2     <= offset_s1[2:0];
      endian_s2          <= endian_s1;
      error_s2           <= error_s1;
      poisoned_s2        <= poisoned_s1;
      beat_s2            <= beat_s1;
      target_mask_s2     <= target_mask_s1;
      target_granules_s2 <= target_granules_s1;
      byte_equal_s2      <= byte_equal_s1;
      swap_lanes_s2      <= swap_lanes_s1;
      old_value_s2       <= old_value_s1[GranuleWidth-1:0];
      augend_s2          <= old_value_s1 ^ {ValueWidth{min_max_s1}};
      operand_value_s2   <= operand_value_s1;
      line_s2            <= line_s1;
      line_poison_s2     <= line_poison_s1;
    end
  end

  // STAGE 2: ADD, COMPARE MATCH
  // MAX and MIN share the adder. With both values widened to 65 bits, NOT old
  // plus operand is NOT (old - operand), so its top bit is clear exactly when
  // old is smaller. The inverted old value comes from stage 1.
  // The add is split at bit 32 as a carry select: both upper sums are formed
  // here and stage 3 picks one by the lower carry, so no stage holds more
  // than a 33-bit add.
  localparam int unsigned LowWidth = 32;
  localparam int unsigned HighWidth = ValueWidth - LowWidth;

  logic [   LowWidth:0] low_sum_s2;
  logic [HighWidth-1:0] high_sum_s2;
  logic [HighWidth-1:0] high_sum_carry_s2;
  logic [BeatBytes-1:0] beat_target_s2;
  logic                 match_s2;

  assign low_sum_s2 = augend_s2[LowWidth-1:0] + operand_value_s2[LowWidth-1:0];
  assign high_sum_s2 = augend_s2[ValueWidth-1:LowWidth] + operand_value_s2[ValueWidth-1:LowWidth];
  assign high_sum_carry_s2 = augend_s2[ValueWidth-1:LowWidth] +
                             operand_value_s2[ValueWidth-1:LowWidth] + HighWidth'(1);

  assign beat_target_s2 = beat_s2 ? target_mask_s2[LineBytes-1-:BeatBytes] :
                                    target_mask_s2[BeatBytes-1:0];
  assign match_s2 = &(byte_equal_s2 | ~beat_target_s2);

  // STAGE 3 REGISTERS
  logic                          valid_s3;
  logic       [    TagWidth-1:0] tag_s3;
  logic                          compare_s3;
  logic                          arith_s3;
  atomic_op_e                    atomic_s3;
  logic       [             1:0] size_s3;
  logic       [             2:0] byte_offset_s3;
  logic                          endian_s3;
  logic                          error_s3;
  logic                          poisoned_s3;
  logic                          beat_s3;
  logic                          match_s3;
  logic       [   LineBytes-1:0] target_mask_s3;
  logic       [LineGranules-1:0] target_granules_s3;
  data_t                         swap_lanes_s3;
  logic       [GranuleWidth-1:0] old_value_s3;
  logic       [GranuleWidth-1:0] operand_value_s3;
  logic       [      LowWidth:0] low_sum_s3;
  logic       [   HighWidth-1:0] high_sum_s3;
  logic       [   HighWidth-1:0] high_sum_carry_s3;
  logic       [   LineWidth-1:0] line_s3;
  logic       [LineGranules-1:0] line_poison_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s3 <= 1'b0;
    else valid_s3 <= valid_s2;
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      tag_s3             <= tag_s2;
      compare_s3         <= compare_s2;
      arith_s3           <= arith_s2;
      atomic_s3          <= atomic_s2;
      size_s3            <= size_s2;
      byte_offset_s3     <= byte_offset_s2;
      endian_s3          <= endian_s2;
      error_s3           <= error_s2;
      poisoned_s3        <= poisoned_s2;
      beat_s3            <= beat_s2;
      match_s3           <= match_s2;
      target_mask_s3     <= target_mask_s2;
      target_granules_s3 <= target_granules_s2;
      swap_lanes_s3      <= swap_lanes_s2;
      old_value_s3       <= old_value_s2;
      operand_value_s3   <= operand_value_s2[GranuleWidth-1:0];
      low_sum_s3         <= low_sum_s2;
      high_sum_s3        <= high_sum_s2;
      high_sum_carry_s3  <= high_sum_carry_s2;
      line_s3            <= line_s2;
      line_poison_s3     <= line_poison_s2;
    end
  end

  // STAGE 3: RESULT AND LINE MERGE
  logic                       old_smaller_s3;
  logic    [GranuleWidth-1:0] result_s3;
  logic    [GranuleWidth-1:0] placed_s3;
  logic                       write_s3;
  logic    [   LineWidth-1:0] new_line_s3;
  logic    [LineGranules-1:0] new_poison_s3;
  data_t                      old_out_s3;
  poison_t                    old_poison_s3;

  logic    [  ValueWidth-1:0] sum_s3;

  assign sum_s3 = {
    low_sum_s3[LowWidth] ? high_sum_carry_s3 : high_sum_s3, low_sum_s3[LowWidth-1:0]
  };
  assign old_smaller_s3 = !sum_s3[ValueWidth-1];

  always_comb begin
    result_s3 = operand_value_s3;
    if (arith_s3) begin
      unique case (atomic_s3)
        ATOMIC_ADD: result_s3 = sum_s3[GranuleWidth-1:0];
        ATOMIC_CLR: result_s3 = old_value_s3 & ~operand_value_s3;
        ATOMIC_EOR: result_s3 = old_value_s3 ^ operand_value_s3;
        ATOMIC_SET: result_s3 = old_value_s3 | operand_value_s3;
        ATOMIC_SMAX, ATOMIC_UMAX: result_s3 = old_smaller_s3 ? operand_value_s3 : old_value_s3;
        default: result_s3 = old_smaller_s3 ? old_value_s3 : operand_value_s3;
      endcase
    end
  end

  always_comb begin
    logic [GranuleWidth-1:0] ordered;
    ordered   = endian_s3 ? swap_bytes(result_s3, size_s3) : result_s3;
    placed_s3 = ordered << (8 * byte_offset_s3);
  end

  assign write_s3 = !error_s3 && (!compare_s3 || match_s3);

  always_comb begin
    new_line_s3 = line_s3;
    for (int unsigned i = 0; i < LineBytes; i++) begin
      if (write_s3 && target_mask_s3[i]) begin
        new_line_s3[8*i+:8] = compare_s3 ? swap_lanes_s3[8*(i%BeatBytes)+:8] : placed_s3[8*(i%8)+:8];
      end
    end
    new_poison_s3 = line_poison_s3;
    if (!error_s3 && poisoned_s3) new_poison_s3 = line_poison_s3 | target_granules_s3;
  end

  always_comb begin
    logic [LineWidth-1:0] old_line;
    old_line = '0;
    for (int unsigned i = 0; i < LineBytes; i++) begin
      if (!error_s3 && target_mask_s3[i]) old_line[8*i+:8] = line_s3[8*i+:8];
    end
    old_out_s3    = beat_s3 ? old_line[LineWidth-1-:DataWidth] : old_line[DataWidth-1:0];
    old_poison_s3 = '0;
    if (!error_s3 && poisoned_s3) begin
      old_poison_s3 = beat_s3 ? target_granules_s3[LineGranules-1-:GranulesPerBeat] :
                                target_granules_s3[GranulesPerBeat-1:0];
    end
  end

  // STAGE 4: OUTPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) res_valid <= 1'b0;
    else res_valid <= valid_s3;
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      res_tag         <= tag_s3;
      res_error       <= error_s3;
      res_match       <= compare_s3 && match_s3 && !error_s3;
      res_poisoned    <= poisoned_s3 && !error_s3;
      res_line        <= new_line_s3;
      res_line_poison <= new_poison_s3;
      res_beat        <= beat_s3;
      res_old         <= old_out_s3;
      res_old_poison  <= old_poison_s3;
    end
  end

endmodule
