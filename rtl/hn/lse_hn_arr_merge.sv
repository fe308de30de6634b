// Byte-enable merge of a partial write into a cached line, with granule poison.
module lse_hn_arr_merge #(
    localparam int unsigned Granules = 8,
    localparam int unsigned GranuleBytes = lse_pkg::GranuleWidth / 8,
    localparam int unsigned LineBytes = Granules * GranuleBytes,
    localparam int unsigned LineWidth = 8 * LineBytes
) (
    input  logic [LineWidth-1:0] old_line,
    input  logic [ Granules-1:0] old_poison,
    input  logic [LineWidth-1:0] new_line,
    input  logic [LineBytes-1:0] new_byte_en,
    input  logic [ Granules-1:0] new_poison,
    output logic [LineWidth-1:0] merged_line,
    output logic [ Granules-1:0] merged_poison
);

  // BYTES
  always_comb begin
    for (int unsigned i = 0; i < LineBytes; i++) begin
      merged_line[8*i+:8] = new_byte_en[i] ? new_line[8*i+:8] : old_line[8*i+:8];
    end
  end

  // POISON
  // A partly written granule keeps the old poison, because its old bytes stay.
  always_comb begin
    for (int unsigned g = 0; g < Granules; g++) begin
      logic [GranuleBytes-1:0] enables;
      enables = new_byte_en[g*GranuleBytes+:GranuleBytes];
      if (enables == '1) begin
        merged_poison[g] = new_poison[g];
      end else if (enables == '0) begin
        merged_poison[g] = old_poison[g];
      end else begin
        merged_poison[g] = old_poison[g] || new_poison[g];
      end
    end
  end

endmodule
