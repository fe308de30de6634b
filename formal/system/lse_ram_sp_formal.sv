// Proof model of the one-port RAM wrapper: a flop array that starts invalid.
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

  // Words of the system cache data array (8 granules of 73 bits) are not kept
  // and read as zero, which is a valid code word of zero data without poison.
  localparam int unsigned CutWidth = 584;
  localparam bit Cut = (Width == CutWidth);

  if (Cut) begin : g_cut
    logic unused_inputs;

    assign unused_inputs = ^{en, we, addr, wdata};
    assign rdata = '0;

  end else begin : g_flops
    logic [Words-1:0][Width-1:0] memory_q = '0;
    logic [Width-1:0]            rdata_q = '0;

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          memory_q[addr] <= wdata;
        end else if (32'(addr) < Words) begin
          rdata_q <= memory_q[addr];
        end
      end
    end

    assign rdata = rdata_q;
  end

endmodule
