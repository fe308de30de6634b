module tb;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  `include "tb_common.svh"

  localparam int unsigned SpWords = 10;
  localparam int unsigned SpWidth = 12;
  localparam int unsigned RfWords = 8;
  localparam int unsigned RfWidth = 16;

  // ONE-PORT RAM
  logic sp_en;
  logic sp_we;
  logic [$clog2(SpWords)-1:0] sp_addr;
  logic [SpWidth-1:0] sp_wdata;
  logic [SpWidth-1:0] sp_rdata;

  lse_ram_sp #(
      .Words(SpWords),
      .Width(SpWidth)
  ) u_ram_sp (
      .clk(clk),
      .en(sp_en),
      .we(sp_we),
      .addr(sp_addr),
      .wdata(sp_wdata),
      .rdata(sp_rdata)
  );

  // REGISTER FILE
  logic rf_wr_en;
  logic [$clog2(RfWords)-1:0] rf_wr_addr;
  logic [RfWidth-1:0] rf_wr_data;
  logic rf_rd_en;
  logic [$clog2(RfWords)-1:0] rf_rd_addr;
  logic [RfWidth-1:0] rf_rd_data;

  lse_ram_1r1w #(
      .Words(RfWords),
      .Width(RfWidth)
  ) u_ram_1r1w (
      .clk(clk),
      .wr_en(rf_wr_en),
      .wr_addr(rf_wr_addr),
      .wr_data(rf_wr_data),
      .rd_en(rf_rd_en),
      .rd_addr(rf_rd_addr),
      .rd_data(rf_rd_data)
  );

  // RESET SYNCHRONIZER
  logic rst_n_async = 1'b1;
  logic rst_n_sync;

  lse_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n(rst_n_async),
      .rst_n_sync(rst_n_sync)
  );

  // MODELS
  logic [SpWidth-1:0] sp_model[SpWords];
  logic [RfWidth-1:0] rf_model[RfWords];
  logic [SpWords-1:0] sp_written;
  logic [RfWords-1:0] rf_written;
  logic [SpWidth-1:0] sp_expected;
  logic sp_expected_known;
  logic [RfWidth-1:0] rf_expected;
  logic rf_expected_known;

  task automatic ram_cycle();
    @(negedge clk);
    if (sp_expected_known)
      check(sp_rdata == sp_expected, $sformatf("sp read %h, expected %h", sp_rdata, sp_expected));
    if (rf_expected_known)
      check(rf_rd_data == rf_expected, $sformatf(
            "1r1w read %h, expected %h", rf_rd_data, rf_expected));

    sp_en = chance(70);
    sp_we = chance(50);
    sp_addr = $clog2(SpWords)'(rand32() % SpWords);
    sp_wdata = SpWidth'(rand32());
    rf_wr_en = chance(60);
    rf_wr_addr = $clog2(RfWords)'(rand32() % RfWords);
    rf_rd_en = chance(60);
    rf_rd_addr = chance(30) ? rf_wr_addr : $clog2(RfWords)'(rand32() % RfWords);
    rf_wr_data = RfWidth'(rand32());

    // read data holds when no read is done
    if (sp_en && !sp_we) begin
      sp_expected = sp_model[sp_addr];
      sp_expected_known = sp_written[sp_addr];
    end
    if (sp_en && sp_we) begin
      sp_model[sp_addr]   = sp_wdata;
      sp_written[sp_addr] = 1'b1;
    end
    if (rf_rd_en) begin
      rf_expected = rf_model[rf_rd_addr];
      rf_expected_known = rf_written[rf_rd_addr];
    end
    if (rf_wr_en) begin
      rf_model[rf_wr_addr]   = rf_wr_data;
      rf_written[rf_wr_addr] = 1'b1;
    end
  endtask

  task automatic reset_sync_case(int unsigned hold_cycles);
    // assertion is asynchronous, between clock edges
    @(negedge clk);
    #2 rst_n_async = 1'b0;
    #1 check(rst_n_sync == 1'b0, "synchronized reset not asserted at once");
    repeat (hold_cycles) @(negedge clk);
    #1 rst_n_async = 1'b1;
    @(posedge clk);
    #1 check(rst_n_sync == 1'b0, "synchronized reset released after one edge");
    @(posedge clk);
    #1 check(rst_n_sync == 1'b1, "synchronized reset not released after two edges");
  endtask

  initial begin
    seed_from_plusarg(51);
    sp_en = 1'b0;
    sp_we = 1'b0;
    sp_addr = '0;
    sp_wdata = '0;
    rf_wr_en = 1'b0;
    rf_wr_addr = '0;
    rf_wr_data = '0;
    rf_rd_en = 1'b0;
    rf_rd_addr = '0;
    sp_written = '0;
    rf_written = '0;
    sp_expected_known = 1'b0;
    rf_expected_known = 1'b0;

    repeat (20000) ram_cycle();

    reset_sync_case(1);
    reset_sync_case(4);
    finish_test();
  end

  initial watchdog(30000);

endmodule
