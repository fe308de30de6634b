// Shared testbench pieces: check counters, watchdog and injector register access.

int unsigned checks_passed = 0;
int unsigned checks_failed = 0;
longint unsigned cycle = 0;

task automatic check(input bit condition, input string what);
  if (condition) begin
    checks_passed++;
  end else begin
    checks_failed++;
    if (checks_failed <= 20) $display("FAIL cycle %0d: %s", cycle, what);
  end
endtask

task automatic finish_test();
  $display("%0d passed, %0d failed", checks_passed, checks_failed);
  if (checks_failed != 0) $fatal(1, "test failed");
  $finish;
endtask

always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > WatchdogCycles) begin
    checks_failed++;
    $display("FAIL watchdog after %0d cycles", cycle);
    finish_test();
  end
end

// INJECTOR REGISTERS
localparam logic [9:0] InjCtrl = 10'd0;
localparam logic [9:0] InjSeedLo = 10'd1;
localparam logic [9:0] InjSeedHi = 10'd2;
localparam logic [9:0] InjSingleCount = 10'd3;
localparam logic [9:0] InjDoubleCount = 10'd4;

task automatic cfg_access(input bit write, input logic [9:0] offset, input logic [31:0] wdata,
                          output logic [31:0] rdata);
  cfg_req.valid  = 1'b1;
  cfg_req.write  = write;
  cfg_req.offset = offset;
  cfg_req.strb   = 4'hf;
  cfg_req.wdata  = wdata;
  @(negedge clk);
  cfg_req = '0;
  check(cfg_rsp.valid && !cfg_rsp.err, $sformatf("config response to offset %0d", offset));
  rdata = cfg_rsp.rdata;
  @(negedge clk);
  check(!cfg_rsp.valid, "config response lasts one cycle");
endtask

task automatic cfg_write(input logic [9:0] offset, input logic [31:0] wdata);
  logic [31:0] unused;
  cfg_access(1'b1, offset, wdata, unused);
endtask

task automatic cfg_read(input logic [9:0] offset, output logic [31:0] rdata);
  cfg_access(1'b0, offset, '0, rdata);
endtask

// Programs the injector and checks that the registers read back.
task automatic inject_setup(input bit single_en, input int unsigned single_exp, input bit double_en,
                            input int unsigned double_exp, input logic [63:0] seed);
  logic [31:0] value;
  logic [31:0] ctrl;
  ctrl = {11'b0, 5'(double_exp), 3'b0, 5'(single_exp), 6'b0, double_en, single_en};
  cfg_write(InjSeedLo, seed[31:0]);
  cfg_write(InjSeedHi, seed[63:32]);
  cfg_write(InjCtrl, ctrl);
  cfg_write(InjSingleCount, '0);
  cfg_write(InjDoubleCount, '0);
  cfg_read(InjCtrl, value);
  check(value == ctrl, $sformatf("INJ_CTRL reads %h, wrote %h", value, ctrl));
  cfg_read(InjSeedHi, value);
  check(value == seed[63:32], "INJ_SEED_HI reads back");
  cfg_read(InjSingleCount, value);
  check(value == 0, "INJ_SINGLE_COUNT cleared");
  cfg_read(5'd7, value);
  check(value == 0, "unused injector offset reads zero");
endtask

task automatic inject_counts(output int unsigned singles, output int unsigned doubles);
  logic [31:0] value;
  cfg_read(InjSingleCount, value);
  singles = value;
  cfg_read(InjDoubleCount, value);
  doubles = value;
endtask
