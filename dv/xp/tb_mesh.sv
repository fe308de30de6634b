module tb_mesh;
  logic clk = 1'b0;
  int   cycles = 0;

  always #5 clk = !clk;

  mesh_env #(
      .Build(lse_pkg::BUILD_SMALL)
  ) u_small (
      .clk (clk),
      .done()
  );

  mesh_env #(
      .Build(lse_pkg::BUILD_LARGE)
  ) u_large (
      .clk (clk),
      .done()
  );

  always @(posedge clk) begin
    cycles++;
    if (cycles > 60000) begin
      $display("watchdog: %0d cycles", cycles);
      $display("%0d passed, %0d failed", u_small.passes + u_large.passes,
               u_small.fails + u_large.fails + 1);
      $fatal(1, "tb_mesh hung");
    end
    if (u_small.done && u_large.done) begin
      $display("%0d passed, %0d failed", u_small.passes + u_large.passes,
               u_small.fails + u_large.fails);
      if (u_small.fails + u_large.fails != 0) $fatal(1, "tb_mesh failed");
      $finish;
    end
  end
endmodule
