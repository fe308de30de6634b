module tb;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  `include "tb_common.svh"

  localparam int unsigned Cases = 3;
  localparam int unsigned Width = 16;
  localparam int unsigned MaxDepth = 5;
  localparam int unsigned CountWidth = $clog2(MaxDepth + 1);

  // DUTS
  logic [Cases-1:0] wr_valid;
  logic [Cases-1:0][Width-1:0] wr_data;
  logic [Cases-1:0] wr_ready;
  logic [Cases-1:0] rd_valid;
  logic [Cases-1:0][Width-1:0] rd_data;
  logic [Cases-1:0] rd_ready;
  logic [Cases-1:0][CountWidth-1:0] count;
  int unsigned depth[Cases] = '{5, 1, 4};

  lse_fifo #(
      .Width(Width),
      .Depth(5)
  ) u_fifo_5 (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(wr_valid[0]),
      .wr_data(wr_data[0]),
      .wr_ready(wr_ready[0]),
      .rd_valid(rd_valid[0]),
      .rd_data(rd_data[0]),
      .rd_ready(rd_ready[0]),
      .count(count[0][2:0])
  );

  lse_fifo #(
      .Width(Width),
      .Depth(1)
  ) u_fifo_1 (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(wr_valid[1]),
      .wr_data(wr_data[1]),
      .wr_ready(wr_ready[1]),
      .rd_valid(rd_valid[1]),
      .rd_data(rd_data[1]),
      .rd_ready(rd_ready[1]),
      .count(count[1][0:0])
  );

  lse_fifo #(
      .Width(Width),
      .Depth(4)
  ) u_fifo_4 (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(wr_valid[2]),
      .wr_data(wr_data[2]),
      .wr_ready(wr_ready[2]),
      .rd_valid(rd_valid[2]),
      .rd_data(rd_data[2]),
      .rd_ready(rd_ready[2]),
      .count(count[2][2:0])
  );

  assign count[1][CountWidth-1:1] = '0;

  // MODEL
  logic [Width-1:0] model[Cases][$];

  task automatic check_outputs();
    for (int c = 0; c < Cases; c++) begin
      int unsigned size = model[c].size();
      check(count[c] == CountWidth'(size), $sformatf(
            "fifo %0d count %0d, model %0d", c, count[c], size));
      check(rd_valid[c] == (size != 0), $sformatf("fifo %0d rd_valid", c));
      check(wr_ready[c] == (size < depth[c]), $sformatf("fifo %0d wr_ready", c));
      if (size != 0) begin
        check(rd_data[c] == model[c][0], $sformatf(
              "fifo %0d rd_data %h, model %h", c, rd_data[c], model[c][0]));
      end
    end
  endtask

  task automatic run_phase(int unsigned cycles, int unsigned push_percent,
                           int unsigned pop_percent);
    repeat (cycles) begin
      @(negedge clk);
      check_outputs();
      for (int c = 0; c < Cases; c++) begin
        int unsigned size = model[c].size();
        wr_valid[c] = chance(push_percent);
        wr_data[c]  = Width'(rand32());
        rd_ready[c] = chance(pop_percent);
        if (rd_ready[c] && size != 0) void'(model[c].pop_front());
        if (wr_valid[c] && size < depth[c]) model[c].push_back(wr_data[c]);
      end
    end
  endtask

  // STIMULUS
  initial begin
    seed_from_plusarg(11);
    wr_valid = '0;
    wr_data  = '0;
    rd_ready = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    run_phase(2000, 90, 10);
    run_phase(2000, 10, 90);
    run_phase(4000, 50, 50);
    run_phase(2000, 100, 100);
    run_phase(2000, 70, 70);

    // reset in mid-traffic
    #2 rst_n = 1'b0;
    wr_valid = '0;
    rd_ready = '0;
    for (int c = 0; c < Cases; c++) model[c].delete();
    #1 check_outputs();
    @(negedge clk);
    rst_n = 1'b1;
    run_phase(2000, 60, 40);

    @(negedge clk);
    check_outputs();
    finish_test();
  end

  initial watchdog(20000);

endmodule
