// ADDRESSES
// Cacheable lines for DMA, and the peripheral window that every bridge maps to
// the I/O home. In the I/O home, region 0 holds the memory-like registers and
// the two error windows, region 1 the FIFO registers. Addresses in the window
// but in no I/O home region are answered with NDERR.
localparam pa_t IoMemBase = 48'h0000_0100_0000;
localparam pa_t PerBase = 48'h0000_4000_0000;
localparam int unsigned PerWindowSize = 20;  // log2 bytes mapped to the I/O home
localparam int unsigned PerRegsSize = 16;  // region 0
localparam pa_t PerFifoBase = PerBase + 48'h1_0000;  // region 1, 4 KiB
localparam pa_t PerSlvErrBase = PerBase + 48'h8000;
localparam pa_t PerDecErrBase = PerBase + 48'h9000;
localparam pa_t PerHoleBase = PerBase + 48'h2_0000;
localparam int unsigned PerFifos = 8;

// I/O home status and counters, all zero after reset
localparam int unsigned IoHomeCounters[8] = '{'h10c, 'h180, 'h184, 'h188, 'h18c, 'h190, 'h194,
                                              'h198};

function automatic pa_t io_line_addr(int unsigned index);
  return IoMemBase + pa_t'(index) * 64;
endfunction

function automatic pa_t fifo_addr(int unsigned index);
  return PerFifoBase + pa_t'(index) * 32;
endfunction

function automatic logic [7:0] bridge_page(int unsigned bridge);
  return dev_page(io_bridge_node_id(Build, bridge));
endfunction

function automatic logic [7:0] io_home_page();
  return dev_page(io_home_node_id(Build));
endfunction

// TEST LIST
// A hung I/O test ends at 150,000 cycles, well past the longest run.
task automatic run_io_test(string name, output bit found);
  found = 1;
  if (!$test$plusargs("max_cycles=")) max_cycles = 150000;
  case (name)
    "io_regs": fork test_io_regs(); join
    "io_basic": fork test_io_basic(); join
    "io_random": fork test_io_random(); join
    "io_dma": fork test_io_dma(); join
    "io_order": fork test_io_order(); join
    "io_fifo": fork test_io_fifo(); join
    "io_cross": fork test_io_cross(); join
    "io_errors": fork test_io_errors(); join
    "io_exclusive": fork test_io_exclusive(); join
    "io_reset": fork test_io_reset(); join
    "io_large": fork test_io_large(); join
    "io_home_cluster": fork test_io_home_cluster(); join
    "io_retry": fork test_io_retry(); join
    default: run_cov_test(name, found);
  endcase
endtask

// SET-UP
task automatic cfg_write(logic [7:0] page, int unsigned offset, logic [31:0] value);
  bit slverr;
  apb.write(page, offset, value, slverr);
  lse_report::check(!slverr, $sformatf("APB write of page %02h offset %03h failed", page, offset));
endtask

task automatic cfg_read(logic [7:0] page, int unsigned offset, output logic [31:0] value);
  bit slverr;
  apb.read(page, offset, value, slverr);
  lse_report::check(!slverr, $sformatf("APB read of page %02h offset %03h failed", page, offset));
endtask

// Maps the peripheral window to the I/O home in both bridges, cuts the hashed
// group to 2^47 bytes so that UnmappedBase reaches the misc node, and splits
// the I/O home into the two regions. The models get the same map.
task automatic io_setup();
  logic [31:0] hash = {1'b1, 13'b0, 2'(Build == BUILD_LARGE ? 3 : 1), 10'b0, 6'd47};
  for (int b = 0; b < IoBridges; b++) begin
    cfg_write(bridge_page(b), 'h100, {PerBase[31:12], 12'b0});
    cfg_write(bridge_page(b), 'h104, {16'b0, PerBase[47:32]});
    cfg_write(bridge_page(b), 'h108, {1'b1, 8'b0, io_home_node_id(Build), 10'b0,
                                      6'(PerWindowSize)});
    cfg_write(bridge_page(b), 'h200, hash);
  end
  io_home_setup();
  io_monitor.set_map(PerBase, PerWindowSize, 47);
  for (int i = 0; i < IoPorts; i++) begin
    io[i].fifo_base.delete();
    io[i].error_base.delete();
    io[i].error_limit.delete();
    io[i].error_resp.delete();
    for (int f = 0; f < PerFifos; f++) io[i].fifo_base.push_back(fifo_addr(f));
    io_error_window(i, PerSlvErrBase, PerSlvErrBase + 4095, AxiRespSlvErr);
    io_error_window(i, PerDecErrBase, PerDecErrBase + 4095, AxiRespDecErr);
    io_error_window(i, PerHoleBase, PerBase + (pa_t'(1) << PerWindowSize) - 1, AxiRespDecErr);
  end
endtask

task automatic io_home_setup();
  cfg_write(io_home_page(), 'h104, {PerBase[31:12], 12'b0});
  cfg_write(io_home_page(), 'h108, {16'b0, PerBase[47:32]});
  cfg_write(io_home_page(), 'h100, {18'b0, 6'(PerRegsSize), 7'b0, 1'b1});
  cfg_write(io_home_page(), 'h114, {PerFifoBase[31:12], 12'b0});
  cfg_write(io_home_page(), 'h118, {16'b0, PerFifoBase[47:32]});
  cfg_write(io_home_page(), 'h110, {18'b0, 6'd12, 7'b0, 1'b1});

  per.region_base.delete();
  per.region_limit.delete();
  per.region_base.push_back(PerBase);
  per.region_limit.push_back(PerBase + (pa_t'(1) << PerRegsSize) - 1);
  per.region_base.push_back(PerFifoBase);
  per.region_limit.push_back(PerFifoBase + 4095);
  per.fifo_base.delete();
  per.error_base.delete();
  per.error_limit.delete();
  per.error_resp.delete();
  for (int f = 0; f < PerFifos; f++) per.add_fifo(fifo_addr(f));
  per.add_error_window(PerSlvErrBase, PerSlvErrBase + 4095, AxiRespSlvErr);
  per.add_error_window(PerDecErrBase, PerDecErrBase + 4095, AxiRespDecErr);
endtask

function automatic void io_error_window(int port, pa_t base, pa_t limit, logic [1:0] resp);
  io[port].error_base.push_back(base);
  io[port].error_limit.push_back(limit);
  io[port].error_resp.push_back(resp);
endfunction

// BURST HELPERS
function automatic axi_ax_t make_ax(pa_t addr, int unsigned len, int unsigned size,
                                    logic [1:0] burst = AxiBurstIncr, int unsigned id = 0,
                                    bit lock = 0);
  axi_ax_t ax = '0;
  ax.id = AxiIdWidth'(id);
  ax.addr = addr;
  ax.len = 8'(len);
  ax.size = 3'(size);
  ax.burst = burst;
  ax.lock = lock;
  ax.cache = 4'b0011;
  return ax;
endfunction

task automatic io_wait(int port, lse_io_burst burst, int unsigned timeout = 20000);
  longint unsigned deadline = dv_cycle + timeout;
  while (!burst.done && dv_cycle < deadline) @(posedge clk);
  lse_report::check(burst.done, $sformatf(
                    "%s: %s %s got no response in %0d cycles",
                    io[port].name,
                    burst.is_write ? "write" : "read",
                    axi_burst_text(burst.ax),
                    timeout
                    ));
  // A lost burst leaves the port blocked, so the rest of the test would only
  // repeat the failure.
  if (!burst.done) end_of_test();
endtask

task automatic io_write_wait(int port, axi_ax_t ax, output lse_io_burst burst,
                             input data_t data[$] = {}, input byte_en_t strb[$] = {},
                             input poison_t user[$] = {});
  burst = io[port].write(ax, data, strb, user);
  io_wait(port, burst);
endtask

task automatic io_read_wait(int port, axi_ax_t ax, output lse_io_burst burst);
  burst = io[port].read(ax);
  io_wait(port, burst);
endtask

task automatic io_wait_idle(int unsigned timeout = 100000);
  longint unsigned deadline = dv_cycle + timeout;
  bit busy = 1;
  while (busy && dv_cycle < deadline) begin
    @(posedge clk);
    busy = 0;
    for (int i = 0; i < IoPorts; i++) if (!io[i].idle()) busy = 1;
  end
  lse_report::check(!busy, "I/O ports still busy at the end of the test");
  if (busy)
    for (int i = 0; i < IoPorts; i++)
      if (!io[i].idle())
        lse_report::info($sformatf("  %s: %0d writes and %0d reads open, %0d and %0d queued",
                                   io[i].name, io[i].writes.size(), io[i].reads.size(),
                                   io[i].aw_q.size(), io[i].ar_q.size()));
endtask

// Random bursts from one port into [base, base + span), with a share sent to
// the peripheral registers instead. A write waits while another port's write
// to one of its lines is open, so that the reference model meets at most one
// I/O write per line. Reads and cluster writes are free.
bit io_write_busy[dv_line_t];

task automatic io_run_random(int port, int unsigned count, pa_t base, pa_t span,
                             int unsigned per_pct = 0, int unsigned ids = 4,
                             int unsigned max_open = 6);
  int unsigned started = 0;
  lse_rng rng = new(seed * 7919 + 64'(port) * 104729 + 3);
  lse_io_burst open_writes[$];
  dv_line_t open_lines[$][$];
  while (started < count || open_writes.size() != 0) begin
    axi_ax_t ax;
    bit to_per;
    @(posedge clk);
    for (int i = open_writes.size() - 1; i >= 0; i--) begin
      if (!open_writes[i].done) continue;
      foreach (open_lines[i][l]) io_write_busy.delete(open_lines[i][l]);
      open_writes.delete(i);
      open_lines.delete(i);
    end
    if (started >= count) continue;
    if (io[port].outstanding() >= max_open || !rng.chance(40)) continue;
    to_per = rng.chance(per_pct);
    ax = to_per ? io[port].random_ax(PerBase, 48'h2000, ids)
                : io[port].random_ax(base, span, ids);
    if (rng.chance(50)) begin
      byte_en_t strb[$];
      data_t data[$];
      poison_t user[$];
      dv_line_t lines[$];
      bit clash = 0;
      axi_ax_t eff = axi_effective(ax);
      for (int unsigned beat = 0; beat < axi_beats(eff); beat++) begin
        dv_line_t line = axi_beat_line(eff, beat);
        if (io_write_busy.exists(line)) clash = 1;
        if (!(line inside {lines})) lines.push_back(line);
      end
      if (clash) continue;
      foreach (lines[l]) io_write_busy[lines[l]] = 1;
      for (int unsigned beat = 0; beat < axi_beats(ax); beat++)
        strb.push_back(io[port].random_strobes(ax, beat));
      open_writes.push_back(io[port].write(ax, data, strb, user));
      open_lines.push_back(lines);
    end else void'(io[port].read(ax));
    started++;
  end
endtask

function automatic void io_knobs(int unsigned valid_pct, int unsigned ready_pct, bit w_lead);
  for (int i = 0; i < IoPorts; i++) begin
    io[i].valid_pct = valid_pct;
    io[i].ready_pct = ready_pct;
    io[i].w_before_aw = w_lead;
  end
endfunction

// Every port idle: the bridges and the I/O home must hold nothing.
task automatic io_finish();
  logic [31:0] value;
  io_wait_idle();
  repeat (20) @(posedge clk);
  for (int b = 0; b < IoBridges; b++) begin
    cfg_read(bridge_page(b), 'h304, value);
    lse_report::check(value == 0, $sformatf("bridge %0d OCCUPANCY %08h with every port idle", b,
                                            value));
  end
  lse_report::info(io_monitor.summary());
  lse_report::check(io_monitor.checked() != 0, "no bridge request was checked");
  cfg_read(io_home_page(), 'h180, value);
  lse_report::check(value == 0, $sformatf("I/O home ENTRIES_USED %08h with every port idle", value));
  for (int n = 0; n < 2; n++) begin
    cfg_read(io_home_page(), 'h10c + 'h10 * n, value);
    lse_report::check(value == 0, $sformatf("I/O home REGION_STATUS %0d %08h with every port idle",
                                            n, value));
  end
  io_report();
endtask

function automatic void io_report();
  int unsigned writes = 0;
  int unsigned reads = 0;
  int unsigned lines = 0;
  for (int i = 0; i < IoPorts; i++) begin
    writes += io[i].writes_done;
    reads += io[i].reads_done;
    lines += io[i].beats_checked;
  end
  lse_report::info($sformatf("I/O: %0d writes, %0d reads, %0d line reads checked", writes, reads,
                             lines));
endfunction

// REGISTERS
// Reset values of the I/O pages, then the region registers written and read
// back.
task automatic test_io_regs();
  logic [31:0] value;
  fabric_reset();
  for (int b = 0; b < IoBridges; b++) begin
    logic [7:0] page = bridge_page(b);
    cfg_read(page, 'h000, value);
    lse_report::check(value[3:0] == NODE_IO_BRIDGE && value[14:8] == io_bridge_node_id(Build, b),
                      $sformatf("bridge %0d NODE_INFO %08h", b, value));
    cfg_read(page, 'h004, value);
    lse_report::check(value == 0, $sformatf("bridge %0d CHILD_COUNT %08h", b, value));
    cfg_read(page, 'h200, value);
    lse_report::check(value == {1'b1, 13'b0, 2'(Build == BUILD_LARGE ? 3 : 1), 10'b0, 6'd48},
                      $sformatf("bridge %0d hash control resets to %08h", b, value));
    cfg_read(page, 'h108, value);
    lse_report::check(value == 0, $sformatf("bridge %0d region 0 control resets to %08h", b, value));
    cfg_read(page, 'h300, value);
    lse_report::check(value == 32'h0404_2020, $sformatf("bridge %0d LIMITS %08h", b, value));
    cfg_read(page, 'h304, value);
    lse_report::check(value == 0, $sformatf("bridge %0d OCCUPANCY %08h", b, value));
    cfg_read(page, 'h308, value);
    lse_report::check(value == 0, $sformatf("bridge %0d RETRY_COUNT %08h", b, value));
    cfg_read(page, 'h098, value);
    lse_report::check(value == 32'h7, $sformatf("bridge %0d ERR_CTRL %08h", b, value));
    cfg_write(page, 'h130, 32'h1234_5000);
    cfg_read(page, 'h130, value);
    lse_report::check(value == 32'h1234_5000, $sformatf(
                      "bridge %0d region 3 base low reads %08h", b, value));
  end
  cfg_read(io_home_page(), 'h000, value);
  lse_report::check(value[3:0] == NODE_IO_HOME && value[14:8] == io_home_node_id(Build), $sformatf(
                    "I/O home NODE_INFO %08h", value));
  cfg_read(io_home_page(), 'h100, value);
  lse_report::check(value == 32'h3001, $sformatf("I/O home REGION_CTRL 0 resets to %08h", value));
  for (int n = 1; n < 8; n++) begin
    cfg_read(io_home_page(), 'h100 + 'h10 * n, value);
    lse_report::check(value == 0, $sformatf("I/O home REGION_CTRL %0d resets to %08h", n, value));
  end
  foreach (IoHomeCounters[i]) begin
    cfg_read(io_home_page(), IoHomeCounters[i], value);
    lse_report::check(value == 0, $sformatf("I/O home register %03h resets to %08h",
                                            IoHomeCounters[i], value));
  end
  cfg_write(io_home_page(), 'h174, 32'hffff_ffff);
  cfg_read(io_home_page(), 'h174, value);
  lse_report::check(value == 32'hffff_f000, $sformatf(
                    "I/O home REGION_BASE_LO 7 reads %08h after all ones", value));
  cfg_write(io_home_page(), 'h170, 32'hffff_eaff);
  cfg_read(io_home_page(), 'h170, value);
  lse_report::check(value == 32'h0000_2a01, $sformatf(
                    "I/O home REGION_CTRL 7 reads %08h after ffffeaff", value));
  cfg_write(io_home_page(), 'h170, 32'h0);
endtask

// I/O HOME FROM THE CLUSTERS
// Clusters whose address map sends the peripheral window to the I/O home
// write and read its registers with WriteNoSnp and ReadNoSnp, and each AXI
// transfer is checked field by field. Snoopable requests and requests outside
// every region get NDERR with no transfer.
task automatic test_io_home_cluster();
  lse_cl_txn txn;
  logic [31:0] value;
  int unsigned transfers;
  fabric_reset();
  io_home_setup();
  for (int c = 0; c < Clusters; c++) begin
    logic [7:0] page = dev_page(cluster_node_id(Build, c));
    cfg_write(page, 'h100, {PerBase[31:12], 12'b0});
    cfg_write(page, 'h104, {16'b0, PerBase[47:32]});
    cfg_write(page, 'h108, {1'b1, 8'b0, io_home_node_id(Build), 10'b0, 6'(PerWindowSize)});
  end
  bring_up();
  for (int round = 0; round < 8; round++) begin
    for (int c = 0; c < Clusters; c++) begin
      dv_line_t line = pa_to_line(PerBase) + dv_line_t'(c * 16 + round);
      int unsigned aw_before = per.aw_log.size();
      int unsigned ar_before = per.ar_log.size();
      do_req(c, round % 2 ? REQ_WRITE_NO_SNP_PTL : REQ_WRITE_NO_SNP_FULL, line, txn);
      lse_report::check(txn.err == RESP_ERR_OK, $sformatf(
                        "cluster %0d WriteNoSnp to the I/O home ended with %s", c, txn.err.name()));
      do_req((c + 1) % Clusters, REQ_READ_NO_SNP, line, txn);
      lse_report::check(txn.err == RESP_ERR_OK, $sformatf(
                        "cluster %0d ReadNoSnp from the I/O home ended with %s", c,
                        txn.err.name()));
      lse_report::check(per.aw_log.size() == aw_before + 1 && per.ar_log.size() == ar_before + 1,
                        $sformatf("cluster %0d: %0d AW and %0d AR for one write and one read", c,
                                  per.aw_log.size() - aw_before, per.ar_log.size() - ar_before));
      if (per.aw_log.size() > aw_before) check_per_ax(per.aw_log[aw_before], line_to_pa(line), "AW");
      if (per.ar_log.size() > ar_before) check_per_ax(per.ar_log[ar_before], line_to_pa(line), "AR");
    end
  end

  // all clusters at once on eight shared registers, with a slow peripheral
  per.ready_pct = 40;
  per.latency = 20;
  for (int i = 0; i < Clusters; i++) begin
    automatic int c = i;
    fork
      per_requests(c, 40);
    join_none
  end
  wait fork;
  per.ready_pct = 100;
  per.latency = 6;

  // no transfer for snoopable requests or addresses outside every region
  ref_model.add_error_window(PerBase + 200 * 64, PerBase + (200 + Clusters) * 64 - 1,
                             RESP_ERR_NDERR);
  ref_model.add_error_window(PerHoleBase, PerHoleBase + 4095, RESP_ERR_NDERR);
  transfers = per.aw_log.size() + per.ar_log.size();
  for (int c = 0; c < Clusters; c++) begin
    dv_line_t line = pa_to_line(PerBase) + dv_line_t'(200 + c);
    do_req(c, REQ_READ_ONCE, line, txn);
    lse_report::check(txn.err == RESP_ERR_NDERR && txn.data == '0, $sformatf(
                      "cluster %0d ReadOnce to the I/O home ended with %s", c, txn.err.name()));
    do_req(c, REQ_WRITE_UNIQUE_PTL, line, txn);
    lse_report::check(txn.err == RESP_ERR_NDERR, $sformatf(
                      "cluster %0d WriteUniquePtl to the I/O home ended with %s", c,
                      txn.err.name()));
    do_req(c, REQ_READ_NO_SNP, pa_to_line(PerHoleBase) + dv_line_t'(c), txn);
    lse_report::check(txn.err == RESP_ERR_NDERR, $sformatf(
                      "cluster %0d ReadNoSnp outside the I/O home regions ended with %s", c,
                      txn.err.name()));
  end
  repeat (50) @(posedge clk);
  lse_report::check(per.aw_log.size() + per.ar_log.size() == transfers, $sformatf(
                    "%0d peripheral transfers for requests that must make none",
                    per.aw_log.size() + per.ar_log.size() - transfers));
  cfg_read(io_home_page(), 'h18c, value);
  lse_report::check(value == 3 * Clusters, $sformatf("I/O home NDERR_COUNT %0d, expected %0d",
                                                     value, 3 * Clusters));
  cfg_read(io_home_page(), 'h180, value);
  lse_report::check(value == 0, $sformatf("I/O home ENTRIES_USED %08h at the end", value));
  check_traffic(Clusters * (8 * 2 + 40 + 3));
endtask

task automatic per_requests(int c, int unsigned count);
  lse_rng rng = new(seed * 131 + 64'(c));
  longint unsigned deadline = dv_cycle + 100000;
  for (int n = 0; n < count; n++) begin
    dv_line_t line = pa_to_line(PerBase) + dv_line_t'(8 + rng.below(8));
    req_op_e op = rng.chance(50) ? REQ_READ_NO_SNP :
        rng.chance(50) ? REQ_WRITE_NO_SNP_FULL : REQ_WRITE_NO_SNP_PTL;
    while ((cluster[c].line_busy.exists(line) || cluster[c].outstanding() >= 4) &&
           dv_cycle < deadline)
      @(posedge clk);
    void'(cluster[c].start(op, line));
  end
  while (cluster[c].outstanding() != 0 && dv_cycle < deadline) @(posedge clk);
  lse_report::check(cluster[c].outstanding() == 0, $sformatf(
                    "cluster %0d: %0d peripheral requests still open", c,
                    cluster[c].outstanding()));
endtask

// a line transfer of region 0 as the I/O home issues it
function automatic void check_per_ax(axi_ax_t ax, pa_t addr, string kind);
  lse_report::check(ax.id == 0 && ax.addr == addr && ax.len == 1 && ax.size == 5 &&
                    ax.burst == AxiBurstIncr && ax.lock == 0 && ax.cache == 0 && ax.prot == 3'b010,
                    $sformatf("peripheral %s for line %0h: %s cache %0h prot %0h", kind, addr,
                              axi_burst_text(ax), ax.cache, ax.prot));
endfunction

// DIRECTED BURSTS
// Every burst shape once on every port, to cacheable lines and to the
// peripheral registers, each read back.
task automatic test_io_basic();
  lse_io_burst burst;
  fabric_reset();
  io_setup();
  for (int port = 0; port < IoPorts; port++) begin
    pa_t line = io_line_addr(port * 64);
    pa_t reg_addr = PerBase + pa_t'(port) * 'h400;
    io_write_wait(port, make_ax(line, 1, 5), burst);
    io_read_wait(port, make_ax(line, 1, 5), burst);
    io_write_wait(port, make_ax(line + 64 + 3, 6, 2), burst);
    io_read_wait(port, make_ax(line + 64, 3, 4), burst);
    io_write_wait(port, make_ax(line + 128 + 40, 3, 3, AxiBurstWrap, 1), burst);
    io_read_wait(port, make_ax(line + 128 + 16, 7, 3, AxiBurstWrap, 1), burst);
    io_write_wait(port, make_ax(line + 192 + 7, 2, 0, AxiBurstFixed, 2), burst);
    io_read_wait(port, make_ax(line + 192, 0, 5), burst);
    io_read_wait(port, make_ax(line + 192 + 4, 3, 2, AxiBurstFixed, 2), burst);
    io_write_wait(port, make_ax(reg_addr, 1, 5), burst);
    io_read_wait(port, make_ax(reg_addr, 1, 5), burst);
    io_write_wait(port, make_ax(reg_addr + 68, 0, 2), burst);
    io_read_wait(port, make_ax(reg_addr + 64, 0, 4), burst);
    io_write_wait(port, make_ax(reg_addr + 128 + 9, 5, 1), burst);
    io_read_wait(port, make_ax(reg_addr + 128, 3, 3, AxiBurstWrap), burst);

    // fields outside AXI4: a 4 KiB crossing, a three-beat WRAP, size 64 bytes
    io_write_wait(port, make_ax(line + 4096 - 48, 3, 5), burst);
    io_read_wait(port, make_ax(line + 4096 - 64, 3, 5), burst);
    io_write_wait(port, make_ax(line + 256 + 8, 2, 3, AxiBurstWrap), burst);
    io_read_wait(port, make_ax(line + 256, 7, 3), burst);
    io_write_wait(port, make_ax(line + 320, 1, 6), burst);
    io_read_wait(port, make_ax(line + 320, 1, 7), burst);
  end
  io_finish();
  lse_report::check(io_monitor.reads[IO_TARGET_SLICE] != 0 && io_monitor.writes[IO_TARGET_SLICE] != 0
                    && io_monitor.reads[IO_TARGET_IO_HOME] != 0 &&
                    io_monitor.writes[IO_TARGET_IO_HOME] != 0 && io_monitor.full_lines != 0 &&
                    io_monitor.partial_lines != 0,
                    "a request kind of the bridges was never checked at the crosspoint port");
  lse_report::check(per.writes_done >= IoPorts * 3, $sformatf(
                    "peripheral saw %0d writes, at least %0d expected", per.writes_done,
                    IoPorts * 3));
endtask

// RANDOM TRAFFIC
// Every port sends random bursts into a small shared window with backpressure
// on every channel, while the clusters run their own random traffic on the
// same lines.
task automatic test_io_random();
  fabric_reset();
  io_setup();
  bring_up();
  for (int i = 0; i < Clusters; i++) begin
    cluster[i].line_pool.delete();
    for (int l = 0; l < 24; l++) cluster[i].line_pool.push_back(pa_to_line(io_line_addr(l)));
  end
  io_knobs(70, 60, 1);
  per.ready_pct = 50;
  for (int i = 0; i < MemPorts; i++) mem[i].ready_pct = 60;
  fork
    run_random_all(150);
    for (int i = 0; i < IoPorts; i++) begin
      automatic int port = i;
      fork
        io_run_random(port, 120, IoMemBase, 24 * 64, 20);
      join_none
    end
  join
  wait fork;
  io_finish();
  check_traffic(Clusters * 50);
endtask

// DMA AGAINST CLUSTER-HELD LINES
// A cluster takes each line clean, dirty or unique, and then a port reads and
// writes it. Afterwards the DMA runs again while the clusters keep working on
// the same lines.
task automatic test_io_dma();
  lse_cl_txn txn;
  lse_io_burst burst;
  fabric_reset();
  io_setup();
  bring_up();
  for (int l = 0; l < 24; l++) begin
    dv_line_t line = pa_to_line(io_line_addr(512 + l));
    int c = l % Clusters;
    int port = l % IoPorts;
    case (l % 4)
      0: do_req(c, REQ_READ_SHARED, line, txn);
      1: begin
        do_req(c, REQ_READ_UNIQUE, line, txn);
        cluster[c].local_store(line);
      end
      2: do_req(c, REQ_READ_UNIQUE, line, txn);
      default: begin
        do_req(c, REQ_READ_UNIQUE, line, txn);
        cluster[c].local_store(line);
        do_req((c + 1) % Clusters, REQ_READ_SHARED, line, txn);
      end
    endcase
    io_read_wait(port, make_ax(line_to_pa(line), 1, 5), burst);
    io_write_wait(port, make_ax(line_to_pa(line) + 8, 1, 3, AxiBurstIncr, 1), burst);
    // the invalidating snoop may still be on its way when B arrives
    for (int wait_cycles = 0; wait_cycles < 500 && cluster[c].state_of(line) != CL_I; wait_cycles++)
      @(posedge clk);
    lse_report::check(cluster[c].state_of(line) == CL_I, $sformatf(
                      "line %0h: cluster %0d still holds %s after a DMA write",
                      line,
                      c,
                      state_name(
                          cluster[c].state_of(line)
                      )
                      ));
    do_req(c, REQ_READ_SHARED, line, txn);
    io_write_wait(port, make_ax(line_to_pa(line), 1, 5), burst);
    do_req((c + 1) % Clusters, REQ_READ_ONCE, line, txn);
  end

  // in mid-traffic
  for (int i = 0; i < Clusters; i++) begin
    cluster[i].line_pool.delete();
    for (int l = 0; l < 16; l++) cluster[i].line_pool.push_back(pa_to_line(io_line_addr(512 + l)));
  end
  fork
    run_random_all(200);
    for (int i = 0; i < IoPorts; i++) begin
      automatic int port = i;
      fork
        io_run_random(port, 60, io_line_addr(512), 16 * 64, 0, 2, 3);
      join_none
    end
  join
  wait fork;
  io_finish();
  check_traffic(Clusters * 100);
endtask

// SAME-ID WRITE ORDER
// A port writes a data line and then a flag line with the same AWID, without
// waiting for the first B. A cluster polls the flag and, once it sees the new
// value, must read the new data. The pairs alternate between lines of either
// slice.
task automatic test_io_order();
  lse_cl_txn txn;
  lse_io_burst data_write;
  lse_io_burst flag_write;
  int unsigned seen_early = 0;
  fabric_reset();
  io_setup();
  bring_up();
  for (int round = 0; round < 24; round++) begin
    int port = round % IoPorts;
    int c = round % Clusters;
    dv_line_t data_line = pa_to_line(io_line_addr(1024 + 4 * round));
    dv_line_t flag_line = data_line + 1 + dv_line_t'(round % 3);
    longint unsigned deadline;
    bit flag_seen = 0;
    dv_data_t new_data;
    dv_data_t new_flag;
    data_t data[$];
    data_t flag[$];
    do_req(c, REQ_READ_ONCE, data_line, txn);
    do_req(c, REQ_READ_ONCE, flag_line, txn);
    for (int beat = 0; beat < 2; beat++) begin
      dv_data_t fill = order_test_line(round * 4 + beat);
      data.push_back(fill[255:0]);
      new_data[256*beat+:256] = fill[255:0];
      fill = order_test_line(round * 4 + beat + 2);
      flag.push_back(fill[255:0]);
      new_flag[256*beat+:256] = fill[255:0];
    end
    data_write = io[port].write(make_ax(line_to_pa(data_line), 1, 5, AxiBurstIncr, 3), data);
    flag_write = io[port].write(make_ax(line_to_pa(flag_line), 1, 5, AxiBurstIncr, 3), flag);
    deadline = dv_cycle + 20000;
    while (!flag_seen && dv_cycle < deadline) begin
      do_req(c, REQ_READ_ONCE, flag_line, txn);
      flag_seen = txn.data == new_flag;
    end
    lse_report::check(flag_seen, $sformatf("round %0d: flag write never became visible", round));
    if (!data_write.done) seen_early++;
    do_req(c, REQ_READ_ONCE, data_line, txn);
    lse_report::check(txn.data == new_data, $sformatf(
                      "round %0d: flag line %0h is new but data line %0h is old",
                      round,
                      flag_line,
                      data_line
                      ));
    io_wait(port, flag_write);
    io_wait(port, data_write);
  end
  lse_report::info($sformatf("flag seen %0d times before the data write's B", seen_early));
endtask

// Data the order test writes, fixed by the seed.
function automatic dv_data_t order_test_line(int unsigned index);
  lse_rng rng = new(seed * 31 + 64'(index));
  return rng.line_data();
endfunction

// FIXED BURSTS TO FIFO REGISTERS
// Each port owns one FIFO. FIXED writes of every size push each beat once and
// in order, and FIXED reads pop them back in the same order.
task automatic test_io_fifo();
  lse_io_burst burst;
  fabric_reset();
  io_setup();
  io_knobs(80, 70, 1);
  per.ready_pct = 60;
  for (int round = 0; round < 6; round++) begin
    for (int i = 0; i < IoPorts; i++) begin
      automatic int port = i;
      fork
        fifo_round(port, round);
      join_none
    end
    wait fork;
  end
  lse_report::check(per.empty_reads == 0, $sformatf("%0d FIFO reads found the FIFO empty",
                                                    per.empty_reads));
endtask

task automatic fifo_round(int port, int round);
  pa_t base = fifo_addr(port);
  int unsigned size = 2 + (round + port) % 4;
  int unsigned offset = (round * 4) % 32;
  int unsigned beats = 1 + (round * 5 + port * 3) % 16;
  pa_t addr = base + pa_t'(offset - offset % (1 << size));
  byte_en_t lanes;
  lse_io_burst write_burst;
  lse_io_burst read_burst;
  int unsigned pushed_before = per.pushed.exists(base) ? per.pushed[base].size() : 0;
  int unsigned reads_before = io[port].fifo_reads.size();
  write_burst = io[port].write(make_ax(addr, beats - 1, size, AxiBurstFixed, port % 2));
  io_wait(port, write_burst);
  lse_report::check(per.pushed.exists(base) && per.pushed[base].size() == pushed_before + beats,
                    $sformatf(
                    "FIFO %0d: FIXED write of %0d beats pushed %0d",
                    port,
                    beats,
                    per.pushed.exists(base) ? per.pushed[base].size() - pushed_before : 0
                    ));
  lanes = axi_beat_lanes(write_burst.ax, 0);
  for (int beat = 0; beat < beats && per.pushed.exists(base) &&
       pushed_before + beat < per.pushed[base].size(); beat++) begin
    axi_w_t sent = write_burst.w[beat];
    axi_w_t seen = per.pushed[base][pushed_before+beat].w;
    lse_report::check(mask_lanes(seen.data, lanes) == mask_lanes(sent.data, lanes) &&
                      (seen.strb & lanes) == sent.strb, $sformatf(
                      "FIFO %0d: beat %0d of a FIXED write arrived as %0h, sent %0h",
                      port,
                      beat,
                      mask_lanes(seen.data, lanes),
                      mask_lanes(sent.data, lanes)
                      ));
  end
  read_burst = io[port].read(make_ax(addr, beats - 1, size, AxiBurstFixed, port % 2));
  io_wait(port, read_burst);
  lse_report::check(io[port].fifo_reads.size() == reads_before + beats, $sformatf(
                    "FIFO %0d: FIXED read of %0d beats returned %0d", port, beats,
                    io[port].fifo_reads.size() - reads_before));
  lse_report::check(per.popped.exists(base) && per.popped[base] == per.pushed[base].size(),
                    $sformatf("FIFO %0d: %0d pushed, %0d popped", port,
                              per.pushed.exists(base) ? per.pushed[base].size() : 0,
                              per.popped.exists(base) ? per.popped[base] : 0));
  for (int beat = 0; beat < beats && reads_before + beat < io[port].fifo_reads.size(); beat++) begin
    axi_r_t got = io[port].fifo_reads[reads_before+beat];
    axi_w_t sent = write_burst.w[beat];
    lse_report::check(mask_lanes(got.data, sent.strb) == mask_lanes(sent.data, sent.strb) &&
                      got.resp == AxiRespOkay, $sformatf(
                      "FIFO %0d: FIXED read beat %0d returned %0h, written %0h",
                      port,
                      beat,
                      mask_lanes(got.data, sent.strb),
                      mask_lanes(sent.data, sent.strb)
                      ));
  end
endtask

function automatic data_t mask_lanes(data_t value, byte_en_t lanes);
  data_t result = '0;
  for (int b = 0; b < ByteEnWidth; b++) if (lanes[b]) result[8*b+:8] = value[8*b+:8];
  return result;
endfunction

// BURSTS ACROSS LINES AND SLICES
// Long INCR and WRAP bursts cover several lines, which the hashed group
// spreads over the slices, with unaligned starts and sparse strobes.
task automatic test_io_cross();
  lse_io_burst burst;
  fabric_reset();
  io_setup();
  for (int round = 0; round < 12; round++) begin
    int port = round % IoPorts;
    pa_t base = io_line_addr(2048 + round * 16);
    byte_en_t strb[$];
    data_t data[$];
    axi_ax_t ax;
    ax = make_ax(base + pa_t'(round * 13 % 64), 15, 5, AxiBurstIncr, round % 4);
    io_write_wait(port, ax, burst);
    io_read_wait((port + 1) % IoPorts, make_ax(base, 15, 5), burst);
    io_read_wait(port, make_ax(base + 3, 31, 4), burst);
    ax = make_ax(base + 64 * 4 + 96, 15, 5, AxiBurstWrap, 1);
    for (int beat = 0; beat < 16; beat++) strb.push_back(io[port].random_strobes(ax, beat));
    io_write_wait(port, ax, burst, data, strb);
    io_read_wait((port + 2) % IoPorts, make_ax(base + 64 * 4 + 32, 7, 5, AxiBurstWrap), burst);
    io_read_wait(port, make_ax(base + 64 * 4, 15, 5), burst);
    io_write_wait(port, make_ax(base + 64 * 7 + 60, 8, 3), burst);
    io_read_wait(port, make_ax(base + 64 * 7 + 48, 3, 4, AxiBurstWrap), burst);
  end
  io_finish();
endtask

// ERRORS AND POISON
// The ports run one after another, so the counters and error records at the
// end follow from the sequence: per port one read into the I/O home hole, one
// SLVERR and one DECERR read and write at the peripheral, and three requests
// to the misc node.
task automatic test_io_errors();
  lse_io_burst burst;
  logic [31:0] value;
  fabric_reset();
  io_setup();
  for (int port = 0; port < IoPorts; port++) begin
    pa_t line = io_line_addr(3072 + port * 8);

    // unmapped address, error windows of the peripheral, a hole in the I/O home
    io_read_wait(port, make_ax(UnmappedBase + pa_t'(port) * 4096, 3, 5), burst);
    lse_report::check(burst.resp == AxiRespDecErr, $sformatf(
                      "port %0d unmapped read ended with %0d", port, burst.resp));
    io_write_wait(port, make_ax(UnmappedBase + pa_t'(port) * 4096 + 64, 1, 5), burst);
    lse_report::check(burst.resp == AxiRespDecErr, $sformatf(
                      "port %0d unmapped write ended with %0d", port, burst.resp));
    io_read_wait(port, make_ax(PerSlvErrBase + pa_t'(port) * 64, 0, 3), burst);
    lse_report::check(burst.resp == AxiRespSlvErr, $sformatf(
                      "port %0d peripheral SLVERR read ended with %0d", port, burst.resp));
    io_write_wait(port, make_ax(PerSlvErrBase + pa_t'(port) * 64, 0, 3), burst);
    lse_report::check(burst.resp == AxiRespSlvErr, $sformatf(
                      "port %0d peripheral SLVERR write ended with %0d", port, burst.resp));
    io_read_wait(port, make_ax(PerDecErrBase + pa_t'(port) * 64, 1, 5), burst);
    lse_report::check(burst.resp == AxiRespDecErr, $sformatf(
                      "port %0d peripheral DECERR read ended with %0d", port, burst.resp));
    io_write_wait(port, make_ax(PerDecErrBase + pa_t'(port) * 64, 1, 5), burst);
    lse_report::check(burst.resp == AxiRespDecErr, $sformatf(
                      "port %0d peripheral DECERR write ended with %0d", port, burst.resp));
    io_read_wait(port, make_ax(PerHoleBase + pa_t'(port) * 64, 0, 2), burst);
    lse_report::check(burst.resp == AxiRespDecErr, $sformatf(
                      "port %0d read outside the I/O home regions ended with %0d", port,
                      burst.resp));

    // memory read error and RUSER poison reach the port as SLVERR with poison
    for (int i = 0; i < MemPorts; i++) mem[i].inject_read_error(pa_to_line(line), AxiRespSlvErr);
    io_read_wait(port, make_ax(line, 1, 5), burst);
    lse_report::check(burst.resp == AxiRespSlvErr, $sformatf(
                      "port %0d read of a line whose memory read failed ended with %0d", port,
                      burst.resp));
    for (int i = 0; i < MemPorts; i++) mem[i].inject_read_poison(pa_to_line(line + 64), 8'h10);
    io_read_wait(port, make_ax(line + 64, 1, 5), burst);
    lse_report::check(burst.r[0].resp == AxiRespOkay && burst.r[1].resp == AxiRespSlvErr &&
                      burst.r[1].user == 4'h1, $sformatf(
                      "port %0d read of a line poisoned in granule 4: RRESP %0d %0d RUSER %0h %0h",
                      port,
                      burst.r[0].resp,
                      burst.r[1].resp,
                      burst.r[0].user,
                      burst.r[1].user
                      ));

    // WUSER poison is kept with the line and read back as SLVERR
    begin
      poison_t user[$];
      data_t data[$];
      byte_en_t strb[$];
      user.push_back(4'b0100);
      user.push_back(4'b0000);
      io_write_wait(port, make_ax(line + 128, 1, 5), burst, data, strb, user);
      lse_report::check(burst.resp == AxiRespOkay, $sformatf(
                        "port %0d poisoned write ended with %0d", port, burst.resp));
      io_read_wait((port + 1) % IoPorts, make_ax(line + 128, 1, 5), burst);
      lse_report::check(burst.r[0].resp == AxiRespSlvErr && burst.r[0].user[2] &&
                        burst.r[1].resp == AxiRespOkay, $sformatf(
                        "port %0d poisoned line read back with RRESP %0d %0d RUSER %0h",
                        port,
                        burst.r[0].resp,
                        burst.r[1].resp,
                        burst.r[0].user
                        ));
      io_write_wait(port, make_ax(PerBase + 'h3000 + pa_t'(port) * 64, 1, 5), burst, data, strb,
                    user);
      io_read_wait(port, make_ax(PerBase + 'h3000 + pa_t'(port) * 64, 0, 5), burst);
      lse_report::check(burst.r[0].resp == AxiRespSlvErr && burst.r[0].user[2], $sformatf(
                        "port %0d poisoned peripheral register read back with RRESP %0d RUSER %0h",
                        port,
                        burst.r[0].resp,
                        burst.r[0].user
                        ));
    end
  end
  io_finish();
  lse_report::check(io_monitor.reads[IO_TARGET_MISC] >= IoPorts &&
                    io_monitor.writes[IO_TARGET_MISC] >= IoPorts, $sformatf(
                    "%0d reads and %0d writes to the misc node checked, %0d each expected",
                    io_monitor.reads[IO_TARGET_MISC], io_monitor.writes[IO_TARGET_MISC], IoPorts));

  // COUNTERS AND RECORDS
  cfg_read(io_home_page(), 'h18c, value);
  lse_report::check(value == IoPorts, $sformatf("I/O home NDERR_COUNT %0d, expected %0d", value,
                                                IoPorts));
  cfg_read(io_home_page(), 'h190, value);
  lse_report::check(value == 3 * IoPorts, $sformatf("I/O home READ_ERRORS %0d, expected %0d",
                                                    value, 3 * IoPorts));
  cfg_read(io_home_page(), 'h194, value);
  lse_report::check(value == 2 * IoPorts, $sformatf("I/O home WRITE_ERRORS %0d, expected %0d",
                                                    value, 2 * IoPorts));
  // the first SLVERR read is deferred, then the first SLVERR write replaces it
  cfg_read(io_home_page(), 'h080, value);
  lse_report::check(value[0] && value[1] && value[2] && value[5:4] == 2 && value[12] && value[13]
                    && !value[14], $sformatf("I/O home ERR_STATUS %08h", value));
  cfg_read(io_home_page(), 'h084, value);
  lse_report::check(value == PerSlvErrBase[31:0], $sformatf("I/O home ERR_ADDR_LO %08h, expected %08h",
                                                            value, PerSlvErrBase[31:0]));
  cfg_read(io_home_page(), 'h08c, value);
  lse_report::check(value[23:16] == 3, $sformatf("I/O home ERR_SYNDROME %08h, expected source 3",
                                                 value));
  cfg_read(dev_page(misc_node_id(Build)), 'h100, value);
  lse_report::check(value == 3 * IoPorts, $sformatf("misc node DEFAULT_COUNT %0d, expected %0d",
                                                    value, 3 * IoPorts));
  cfg_read(dev_page(misc_node_id(Build)), 'h104, value);
  lse_report::check(value == 32'(UnmappedBase + pa_t'(IoPorts - 1) * 4096 + 64), $sformatf(
                    "misc node DEFAULT_ADDR_LO %08h", value));
  cfg_read(dev_page(misc_node_id(Build)), 'h108, value);
  lse_report::check(value[22:16] == io_bridge_node_id(Build, IoBridges - 1) && value[29:24] ==
                    REQ_WRITE_NO_SNP_FULL, $sformatf("misc node DEFAULT_ADDR_HI %08h", value));
endtask

// EXCLUSIVE ACCESSES
// An exclusive read is an ordinary read, and an exclusive write always fails
// with OKAY and changes nothing, in memory or at the peripheral.
task automatic test_io_exclusive();
  lse_io_burst burst;
  lse_io_burst check;
  fabric_reset();
  io_setup();
  for (int port = 0; port < IoPorts; port++) begin
    pa_t line = io_line_addr(3584 + port * 4);
    pa_t reg_addr = PerBase + 'h4000 + pa_t'(port) * 64;
    int unsigned per_writes;
    io_write_wait(port, make_ax(line, 1, 5), burst);
    io_read_wait(port, make_ax(line, 1, 5, AxiBurstIncr, 5, 1), burst);
    lse_report::check(burst.resp == AxiRespOkay, $sformatf(
                      "port %0d exclusive read ended with %0d", port, burst.resp));
    io_write_wait(port, make_ax(line, 1, 5, AxiBurstIncr, 5, 1), burst);
    lse_report::check(burst.resp == AxiRespOkay, $sformatf(
                      "port %0d exclusive write ended with %0d", port, burst.resp));
    io_read_wait(port, make_ax(line, 1, 5), check);
    io_write_wait(port, make_ax(line + 64, 0, 3, AxiBurstIncr, 6, 1), burst);
    io_read_wait(port, make_ax(line + 64, 0, 3), check);

    per_writes = per.writes_done;
    io_read_wait(port, make_ax(reg_addr, 0, 5, AxiBurstIncr, 5, 1), burst);
    io_write_wait(port, make_ax(reg_addr, 0, 5, AxiBurstIncr, 5, 1), burst);
    lse_report::check(burst.resp == AxiRespOkay, $sformatf(
                      "port %0d exclusive peripheral write ended with %0d", port, burst.resp));
    repeat (50) @(posedge clk);
    lse_report::check(per.writes_done == per_writes, $sformatf(
                      "port %0d exclusive write reached the peripheral", port));
    io_read_wait(port, make_ax(reg_addr, 0, 5), check);
  end
endtask

// FABRIC RESET IN MID-TRAFFIC
// Random I/O and cluster traffic is cut by a fabric reset. In the first cycle
// after noc_ready every port presents a write and a read, which must complete,
// and the traffic then starts again.
task automatic test_io_reset();
  dv_data_t memory[dv_line_t];
  lse_io_burst writes[IoPorts];
  lse_io_burst reads[IoPorts];
  for (int round = 0; round < 2; round++) begin
    fabric_reset();
    io_setup();
    bring_up();
    for (int i = 0; i < Clusters; i++) begin
      cluster[i].line_pool.delete();
      for (int l = 0; l < 16; l++) cluster[i].line_pool.push_back(pa_to_line(io_line_addr(l)));
    end
    io_knobs(80, 70, 1);
    fork
      run_random_all(100000);
      for (int i = 0; i < IoPorts; i++) begin
        automatic int port = i;
        fork
          io_run_random(port, 100000, IoMemBase, 16 * 64, 25);
        join_none
      end
    join_none
    repeat (1200 + 400 * round) @(posedge clk);
    disable fork;
    for (int i = 0; i < Clusters; i++) cluster[i].stop = 1;

    // reset with every agent
    rst_n <= 1'b0;
    hold_models();
    io_write_busy.delete();
    memory.delete();
    for (int i = 0; i < MemPorts; i++) foreach (mem[i].mem[line]) memory[line] = mem[i].mem[line];
    foreach (per.mem[line]) memory[line] = per.mem[line];
    ref_model.restart(memory);
    for (int i = 0; i < Clusters; i++) begin
      cluster[i].issued   = 0;
      cluster[i].finished = 0;
      cluster[i].stop = 0;
    end
    repeat (16) @(posedge clk);
    rst_n <= 1'b1;
    release_models();

    // Presented during the sweep in the first round and in the first cycle
    // after noc_ready in the second; either way nothing may be taken before.
    io_knobs(100, 100, 0);
    if (round == 1) while (noc_ready !== 1'b1 && dv_cycle < max_cycles) @(posedge clk);
    for (int i = 0; i < IoPorts; i++) begin
      writes[i] = io[i].write(make_ax(io_line_addr(64 + i), 1, 5));
      reads[i] = io[i].read(make_ax(io_line_addr(64 + i), 1, 5));
    end
    for (int i = 0; i < IoPorts; i++) begin
      io_wait(i, writes[i]);
      io_wait(i, reads[i]);
      lse_report::check(writes[i].resp == AxiRespOkay && reads[i].resp == AxiRespOkay, $sformatf(
                        "port %0d first access after reset ended with %0d and %0d",
                        i,
                        writes[i].resp,
                        reads[i].resp
                        ));
    end
  end

  io_setup();
  bring_up();
  io_knobs(80, 70, 1);
  fork
    run_random_all(100);
    for (int i = 0; i < IoPorts; i++) begin
      automatic int port = i;
      fork
        io_run_random(port, 60, IoMemBase, 16 * 64, 25);
      join_none
    end
  join
  wait fork;
  io_finish();
  check_traffic(Clusters * 50);
endtask

// RETRY AT THE I/O HOME
// Six ports keep more requests open at a slow peripheral than the I/O home has
// entries, on eight IDs each, so requests are retried and resent on grants.
// Every retry the I/O home sends is counted by a bridge.
task automatic test_io_retry();
  logic [31:0] home_retries;
  logic [31:0] value;
  int unsigned bridge_retries = 0;
  fabric_reset();
  io_setup();
  per.ready_pct = 20;
  per.latency = 80;
  for (int i = 0; i < IoPorts; i++) begin
    automatic int port = i;
    fork
      for (int n = 0; n < 60; n++) begin
        axi_ax_t ax = make_ax(PerBase + pa_t'(port) * 'h400 + pa_t'(n % 16) * 64, 0, 3,
                              AxiBurstIncr, n % 8);
        while (io[port].outstanding() >= 12) @(posedge clk);
        if (n % 2 == 0) void'(io[port].write(ax));
        else void'(io[port].read(ax));
      end
    join_none
  end
  wait fork;
  io_finish();
  cfg_read(io_home_page(), 'h188, home_retries);
  for (int b = 0; b < IoBridges; b++) begin
    cfg_read(bridge_page(b), 'h308, value);
    bridge_retries += value;
  end
  lse_report::info($sformatf("I/O home sent %0d RetryAcks, bridges counted %0d", home_retries,
                             bridge_retries));
  lse_report::check(home_retries != 0, "no request was retried at the I/O home");
  lse_report::check(home_retries == bridge_retries, $sformatf(
                    "I/O home sent %0d RetryAcks, bridges counted %0d", home_retries,
                    bridge_retries));
endtask

// LARGE BUILD
// I/O traffic on all six ports next to the clusters' random traffic.
task automatic test_io_large();
  fabric_reset();
  io_setup();
  bring_up();
  shared_pool(48);
  io_knobs(80, 80, 1);
  fork
    run_random_all(Build == BUILD_LARGE ? 150 : 300);
    for (int i = 0; i < IoPorts; i++) begin
      automatic int port = i;
      fork
        io_run_random(port, 80, line_to_pa(mem_line(0)), 48 * 64, 15);
      join_none
    end
  join
  wait fork;
  io_finish();
  check_traffic(Clusters * 50);
endtask
