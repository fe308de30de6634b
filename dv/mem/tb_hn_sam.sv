module tb_hn_sam;
  import lse_pkg::*;

  localparam logic [MaxMemPorts-1:0][NodeIdWidth-1:0] LargeIds = {
    7'h72, 7'h62, 7'h5A, 7'h22, 7'h1A, 7'h0A
  };
  localparam logic [MaxMemPorts-1:0][NodeIdWidth-1:0] SmallIds = {
    7'h00, 7'h00, 7'h00, 7'h00, 7'h0A, 7'h22
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL: %s", what);
    end
  endfunction

  // REFERENCE MAP
  // Written from the register description of the home address map.
  typedef struct {
    int unsigned count;
    int unsigned top_bit[3];
    int unsigned stripe_port[6];
    bit          region_enable[2];
    bit [31:0]   region_base[2];
    int unsigned region_size[2];
    bit [6:0]    region_target[2];
  } map_t;

  function automatic map_t reset_map(int unsigned ports);
    map_t map;
    map.count = ports;
    map.top_bit[0] = 30;
    map.top_bit[1] = 31;
    map.top_bit[2] = 32;
    for (int i = 0; i < 6; i++) map.stripe_port[i] = i;
    for (int r = 0; r < 2; r++) begin
      map.region_enable[r] = 0;
      map.region_base[r]   = 0;
      map.region_size[r]   = 16;
      map.region_target[r] = 0;
    end
    return map;
  endfunction

  function automatic bit address_bit(bit [47:0] addr, int unsigned position);
    return (position < 48) ? addr[position] : 1'b0;
  endfunction

  function automatic void expected_target(
      map_t map, int unsigned ports, logic [MaxMemPorts-1:0][NodeIdWidth-1:0] ids, bit [47:0] addr,
      output bit [6:0] target, output int unsigned port, output bit port_valid);
    int unsigned index;
    int unsigned value;
    for (int r = 0; r < 2; r++) begin
      if (map.region_enable[r] &&
          (addr >> map.region_size[r]) == ({map.region_base[r], 16'h0} >> map.region_size[r])) begin
        target = map.region_target[r];
        port = 0;
        port_valid = 0;
        for (int i = 0; i < ports; i++) begin
          if (ids[i] == target && !port_valid) begin
            port = i;
            port_valid = 1;
          end
        end
        return;
      end
    end
    value = int'(addr[10:8]) ^ int'(addr[13:11]) ^ int'(addr[16:14]);
    value ^= int'(address_bit(
        addr, map.top_bit[0]
    )) | (int'(address_bit(
        addr, map.top_bit[1]
    )) << 1);
    if (map.count != 3) value ^= int'(address_bit(addr, map.top_bit[2])) << 2;
    case (map.count)
      2: index = ^addr[47:6];
      4: begin
        index = 0;
        for (int j = 6; j < 48; j += 2) index ^= int'(addr[j+:2]);
      end
      3, 5, 6: index = value % map.count;
      default: index = 0;
    endcase
    port = map.stripe_port[index];
    if (port >= ports) port = 0;
    target = ids[port];
    port_valid = 1;
  endfunction

  // DUTS
  cfg_req_t cfg;
  cfg_rsp_t cfg_rsp[2];
  logic lookup_valid;
  pa_t lookup_addr;
  logic advance;
  logic [1:0] out_valid;
  node_id_t out_target[2];
  logic [2:0] out_port[2];
  logic [1:0] out_port_valid;

  lse_hn_sam #(
      .MemPorts(6),
      .MemIds  (LargeIds)
  ) u_large (
      .clk(clk),
      .rst_n(rst_n),
      .hn_sam_cfg(cfg),
      .sam_hn_cfg(cfg_rsp[0]),
      .hn_sam_valid(lookup_valid),
      .hn_sam_addr(lookup_addr),
      .hn_sam_advance(advance),
      .sam_hn_valid(out_valid[0]),
      .sam_hn_target(out_target[0]),
      .sam_hn_port(out_port[0]),
      .sam_hn_port_valid(out_port_valid[0])
  );

  lse_hn_sam #(
      .MemPorts(2),
      .MemIds  (SmallIds)
  ) u_small (
      .clk(clk),
      .rst_n(rst_n),
      .hn_sam_cfg(cfg),
      .sam_hn_cfg(cfg_rsp[1]),
      .hn_sam_valid(lookup_valid),
      .hn_sam_addr(lookup_addr),
      .hn_sam_advance(advance),
      .sam_hn_valid(out_valid[1]),
      .sam_hn_target(out_target[1]),
      .sam_hn_port(out_port[1]),
      .sam_hn_port_valid(out_port_valid[1])
  );

  map_t map[2];
  int unsigned ports[2] = '{6, 2};

  function automatic logic [MaxMemPorts-1:0][NodeIdWidth-1:0] ids_of(int unit);
    return (unit == 0) ? LargeIds : SmallIds;
  endfunction

  // REGISTER ACCESS
  // Both maps sit on one bus and answer the same offsets.
  task automatic cfg_write(logic [11:0] byte_offset, logic [31:0] data);
    @(posedge clk);
    cfg.valid  <= 1'b1;
    cfg.write  <= 1'b1;
    cfg.offset <= byte_offset[11:2];
    cfg.strb   <= 4'hF;
    cfg.wdata  <= data;
    @(posedge clk);
    cfg.valid <= 1'b0;
    @(posedge clk);
    check(cfg_rsp[0].valid && cfg_rsp[1].valid, $sformatf("write answer at %h", byte_offset));
  endtask

  task automatic cfg_read_check(logic [11:0] byte_offset, logic [31:0] expected[2]);
    @(posedge clk);
    cfg.valid  <= 1'b1;
    cfg.write  <= 1'b0;
    cfg.offset <= byte_offset[11:2];
    cfg.strb   <= 4'hF;
    cfg.wdata  <= '0;
    @(posedge clk);
    cfg.valid <= 1'b0;
    @(posedge clk);
    for (int u = 0; u < 2; u++) begin
      check(cfg_rsp[u].valid && cfg_rsp[u].rdata == expected[u], $sformatf(
            "unit %0d reads %h at %h, expected %h", u, cfg_rsp[u].rdata, byte_offset, expected[u]));
    end
  endtask

  function automatic logic [31:0] control_word(map_t m);
    return 32'(m.count);
  endfunction

  function automatic logic [31:0] top_word(map_t m);
    return 32'(m.top_bit[0]) | (32'(m.top_bit[1]) << 8) | (32'(m.top_bit[2]) << 16);
  endfunction

  function automatic logic [31:0] map_word(map_t m);
    logic [31:0] word = '0;
    for (int i = 0; i < 6; i++) word |= 32'(m.stripe_port[i]) << (3 * i);
    return word;
  endfunction

  function automatic logic [31:0] region_word(map_t m, int r);
    return 32'(m.region_enable[r]) | (32'(m.region_size[r]) << 8) | (32'(m.region_target[r]) << 16);
  endfunction

  task automatic check_registers();
    logic [31:0] expected[2];
    for (int u = 0; u < 2; u++) expected[u] = control_word(map[u]);
    cfg_read_check(12'h100, expected);
    for (int u = 0; u < 2; u++) expected[u] = top_word(map[u]);
    cfg_read_check(12'h104, expected);
    for (int u = 0; u < 2; u++) expected[u] = map_word(map[u]);
    cfg_read_check(12'h108, expected);
    for (int r = 0; r < 2; r++) begin
      for (int u = 0; u < 2; u++) expected[u] = map[u].region_base[r];
      cfg_read_check(12'h110 + 12'(8 * r), expected);
      for (int u = 0; u < 2; u++) expected[u] = region_word(map[u], r);
      cfg_read_check(12'h114 + 12'(8 * r), expected);
    end
  endtask

  // PROGRAMMING
  task automatic program_random(int unsigned count);
    logic [31:0] word;
    int unsigned top[3];
    int unsigned stripe[6];
    word = 32'(count);
    if ($urandom_range(9, 0) == 0) word = 32'($urandom_range(1, 0) ? 0 : 7);
    cfg_write(12'h100, word);
    for (int u = 0; u < 2; u++) if (word >= 1 && word <= 6) map[u].count = word;

    for (int i = 0; i < 3; i++)
      top[i] = ($urandom_range(9, 0) == 0) ? $urandom_range(63, 48) : $urandom_range(47, 17);
    cfg_write(12'h104, 32'(top[0]) | (32'(top[1]) << 8) | (32'(top[2]) << 16));
    for (int u = 0; u < 2; u++) for (int i = 0; i < 3; i++) map[u].top_bit[i] = top[i];

    word = '0;
    for (int i = 0; i < 6; i++) begin
      stripe[i] = ($urandom_range(7, 0) == 0) ? $urandom_range(7, 0) : $urandom_range(5, 0);
      word |= 32'(stripe[i]) << (3 * i);
    end
    cfg_write(12'h108, word);
    for (int u = 0; u < 2; u++) for (int i = 0; i < 6; i++) map[u].stripe_port[i] = stripe[i];

    for (int r = 0; r < 2; r++) begin
      bit enable;
      int unsigned size_field;
      int unsigned size;
      bit [6:0] target;
      bit [31:0] base;
      enable = ($urandom_range(2, 0) != 0);
      size_field = $urandom_range(63, 0);
      if ($urandom_range(3, 0) != 0) size_field = $urandom_range(36, 16);
      size   = (size_field < 16) ? 16 : (size_field > 48) ? 48 : size_field;
      target = ($urandom_range(1, 0) == 1) ? LargeIds[$urandom_range(5, 0)] : 7'($urandom());
      base   = $urandom();
      cfg_write(12'h110 + 12'(8 * r), base);
      cfg_write(12'h114 + 12'(8 * r), 32'(enable) | (32'(size_field) << 8) | (32'(target) << 16));
      for (int u = 0; u < 2; u++) begin
        map[u].region_enable[r] = enable;
        map[u].region_base[r]   = base;
        map[u].region_size[r]   = size;
        map[u].region_target[r] = target;
      end
    end
  endtask

  // LOOKUPS
  bit [47:0] pending[$];

  function automatic bit [47:0] random_address();
    bit [47:0] addr;
    addr = {$urandom(), $urandom()};
    // a third of the addresses are drawn inside a region
    if ($urandom_range(2, 0) == 0) begin
      int r = $urandom_range(1, 0);
      bit [47:0] base = {map[0].region_base[r], 16'h0};
      bit [47:0] low_mask = (48'h1 << map[0].region_size[r]) - 1;
      if (map[0].region_size[r] >= 48) low_mask = '1;
      addr = (base & ~low_mask) | (addr & low_mask);
    end
    return addr;
  endfunction

  task automatic run_lookups(int unsigned count);
    int unsigned sent;
    int unsigned seen;
    sent = 0;
    seen = 0;
    pending.delete();
    while (seen < count) begin
      bit go;
      bit [47:0] addr;
      @(posedge clk);
      // outputs leave the last stage on an advancing edge
      if (advance && out_valid[0]) begin
        bit [47:0] expected_addr;
        expected_addr = pending.pop_front();
        for (int u = 0; u < 2; u++) begin
          bit [6:0] target;
          int unsigned port;
          bit port_valid;
          expected_target(map[u], ports[u], ids_of(u), expected_addr, target, port, port_valid);
          check(
              out_valid[u] && out_target[u] == target && out_port_valid[u] == port_valid &&
                    (!port_valid || out_port[u] == 3'(port)),
              $sformatf(
              "unit %0d count %0d addr %h: got %h port %0d/%0d, expected %h port %0d/%0d",
              u,
              map[u].count,
              expected_addr,
              out_target[u],
              out_port[u],
              out_port_valid[u],
              target,
              port,
              port_valid
              ));
        end
        seen++;
      end
      // an input is held until an advancing edge takes it
      if (advance && lookup_valid) begin
        pending.push_back(lookup_addr);
        sent++;
      end
      if (!lookup_valid || advance) begin
        go   = (sent < count) && ($urandom_range(3, 0) != 0);
        addr = random_address();
        lookup_valid <= go;
        lookup_addr  <= addr;
      end
      advance <= (sent >= count) || ($urandom_range(4, 0) != 0);
    end
    @(posedge clk);
    advance <= 1'b1;
    lookup_valid <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = '0;
    lookup_valid = 1'b0;
    lookup_addr = '0;
    advance = 1'b1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    map[0] = reset_map(6);
    map[1] = reset_map(2);
    check_registers();
    run_lookups(2000);

    // every stripe count, then random settings
    for (int round = 0; round < 60; round++) begin
      program_random((round % 6) + 1);
      check_registers();
      run_lookups(400);
    end

    // a reset brings the reset values back
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    map[0] = reset_map(6);
    map[1] = reset_map(2);
    check_registers();
    run_lookups(500);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "home address map test failed");
    $finish;
  end

  initial begin
    #(2 * 400000);
    $display("watchdog: no finish after 400000 cycles");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
