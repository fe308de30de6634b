// TEST SELECTION
task run_closure_tests(string name, output bit known);
  known = 1;
  case (name)
    "purge_hold_drain": test_purge_hold(0);
    "purge_hold_limit": test_purge_hold(1);
    "victim_last_entry": test_victim_last_entry();
    "rebuild_isolated_poison": test_rebuild_isolated_poison();
    "rebuild_after_purge": test_rebuild_after_purge();
    "rebuild_after_poison": test_rebuild_after_poison();
    "broadcast_isolated_poison": test_broadcast_isolated_poison();
    "purge_waits_broadcast": test_purge_waits_broadcast();
    "broadcast_isolated_read_clean": test_broadcast_isolated_request(REQ_READ_CLEAN);
    "broadcast_isolated_read_not_shared_dirty":
    test_broadcast_isolated_request(REQ_READ_NOT_SHARED_DIRTY);
    "broadcast_isolated_read_unique": test_broadcast_isolated_request(REQ_READ_UNIQUE);
    "broadcast_isolated_read_once": test_broadcast_isolated_request(REQ_READ_ONCE);
    "broadcast_isolated_clean_shared": test_broadcast_isolated_request(REQ_CLEAN_SHARED);
    "broadcast_isolated_clean_invalid": test_broadcast_isolated_request(REQ_CLEAN_INVALID);
    "broadcast_isolated_atomic_load": test_broadcast_isolated_request(REQ_ATOMIC_LOAD);
    "broadcast_isolated_atomic_swap": test_broadcast_isolated_request(REQ_ATOMIC_SWAP);
    "broadcast_isolated_atomic_compare": test_broadcast_isolated_request(REQ_ATOMIC_COMPARE);
    "broadcast_isolated_atomic_store": test_broadcast_isolated_request(REQ_ATOMIC_STORE);
    "broadcast_isolated_write_partial": test_broadcast_isolated_request(REQ_WRITE_UNIQUE_PTL);
    "broadcast_isolated_write_full": test_broadcast_isolated_request(REQ_WRITE_UNIQUE_FULL);
    "lost_way_isolated_owner": test_lost_way_isolated(0);
    "lost_way_owner_isolated_first": test_lost_way_isolated(1);
    default: known = 0;
  endcase
endtask

// HELPERS
function longint unsigned memory_read_of(line_addr_t line, longint unsigned after);
  foreach (port_log[i])
    if (port_log[i].from_slice && port_log[i].channel == 0 && port_log[i].line == line &&
        port_log[i].opcode == int'(REQ_READ_NO_SNP) && port_log[i].cycle >= after)
      return port_log[i].cycle;
  return 0;
endfunction

// a memory write of the line with the given TxnID, or any TxnID for -1
function longint unsigned memory_write_of(line_addr_t line, longint unsigned after, int txn_id);
  foreach (port_log[i])
    if (port_log[i].from_slice && port_log[i].channel == 0 && port_log[i].line == line &&
        port_log[i].opcode == int'(REQ_WRITE_NO_SNP_FULL) && port_log[i].cycle >= after &&
        (txn_id < 0 || port_log[i].txn_id == txn_id))
      return port_log[i].cycle;
  return 0;
endfunction

task run_to(longint unsigned cycle);
  while (hn_report::cycle < cycle) tick();
endtask

// a CompAck of requester r entering the slice, which may trail its completion
task ack_in(int r, longint unsigned after, output longint unsigned cycle);
  longint unsigned waited = hn_report::cycle;
  cycle = 0;
  while (cycle == 0 && hn_report::cycle - waited < 200) begin
    cycle = first_event(0, 1, requesters[r].id, int'(RSP_COMP_ACK), after);
    if (cycle == 0) tick();
  end
endtask

// the cycle hn_cp_purge_busy of cluster r falls, or zero at the limit
task purge_end(int r, longint unsigned limit, output longint unsigned ended);
  longint unsigned start = hn_report::cycle;
  ended = 0;
  while (hn_report::cycle - start < limit) begin
    if (vif.hn_cp_purge_busy[r] === 1'b0) begin
      ended = hn_report::cycle;
      return;
    end
    tick();
  end
endtask

// PURGE HOLD
// Cluster 0 owns a line of one filter set in UD and is isolated while a
// ReadUnique of cluster 2 in that set waits for cluster 1 to answer its snoop.
// The walks skip the set four times and the fifth holds it. Reads of fresh
// lines of the set stand for new requests, and their memory reads show when
// they made their first pass.
localparam int unsigned HoldLimit = 8192;
localparam int unsigned HoldProbe = 3000;  // the fifth walk holds the set by then
localparam int unsigned HoldSlack = 256;  // bench margin for a pass after the hold
localparam int unsigned PurgeTail = 1000;  // bench margin for the purge to end

task test_purge_hold(bit past_limit);
  line_addr_t lines[$];
  line_addr_t owned;
  line_addr_t busy_line;
  line_addr_t control;
  longint unsigned start;
  longint unsigned issued;
  longint unsigned second_issued;
  longint unsigned passed;
  longint unsigned second_passed;
  longint unsigned retired;
  longint unsigned ended;
  int unsigned answer = past_limit ? 15000 : 6000;

  set_lines(8, lines);
  foreach (lines[i]) lines[i][10:0] = 11'h010;
  owned = lines[0];
  busy_line = lines[1];
  do control = random_line(); while (control[10:0] == 11'h010);
  make_dirty(0, owned);
  issue_wait(1, REQ_READ_SHARED, busy_line);
  hn_report::check(requesters[1].state_of(busy_line) == ST_UC, "setup: busy line not UC");
  mem.read_latency_min = 5;
  mem.read_latency_max = 20;

  // the request that keeps the set busy
  start_log();
  snoop_delay(1, answer);
  requesters[2].issue(REQ_READ_UNIQUE, busy_line, '0);
  wait_until_snooped(1, busy_line, hn_report::cycle);
  isolate(0);
  ref_model.set_value(owned, '0, '1);
  start = hn_report::cycle;

  // a new request to the held set, and one to another set
  run_to(start + HoldProbe);
  hn_report::check(vif.hn_cp_purge_busy[0] === 1'b1 && requesters[2].busy(busy_line),
                   "setup: purge over or busy request retired before the probe");
  requesters[3].issue(REQ_READ_SHARED, lines[2], '0);
  issued = hn_report::cycle;
  requesters[3].issue(REQ_READ_SHARED, control, '0);
  wait_line(3, control, 300);

  if (!past_limit) begin
    // The busy request retires well inside the hold limit.
    wait_line(2, busy_line, answer + 2000);
    ack_in(2, start, retired);
    wait_line(3, lines[2], 2000);
    passed = memory_read_of(lines[2], issued);
    hn_report::check(retired != 0 && passed > retired, $sformatf(
                     "read of the held set passed at %0d, its busy request retired at %0d",
                     passed, retired));
    hn_report::check(passed <= retired + HoldSlack, $sformatf(
                     "held read passed %0d cycles after the set drained", passed - retired));
  end else begin
    // The hold is given up after 8,192 cycles while the busy request stays.
    wait_line(3, lines[2], HoldLimit + HoldProbe);
    passed = memory_read_of(lines[2], issued);
    hn_report::check(passed >= start + HoldLimit, $sformatf(
                     "held read passed %0d cycles after the isolation, before the hold limit",
                     passed - start));
    hn_report::check(passed != 0 && passed <= issued + HoldLimit + HoldSlack, $sformatf(
                     "held read waited %0d cycles, over the hold limit", passed - issued));
    hn_report::check(requesters[2].busy(busy_line), "busy request retired before the hold ended");
    hn_report::note($sformatf("hold given up %0d cycles after the isolation", passed - start));

    // The set is walked again and held once more.
    run_to(passed + 1000);
    hn_report::check(vif.hn_cp_purge_busy[0] === 1'b1, "purge ended with its set still busy");
    requesters[3].issue(REQ_READ_SHARED, lines[3], '0);
    second_issued = hn_report::cycle;
    wait_line(2, busy_line, answer + 2000);
    ack_in(2, start, retired);
    wait_line(3, lines[3], 2000);
    second_passed = memory_read_of(lines[3], second_issued);
    hn_report::check(retired != 0 && second_passed > retired, $sformatf(
                     "read after the give-up passed at %0d, the busy request retired at %0d",
                     second_passed, retired));
    hn_report::check(second_passed <= retired + HoldSlack, $sformatf(
                     "second held read passed %0d cycles after the set drained",
                     second_passed - retired));
  end

  purge_end(0, PurgeTail + 2000, ended);
  hn_report::check(ended != 0 && ended > retired && ended <= retired + PurgeTail, $sformatf(
                   "purge ended at %0d, its last busy set drained at %0d", ended, retired));
  hn_report::note($sformatf("purge took %0d cycles, the busy request retired after %0d",
                            ended - start, retired - start));
  snoop_delay(1, 0);
  wait_idle();

  issue_wait(3, REQ_READ_SHARED, owned);
  hn_report::check(requesters[3].poison[owned] == '1, "line held UD by the isolated cluster not poisoned");
  final_sweep(lines);
endtask

// LAST VICTIM BUFFER ENTRY
// Cache sets whose 16 ways all hold dirty lines, so every fill evicts a dirty
// line. Seven fills take seven entries while memory holds every write for
// 1,500 cycles, and then two fills are sent 0, 1 or 2 cycles apart with one
// entry free. At most eight victim writes may be open, each on its own TxnID,
// and only one of the pair's victims may leave before an entry is released.
localparam int unsigned VictimEntries = 8;
localparam int unsigned VictimFillers = VictimEntries - 1;
localparam int unsigned VictimHold = 1500;

line_addr_t victim_reads[$];  // lines of the trials, read back at the end

function line_addr_t line_in_cache_set(logic [8:0] set);
  line_addr_t line = random_line();
  line[8:0] = set;
  return line;
endfunction

// a full cache set of dirty lines, written back by cluster 0
task dirty_cache_set(logic [8:0] set);
  line_addr_t lines[$];
  while (lines.size() < ScWays) begin
    line_addr_t line = line_in_cache_set(set);
    if (!(line inside {lines})) lines.push_back(line);
  end
  foreach (lines[i]) begin
    requesters[0].issue(REQ_READ_UNIQUE, lines[i], '0);
    tick();
  end
  wait_idle();
  foreach (lines[i]) requesters[0].store(lines[i]);
  foreach (lines[i]) begin
    requesters[0].issue(REQ_WRITE_BACK_FULL, lines[i], '0);
    tick();
  end
  wait_idle();
endtask

// a line read by requester r is made dirty and written back into its way
task redirty(int r, line_addr_t line);
  if (is_unique(requesters[r].state_of(line))) begin
    requesters[r].store(line);
    issue_wait(r, REQ_WRITE_BACK_FULL, line);
  end else if (requesters[r].state_of(line) inside {ST_SC, ST_UC}) begin
    issue_wait(r, REQ_EVICT, line);
  end
endtask

// the first two victim writes from either cache set of the pair
function void pair_victims(longint unsigned after, logic [8:0] first_set, logic [8:0] second_set,
                           output longint unsigned first, output longint unsigned second);
  first  = 0;
  second = 0;
  foreach (port_log[i]) begin
    if (!port_log[i].from_slice || port_log[i].channel != 0 || port_log[i].txn_id < 64 ||
        port_log[i].cycle < after)
      continue;
    if (port_log[i].line[8:0] == first_set || port_log[i].line[8:0] == second_set) begin
      if (first == 0) first = port_log[i].cycle;
      else if (second == 0) second = port_log[i].cycle;
    end
  end
endfunction

function int unsigned victim_writes_since(longint unsigned after);
  int unsigned n = 0;
  foreach (port_log[i])
    if (port_log[i].from_slice && port_log[i].channel == 0 && port_log[i].txn_id >= 64 &&
        port_log[i].cycle >= after)
      n++;
  return n;
endfunction

// no memory traffic for 100 cycles, so the victim buffer has drained
task victim_buffer_drained();
  int unsigned still = 0;
  for (int waited = 0; waited < 5000 && still < 100; waited++) begin
    still = (mem.idle() && xp.idle()) ? still + 1 : 0;
    tick();
  end
  hn_report::check(still >= 100, "memory traffic did not stop within 5,000 cycles");
endtask

function void open_victims(output int unsigned count, output bit repeated);
  bit seen[int];
  count = 0;
  repeated = 0;
  foreach (mem.writes[i]) begin
    int id = int'(mem.writes[i].req.txn_id);
    if (id < 64) continue;
    count++;
    if (seen.exists(id)) repeated = 1;
    seen[id] = 1;
  end
endfunction

task victim_pair_trial(logic [8:0] fillers[$], logic [8:0] first_set, logic [8:0] second_set,
                       int unsigned offset, string what);
  line_addr_t filler_lines[$];
  line_addr_t first_line = line_in_cache_set(first_set);
  line_addr_t second_line = line_in_cache_set(second_set);
  longint unsigned pair_sent;
  longint unsigned first_release = 0;
  longint unsigned first_victim = 0;
  longint unsigned second_victim = 0;
  int unsigned open_count;
  int unsigned previous;
  int unsigned most = 0;
  bit repeated;
  bit repeat_seen = 0;

  mem.write_latency_min = VictimHold;
  mem.write_latency_max = VictimHold;
  mem.read_latency_min = 20;
  mem.read_latency_max = 20;
  start_log();

  // seven entries taken
  foreach (fillers[k]) begin
    filler_lines.push_back(line_in_cache_set(fillers[k]));
    requesters[1].issue(REQ_READ_SHARED, filler_lines[k], '0);
    tick();
  end
  for (int waited = 0; waited < 600; waited++) begin
    open_victims(open_count, repeated);
    if (open_count >= VictimFillers) break;
    tick();
  end
  hn_report::check(open_count == VictimFillers && victim_writes_since(0) == VictimFillers,
                   $sformatf("%s: setup has %0d victim writes open, not %0d", what, open_count,
                             VictimFillers));

  // the pair, and the victim writes until the first release
  requesters[2].issue(REQ_READ_SHARED, first_line, '0);
  pair_sent = hn_report::cycle;
  run(offset);
  requesters[3].issue(REQ_READ_SHARED, second_line, '0);
  previous = open_count;
  while (hn_report::cycle - pair_sent < VictimHold + 3000) begin
    tick();
    open_victims(open_count, repeated);
    if (repeated) repeat_seen = 1;
    if (open_count > most) most = open_count;
    if (first_release == 0 && open_count < previous) first_release = hn_report::cycle;
    previous = open_count;
    pair_victims(pair_sent, first_set, second_set, first_victim, second_victim);
    if (!requesters[2].busy(first_line) && !requesters[3].busy(second_line) &&
        first_release != 0 && (second_victim != 0 || hn_report::cycle > first_release + 500))
      break;
  end
  hn_report::check(!repeat_seen, {what, ": two open victim writes share a TxnID"});
  hn_report::check(most == VictimEntries, $sformatf(
                   "%s: at most %0d victim writes open, the last entry was not taken", what, most));
  hn_report::check(first_victim != 0 && first_victim < first_release, $sformatf(
                   "%s: no victim of the pair left on the free entry (first at %0d, release at %0d)",
                   what, first_victim, first_release));
  hn_report::check(second_victim == 0 || second_victim >= first_release, $sformatf(
                   "%s: both victims of the pair left before an entry was released", what));
  hn_report::check(!requesters[2].busy(first_line) && !requesters[3].busy(second_line), {
                   what, ": a fill of the pair did not complete"});
  hn_report::note($sformatf(
                  "%s: first victim %0d cycles after the pair, CompData %0d and %0d, release at %0d, second victim %s",
                  what, first_victim - pair_sent, grant_out(2, pair_sent) - pair_sent,
                  grant_out(3, pair_sent) - pair_sent, first_release - pair_sent,
                  second_victim == 0 ? "none" : $sformatf("at %0d", second_victim - pair_sent)));
  wait_idle(VictimHold * 4);

  // the sets full of dirty lines again
  mem.write_latency_min = 4;
  mem.write_latency_max = 16;
  foreach (filler_lines[k]) redirty(1, filler_lines[k]);
  redirty(2, first_line);
  redirty(3, second_line);
  wait_idle();
  victim_buffer_drained();
  victim_reads.push_back(first_line);
  victim_reads.push_back(second_line);
  foreach (filler_lines[k]) victim_reads.push_back(filler_lines[k]);
endtask

task test_victim_last_entry();
  logic [8:0] sets[$];
  logic [8:0] fillers[$];
  line_addr_t everything[$];
  hn_report::check(clusters == 4, "victim_last_entry runs in the small build only");
  while (sets.size() < VictimFillers + 3) begin
    logic [8:0] set = 9'(hn_rng::next());
    if (!(set inside {sets})) sets.push_back(set);
  end
  // the second pair set in the bank of the first, the third in another
  sets[VictimFillers+1][1:0] = sets[VictimFillers][1:0];
  sets[VictimFillers+2][1:0] = sets[VictimFillers][1:0] + 2'd1;
  for (int k = 0; k < VictimFillers; k++) fillers.push_back(sets[k]);
  foreach (sets[k]) dirty_cache_set(sets[k]);
  victim_buffer_drained();
  victim_reads = {};

  for (int offset = 0; offset < 3; offset++) begin
    victim_pair_trial(fillers, sets[VictimFillers], sets[VictimFillers+1], offset,
                      $sformatf("one bank, %0d cycles apart", offset));
    victim_pair_trial(fillers, sets[VictimFillers], sets[VictimFillers+2], offset,
                      $sformatf("two banks, %0d cycles apart", offset));
  end
  final_sweep(victim_reads);
endtask

// REBUILD BESIDE AN UNPURGED ISOLATED CLUSTER
// Cluster 0 owns a line in UD whose filter vector word takes a double-bit
// error, and is then isolated. The line's set is walked late, so a read of
// another line of the set finds the error while the purge runs and the
// maintenance entry rebuilds the line. No cluster returns dirty data, so the
// line must be written to memory poisoned and read poisoned.
// Each line takes a filter set no earlier line of the test used, so it lands
// in way 0 of an empty set.
bit late_sets_used[logic [10:0]];

function line_addr_t late_bank0_line();
  line_addr_t line;
  do begin
    line = bank0_line();
    line[9:8] = 2'b11;
  end while (late_sets_used.exists(line[10:0]));
  late_sets_used[line[10:0]] = 1;
  return line;
endfunction

// The last pass of a request writes its filter row after the CompAck, so the
// bits are flipped only once the port has been quiet for a while.
task plant_vector_double(line_addr_t line);
  wait_idle();
  run(50);
  flip_stored(3, filter_row(line), VecBase + 1);
  flip_stored(3, filter_row(line), VecBase + 2);
endtask

// the end of the purge of cluster 0, which may already have passed
task purge_done(int unsigned limit);
  longint unsigned ended;
  purge_end(0, limit, ended);
  hn_report::check(ended != 0, $sformatf("purge still busy after %0d cycles", limit));
endtask

// maintenance rebuild of a line cluster 0 owned, found while its purge runs
task poisoned_rebuild();
  line_addr_t rebuilt = late_bank0_line();
  line_addr_t other;
  line_data_t memory_value;
  line_poison_t memory_poison;
  longint unsigned start;
  longint unsigned snooped;
  longint unsigned poison_write = 0;

  hn_report::note($sformatf("rebuild of 0x%0h owned by the isolated cluster", addr_of(rebuilt)));
  make_dirty(0, rebuilt);
  plant_vector_double(rebuilt);
  start_log();
  isolate(0);
  ref_model.set_value(rebuilt, '0, '1);
  start = hn_report::cycle;
  run(4);
  other = rebuilt ^ line_addr_t'(1 << 11);
  issue_wait(1, REQ_READ_SHARED, other, 3000);
  while (hn_report::cycle - start < 3000 && poison_write == 0) begin
    poison_write = memory_write_of(rebuilt, start, int'(tracker_entries - 1));
    tick();
  end
  hn_report::check(vif.hn_cp_purge_busy[0] === 1'b1,
                   "setup: the purge ended before the rebuild was done");

  for (int r = 0; r < clusters; r++)
    hn_report::check(first_event(1, 2, requesters[r].id, int'(SNP_CLEAN_INVALID), start,
                                 tracker_entries - 1) != 0,
                     $sformatf("no SnpCleanInvalid of the rebuild to %s", requesters[r].name));
  hn_report::check(poison_write != 0, "no poison write with TxnID 63 of the rebuilt line");
  snooped = first_event(1, 2, requesters[0].id, int'(SNP_CLEAN_INVALID), start,
                        tracker_entries - 1);
  hn_report::note($sformatf("rebuild snooped %0d and wrote the poisoned line %0d cycles after the isolation",
                            snooped - start, poison_write - start));
  run(100);
  mem.value_of(rebuilt, memory_value, memory_poison);
  hn_report::check(memory_poison == '1, $sformatf(
                   "memory holds the rebuilt line with poison %02h", memory_poison));
  purge_done(6000);
  issue_wait(3, REQ_READ_SHARED, rebuilt);
  hn_report::check(requesters[3].poison[rebuilt] == '1, "rebuilt line not poisoned on a later read");
endtask

// rebuild of a line clean at clusters 1 and 2 once the purge is over
task clean_rebuild();
  line_addr_t clean = late_bank0_line();
  line_data_t clean_value;
  line_poison_t clean_poison;
  longint unsigned start;
  for (int attempt = 0; attempt < 8; attempt++) begin
    issue_wait(1, REQ_READ_SHARED, clean);
    issue_wait(2, REQ_READ_SHARED, clean);
    if (requesters[1].state_of(clean) == ST_SC && requesters[2].state_of(clean) == ST_SC) break;
    clean = late_bank0_line();
  end
  hn_report::check(requesters[1].state_of(clean) == ST_SC && requesters[2].state_of(clean) == ST_SC,
                   "setup: clean line not SC, SC");
  hn_report::note($sformatf("rebuild of 0x%0h held clean", addr_of(clean)));
  clean_value = requesters[1].data[clean];
  clean_poison = requesters[1].poison[clean];
  clear_record();
  plant_vector_double(clean);
  start_log();
  start = hn_report::cycle;
  issue_wait(3, REQ_READ_SHARED, clean ^ line_addr_t'(1 << 11));
  expect_record(2, 4, "vector word double of the clean line");
  while (hn_report::cycle - start < 3000 && holders_left(clean, 1, 2)) tick();
  run(200);
  hn_report::check(!holders_left(clean, 1, 2), "clean holders kept: no rebuild within 3,000 cycles");
  hn_report::check(memory_write_of(clean, start, -1) == 0,
                   "clean line written to memory by a rebuild after the purge");
  issue_wait(3, REQ_READ_SHARED, clean);
  hn_report::check(
      same_value(requesters[3].data[clean], requesters[3].poison[clean], clean_value, clean_poison),
      "clean line rebuilt after the purge changed");
  clear_record();
endtask

task test_rebuild_isolated_poison();
  hn_report::check(clusters == 4, "rebuild_isolated_poison runs in the small build only");
  cfg_write(12'h090, 32'h0);
  clear_record();
  poisoned_rebuild();
  clear_record();
endtask

// A cluster purged while it owned a line in UD no longer counts, so a
// rebuild with no dirty answer leaves the line alone.
task test_rebuild_after_purge();
  line_addr_t owned = late_bank0_line();
  bit seen;
  hn_report::check(clusters == 4, "rebuild_after_purge runs in the small build only");
  cfg_write(12'h090, 32'h0);
  clear_record();
  make_dirty(0, owned);
  isolate(0);
  ref_model.set_value(owned, '0, '1);
  watch_purge(0, 6000, seen);
  clean_rebuild();
  issue_wait(3, REQ_READ_SHARED, owned);
  hn_report::check(requesters[3].poison[owned] == '1, "line owned by the purged cluster not poisoned");
endtask

// The same clean rebuild after a rebuild that wrote a poisoned line.
task test_rebuild_after_poison();
  hn_report::check(clusters == 4, "rebuild_after_poison runs in the small build only");
  cfg_write(12'h090, 32'h0);
  clear_record();
  poisoned_rebuild();
  clean_rebuild();
endtask

// BROADCAST OF A READ BESIDE AN UNPURGED ISOLATED CLUSTER
// As above, but a read of the line itself finds the error first and sends the
// broadcast. Cluster 0 owned one line in UD, and clusters 1 and 2 hold the
// other in SC. Neither broadcast gets dirty data while the purge runs, so both
// reads must be delivered poisoned and the lines must stay poisoned.
// line UD at cluster 0 and line SC at clusters 1 and 2, both rebuild pending
task pending_pair(output line_addr_t owned, output line_addr_t shared);
  owned = late_bank0_line();
  make_dirty(0, owned);
  shared = late_bank0_line();
  for (int attempt = 0; attempt < 8; attempt++) begin
    issue_wait(1, REQ_READ_SHARED, shared);
    issue_wait(2, REQ_READ_SHARED, shared);
    if (requesters[1].state_of(shared) == ST_SC && requesters[2].state_of(shared) == ST_SC) break;
    shared = late_bank0_line();
  end
  hn_report::check(requesters[1].state_of(shared) == ST_SC &&
                   requesters[2].state_of(shared) == ST_SC, "setup: shared line not SC, SC");
  plant_vector_double(owned);
  plant_vector_double(shared);
endtask

task test_broadcast_isolated_poison();
  line_addr_t owned;
  line_addr_t shared;
  longint unsigned start;
  hn_report::check(clusters == 4, "broadcast_isolated_poison runs in the small build only");
  cfg_write(12'h090, 32'h0);
  clear_record();
  pending_pair(owned, shared);

  start_log();
  isolate(0);
  ref_model.set_value(owned, '0, '1);
  ref_model.set_value(shared, '0, '1);
  start = hn_report::cycle;
  run(4);
  requesters[2].issue(REQ_READ_SHARED, owned, '0);
  requesters[3].issue(REQ_READ_SHARED, shared, '0);
  wait_line(2, owned, 3000);
  wait_line(3, shared, 3000);
  hn_report::check(vif.hn_cp_purge_busy[0] === 1'b1,
                   "setup: the purge ended before both reads were served");
  hn_report::check(first_event(1, 2, requesters[0].id, int'(SNP_CLEAN_INVALID), start) != 0,
                   "broadcast did not snoop the isolated cluster");
  hn_report::check(requesters[2].poison[owned] == '1, $sformatf(
                   "line the isolated cluster owned delivered with poison %02h",
                   requesters[2].poison[owned]));
  hn_report::check(requesters[3].poison[shared] == '1, $sformatf(
                   "shared line delivered with poison %02h", requesters[3].poison[shared]));
  purge_done(6000);

  issue_wait(1, REQ_READ_SHARED, owned);
  hn_report::check(requesters[1].poison[owned] == '1, "owned line not poisoned on a later read");
  issue_wait(1, REQ_READ_SHARED, shared);
  hn_report::check(requesters[1].poison[shared] == '1, "shared line not poisoned on a later read");
  clear_record();
endtask

// Partial write enables with at least one granule fully written and one
// partly, because random enables almost never fill a whole granule.
function line_be_t granule_mix();
  line_be_t wbe = '0;
  int unsigned full = hn_rng::below(8);
  int unsigned part = (full + 1 + hn_rng::below(7)) % 8;
  for (int g = 0; g < 8; g++) begin
    logic [7:0] bytes = 8'(hn_rng::next());
    if (g == full || (g != part && hn_rng::chance(30))) bytes = '1;
    else if (bytes == '1) bytes[hn_rng::below(8)] = 1'b0;
    wbe[8*g+:8] = bytes;
  end
  if (wbe[8*part+:8] == '0) wbe[8*part] = 1'b1;
  return wbe;
endfunction

// BROADCAST OF OTHER REQUESTS BESIDE AN UNPURGED ISOLATED CLUSTER
// The case above with another request kind in place of both reads. Each line
// must be served as for an isolated owner: data delivered poisoned, and the
// line left poisoned until it is fully written. A partial write leaves every
// granule it does not fully write poisoned, and an atomic returns its target
// granule poisoned.
task test_broadcast_isolated_request(req_op_e op);
  line_addr_t lines[2];
  int requester[2] = '{2, 3};
  hn_txn txns[2];
  line_poison_t served[2];
  line_poison_t later[2];
  bit atomic = op inside {REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_STORE, REQ_ATOMIC_COMPARE};
  bit write = op inside {REQ_WRITE_UNIQUE_PTL, REQ_WRITE_UNIQUE_FULL};
  bit returns_data = !write && !(op inside {REQ_ATOMIC_STORE, REQ_CLEAN_SHARED, REQ_CLEAN_INVALID});
  longint unsigned start;
  longint unsigned ended;
  hn_report::check(clusters == 4, "broadcast_isolated tests run in the small build only");
  cfg_write(12'h090, 32'h0);
  clear_record();
  pending_pair(lines[0], lines[1]);

  start_log();
  isolate(0);
  foreach (lines[i]) ref_model.set_value(lines[i], '0, '1);
  start = hn_report::cycle;
  run(4);
  foreach (lines[i]) begin
    served[i] = '1;
    later[i] = '1;
    if (atomic) begin
      int unsigned offset = aligned_offset(op, 3);
      txns[i] = atomics.issue_atomic(requester[i], op, ATOMIC_ADD, addr_of(lines[i]) + offset, 3, 0,
                                     make_operand(op, 3, offset, 1, lines[i]));
      served[i] = '0;
      served[i][offset/8] = 1'b1;
    end else begin
      if (op == REQ_WRITE_UNIQUE_PTL) requesters[requester[i]].next_wbe = granule_mix();
      requesters[requester[i]].issue(op, lines[i], '0);
      requesters[requester[i]].next_wbe = '0;
      txns[i] = requesters[requester[i]].by_line[lines[i]];
    end
  end
  foreach (lines[i]) wait_line(requester[i], lines[i], 3000);
  hn_report::check(vif.hn_cp_purge_busy[0] === 1'b1,
                   "setup: the purge ended before both requests were served");
  hn_report::check(first_event(1, 2, requesters[0].id, int'(SNP_CLEAN_INVALID), start) != 0,
                   "broadcast did not snoop the isolated cluster");

  // what each request was given, and what later reads must see
  foreach (lines[i]) begin
    string what = $sformatf("%s %s of the %s line", requesters[requester[i]].name, op.name(),
                            i == 0 ? "owned" : "shared");
    if (returns_data)
      hn_report::check((txns[i].poison & served[i]) == served[i], $sformatf(
                       "%s delivered with poison %02h, expected %02h set", what, txns[i].poison,
                       served[i]));
    if (write)
      for (int g = 0; g < 8; g++) later[i][g] = !(&txns[i].wbe[8*g+:8]);
  end
  purge_end(0, 6000, ended);
  hn_report::check(ended != 0, "purge still busy after 6000 cycles");
  if (ended != 0) hn_report::note($sformatf("purge ended %0d cycles after the isolation", ended - start));

  foreach (lines[i]) begin
    issue_wait(1, REQ_READ_SHARED, lines[i]);
    hn_report::check(requesters[1].poison[lines[i]] == later[i], $sformatf(
                     "%s line read %02h poisoned after the purge, expected %02h",
                     i == 0 ? "owned" : "shared", requesters[1].poison[lines[i]], later[i]));
    if (write) hn_report::note($sformatf("%s line read back with poison %02h", i == 0 ? "owned" : "shared",
                                         requesters[1].poison[lines[i]]));
  end
  clear_record();
endtask

// LOST WAY OF AN ISOLATED OWNER
// Cluster 0 owns a line in UD when the tag word of its filter way takes a
// double-bit error, so the way is LOST while its vector word still names
// cluster 0. Either the error is found by a read of another line of the set
// and cluster 0 is isolated after it, or cluster 0 is isolated first and the
// read of the line finds the error. The read's broadcast gets no dirty data,
// and the line's address is gone, so the purge cannot poison it. The store is
// lost, and it must be recorded uncontainable before the line is served. The
// read may see the value before the store or poison. Once the purge has
// passed the set, reads of the set add no record.
task test_lost_way_isolated(bit isolate_first);
  line_addr_t line = late_bank0_line();
  line_addr_t other = line ^ line_addr_t'(1 << 11);  // same filter set, another tag
  line_data_t old_value;
  line_poison_t old_poison;
  logic [31:0] status;
  logic [31:0] syndrome;
  hn_report::check(clusters == 4, "lost_way tests run in the small build only");
  cfg_write(12'h090, 32'h0);
  clear_record();
  void'(ref_model.only_value(line, old_value, old_poison));
  make_dirty(0, line);
  hn_report::check(requesters[0].state_of(line) == ST_UD, "setup: line not UD at cluster 0");
  wait_idle();
  run(50);

  if (!isolate_first) begin
    flip_stored(1, filter_row(line), TagBit);
    flip_stored(1, filter_row(line), TagBit + 1);
    issue_wait(3, REQ_READ_SHARED, other);
    expect_record(2, 4, "filter tag double while the owner runs");
    isolate(0);
  end else begin
    isolate(0);
    run(4);
    flip_stored(1, filter_row(line), TagBit);
    flip_stored(1, filter_row(line), TagBit + 1);
  end

  // the store is lost: the older value or poison may be read
  ref_model.set_value(line, old_value, old_poison);
  ref_model.add_poisoned(line);
  run(4);
  begin
    longint unsigned start = hn_report::cycle;
    bit recorded = 0;
    requesters[2].issue(REQ_READ_SHARED, line, random_qos());
    while (requesters[2].busy(line) && hn_report::cycle - start < 3000) begin
      cfg_read(12'h080, status);
      if (status[0] && status[5:4] == 2'd3) recorded = 1;
    end
    hn_report::check(!requesters[2].busy(line), "read of the lost line not complete");
    hn_report::check(recorded, "loss not recorded while the read of the lost line was open");
  end
  hn_report::check(vif.hn_cp_purge_busy[0] === 1'b1,
                   "setup: the purge ended before the read was served");
  cfg_read(12'h080, status);
  cfg_read(12'h08c, syndrome);
  hn_report::check(status[0] && status[5:4] == 2'd3 && syndrome[23:16] == 8'd4 && syndrome[14],
                   $sformatf(
                   "LOST way of an isolated owner: ERR_STATUS %08h ERR_SYNDROME %08h, expected an uncontainable filter record with bit 14",
                   status, syndrome));
  hn_report::note($sformatf("line read with poison %02h after the loss",
                            requesters[2].poison[line]));
  hn_report::check(vif.hn_misc_irq.critical === 1'b1,
                   "LOST way of an isolated owner: critical interrupt low");
  purge_done(6000);

  clear_record();
  issue_wait(1, REQ_READ_SHARED, line);
  issue_wait(3, REQ_READ_SHARED, other ^ line_addr_t'(2 << 11));
  cfg_read(12'h080, status);
  hn_report::check(!status[0] || status[5:4] != 2'd3, $sformatf(
                   "reads after the purge recorded the loss again: ERR_STATUS %08h", status));
  clear_record();
endtask

// PURGE AGAINST A REQUEST'S OWN BROADCAST
// Cluster 1 holds a line of an early filter set in UD. Cluster 0 is isolated,
// and once the walk has passed that set the line's vector word takes a
// double-bit error. A read of the line by cluster 3 finds it and sends the
// broadcast itself, and cluster 1 returns the dirty line 5,000 cycles later,
// long after an idle purge would have ended.
localparam int unsigned BroadcastAnswer = 5000;

task test_purge_waits_broadcast();
  line_addr_t line = bank0_line();
  line_data_t dirty_value;
  longint unsigned start;
  longint unsigned issued;
  longint unsigned answered;
  longint unsigned proxy_asked;
  longint unsigned ended;
  int proxy_opcode;
  hn_report::check(clusters == 4, "purge_waits_broadcast runs in the small build only");
  cfg_write(12'h090, 32'h0);
  clear_record();

  line[9:4] = '0;
  make_dirty(1, line);
  hn_report::check(requesters[1].state_of(line) == ST_UD, "setup: line not UD");
  dirty_value = requesters[1].data[line];
  wait_idle();

  start_log();
  isolate(0);
  start = hn_report::cycle;
  run(400);
  hn_report::check(vif.hn_cp_purge_busy[0] === 1'b1, "setup: no purge running");
  plant_vector_double(line);
  snoop_delay(1, BroadcastAnswer);
  requesters[3].issue(REQ_READ_SHARED, line, '0);
  issued = hn_report::cycle;
  wait_until_snooped(1, line, issued);

  purge_end(0, BroadcastAnswer + 4000, ended);
  answered = snoop_answer_in(1, issued);
  proxy_asked = snoop_to(0, line, issued, proxy_opcode);
  hn_report::check(ended != 0, "purge did not end");
  hn_report::check(answered != 0 && ended > answered, $sformatf(
                   "purge ended %0d cycles after the isolation, the broadcast's last answer came at %0d",
                   ended - start, answered - start));
  hn_report::check(ended <= answered + PurgeTail, $sformatf(
                   "purge ended %0d cycles after the broadcast's last answer", ended - answered));
  hn_report::check(proxy_asked != 0 && proxy_asked < ended,
                   "isolated cluster not asked by the broadcast before the purge ended");
  hn_report::note($sformatf("purge took %0d cycles, the broadcast answered after %0d",
                            ended - start, answered - start));
  wait_line(3, line, 2000);
  hn_report::check(requesters[3].data[line] == dirty_value && requesters[3].poison[line] == '0,
                   "reader did not get the dirty line returned to the broadcast");
  snoop_delay(1, 0);
  clear_record();
endtask
