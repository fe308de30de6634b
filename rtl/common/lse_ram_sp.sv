// One-port RAM wrapper with registered read data.
module lse_ram_sp #(
    parameter int unsigned Words = 16,
    parameter int unsigned Width = 8,
    localparam int unsigned AddrWidth = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic                 clk,
    input  logic                 en,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    Width-1:0] wdata,
    output logic [    Width-1:0] rdata
);

  // BEHAVIORAL MODEL
  logic [Width-1:0] memory_q[Words];

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        memory_q[addr] <= wdata;
      end else begin
        rdata <= memory_q[addr];
      end
    end
  end

endmodule
