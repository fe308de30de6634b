// Error handling, isolation and recovery tests of tb, included inside the module.

// ADDRESSES AND REGISTERS
localparam pa_t RasBase = 48'h0000_0400_0000;
localparam int unsigned SameSetStride = 4096;  // lines this far apart share every set index

localparam int unsigned RegErrStatus = 'h080;
localparam int unsigned RegErrAddrLo = 'h084;
localparam int unsigned RegErrAddrHi = 'h088;
localparam int unsigned RegErrSyndrome = 'h08c;
localparam int unsigned RegErrCeCount = 'h090;
localparam int unsigned RegErrCeThreshold = 'h094;
localparam int unsigned RegIrqStatus = 'h100;
localparam int unsigned RegGroupStatus = 'h140;
localparam int unsigned RegCpTimeout = 'h300;
localparam int unsigned RegCpIsolation = 'h304;
localparam int unsigned RegXpBadHeader = 'h100;
localparam int unsigned RegXpBadData = 'h104;

// injector blocks of the slice page, and their registers
localparam int unsigned InjTags = 'h140;
localparam int unsigned InjData = 'h160;
localparam int unsigned InjFilter = 'h180;
localparam int unsigned InjCtrl = 'h00;
localparam int unsigned InjSeedLo = 'h04;
localparam int unsigned InjSeedHi = 'h08;
localparam int unsigned InjSingleCount = 'h0c;
localparam int unsigned InjDoubleCount = 'h10;
localparam int unsigned InjLast = 'h14;
localparam int unsigned InjWordSel = 'h18;  // filter injector only
localparam logic [31:0] InjTagWords = 32'd1;
localparam logic [31:0] InjVectorWords = 32'd2;
localparam logic [31:0] InjSingleEvery = 32'h0000_0001;
localparam logic [31:0] InjDoubleEvery = 32'h0000_0002;

// error classes and ERR_STATUS bits
localparam logic [1:0] ClassCorrected = 2'd0;
localparam logic [1:0] ClassDeferred = 2'd1;
localparam logic [1:0] ClassUncorrected = 2'd2;
localparam logic [1:0] ClassUncontainable = 2'd3;
localparam int unsigned StatusCeOver = 8;
localparam int unsigned StatusDeferred = 12;
localparam int unsigned StatusUncorrected = 13;
localparam int unsigned StatusUncontainable = 14;

// isolation register bits
localparam int unsigned IsoIsolated = 0;
localparam int unsigned IsoCauseTimeout = 1;
localparam int unsigned IsoCauseLink = 2;
localparam int unsigned IsoResetSeen = 3;
localparam int unsigned IsoPurgeRunning = 4;
localparam int unsigned IsoClearAllowed = 7;

typedef struct {
  logic [31:0] status;
  logic [47:0] addr;
  logic [31:0] syndrome;
  logic [31:0] ce_count;
} ras_record_t;

function automatic dv_line_t ras_line(int unsigned index);
  return pa_to_line(RasBase) + dv_line_t'(index);
endfunction

// APB HELPERS
task automatic ras_read(logic [7:0] page, int unsigned offset, output logic [31:0] value);
  bit slverr;
  apb.read(page, offset, value, slverr);
  lse_report::check(!slverr, $sformatf("read of page %02h offset %03h gave PSLVERR", page, offset
                    ));
endtask

task automatic ras_write(logic [7:0] page, int unsigned offset, logic [31:0] value);
  bit slverr;
  apb.write(page, offset, value, slverr);
  lse_report::check(!slverr, $sformatf("write of page %02h offset %03h gave PSLVERR", page, offset
                    ));
endtask

function automatic logic [7:0] cluster_page(int c);
  return dev_page(cluster_node_id(Build, c));
endfunction

function automatic logic [7:0] slice_page(int s);
  return dev_page(slice_node_id(Build, s));
endfunction

task automatic read_record(logic [7:0] page, output ras_record_t record);
  logic [31:0] low;
  logic [31:0] high;
  ras_read(page, RegErrStatus, record.status);
  ras_read(page, RegErrAddrLo, low);
  ras_read(page, RegErrAddrHi, high);
  record.addr = {high[15:0], low};
  ras_read(page, RegErrSyndrome, record.syndrome);
  ras_read(page, RegErrCeCount, record.ce_count);
  lse_report::info($sformatf(
                   "page %02h record: status %08h address %012h syndrome %08h count %0d",
                   page,
                   record.status,
                   record.addr,
                   record.syndrome,
                   record.ce_count
                   ));
endtask

// Valid record of one class, with that class among the held summary bits.
function automatic void check_record_class(string what, ras_record_t record, logic [1:0] class_code);
  lse_report::check(record.status[0] && record.status[5:4] == class_code, $sformatf(
                    "%s: ERR_STATUS %08h, expected a valid record of class %0d",
                    what,
                    record.status,
                    class_code
                    ));
  case (class_code)
    ClassDeferred:
    lse_report::check(record.status[StatusDeferred], $sformatf(
                      "%s: DEFERRED not set (%08h)", what, record.status));
    ClassUncorrected:
    lse_report::check(record.status[StatusUncorrected], $sformatf(
                      "%s: UNCORRECTED not set (%08h)", what, record.status));
    ClassUncontainable:
    lse_report::check(record.status[StatusUncontainable], $sformatf(
                      "%s: UNCONTAINABLE not set (%08h)", what, record.status));
    default: ;
  endcase
endfunction

// A recorded address is checked only when ADDR_VALID says it means something.
function automatic void check_record_line(string what, ras_record_t record, dv_line_t line);
  if (!record.status[2]) return;
  lse_report::check(pa_to_line(record.addr) == line, $sformatf(
                    "%s: recorded address %012h, expected line %0h", what, record.addr, line));
endfunction

// Slice record source and syndrome: the source, the double-bit flag, and the
// address only where the source gives one.
localparam int unsigned SliceSourceTags = 3;
localparam int unsigned SliceSourceFilter = 4;
localparam int unsigned SliceSourceData = 5;
localparam int unsigned SyndromeVectorWord = 12;
localparam int unsigned SyndromeDouble = 13;

function automatic void check_slice_syndrome(string what, ras_record_t record, int unsigned source,
                                             bit double_bit, bit with_address, dv_line_t line);
  lse_report::check(record.syndrome[23:16] == source && record.syndrome[SyndromeDouble] == double_bit,
                    $sformatf("%s: ERR_SYNDROME %08h, expected source %0d with double-bit flag %0b",
                              what, record.syndrome, source, double_bit));
  lse_report::check(record.status[2] == with_address, $sformatf(
                    "%s: ADDR_VALID %0b, expected %0b", what, record.status[2], with_address));
  if (with_address) check_record_line(what, record, line);
endfunction

task automatic clear_record(logic [7:0] page);
  ras_write(page, RegErrStatus, 32'h0000_0103);
endtask

// RAS source of a page: crosspoints by index, then devices in walk order
function automatic int ras_source(logic [7:0] page);
  int source = num_xps(Build);
  if (page >= CfgXpPageBase && page < CfgXpPageBase + num_xps(Build))
    return int'(page - CfgXpPageBase);
  for (int xp = 0; xp < num_xps(Build); xp++) begin
    for (int port = 0; port < dev_ports(Build, xp); port++) begin
      if (dev_type(Build, xp, port) == NODE_NONE) continue;
      if (dev_page(make_node_id(xp_x(Build, xp), xp_y(Build, xp), port)) == page) return source;
      source++;
    end
  end
  return -1;
endfunction

// level of a page in GROUP_STATUS k (0 any, 1 fault, 2 recovery, 3 critical)
task automatic group_level(int k, logic [7:0] page, output bit level);
  logic [31:0] value;
  int source = ras_source(page);
  ras_read(CfgRootPage, RegGroupStatus + 'h10 * k + 4 * (source / 32), value);
  level = value[source%32];
endtask

// The pins follow the sources two cycles after the status, so allow a few.
task automatic check_pins(string what, bit fault, bit recovery, bit critical);
  logic [31:0] value;
  ras_read(CfgRootPage, RegIrqStatus, value);
  lse_report::check(value[2:0] == {critical, recovery, fault}, $sformatf(
                    "%s: IRQ_STATUS %08h, expected %03b", what, value, {critical, recovery, fault}));
  repeat (8) @(posedge clk);
  lse_report::check(noc_irq_fault === fault && noc_irq_recovery === recovery &&
                        noc_irq_critical === critical, $sformatf(
                    "%s: interrupts fault %b recovery %b critical %b, expected %b %b %b",
                    what,
                    noc_irq_fault,
                    noc_irq_recovery,
                    noc_irq_critical,
                    fault,
                    recovery,
                    critical
                    ));
endtask

// HOMES AND SETS
// Hashed group at reset: every mask bit set, target t is slice t.
function automatic int unsigned home_slice(dv_line_t line);
  int unsigned bits = $clog2(num_slices(Build));
  int unsigned index = 0;
  for (int i = 0; i < LineAddrWidth; i++) if (line[i]) index ^= 1 << (i % bits);
  return index;
endfunction

// Lines of one slice that share the set of the first, in both arrays.
function automatic void same_set_lines(dv_line_t first, int unsigned count, ref dv_line_t lines[$]);
  lines.delete();
  lines.push_back(first);
  for (int j = 1; lines.size() < count; j++) begin
    dv_line_t line = first + dv_line_t'(j) * SameSetStride;
    if (home_slice(line) == home_slice(first)) lines.push_back(line);
  end
endfunction

function automatic void allow_poison(dv_line_t line);
  lse_line_view view = ref_model.view(line);
  view.poison_possible = '1;
endfunction

function automatic bit mem_value(dv_line_t line, output dv_data_t value, output dv_poison_t poison);
  value  = dv_initial_line(line);
  poison = '0;
  for (int i = 0; i < MemPorts; i++) begin
    if (!mem[i].mem.exists(line)) continue;
    value  = mem[i].mem[line];
    poison = mem[i].mem_poison.exists(line) ? mem[i].mem_poison[line] : '0;
    return 1;
  end
  return 0;
endfunction

// INJECTORS
task automatic arm_injector(int s, int unsigned block, logic [31:0] ctrl, int unsigned salt);
  ras_write(slice_page(s), block + InjSeedLo, 32'h5eed_0000 + 32'(salt) + 32'(seed));
  ras_write(slice_page(s), block + InjSeedHi, 32'h0000_1000 + 32'(s));
  ras_write(slice_page(s), block + InjSingleCount, '0);
  ras_write(slice_page(s), block + InjDoubleCount, '0);
  ras_write(slice_page(s), block + InjCtrl, ctrl);
endtask

// ISOLATION
function automatic bit cluster_cut_off(int c);
  return cl_vif[c].noc_cl_syscoack !== 1'b1 || cl_vif[c].noc_cl_up_active_ack !== 1'b1 ||
      cl_vif[c].noc_cl_down_active_req !== 1'b1;
endfunction

// First cycle in which the port drops the domain or either link direction.
task automatic wait_cut_off(int c, longint unsigned deadline, output bit seen,
                            output longint unsigned cycle);
  seen  = 0;
  cycle = 0;
  while (dv_cycle < deadline) begin
    @(posedge clk);
    if (cluster_cut_off(c)) begin
      seen  = 1;
      cycle = dv_cycle;
      return;
    end
  end
endtask

task automatic set_timeouts(int unsigned cycles);
  for (int c = 0; c < Clusters; c++) ras_write(cluster_page(c), RegCpTimeout, 32'(cycles));
endtask

function automatic void check_isolation_record(string what, ras_record_t record,
                                               logic [4:0] causes);
  check_record_class(what, record, ClassUncorrected);
  lse_report::check(record.syndrome[23:16] == 8'd2, $sformatf(
                    "%s: record source %0d, expected 2 (isolation)", what, record.syndrome[23:16]));
  lse_report::check(!record.syndrome[0] && (record.syndrome[4:0] & causes) != 0, $sformatf(
                    "%s: isolation syndrome %05b, expected one of %05b",
                    what,
                    record.syndrome[4:0],
                    causes
                    ));
endfunction

// Resets the isolated cluster, waits for every purge and clears the
// isolation, then brings the cluster back into the domain.
task automatic recover_cluster(int c, output bit purge_seen, input int unsigned timeout = 40000);
  logic [31:0] value;
  longint unsigned deadline;
  ras_read(cluster_page(c), RegCpIsolation, value);
  purge_seen = value[IsoPurgeRunning];
  cluster[c].reset_alone(40);
  deadline = dv_cycle + timeout;
  do begin
    ras_read(cluster_page(c), RegCpIsolation, value);
    if (value[IsoPurgeRunning]) purge_seen = 1;
  end while (!value[IsoClearAllowed] && dv_cycle < deadline);
  lse_report::check(value[IsoIsolated] && value[IsoResetSeen] && value[IsoClearAllowed], $sformatf(
                    "cluster %0d: isolation register %08h, clear never allowed", c, value));
  ras_write(cluster_page(c), RegCpIsolation, 32'h8000_0000);
  ras_read(cluster_page(c), RegCpIsolation, value);
  lse_report::check(!value[IsoIsolated], $sformatf(
                    "cluster %0d: isolation register %08h after the clear", c, value));
  cluster[c].link_up();
  cluster[c].enter_domain();
endtask

// RECOVERY FROM A SILENT CLUSTER
// Cluster 1 holds lines of its own in UD, UC and SC, takes part in random
// traffic on a shared pool, and then goes silent while the others keep going
// and ask for its lines. In the stall case it also keeps every credit, so
// flits wait in its port and time out there, unseen by the testbench.
task automatic test_iso_recovery();
  iso_recovery(0);
endtask

task automatic test_iso_stall();
  iso_recovery(1);
endtask

task automatic iso_recovery(bit hold_credits);
  localparam int Silent = 1;
  int unsigned timeout = 1200;
  int reader = (Silent + 1) % Clusters;
  dv_line_t own_dirty[$];
  dv_line_t own_clean[$];
  dv_line_t own_shared[$];
  bit must_poison[dv_line_t];
  bit may_poison[dv_line_t];
  bit its_lines[dv_line_t];
  lse_cl_txn blocked[$];
  longint unsigned blocked_done[$];
  lse_cl_txn txn;
  longint unsigned silence;
  longint unsigned isolated_at;
  longint unsigned worst = 0;
  bit seen;
  bit purge_seen;
  bit purge_early;
  int unsigned open_blocked;
  ras_record_t record;
  logic [31:0] value;

  fabric_reset();
  set_timeouts(timeout);
  bring_up();

  // LINES OF ITS OWN
  for (int l = 0; l < 4; l++) begin
    dv_line_t line = ras_line(l);
    do_req(Silent, REQ_READ_UNIQUE, line, txn);
    cluster[Silent].local_store(line);
    own_dirty.push_back(line);
  end
  for (int l = 4; l < 7; l++) begin
    dv_line_t line = ras_line(l);
    do_req(Silent, REQ_READ_UNIQUE, line, txn);
    own_clean.push_back(line);
  end
  for (int l = 7; l < 10; l++) begin
    dv_line_t line = ras_line(l);
    do_req(reader, REQ_READ_SHARED, line, txn);
    do_req(Silent, REQ_READ_SHARED, line, txn);
    if (cluster[Silent].state_of(line) == CL_SC) own_shared.push_back(line);
  end
  lse_report::check(own_shared.size() != 0, "the silent cluster got no line in SC");

  // RANDOM TRAFFIC, THEN SILENCE
  shared_pool(48);
  for (int i = 0; i < Clusters; i++) begin
    automatic int index = i;
    cluster[index].max_outstanding = 12;
    fork
      cluster[index].run_random(100000, max_cycles);
    join_none
  end
  repeat (1500) @(posedge clk);
  cluster[Silent].stop = 1;
  cluster[Silent].silent_holds_credits = hold_credits;
  cluster[Silent].silent_request = 1;
  while (!cluster[Silent].silent && dv_cycle < max_cycles) @(posedge clk);
  silence = cluster[Silent].silent_since;
  lse_report::info($sformatf("cluster %0d silent at cycle %0d", Silent, silence));

  foreach (cluster[Silent].cache_state[line]) begin
    its_lines[line] = 1;
    if (cluster[Silent].cache_state[line] == CL_SC) continue;
    must_poison[line] = 1;
    lse_report::info($sformatf("silent cluster holds line %0h in %s", line, state_name(
                               cluster[Silent].cache_state[line])));
  end
  foreach (cluster[Silent].txns[k]) begin
    its_lines[cluster[Silent].txns[k].line] = 1;
    may_poison[cluster[Silent].txns[k].line] = 1;
  end
  lse_report::info($sformatf(
                   "silent cluster holds %0d lines, %0d unique or dirty, %0d requests open",
                   its_lines.size(),
                   must_poison.size(),
                   cluster[Silent].txns.size()
                   ));

  // the others ask for its own lines
  for (int c = 0; c < Clusters; c++) begin
    if (c == Silent) continue;
    foreach (own_dirty[i]) if (!cluster[c].line_busy.exists(own_dirty[i]))
      void'(cluster[c].start((c + i) % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED, own_dirty[i]));
    foreach (own_clean[i]) if (!cluster[c].line_busy.exists(own_clean[i]))
      void'(cluster[c].start(REQ_READ_SHARED, own_clean[i]));
    foreach (own_shared[i]) if (!cluster[c].line_busy.exists(own_shared[i]))
      void'(cluster[c].start(cluster[c].state_of(own_shared[i]) == CL_SC ? REQ_CLEAN_UNIQUE :
                                 REQ_READ_UNIQUE, own_shared[i]));
  end

  // ISOLATION DELAY
  wait_cut_off(Silent, silence + 4 * timeout + 4000, seen, isolated_at);
  lse_report::check(seen, $sformatf("cluster %0d was never isolated", Silent));
  lse_report::check(cluster[Silent].owed_items != 0, "the silent cluster was never owed anything");
  if (!seen || cluster[Silent].owed_items == 0) return;
  begin
    longint unsigned delay = isolated_at - cluster[Silent].first_owed;
    $display("TARGET silent cluster%s isolated %0d cycles after its first unanswered item (timeout %0d, target %0d)",
             hold_credits ? " holding its credits" : "", delay, timeout, timeout + 64);
    lse_report::check(delay <= timeout + 64, $sformatf(
                      "isolation %0d cycles after the first item owed, target %0d",
                      delay,
                      timeout + 64
                      ));
    // Pins are sampled a cycle late on both sides, hence the two cycles. A
    // flit stalled in the port may be owed before any delivery is seen, but
    // never before the silence.
    if (hold_credits)
      lse_report::check(isolated_at + 2 >= silence + timeout, $sformatf(
                        "isolation %0d cycles after the silence, before the timeout of %0d",
                        isolated_at - silence,
                        timeout
                        ));
    else
      lse_report::check(delay + 2 >= timeout, $sformatf(
                        "isolation %0d cycles after the first item owed, before the timeout of %0d",
                        delay,
                        timeout
                        ));
  end
  // Its copies are void from here on, and the port answers for it.
  ref_model.cluster_reset(Silent);
  foreach (must_poison[line]) ref_model.require_poison(line, '1);
  foreach (may_poison[line]) allow_poison(line);

  // BLOCKED TRANSACTIONS
  for (int c = 0; c < Clusters; c++) begin
    if (c == Silent) continue;
    foreach (cluster[c].txns[k]) begin
      if (!its_lines.exists(cluster[c].txns[k].line)) continue;
      blocked.push_back(cluster[c].txns[k]);
      blocked_done.push_back(0);
    end
  end
  lse_report::check(blocked.size() != 0,
                    "no other cluster had a transaction open on the silent cluster's lines");
  open_blocked = blocked.size();
  while (open_blocked != 0 && dv_cycle < isolated_at + 20000) begin
    @(posedge clk);
    foreach (blocked[i]) begin
      if (blocked_done[i] != 0 || !blocked[i].done) continue;
      blocked_done[i] = dv_cycle;
      if (dv_cycle - isolated_at > worst) worst = dv_cycle - isolated_at;
      open_blocked--;
    end
  end
  lse_report::check(open_blocked == 0, $sformatf(
                    "%0d of %0d blocked transactions still open 20,000 cycles after isolation",
                    open_blocked,
                    blocked.size()
                    ));
  $display("TARGET %0d transactions of other clusters on the silent cluster's lines done %0d cycles after isolation (target 2000)",
           blocked.size(), worst);
  lse_report::check(open_blocked == 0 && worst <= 2000, $sformatf(
                    "blocked transactions done %0d cycles after isolation, target 2,000", worst));

  // RECORD AND INTERRUPT
  // The purge is seen here as well, because on the large build it can end
  // before the recovery below first reads the register.
  ras_read(cluster_page(Silent), RegCpIsolation, value);
  purge_early = value[IsoPurgeRunning];
  lse_report::check(value[IsoIsolated] && value[IsoCauseTimeout] && !value[IsoCauseLink], $sformatf(
                    "cluster %0d isolation register %08h, expected isolated by timeout", Silent,
                    value));
  read_record(cluster_page(Silent), record);
  check_isolation_record("silent cluster", record, hold_credits ? 5'b11110 : 5'b01110);
  check_pins("after isolation", 0, 1, 0);
  begin
    bit level;
    group_level(2, cluster_page(Silent), level);
    lse_report::check(level, "GROUP_STATUS recovery bit of the silent cluster's port not set");
  end

  // others run on a while after isolation
  repeat (2000) @(posedge clk);
  for (int c = 0; c < Clusters; c++) if (c != Silent) cluster[c].stop = 1;
  wait_idle_except(Silent, 20000);

  // RECOVERY
  recover_cluster(Silent, purge_seen);
  lse_report::check(purge_seen || purge_early, "the filter purge was never seen running");
  for (int i = 0; i < Clusters; i++) begin
    automatic int index = i;
    if (index == Silent) continue;
    fork
      cluster[index].flush();
    join_none
  end
  wait fork;

  // what the isolation left behind
  foreach (own_dirty[i]) begin
    do_req(reader, REQ_READ_ONCE, own_dirty[i], txn);
    lse_report::check(txn.poison == 8'hff, $sformatf(
                      "line %0h held UD by the silent cluster read with poison %02h",
                      own_dirty[i],
                      txn.poison
                      ));
  end
  foreach (own_clean[i]) begin
    do_req(reader, REQ_READ_ONCE, own_clean[i], txn);
    lse_report::check(txn.poison == 8'hff, $sformatf(
                      "line %0h held UC by the silent cluster read with poison %02h",
                      own_clean[i],
                      txn.poison
                      ));
  end
  foreach (own_shared[i]) begin
    do_req(reader, REQ_READ_ONCE, own_shared[i], txn);
    lse_report::check(txn.poison == 0, $sformatf(
                      "line %0h held SC by the silent cluster read with poison %02h",
                      own_shared[i],
                      txn.poison
                      ));
  end
  lse_report::info($sformatf("%0d deliveries held to the poison of isolated lines",
                             ref_model.poison_checked));
  lse_report::check(ref_model.poison_checked >= own_dirty.size() + own_clean.size(),
                    "too few deliveries of the silent cluster's unique lines were checked");
  for (int i = 0; i < MemPorts; i++) begin
    foreach (mem[i].mem_poison[line]) begin
      if (mem[i].mem_poison[line] == 0) continue;
      lse_report::check(must_poison.exists(line) || may_poison.exists(line), $sformatf(
                        "memory holds line %0h poisoned, which the silent cluster never owned",
                        line
                        ));
    end
  end

  // re-entry and fresh traffic from every cluster
  for (int c = 0; c < Clusters; c++) begin
    cluster[c].issued   = 0;
    cluster[c].finished = 0;
    cluster[c].stop     = 0;
  end
  run_random_all(200);
  check_traffic(Clusters * 150);
  lse_report::check(cluster[Silent].finished >= 150, $sformatf(
                    "recovered cluster finished %0d requests", cluster[Silent].finished));
  for (int c = 0; c < Clusters; c++) begin
    if (c == Silent) continue;
    ras_read(cluster_page(c), RegCpIsolation, value);
    lse_report::check(!value[IsoIsolated], $sformatf("cluster %0d isolated (%08h)", c, value));
  end
endtask

// CLUSTER RESET WITH THE LINK UP
// Cluster 1 is reset alone in the middle of its own random traffic, with its
// link in run, in the domain and requests open, which is a link fault. Its
// link request is presented in the first cycle after the reset and must get
// no credit or ack until the isolation is cleared. The others keep running.
task automatic test_cluster_reset_fault();
  localparam int Leaving = 1;
  logic [31:0] value;
  longint unsigned released = 0;
  longint unsigned deadline;
  bit request_at_release = 0;
  bit reopened = 0;
  bit watched = 0;
  int unsigned dropped;
  int unsigned others_open = 0;
  int unsigned others_done;
  int unsigned issued = 0;
  int unsigned finished = 0;
  fabric_reset();
  bring_up();
  shared_pool(32);
  for (int i = 0; i < Clusters; i++) begin
    automatic int index = i;
    fork
      cluster[index].run_random(100000);
    join_none
  end
  repeat (1500) @(posedge clk);

  // pins from the end of the reset until 300 cycles later
  fork
    begin
      while (cl_noc_rst_n[Leaving] !== 1'b0) @(posedge clk);
      while (cl_noc_rst_n[Leaving] !== 1'b1) @(posedge clk);
      released = dv_cycle;
      request_at_release = cl_noc_up_active_req[Leaving] === 1'b1;
      repeat (300) begin
        if (noc_cl_up_active_ack[Leaving] !== 1'b0 || noc_cl_req_crd[Leaving] !== 1'b0 ||
            noc_cl_rsp_crd[Leaving] !== 1'b0 || noc_cl_dat_crd[Leaving] !== 1'b0)
          reopened = 1;
        @(posedge clk);
      end
      watched = 1;
    end
  join_none

  // reset with requests open, and a link request at once
  cluster[Leaving].stop = 1;
  dropped = cluster[Leaving].outstanding();
  foreach (cluster[Leaving].txns[k]) allow_poison(cluster[Leaving].txns[k].line);
  for (int i = 0; i < Clusters; i++) if (i != Leaving) others_open += cluster[i].outstanding();
  others_done = others_finished(Leaving);
  cluster[Leaving].reset_alone(20);
  cluster[Leaving].up_req   = 1;
  cluster[Leaving].up_state = LINK_ACTIVATE;
  while (!watched) @(posedge clk);
  cluster[Leaving].up_req   = 0;
  cluster[Leaving].up_state = LINK_STOP;
  lse_report::info($sformatf(
                   "cluster %0d reset ended at cycle %0d with %0d requests open, %0d open elsewhere",
                   Leaving, released, dropped, others_open));
  lse_report::check(dropped != 0 && others_open != 0, $sformatf(
                    "case not made: %0d requests open at cluster %0d, %0d elsewhere", dropped,
                    Leaving, others_open));
  lse_report::check(released != 0 && request_at_release, $sformatf(
                    "cluster %0d link request not presented in the first cycle after its reset",
                    Leaving));
  lse_report::check(!reopened, $sformatf(
                    "cluster %0d got a credit or ack within 300 cycles of a faulting reset",
                    Leaving));
  ras_read(cluster_page(Leaving), RegCpIsolation, value);
  lse_report::check(value[IsoIsolated] && value[IsoCauseLink] && value[IsoResetSeen], $sformatf(
                    "cluster %0d isolation register %08h after a reset with the link up", Leaving,
                    value));

  // the others go on, then drain
  repeat (2000) @(posedge clk);
  lse_report::check(others_finished(Leaving) > others_done,
                    "the other clusters completed nothing after the reset");
  for (int i = 0; i < Clusters; i++) if (i != Leaving) cluster[i].stop = 1;
  wait_idle_except(Leaving, 20000);

  // clear, and back into the traffic
  deadline = dv_cycle + 40000;
  do ras_read(cluster_page(Leaving), RegCpIsolation, value);
  while (!value[IsoClearAllowed] && dv_cycle < deadline);
  lse_report::check(value[IsoClearAllowed], $sformatf(
                    "cluster %0d: isolation register %08h, clear never allowed", Leaving, value));
  ras_write(cluster_page(Leaving), RegCpIsolation, 32'h8000_0000);
  ras_read(cluster_page(Leaving), RegCpIsolation, value);
  lse_report::check(!value[IsoIsolated], $sformatf(
                    "cluster %0d: isolation register %08h after the clear", Leaving, value));
  cluster[Leaving].reset_state();
  cluster[Leaving].link_up();
  cluster[Leaving].enter_domain();
  for (int i = 0; i < Clusters; i++) begin
    automatic int index = i;
    fork
      cluster[index].run_random(200);
    join_none
  end
  wait fork;

  // every request but the dropped ones completed
  for (int i = 0; i < Clusters; i++) begin
    issued += cluster[i].issued;
    finished += cluster[i].finished;
  end
  lse_report::info($sformatf("%0d requests, %0d completed, %0d dropped by the reset", issued,
                             finished, dropped));
  lse_report::check(finished + dropped == issued, $sformatf(
                    "%0d of %0d requests completed, %0d dropped by the reset", finished, issued,
                    dropped));
endtask

// ISOLATION DURING DIRECT CACHE TRANSFER
// The owner of a line is snooped with a Fwd snoop, sends one or none of the
// forwarded beats and then goes silent.
task automatic test_iso_dct();
  localparam int Owner = 1;
  int reader = (Owner + 1) % Clusters;
  int third = (Owner + 2) % Clusters;
  int unsigned timeout = 400;
  fabric_reset();
  set_timeouts(timeout);
  bring_up();
  for (int round = 0; round < 4; round++) begin
    dv_line_t line = ras_line(64 + round);
    int beats = round % 2 == 0 ? 1 : 0;
    req_op_e op = round < 2 ? REQ_READ_SHARED : REQ_READ_UNIQUE;
    dv_data_t owner_value;
    lse_cl_txn txn;
    lse_cl_txn reading;
    longint unsigned isolated_at;
    bit seen;
    bit purge_seen;
    ras_record_t record;
    string what = $sformatf("%s with %0d forwarded beats", op.name(), beats);

    do_req(Owner, REQ_READ_UNIQUE, line, txn);
    if (round != 2) cluster[Owner].local_store(line);
    owner_value = cluster[Owner].cache_data[line];
    cluster[Owner].fwd_cut = 0;
    cluster[Owner].fwd_beats_then_silent = beats;
    reading = cluster[reader].start(op, line);

    while (!cluster_cut_off(Owner) && !(reading.done && cluster[Owner].fwd_cut == 0) &&
           dv_cycle < reading.queued + 10 * timeout)
      @(posedge clk);
    lse_report::check(cluster[Owner].fwd_cut == 1, $sformatf(
                      "%s: the owner got no forwarding snoop (%0d snoops, read %s)",
                      what,
                      cluster[Owner].snoops,
                      reading.done ? "done" : "open"
                      ));
    if (cluster[Owner].fwd_cut == 0) begin
      cluster[Owner].fwd_beats_then_silent = -1;
      continue;
    end
    wait_cut_off(Owner, dv_cycle + 10 * timeout, seen, isolated_at);
    if (cluster_cut_off(Owner)) seen = 1;
    lse_report::check(seen, $sformatf("%s: the owner was never isolated", what));
    ref_model.cluster_reset(Owner);
    allow_poison(line);
    lse_report::info($sformatf(
                     "%s: %s cut, owner isolated %0d cycles after the snoop",
                     what,
                     cluster[Owner].fwd_cut_op.name(),
                     isolated_at - cluster[Owner].first_owed
                     ));

    while (!reading.done && dv_cycle < isolated_at + 2000) @(posedge clk);
    lse_report::check(reading.done, $sformatf(
                      "%s: read not complete 2,000 cycles after isolation", what));
    if (beats == 1) begin
      lse_report::check(reading.poison == 8'hf0 && reading.data[255:0] == owner_value[255:0],
                        $sformatf(
                        "%s: poison %02h, first beat %s the owner's data",
                        what,
                        reading.poison,
                        reading.data[255:0] == owner_value[255:0] ? "equal to" : "differs from"
                        ));
    end else begin
      lse_report::check(reading.poison == 8'hff, $sformatf(
                        "%s: poison %02h, expected every granule", what, reading.poison));
    end

    read_record(cluster_page(Owner), record);
    check_isolation_record(what, record, 5'b00100);
    clear_record(cluster_page(Owner));
    // Another cluster isolated here is a failure, and it is recovered so
    // that the next rounds still run.
    for (int c = 0; c < Clusters; c++) begin
      logic [31:0] value;
      if (c == Owner) continue;
      ras_read(cluster_page(c), RegCpIsolation, value);
      lse_report::check(!value[IsoIsolated], $sformatf(
                        "%s: cluster %0d isolated too (%08h)", what, c, value));
      if (!value[IsoIsolated]) continue;
      read_record(cluster_page(c), record);
      clear_record(cluster_page(c));
      recover_cluster(c, purge_seen);
    end

    // a third cluster reads what the home kept
    do_req(third, REQ_READ_ONCE, line, txn);

    recover_cluster(Owner, purge_seen);
  end
endtask

// CORRECTED ERROR IN A DIRTY VICTIM
// A dirty line is evicted from the system cache by fills to its set while
// every data read carries a single-bit error.
task automatic test_ce_victim();
  lse_cl_txn txn;
  dv_line_t lines[$];
  dv_line_t victim = ras_line(128);
  dv_data_t value;
  dv_data_t in_memory;
  dv_data_t written;
  dv_poison_t poison;
  logic [31:0] singles;
  ras_record_t record;
  int s = home_slice(victim);
  fabric_reset();
  bring_up();

  do_req(0, REQ_READ_UNIQUE, victim, txn);
  lse_report::check(cluster[0].last_home == slice_node_id(Build, s), $sformatf(
                    "line %0h homed at node %0h, expected slice %0d", victim, cluster[0].last_home,
                    s));
  cluster[0].local_store(victim);
  value = cluster[0].cache_data[victim];
  do_req(0, REQ_WRITE_BACK_FULL, victim, txn);
  repeat (400) @(posedge clk);
  void'(mem_value(victim, in_memory, poison));
  lse_report::check(in_memory != value,
                    "the written-back line went to memory at once, so no dirty victim is made");

  arm_injector(s, InjData, InjSingleEvery, 1);
  same_set_lines(victim, 3 * ScWays + 1, lines);
  for (int i = 1; i < lines.size(); i++) do_req(1 + (i % (Clusters - 1)), REQ_READ_ONCE, lines[i], txn);
  repeat (1000) @(posedge clk);

  // evicted while every data read, the victim's own, carried an error
  void'(mem_value(victim, written, poison));
  lse_report::check(written == value, "the dirty victim was not written back while the injector ran");
  ras_write(slice_page(s), InjData + InjCtrl, '0);

  void'(mem_value(victim, written, poison));
  lse_report::check(written == value && poison == 0, $sformatf(
                    "memory holds line %0h %s after the evictions (poison %02h)",
                    victim,
                    written == value ? "with its dirty data" : "without its dirty data",
                    poison
                    ));
  ras_read(slice_page(s), InjData + InjSingleCount, singles);
  read_record(slice_page(s), record);
  lse_report::info($sformatf("%0d single-bit errors injected in data reads", singles));
  lse_report::check(singles != 0, "no single-bit error was injected");
  lse_report::check(record.ce_count == singles, $sformatf(
                    "ERR_CE_COUNT %0d, injected %0d", record.ce_count, singles));
  check_record_class("corrected victim", record, ClassCorrected);
  lse_report::check(record.status[14:12] == 0, $sformatf(
                    "ERR_STATUS %08h holds more than corrected errors", record.status));

  do_req(2 % Clusters, REQ_READ_SHARED, victim, txn);
  lse_report::check(txn.data == value && txn.poison == 0, $sformatf(
                    "line %0h read back %s, poison %02h",
                    victim,
                    txn.data == value ? "intact" : "changed",
                    txn.poison
                    ));
endtask

// ONE CASE PER ERROR CLASS
// Lines are first put in the system cache, then read once more with the
// injector of one array making an error on every read.
task automatic cache_line(dv_line_t line, output int s);
  lse_cl_txn txn;
  do_req(0, REQ_READ_SHARED, line, txn);
  do_req(0, REQ_EVICT, line, txn);
  s = home_slice(line);
endtask

task automatic test_err_single();
  dv_line_t line = ras_line(256);
  lse_cl_txn txn;
  logic [31:0] singles;
  ras_record_t record;
  bit level;
  int s;
  fabric_reset();
  bring_up();
  cache_line(line, s);
  ras_write(slice_page(s), RegErrCeThreshold, 32'd1);
  arm_injector(s, InjData, InjSingleEvery, 2);
  do_req(1, REQ_READ_SHARED, line, txn);
  ras_write(slice_page(s), InjData + InjCtrl, '0);
  lse_report::check(txn.poison == 0, $sformatf("corrected read delivered poison %02h", txn.poison));

  ras_read(slice_page(s), InjData + InjSingleCount, singles);
  read_record(slice_page(s), record);
  lse_report::check(singles != 0, "no single-bit error was injected");
  lse_report::check(record.ce_count == singles, $sformatf(
                    "ERR_CE_COUNT %0d, injected %0d", record.ce_count, singles));
  check_record_class("single-bit", record, ClassCorrected);
  check_slice_syndrome("single-bit", record, SliceSourceData, 0, 1, line);
  lse_report::check(record.status[StatusCeOver] && record.status[14:12] == 0, $sformatf(
                    "single-bit: ERR_STATUS %08h, expected CE_OVER alone", record.status));
  check_pins("corrected errors over the threshold", 1, 0, 0);
  group_level(1, slice_page(s), level);
  lse_report::check(level, "GROUP_STATUS fault bit of the slice not set");

  clear_record(slice_page(s));
  check_pins("record cleared", 0, 0, 0);
endtask

task automatic test_err_double_data();
  dv_line_t line = ras_line(320);
  lse_cl_txn txn;
  logic [31:0] doubles;
  ras_record_t record;
  bit level;
  int s;
  fabric_reset();
  bring_up();
  cache_line(line, s);
  allow_poison(line);
  arm_injector(s, InjData, InjDoubleEvery, 3);
  do_req(1, REQ_READ_SHARED, line, txn);
  ras_write(slice_page(s), InjData + InjCtrl, '0);
  lse_report::check(txn.poison != 0, "double-bit data error delivered without poison");

  ras_read(slice_page(s), InjData + InjDoubleCount, doubles);
  read_record(slice_page(s), record);
  lse_report::check(doubles != 0, "no double-bit error was injected");
  check_record_class("double-bit data", record, ClassDeferred);
  check_slice_syndrome("double-bit data", record, SliceSourceData, 1, 1, line);
  check_pins("deferred error", 1, 0, 0);
  group_level(1, slice_page(s), level);
  lse_report::check(level, "GROUP_STATUS fault bit of the slice not set");
  clear_record(slice_page(s));
  check_pins("record cleared", 0, 0, 0);
endtask

// Every way of one set is filled, clean or dirty, and the next access to the
// set carries a double-bit error in one of its tag words. No line of the
// slice is dirty in the clean case, so the error is contained.
task automatic test_err_tag(bit dirty);
  dv_line_t lines[$];
  lse_cl_txn txn;
  logic [31:0] doubles;
  ras_record_t record;
  string what = dirty ? "tag error, dirty set" : "tag error, clean set";
  int s;
  fabric_reset();
  bring_up();
  same_set_lines(ras_line(dirty ? 448 : 384), ScWays, lines);
  s = home_slice(lines[0]);
  foreach (lines[i]) begin
    int c = i % Clusters;
    if (dirty) begin
      do_req(c, REQ_READ_UNIQUE, lines[i], txn);
      cluster[c].local_store(lines[i]);
      do_req(c, REQ_WRITE_BACK_FULL, lines[i], txn);
    end else do_req(c, REQ_READ_ONCE, lines[i], txn);
  end
  repeat (200) @(posedge clk);

  // A lost dirty way leaves memory stale, which an uncontainable error allows.
  if (dirty) foreach (lines[i]) ref_model.lose_line(lines[i]);
  arm_injector(s, InjTags, InjDoubleEvery, 4);
  do_req(1, REQ_READ_ONCE, lines[0], txn);
  ras_write(slice_page(s), InjTags + InjCtrl, '0);
  ras_read(slice_page(s), InjTags + InjDoubleCount, doubles);
  lse_report::check(doubles != 0, "no double-bit tag error was injected");
  read_record(slice_page(s), record);
  check_record_class(what, record, dirty ? ClassUncontainable : ClassUncorrected);
  check_slice_syndrome(what, record, SliceSourceTags, 1, 0, lines[0]);
  if (dirty) check_pins(what, 0, 0, 1);
  else check_pins(what, 0, 1, 0);

  // every line of the set is still served
  foreach (lines[i]) do_req((i + 2) % Clusters, REQ_READ_ONCE, lines[i], txn);
endtask

task automatic test_err_tag_clean();
  test_err_tag(0);
endtask

task automatic test_err_tag_dirty();
  test_err_tag(1);
endtask

// A line held UD by cluster 0 is read by cluster 1 while every filter read
// carries a double-bit error. The injector picks the word, and syndrome bit
// 12 tells a vector word from a tag word, so rounds run until both are met.
task automatic test_err_filter();
  int unsigned vector_rounds = 0;
  int unsigned tag_rounds = 0;
  fabric_reset();
  bring_up();
  for (int round = 0; round < 16 && (round < 6 || vector_rounds == 0 || tag_rounds == 0); round++) begin
    dv_line_t line = ras_line(512 + round);
    lse_cl_txn txn;
    logic [31:0] doubles;
    ras_record_t record;
    int s = home_slice(line);
    string what = $sformatf("filter error, round %0d", round);
    do_req(0, REQ_READ_UNIQUE, line, txn);
    cluster[0].local_store(line);
    arm_injector(s, InjFilter, InjDoubleEvery, 16 + round);
    do_req(1, REQ_READ_SHARED, line, txn);
    ras_write(slice_page(s), InjFilter + InjCtrl, '0);
    ras_read(slice_page(s), InjFilter + InjDoubleCount, doubles);
    lse_report::check(doubles != 0, $sformatf("%s: no double-bit error was injected", what));
    read_record(slice_page(s), record);
    check_record_class(what, record, ClassUncorrected);
    check_slice_syndrome(what, record, SliceSourceFilter, 1, 0, line);
    if (record.syndrome[SyndromeVectorWord]) vector_rounds++;
    else tag_rounds++;
    check_pins(what, 0, 1, 0);
    clear_record(slice_page(s));

    // the broadcast found the dirty copy, so both clusters agree
    do_req(2 % Clusters, REQ_READ_ONCE, line, txn);
  end
  lse_report::info($sformatf("first error a vector word in %0d rounds, a tag word in %0d",
                             vector_rounds, tag_rounds));
  lse_report::check(vector_rounds != 0 && tag_rounds != 0,
                    "the filter errors never met both a vector word and a tag word");
endtask

// A request leaves cluster 1 with bad header parity. Its port, every
// crosspoint on the path and the slice record it, and the slice serves it as
// received.
task automatic test_err_hdr_parity();
  localparam int Sender = 1;
  dv_line_t line = ras_line(640);
  node_id_t home = slice_node_id(Build, home_slice(line));
  logic [7:0] xp = xp_page(Sender);
  lse_cl_txn txn;
  ras_record_t record;
  logic [31:0] count;
  bit level;
  fabric_reset();
  bring_up();
  cluster[Sender].bad_hdr_next_req = 1;
  txn = cluster[Sender].start(REQ_READ_ONCE, line);
  repeat (300) @(posedge clk);

  read_record(cluster_page(Sender), record);
  check_record_class("header parity at the cluster port", record, ClassUncontainable);
  lse_report::check(record.syndrome[23:16] == 0, $sformatf(
                    "cluster port record source %0d, expected 0", record.syndrome[23:16]));
  lse_report::check(record.status[2] && pa_to_line(record.addr) == line, $sformatf(
                    "cluster port recorded address %012h (valid %b), expected line %0h",
                    record.addr,
                    record.status[2],
                    line
                    ));

  read_record(xp, record);
  check_record_class("header parity at the crosspoint", record, ClassUncontainable);
  lse_report::check(record.syndrome[23:16] == 8'd4 && record.syndrome[15:14] == 2'd1 &&
                        record.syndrome[13:12] == 2'd0 && record.syndrome[10:8] == 3'd4 &&
                        record.syndrome[6:0] == home, $sformatf(
                    "crosspoint record syndrome %08h, expected source 4, cause 1, REQ, input 4, target %02h",
                    record.syndrome,
                    home
                    ));
  ras_read(xp, RegXpBadHeader, count);
  lse_report::check(count == 1, $sformatf("crosspoint counted %0d bad headers", count));
  check_pins("header parity", 0, 0, 1);
  group_level(3, cluster_page(Sender), level);
  lse_report::check(level, "GROUP_STATUS critical bit of the cluster port not set");
  group_level(3, xp, level);
  lse_report::check(level, "GROUP_STATUS critical bit of the crosspoint not set");

  // the slice uses the request as received and records it
  while (!txn.done && dv_cycle < txn.queued + 3000) @(posedge clk);
  lse_report::check(txn.done && txn.err == RESP_ERR_OK, $sformatf(
                    "request with bad header parity %s", txn.done ? $sformatf(
                    "completed with %s", txn.err.name()) : "was not answered"));
  if (!txn.done) expect_idle_at_end = 0;
  read_record(dev_page(home), record);
  check_record_class("header parity at the slice", record, ClassUncontainable);
  lse_report::check(record.syndrome[23:0] == 24'h00_0001 && record.status[2] &&
                    pa_to_line(record.addr) == line, $sformatf(
                    "slice record syndrome %08h address %012h (valid %b), expected source 0, REQ, line %0h",
                    record.syndrome, record.addr, record.status[2], line));
endtask

// Write data leaves cluster 1 with bad parity on byte 9, granule 1 of the
// line. The port poisons the granule and records a deferred error, and the
// crosspoints see good parity.
task automatic test_err_data_parity();
  localparam int Sender = 1;
  dv_line_t line = ras_line(704);
  lse_cl_txn txn;
  ras_record_t record;
  logic [31:0] count;
  bit level;
  fabric_reset();
  bring_up();
  cluster[Sender].bad_parity_byte_next_dat = 9;
  do_req(Sender, REQ_WRITE_UNIQUE_FULL, line, txn);
  ref_model.require_poison(line, 8'h02);
  repeat (100) @(posedge clk);

  read_record(cluster_page(Sender), record);
  check_record_class("data parity at the cluster port", record, ClassDeferred);
  lse_report::check(record.syndrome[23:16] == 8'd1, $sformatf(
                    "cluster port record source %0d, expected 1", record.syndrome[23:16]));
  ras_read(xp_page(Sender), RegXpBadData, count);
  lse_report::check(count == 0, $sformatf(
                    "crosspoint counted %0d bad data flits after the port repaired parity", count));
  check_pins("data parity", 1, 0, 0);
  group_level(1, cluster_page(Sender), level);
  lse_report::check(level, "GROUP_STATUS fault bit of the cluster port not set");

  do_req(2 % Clusters, REQ_READ_ONCE, line, txn);
  lse_report::check(txn.poison == 8'h02, $sformatf(
                    "line written with a bad byte in granule 1 read with poison %02h", txn.poison));
endtask

// ERROR INJECTION TARGET
// Single-bit errors at 1 in 64 and double-bit errors at 1 in 4,096 reads of
// every array of every slice, under random traffic from every cluster.
task automatic test_err_inject();
  int unsigned blocks[3] = '{InjTags, InjData, InjFilter};
  string names[3] = '{"tags", "data", "filter"};
  logic [31:0] ctrl = {11'd0, 5'd12, 3'd0, 5'd6, 6'd0, 2'b11};
  longint unsigned singles_all = 0;
  longint unsigned doubles_all = 0;
  longint unsigned counted_all = 0;
  int unsigned poisoned = 0;
  bit uncontainable[MaxSlices];
  longint unsigned tag_doubles[MaxSlices];
  int unsigned lost_lines[MaxSlices];
  fabric_reset();
  bring_up();
  shared_pool(64, 20000);
  foreach (cluster[0].line_pool[i]) allow_poison(cluster[0].line_pool[i]);
  ref_model.tolerate_lost_data = 1;
  for (int s = 0; s < num_slices(Build); s++)
  for (int b = 0; b < 3; b++) arm_injector(s, blocks[b], ctrl, 32 + 4 * s + b);

  run_random_all(Build == BUILD_LARGE ? 300 : 1500);
  for (int s = 0; s < num_slices(Build); s++)
  for (int b = 0; b < 3; b++) ras_write(slice_page(s), blocks[b] + InjCtrl, '0);
  check_traffic(Clusters * (Build == BUILD_LARGE ? 300 : 1500));

  for (int s = 0; s < num_slices(Build); s++) begin
    logic [31:0] singles[3];
    logic [31:0] doubles[3];
    longint unsigned slice_singles = 0;
    ras_record_t record;
    for (int b = 0; b < 3; b++) begin
      ras_read(slice_page(s), blocks[b] + InjSingleCount, singles[b]);
      ras_read(slice_page(s), blocks[b] + InjDoubleCount, doubles[b]);
      slice_singles += singles[b];
      doubles_all += doubles[b];
    end
    singles_all += slice_singles;
    read_record(slice_page(s), record);
    counted_all += record.ce_count;
    lse_report::info($sformatf(
                     "slice %0d: single-bit %0d %0d %0d, double-bit %0d %0d %0d (tags, data, filter)",
                     s,
                     singles[0],
                     singles[1],
                     singles[2],
                     doubles[0],
                     doubles[1],
                     doubles[2]
                     ));
    lse_report::check(record.ce_count == (slice_singles > 'hffff ? 'hffff : slice_singles),
                      $sformatf(
                      "slice %0d: ERR_CE_COUNT %0d, single-bit errors injected %0d",
                      s,
                      record.ce_count,
                      slice_singles
                      ));
    if (doubles[1] != 0)
      lse_report::check(record.status[StatusDeferred], $sformatf(
                        "slice %0d: %0d double-bit data errors and no deferred error recorded (%08h)",
                        s,
                        doubles[1],
                        record.status
                        ));
    if (doubles[0] != 0)
      lse_report::check(record.status[StatusUncorrected] || record.status[StatusUncontainable],
                        $sformatf(
                        "slice %0d: %0d double-bit tag errors and none recorded (%08h)",
                        s,
                        doubles[0],
                        record.status
                        ));
    if (doubles[2] != 0)
      lse_report::check(record.status[StatusUncorrected], $sformatf(
                        "slice %0d: %0d double-bit filter errors and none recorded (%08h)",
                        s,
                        doubles[2],
                        record.status
                        ));
    uncontainable[s] = record.status[StatusUncontainable];
    tag_doubles[s] = doubles[0];
    lost_lines[s] = 0;
  end
  for (int c = 0; c < Clusters; c++) poisoned += cluster[c].poisoned_deliveries;

  $display("TARGET error injection, single-bit: %0d injected, %0d corrected and counted (target all)",
           singles_all, counted_all);
  $display("TARGET error injection, double-bit: %0d injected, %0d poisoned deliveries (target each poisoned or recorded)",
           doubles_all, poisoned);
  // Data is lost only when a double-bit tag error drops a dirty way, which
  // its slice reports uncontainable. Each such error drops one line, and the
  // reader then gets an older value of that line from memory.
  foreach (ref_model.lost_by_line[line]) lost_lines[home_slice(line)]++;
  for (int s = 0; s < num_slices(Build); s++) begin
    if (lost_lines[s] == 0) continue;
    lse_report::info($sformatf(
                     "slice %0d: %0d lines read with lost data, %0d double-bit tag errors, uncontainable record %0s",
                     s, lost_lines[s], tag_doubles[s], uncontainable[s] ? "present" : "absent"));
    lse_report::check(uncontainable[s], $sformatf(
                      "slice %0d: %0d lines lost data and no uncontainable error was recorded", s,
                      lost_lines[s]));
    lse_report::check(lost_lines[s] <= tag_doubles[s], $sformatf(
                      "slice %0d: %0d lines lost data, more than its %0d double-bit tag errors", s,
                      lost_lines[s], tag_doubles[s]));
  end
  $display("TARGET error injection, silent corruption: %0d reads of %0d lines with lost data, %0d of them with a value the line never held (target none not tied to an uncontainable tag error)",
           ref_model.lost_reads, ref_model.lost_by_line.size(), ref_model.lost_never_held);
  lse_report::check(ref_model.lost_never_held == 0, $sformatf(
                    "%0d reads returned a value their line never held", ref_model.lost_never_held));
endtask

// start or end of one slice's purge of a cluster, zero where none was seen
function automatic longint unsigned slice_purge_bound(node_id_t slice, int c, bit at_end);
  int unsigned key = (int'(slice) << 8) | c;
  if (at_end) return lse_ref_model::slice_purge_end.exists(key) ? lse_ref_model::slice_purge_end[key] : 0;
  return lse_ref_model::slice_purge_start.exists(key) ? lse_ref_model::slice_purge_start[key] : 0;
endfunction

function automatic void check_rebuilt_poison(dv_line_t line, rebuild_outcome_e outcome,
                                             dv_poison_t poison);
  case (outcome)
    REBUILD_POISONED:
      lse_report::check(poison == 8'hff, $sformatf(
                        "line %0h rebuilt during the purge read with poison %02h, expected every granule",
                        line, poison));
    REBUILD_EITHER:
      lse_report::check(poison == 0 || poison == 8'hff, $sformatf(
                        "line %0h read with poison %02h, expected none or every granule", line,
                        poison));
    default:
      lse_report::check(poison == 0, $sformatf(
                        "line %0h %s read with poison %02h, expected none", line,
                        outcome == REBUILD_CLEAN ? "rebuilt after the purge" : "not rebuilt", poison));
  endcase
endfunction

// FILTER REBUILD DURING A PURGE
// Cluster 1 goes silent while it holds a line unique and is isolated. While
// its purge runs, lookups of a filter set whose sixteen lines clusters 2 and 3
// hold shared break vector words with double-bit errors, so some of those
// lines are rebuilt. No cluster returns dirty data for them. The reference
// model decides from the cycle at which each broadcast reached the ports
// whether the purge was still running, and so whether the line must read
// poisoned in every granule, must read clean with its value, or may do
// either. A poisoned line must stay so until it is fully written. Vector
// words broken once more after recovery must leave every line as it was.
task automatic test_iso_rebuild();
  localparam int Silent = 1;
  int unsigned timeout = 400;
  lse_cl_txn txn;
  dv_line_t owned = ras_line(700);
  dv_line_t lines[$];
  dv_line_t probe;
  dv_line_t rewritten;
  rebuild_outcome_e outcome[$];
  logic [31:0] value;
  logic [31:0] doubles;
  ras_record_t record;
  longint unsigned isolated_at;
  bit seen;
  bit purge_seen;
  bit purge_running;
  bit found = 0;
  int s;
  int unsigned poisoned = 0;
  int unsigned required = 0;
  int unsigned either = 0;
  int unsigned clean = 0;
  int unsigned untouched = 0;
  int unsigned after_purge = 0;
  longint unsigned recovered_at;
  fabric_reset();
  set_timeouts(timeout);
  bring_up();
  ref_model.watch_broadcasts = 1;

  // sixteen lines of one filter set and slice shared by clusters 2 and 3
  lines.push_back(ras_line(768));
  for (int j = 1; lines.size() < SfWays + 1; j++) begin
    dv_line_t line = ras_line(768) + dv_line_t'(j) * SfSets;
    if (home_slice(line) == home_slice(lines[0])) lines.push_back(line);
  end
  probe = lines.pop_back();
  s = home_slice(probe);
  foreach (lines[i]) begin
    do_req(2, REQ_READ_SHARED, lines[i], txn);
    do_req(3, REQ_READ_SHARED, lines[i], txn);
  end
  do_req(Silent, REQ_READ_UNIQUE, owned, txn);

  // silence, then a snoop it leaves unanswered
  cluster[Silent].silent_request = 1;
  while (!cluster[Silent].silent && dv_cycle < max_cycles) @(posedge clk);
  void'(cluster[0].start(REQ_READ_SHARED, owned));
  wait_cut_off(Silent, dv_cycle + 4 * timeout + 2000, seen, isolated_at);
  lse_report::check(seen, "the silent cluster was never isolated");
  if (!seen) return;
  ref_model.cluster_reset(Silent);
  ref_model.require_poison(owned, '1);
  allow_poison(probe);

  // vector words broken while the purge runs
  ras_write(slice_page(s), InjFilter + InjWordSel, InjVectorWords);
  arm_injector(s, InjFilter, InjDoubleEvery, 9);
  for (int k = 0; k < 4; k++) do_req(0, REQ_READ_ONCE, probe, txn);
  ras_write(slice_page(s), InjFilter + InjCtrl, '0);
  ras_write(slice_page(s), InjFilter + InjWordSel, '0);
  ras_read(cluster_page(Silent), RegCpIsolation, value);
  purge_running = value[IsoPurgeRunning];
  ras_read(slice_page(s), InjFilter + InjDoubleCount, doubles);
  read_record(slice_page(s), record);
  lse_report::info($sformatf("%0d double-bit filter errors injected %0d cycles after isolation, purge %0s",
                             doubles, dv_cycle - isolated_at, purge_running ? "running" : "done"));
  lse_report::check(purge_running, "the purge ended before the filter errors were made");
  lse_report::check(doubles != 0, "no double-bit filter error was injected");
  check_record_class("filter errors during the purge", record, ClassUncorrected);

  // recovery, then the outcome of each line from the reference model
  wait_idle_except(Silent, 20000);
  recover_cluster(Silent, purge_seen);
  recovered_at = dv_cycle;
  lse_report::info($sformatf(
                   "purges of cluster %0d: from cycle %0d, first end %0d, last end %0d, slice %0d's from %0d to %0d",
                   Silent, lse_ref_model::purge_start[Silent],
                   lse_ref_model::purge_first_end[Silent], lse_ref_model::purge_last_end[Silent],
                   s, slice_purge_bound(slice_node_id(Build, s), Silent, 0),
                   slice_purge_bound(slice_node_id(Build, s), Silent, 1)));
  lse_report::check(lse_ref_model::purge_start[Silent] != 0 &&
                    lse_ref_model::purge_last_end[Silent] > lse_ref_model::purge_start[Silent],
                    "no slice purge of the isolated cluster was seen on the purge sideband");
  lse_report::check(slice_purge_bound(slice_node_id(Build, s), Silent, 1) != 0, $sformatf(
                    "the purge of slice %0d was not told apart on the purge sideband", s));
  foreach (lines[i]) begin
    outcome.push_back(ref_model.rebuild_outcome(lines[i], Silent));
    lse_report::info($sformatf("line %0h: %s, broadcasts %s", lines[i], outcome[i].name(),
                               ref_model.broadcasts_of(lines[i])));
    case (outcome[i])
      REBUILD_POISONED: begin
        ref_model.require_poison(lines[i], '1);
        required++;
      end
      REBUILD_EITHER: begin
        allow_poison(lines[i]);
        either++;
      end
      REBUILD_CLEAN: clean++;
      default: untouched++;
    endcase
  end
  lse_report::info($sformatf(
                   "%0d lines broadcast during the purge, %0d after it, %0d too close to its end, %0d not rebuilt",
                   required, clean, either, untouched));
  lse_report::check(required != 0, "no rebuild broadcast reached the ports while the purge ran");

  // every line read by a cluster that holds none of them
  // The poison is checked here as well, because the reference model takes
  // any poison the slice writes to memory as possible for the line.
  foreach (lines[i]) begin
    do_req(0, REQ_READ_ONCE, lines[i], txn);
    check_rebuilt_poison(lines[i], outcome[i], txn.poison);
    if (txn.poison != 0) poisoned++;
    if (outcome[i] == REBUILD_POISONED && !found) begin
      rewritten = lines[i];
      found = 1;
    end
  end
  do_req(0, REQ_READ_ONCE, owned, txn);
  lse_report::check(txn.poison == 8'hff, $sformatf(
                    "line %0h held unique by the isolated cluster read with poison %02h", owned,
                    txn.poison));
  lse_report::info($sformatf("%0d of %0d shared lines read poisoned after the rebuild", poisoned,
                             lines.size()));

  // a poisoned line stays so for another reader, and a full write clears it
  if (found) begin
    do_req(2, REQ_READ_SHARED, rewritten, txn);
    lse_report::check(txn.poison == 8'hff, $sformatf(
                      "line %0h read again with poison %02h, expected every granule", rewritten,
                      txn.poison));
    do_req(3, REQ_WRITE_UNIQUE_FULL, rewritten, txn);
    do_req(0, REQ_READ_ONCE, rewritten, txn);
    lse_report::check(txn.poison == 0, $sformatf(
                      "line %0h read with poison %02h after a full write", rewritten, txn.poison));
  end

  // vector words broken again after every purge has ended, so a rebuild now
  // finds no isolated cluster and leaves its line as it was
  foreach (lines[i]) begin
    do_req(2, REQ_READ_SHARED, lines[i], txn);
    do_req(3, REQ_READ_SHARED, lines[i], txn);
  end
  ras_write(slice_page(s), InjFilter + InjWordSel, InjVectorWords);
  arm_injector(s, InjFilter, InjDoubleEvery, 11);
  for (int k = 0; k < 4; k++) do_req(0, REQ_READ_ONCE, probe, txn);
  ras_write(slice_page(s), InjFilter + InjCtrl, '0);
  ras_write(slice_page(s), InjFilter + InjWordSel, '0);
  wait_idle(20000);
  foreach (lines[i]) begin
    do_req(0, REQ_READ_ONCE, lines[i], txn);
    check_rebuilt_poison(lines[i], found && lines[i] == rewritten ? REBUILD_CLEAN : outcome[i],
                         txn.poison);
  end
  foreach (lines[i]) begin
    int unsigned earlier = 0;
    foreach (ref_model.clean_invalid_at[lines[i]][k])
      if (ref_model.clean_invalid_at[lines[i]][k] < recovered_at) earlier++;
    if (ref_model.clean_invalid_at.exists(lines[i]) &&
        ref_model.clean_invalid_at[lines[i]].size() > earlier)
      after_purge++;
  end
  lse_report::info($sformatf("%0d lines rebuilt after the purge ended and read by cluster 0",
                             after_purge));
  lse_report::check(after_purge != 0, "no line was rebuilt after the purge ended");
  ref_model.watch_broadcasts = 0;
  expect_idle_at_end = 0;
endtask
