// Four one-port RAM banks of a home array, selected by set.
module lse_hn_arr_banks #(
    parameter int unsigned Rows = 256,  // rows per bank
    parameter int unsigned Width = 8,
    parameter logic [Width-1:0] SweepWord = '0,
    parameter bit Sweep = 1'b1,
    parameter int unsigned PartRows = Rows,  // rows of one RAM, a divisor of Rows
    localparam int unsigned Banks = 4,
    localparam int unsigned BankWidth = 2,
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1,
    localparam int unsigned Parts = Rows / PartRows,
    localparam int unsigned PartWidth = (Parts > 1) ? $clog2(Parts) : 1,
    localparam int unsigned PartRowWidth = (PartRows > 1) ? $clog2(PartRows) : 1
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
  logic [    Width-1:0] part_rdata   [Banks][Parts];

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
  // A bank deeper than one RAM is split into parts by its top row bits, each
  // with its own address and enable. A part is written only when the write
  // goes to it, so no gate drives the address pins of every macro of a bank.
  function automatic logic [PartWidth-1:0] part_of(logic [RowWidth-1:0] row);
    return (Parts > 1) ? PartWidth'(row >> PartRowWidth) : '0;
  endfunction

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic                               bank_write;
    logic                               bank_read;
    logic [Parts-1:0]                   ram_en;
    logic [Parts-1:0]                   ram_we;
    logic [Parts-1:0][PartRowWidth-1:0] ram_addr;
    logic [Width-1:0]                   ram_wdata;

    assign bank_write = wr_valid && (wr_bank == BankWidth'(bank));
    assign bank_read = rd_valid && (rd_bank == BankWidth'(bank));
    assign bank_busy[bank] = sweep_active || bank_write;
    assign ram_wdata = sweep_active ? SweepWord : wr_data;

    always_comb begin
      for (int part = 0; part < Parts; part++) begin
        logic part_write;
        logic part_read;
        part_write = bank_write && (part_of(wr_row) == PartWidth'(part));
        part_read = bank_read && (part_of(rd_row) == PartWidth'(part));
        ram_en[part] = sweep_active || part_write || part_read;
        ram_we[part] = sweep_active || part_write;
        ram_addr[part] = PartRowWidth'(sweep_active ? sweep_row : (part_write ? wr_row : rd_row));
      end
    end

    // The first part keeps the instance name of an undivided bank, which
    // testbench back doors use.
    lse_ram_sp #(
        .Words(PartRows),
        .Width(Width)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en[0]),
        .we   (ram_we[0]),
        .addr (ram_addr[0]),
        .wdata(ram_wdata),
        .rdata(part_rdata[bank][0])
    );

    for (genvar part = 1; part < Parts; part++) begin : g_part
      lse_ram_sp #(
          .Words(PartRows),
          .Width(Width)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en[part]),
          .we   (ram_we[part]),
          .addr (ram_addr[part]),
          .wdata(ram_wdata),
          .rdata(part_rdata[bank][part])
      );
    end
  end

  // READ CAPTURE
  logic [Width-1:0] bank_rdata[Banks];

  if (Parts > 1) begin : g_part_select
    logic [PartWidth-1:0] rd_part_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_part_q <= '0;
      end else if (rd_valid) begin
        rd_part_q <= part_of(rd_row);
      end
    end

    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank_out
      assign bank_rdata[bank] = part_rdata[bank][rd_part_q];
    end
  end else begin : g_one_part
    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank_out
      assign bank_rdata[bank] = part_rdata[bank][0];
    end
  end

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
