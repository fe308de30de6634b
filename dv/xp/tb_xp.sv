module tb_xp;
  logic clk = 1'b0;
  int   cycles = 0;

  always #5 clk = !clk;

  // an inner crosspoint with two device ports, and a corner with one port absent
  xp_env #(
      .X(1),
      .Y(2),
      .Dim(4),
      .DevPorts(2),
      .DevPresent(4'b0011)
  ) u_inner (
      .clk (clk),
      .done()
  );

  xp_env #(
      .X(0),
      .Y(0),
      .Dim(2),
      .DevPorts(4),
      .DevPresent(4'b1011)
  ) u_corner (
      .clk (clk),
      .done()
  );

  always @(posedge clk) begin
    cycles++;
    if (cycles > 60000) begin
      $display("watchdog: %0d cycles", cycles);
      $display("%0d passed, %0d failed", u_inner.passes + u_corner.passes,
               u_inner.fails + u_corner.fails + 1);
      $fatal(1, "tb_xp hung");
    end
    if (u_inner.done && u_corner.done) begin
      $display("%0d passed, %0d failed", u_inner.passes + u_corner.passes,
               u_inner.fails + u_corner.fails);
      if (u_inner.fails + u_corner.fails != 0) $fatal(1, "tb_xp failed");
      $finish;
    end
  end
endmodule
