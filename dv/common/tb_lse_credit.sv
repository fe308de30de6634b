module tb;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  `include "tb_common.svh"

  localparam int unsigned Depth = 4;
  localparam int unsigned Width = 16;
  localparam int unsigned CountWidth = lse_pkg::CreditCountWidth;

  // SENDER
  logic send_wanted;
  logic sender_spend;
  logic sender_crd_available;
  logic [CountWidth-1:0] sender_crd_count;
  logic link_valid_q;
  logic [Width-1:0] link_data_q;
  logic [Width-1:0] send_sequence_q;

  // RECEIVER
  logic grant_enable;
  logic drain_wanted;
  logic rx_wr_ready;
  logic rx_rd_valid;
  logic [Width-1:0] rx_rd_data;
  logic rx_pop;
  logic [$clog2(Depth+1)-1:0] rx_count;
  logic rx_crd_pulse;

  assign sender_spend = send_wanted && sender_crd_available;
  assign rx_pop = rx_rd_valid && drain_wanted;

  lse_credit_counter #(
      .MaxCredits(Depth)
  ) u_credit_counter (
      .clk(clk),
      .rst_n(rst_n),
      .crd_grant(rx_crd_pulse),
      .crd_spend(sender_spend),
      .crd_available(sender_crd_available),
      .crd_count(sender_crd_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_valid_q <= 1'b0;
      send_sequence_q <= '0;
    end else begin
      link_valid_q <= sender_spend;
      if (sender_spend) send_sequence_q <= send_sequence_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sender_spend) link_data_q <= send_sequence_q;
  end

  lse_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_rx_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(link_valid_q),
      .wr_data(link_data_q),
      .wr_ready(rx_wr_ready),
      .rd_valid(rx_rd_valid),
      .rd_data(rx_rd_data),
      .rd_ready(drain_wanted),
      .count(rx_count)
  );

  lse_credit_grant #(
      .Depth(Depth)
  ) u_credit_grant (
      .clk(clk),
      .rst_n(rst_n),
      .grant_enable(grant_enable),
      .slot_freed(rx_pop),
      .crd_pulse(rx_crd_pulse)
  );

  // CHECKS
  // A flit arriving at a full buffer would be lost, because the link has no ready.
  logic [Width-1:0] expected_sequence;
  int unsigned pulses_seen;
  int unsigned flits_received;

  always @(negedge clk) begin
    if (rst_n) begin
      if (link_valid_q) check(rx_wr_ready, "flit arrived at a full buffer");
      if (rx_pop) begin
        check(rx_rd_data == expected_sequence, $sformatf(
              "received %0d, expected %0d", rx_rd_data, expected_sequence));
        expected_sequence++;
        flits_received++;
      end
      if (rx_crd_pulse) pulses_seen++;
      check(32'(sender_crd_count) + 32'(link_valid_q) + 32'(rx_count) <= Depth,
            "credits, flits in flight and buffered flits exceed the depth");
    end
  end

  task automatic reset_all();
    send_wanted  = 1'b0;
    drain_wanted = 1'b0;
    grant_enable = 1'b0;
    #3 rst_n = 1'b0;
    expected_sequence = '0;
    pulses_seen = 0;
    flits_received = 0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic check_initial_grant();
    repeat (10) @(negedge clk);
    check(pulses_seen == 0, "credit granted before enable");
    check(sender_crd_count == '0, "sender holds credits before enable");
    grant_enable = 1'b1;
    repeat (Depth + 3) @(negedge clk);
    check(pulses_seen == Depth, $sformatf(
          "initial grant of %0d credits, expected %0d", pulses_seen, Depth));
    check(sender_crd_count == CountWidth'(Depth), "sender did not reach the depth");
  endtask

  initial begin
    int unsigned start_count;
    seed_from_plusarg(21);
    reset_all();
    check_initial_grant();

    // full rate
    send_wanted  = 1'b1;
    drain_wanted = 1'b1;
    repeat (20) @(negedge clk);
    start_count = flits_received;
    repeat (1000) @(negedge clk);
    check(flits_received - start_count >= 1000, $sformatf(
          "full rate carried %0d flits in 1000 cycles", flits_received - start_count));

    // random send and drain
    for (int phase = 0; phase < 4; phase++) begin
      automatic int unsigned send_percent = (phase < 2) ? 90 : 40;
      automatic int unsigned drain_percent = (phase % 2 == 0) ? 20 : 80;
      repeat (3000) begin
        @(negedge clk);
        send_wanted  = chance(send_percent);
        drain_wanted = chance(drain_percent);
      end
    end

    // drain, then every credit is back at the sender
    send_wanted  = 1'b0;
    drain_wanted = 1'b1;
    repeat (Depth + 10) @(negedge clk);
    check(sender_crd_count == CountWidth'(Depth), "credits lost after drain");
    check(rx_count == '0, "receiver buffer not empty after drain");
    check(flits_received == 32'(send_sequence_q), "flits lost or duplicated");

    // reset in mid-traffic
    send_wanted  = 1'b1;
    drain_wanted = 1'b1;
    repeat (7) @(negedge clk);
    reset_all();
    check_initial_grant();
    finish_test();
  end

  initial watchdog(20000);

endmodule
