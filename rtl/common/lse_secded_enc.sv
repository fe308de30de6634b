// SECDED encoder.
module lse_secded_enc #(
    parameter  int unsigned DataWidth  = 64,
    localparam int unsigned CheckWidth = lse_secded_pkg::check_width(DataWidth)
) (
    input  logic [ DataWidth-1:0] data,
    output logic [CheckWidth-1:0] check
);

  // PARITY CHECK ROWS
  function automatic logic [CheckWidth-1:0][DataWidth-1:0] row_masks();
    logic [CheckWidth-1:0][DataWidth-1:0] masks;
    logic [lse_secded_pkg::MaxCheckWidth-1:0] bit_column;
    for (int unsigned i = 0; i < DataWidth; i++) begin
      bit_column = lse_secded_pkg::column(DataWidth, i);
      for (int unsigned j = 0; j < CheckWidth; j++) masks[j][i] = bit_column[j];
    end
    return masks;
  endfunction

  localparam logic [CheckWidth-1:0][DataWidth-1:0] RowMasks = row_masks();

  // CHECK BITS
  always_comb begin
    for (int unsigned j = 0; j < CheckWidth; j++) check[j] = ^(data & RowMasks[j]);
  end

endmodule
