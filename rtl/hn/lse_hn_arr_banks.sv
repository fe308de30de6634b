// Four one-port RAM banks selected by set, swept to a fixed word after reset.
module lse_hn_arr_banks #(
    parameter int unsigned Rows = 256,  // rows per bank
    parameter int unsigned Width = 8,
    parameter logic [Width-1:0] SweepWord = '0,
    parameter bit Sweep = 1'b1,
    localparam int unsigned Banks = 4,
    localparam int unsigned BankWidth = 2,
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    output logic                 sweep_done,
    output logic [    Banks-1:0] bank_busy,
    input  logic                 rd_valid,
    input  logic [BankWidth-1:0] rd_bank,
    input  logic [ RowWidth-1:0] rd_row,
    output logic [    Width-1:0] rd_data_q,   // row read two cycles earlier
    input  logic                 wr_valid,
    input  logic [BankWidth-1:0] wr_bank,
    input  logic [ RowWidth-1:0] wr_row,
    input  logic [    Width-1:0] wr_data
);

  logic                 sweep_active;
  logic [ RowWidth-1:0] sweep_row;
  logic [BankWidth-1:0] rd_bank_q;
  logic                 rd_valid_q;
  logic [    Width-1:0] bank_rdata   [Banks];

  // SWEEP
  lse_hn_arr_sweep #(
      .Rows  (Rows),
      .Enable(Sweep)
  ) u_sweep (
      .clk         (clk),
      .rst_n       (rst_n),
      .sweep_active(sweep_active),
      .sweep_row   (sweep_row),
      .sweep_done  (sweep_done)
  );

  // BANKS
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic                bank_write;
    logic                bank_read;
    logic                ram_en;
    logic [RowWidth-1:0] ram_addr;
    logic [   Width-1:0] ram_wdata;

    assign bank_write = wr_valid && (wr_bank == BankWidth'(bank));
    assign bank_read = rd_valid && (rd_bank == BankWidth'(bank));
    assign ram_en = sweep_active || bank_write || bank_read;
    assign ram_addr = sweep_active ? sweep_row : (bank_write ? wr_row : rd_row);
    assign ram_wdata = sweep_active ? SweepWord : wr_data;
    assign bank_busy[bank] = sweep_active || bank_write;

    lse_ram_sp #(
        .Words(Rows),
        .Width(Width)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en),
        .we   (sweep_active || bank_write),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(bank_rdata[bank])
    );
  end

  // READ CAPTURE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
      rd_bank_q  <= '0;
    end else begin
      rd_valid_q <= rd_valid;
      if (rd_valid) rd_bank_q <= rd_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid_q) rd_data_q <= bank_rdata[rd_bank_q];
  end

endmodule
