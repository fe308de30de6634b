// REBUILDS AGAINST RESERVATIONS AND THE PURGE END
// Included in hn_env. The tests run on the reduced slice of four sets and one
// filter way, where the filter injector's vector words are those of way 0.

task run_review_tests(string name, output bit known);
  known = 1;
  case (name)
    "reserved_victim_pending": test_reserved_victim_pending();
    "purge_passed_pending": test_purge_passed_pending();
    "purge_passed_broadcast": test_purge_passed_broadcast();
    default: known = 0;
  endcase
endtask

// filter injector block
localparam int unsigned InjCtrl = 12'h180;
localparam int unsigned InjDoubleCount = 12'h190;
localparam int unsigned InjLast = 12'h194;
localparam int unsigned InjWordSel = 12'h198;
localparam int unsigned MaintTxn = 63;

// HELPERS
// a line of the given set of the reduced slice, not yet used by the test
function line_addr_t reduced_line(logic [1:0] set, line_addr_t used[$]);
  line_addr_t line;
  do begin
    line = random_line();
    line[1:0] = set;
  end while (line inside {used});
  return line;
endfunction

// first snoop of the maintenance entry to requester r on a line
function longint unsigned maint_snoop(int r, line_addr_t line, longint unsigned after);
  foreach (port_log[i])
    if (port_log[i].from_slice && port_log[i].channel == 2 && port_log[i].node == requesters[r].id &&
        port_log[i].line == line && port_log[i].txn_id == MaintTxn && port_log[i].cycle >= after)
      return port_log[i].cycle;
  return 0;
endfunction

// back-invalidations (snoop TxnID bit 6) of a line since a cycle
function int unsigned back_invalidations(line_addr_t line, longint unsigned after);
  int unsigned n = 0;
  foreach (port_log[i])
    if (port_log[i].from_slice && port_log[i].channel == 2 && port_log[i].line == line &&
        port_log[i].txn_id >= 64 && port_log[i].cycle >= after)
      n++;
  return n;
endfunction

// snoops of a request's own broadcast on a line, sent to requester r
function longint unsigned entry_snoop(int r, line_addr_t line, longint unsigned after);
  foreach (port_log[i])
    if (port_log[i].from_slice && port_log[i].channel == 2 && port_log[i].node == requesters[r].id &&
        port_log[i].line == line && port_log[i].txn_id < MaintTxn &&
        port_log[i].opcode == int'(SNP_CLEAN_INVALID) && port_log[i].cycle >= after)
      return port_log[i].cycle;
  return 0;
endfunction

task wait_maint_snoop(int r, line_addr_t line, longint unsigned after, int unsigned limit,
                      output longint unsigned cycle);
  longint unsigned start = hn_report::cycle;
  cycle = maint_snoop(r, line, after);
  while (cycle == 0 && hn_report::cycle - start < limit) begin
    tick();
    cycle = maint_snoop(r, line, after);
  end
endtask

// Double-bit errors in vector words, on every filter read until the count
// moves. Only the passes of the moment read the filter.
task vector_doubles_on();
  cfg_write(InjWordSel, 32'd2);
  cfg_write(InjCtrl, 32'h0000_0002);
endtask

task vector_doubles_off();
  cfg_write(InjCtrl, 32'h0);
endtask

task wait_double(logic [31:0] previous, int unsigned limit, output logic [31:0] count);
  longint unsigned start = hn_report::cycle;
  cfg_read(InjDoubleCount, count);
  while (count == previous && hn_report::cycle - start < limit) cfg_read(InjDoubleCount, count);
endtask

task expect_vector_double(string what);
  logic [31:0] status;
  logic [31:0] syndrome;
  logic [31:0] last;
  cfg_read(12'h080, status);
  cfg_read(12'h08c, syndrome);
  cfg_read(InjLast, last);
  hn_report::check(status[0] && status[5:4] == 2'd2 && syndrome[23:16] == 8'd4 && syndrome[12] &&
                   syndrome[13] && syndrome[11:8] == 4'd0, $sformatf(
                   "%s: ERR_STATUS %08h ERR_SYNDROME %08h, expected a vector double of way 0", what,
                   status, syndrome));
  hn_report::check(last[31] && last[8] && last[4:0] == 5'd16, $sformatf(
                   "%s: INJ_LAST %08h, expected a double in the vector word of way 0", what, last));
  clear_record();
endtask

// RESERVED VICTIM TURNS PENDING
// Entry E (ReadShared of X) misses the one way of its set, finds the victim V
// busy and reserves it. V's vector word fails while V's request only waits for
// its CompAck, and the maintenance entry is kept on the rebuild of W (another
// set, whose holder answers late), so it takes V only after V's request has
// retired. A pending way is never a victim, so the rebuild of V must free the
// way for E. E, a ReadOnce of V sent after that and the read of W's set must
// complete.
localparam int unsigned LateRebuildAnswer = 2500;
localparam int unsigned AckHold = 800;
localparam int unsigned ReviewBound = 6000;  // from the first error to the last completion
localparam int unsigned InjectWindow = 40;
localparam int unsigned RebuildSettle = 100;

task test_reserved_victim_pending();
  line_addr_t used[$];
  line_addr_t v;
  line_addr_t x;
  line_addr_t w;
  line_addr_t w_other;
  logic [31:0] doubles;
  logic [31:0] count;
  longint unsigned start;
  longint unsigned e_sent;
  longint unsigned ack_seen = 0;
  longint unsigned snooped;
  int io = clusters;

  hn_report::check(clusters == 4 && sf_ways == 1,
                   "reserved_victim_pending runs on the reduced slice of one filter way");
  v = reduced_line(2'd0, used);
  used.push_back(v);
  x = reduced_line(2'd0, used);
  used.push_back(x);
  w = reduced_line(2'd1, used);
  used.push_back(w);
  w_other = reduced_line(2'd1, used);
  cfg_write(12'h090, 32'h0);
  clear_record();

  // W at cluster 0 and V at cluster 1, each the one line of its set
  issue_wait(0, REQ_READ_SHARED, w);
  issue_wait(1, REQ_READ_SHARED, v);
  hn_report::check(requesters[0].state_of(w) != ST_I && requesters[1].state_of(v) != ST_I,
                   "setup: W or V not held");
  wait_idle();
  run(50);

  // the rebuild of W holds the maintenance entry until cluster 0 answers
  start_log();
  start = hn_report::cycle;
  cfg_read(InjDoubleCount, doubles);
  snoop_delay(0, LateRebuildAnswer);
  vector_doubles_on();
  requesters[3].issue(REQ_READ_SHARED, w_other, '0);
  wait_double(doubles, 200, count);
  vector_doubles_off();
  hn_report::check(count > doubles, "no vector double injected on the read of W's set");
  doubles = count;
  wait_maint_snoop(0, w, start, 300, snooped);
  hn_report::check(snooped != 0, "setup: no rebuild of W by the maintenance entry");
  expect_vector_double("W");
  snoop_delay(0, 0);

  // V's request completes but holds its CompAck, and E finds V busy
  requesters[2].ack_delay = AckHold;
  requesters[2].issue(REQ_READ_SHARED, v, '0);
  wait_line(2, v, 300);
  requesters[3].issue(REQ_READ_SHARED, x, '0);
  e_sent = hn_report::cycle;
  run(100);
  hn_report::check(requesters[3].busy(x) && back_invalidations(v, start) == 0 &&
                   first_event(0, 1, requesters[2].id, int'(RSP_COMP_ACK), e_sent) == 0,
                   "setup: E did not wait on V while V's request was active");

  // V's vector word fails on E's next lookup. The read of W's set replays
  // as well, so the injector stays on for several passes of E.
  vector_doubles_on();
  run(InjectWindow);
  vector_doubles_off();
  cfg_read(InjDoubleCount, count);
  hn_report::check(count >= doubles + 2, $sformatf("%0d vector doubles injected while E waits",
                                                   count - doubles));
  expect_vector_double("V");
  hn_report::check(first_event(0, 1, requesters[2].id, int'(RSP_COMP_ACK), e_sent) == 0,
                   "setup: V's request retired before its vector word failed");

  // V's request retires, then a later request of V arrives
  while (ack_seen == 0 && hn_report::cycle - e_sent < AckHold + 500) begin
    tick();
    ack_seen = first_event(0, 1, requesters[2].id, int'(RSP_COMP_ACK), e_sent);
  end
  requesters[2].ack_delay = 0;
  hn_report::check(ack_seen != 0, "setup: V's CompAck never reached the slice");
  hn_report::check(maint_snoop(0, v, start) == 0,
                   "setup: the maintenance entry reached V before V's request retired");

  // The later request comes once cluster 0 has answered the rebuild of W, so
  // the maintenance entry has taken V first.
  while (snoop_answer_in(0, snooped) == 0 && hn_report::cycle - start < LateRebuildAnswer + 500)
    tick();
  hn_report::check(snoop_answer_in(0, snooped) != 0, "setup: cluster 0 never answered the rebuild of W");
  run(RebuildSettle);
  requesters[io].issue(REQ_READ_ONCE, v, '0);

  // every request completes within the bound
  request_timeout = ReviewBound;
  wait_line(3, x, ReviewBound - (hn_report::cycle - start));
  wait_line(io, v, 1000);
  wait_line(3, w_other, 1000);
  hn_report::check(hn_report::cycle - start <= ReviewBound, $sformatf(
                   "requests completed %0d cycles after the first error, bound %0d",
                   hn_report::cycle - start, ReviewBound));
  hn_report::check(back_invalidations(v, start) == 0, "pending V was back-invalidated as a victim");
  for (int r = 0; r < clusters; r++)
    hn_report::check(maint_snoop(r, v, start) != 0 || entry_snoop(r, v, start) != 0,
                     $sformatf("V not rebuilt: no SnpCleanInvalid of V to %s", requesters[r].name));
  for (int r = 1; r <= 2; r++)
    hn_report::check(requesters[r].state_of(v) == ST_I, $sformatf(
                     "%s keeps V in %s after the rebuild", requesters[r].name,
                     state_name(requesters[r].state_of(v))));
  if (!requesters[3].busy(x))
    hn_report::note($sformatf("E completed %0d cycles after it was sent", hn_report::cycle - e_sent));
  request_timeout = 20000;
  if (requesters[1].state_of(v) == ST_I) issue_wait(1, REQ_READ_SHARED, v);
  final_sweep(used);
endtask

// PURGE PASSES A PENDING WAY
// Cluster 0 holds A, B and C in UD in sets 0, 1 and 2. Reads of other lines of
// sets 0 and 1 find A and B pending, so the maintenance entry takes A and the
// next lookup keeps the line waiting for a rebuild. Cluster 0 is isolated before
// it answers, and the purge walk finds C's vector word failing in the same
// injection. A and B are rebuilt poisoned. C must read poisoned, because
// cluster 0 owned it dirty and its purge could not clear it.
localparam int unsigned IsolatedAnswer = 400;

task test_purge_passed_pending();
  line_addr_t used[$];
  line_addr_t a;
  line_addr_t b;
  line_addr_t c;
  line_addr_t a_other;
  line_addr_t b_other;
  logic [31:0] doubles;
  logic [31:0] count;
  longint unsigned start;
  longint unsigned snooped;
  longint unsigned ended;
  longint unsigned read_sent;

  hn_report::check(clusters == 4 && sf_ways == 1,
                   "purge_passed_pending runs on the reduced slice of one filter way");
  a = reduced_line(2'd0, used);
  used.push_back(a);
  b = reduced_line(2'd1, used);
  used.push_back(b);
  c = reduced_line(2'd2, used);
  used.push_back(c);
  a_other = reduced_line(2'd0, used);
  b_other = reduced_line(2'd1, used);
  cfg_write(12'h090, 32'h0);
  clear_record();
  foreach (used[i]) begin
    make_dirty(0, used[i]);
    hn_report::check(requesters[0].state_of(used[i]) == ST_UD, "setup: line not UD at cluster 0");
  end
  wait_idle();
  run(50);

  // A and B found pending by reads of their sets
  start_log();
  cfg_read(InjDoubleCount, doubles);
  snoop_delay(0, IsolatedAnswer);
  vector_doubles_on();
  requesters[1].issue(REQ_READ_SHARED, a_other, '0);
  wait_maint_snoop(1, a, 0, 300, snooped);
  hn_report::check(snooped != 0, "setup: no rebuild of A by the maintenance entry");
  requesters[1].issue(REQ_READ_SHARED, b_other, '0);
  run(20);

  // the purge walk reads every set with the injector still on
  isolate(0);
  foreach (used[i]) ref_model.set_value(used[i], '0, '1);
  start = hn_report::cycle;
  run(2 * InjectWindow);
  vector_doubles_off();
  cfg_read(InjDoubleCount, count);
  hn_report::check(count >= doubles + 3, $sformatf("%0d vector doubles injected, 3 or more needed",
                                                   count - doubles));
  hn_report::check(vif.hn_cp_purge_busy[0] === 1'b1, "setup: no purge running for cluster 0");
  hn_report::check(maint_snoop(0, a, 0) != 0 && requesters[1].busy(b_other),
                   "setup: the rebuild of A or the read of B's set is not running");
  expect_vector_double("A, B and C");

  wait_line(1, a_other, 4000);
  wait_line(1, b_other, 4000);
  purge_end(0, 6000, ended);
  hn_report::check(ended != 0, "purge still busy 6,000 cycles after the reads");
  hn_report::check(memory_write_of(a, start, MaintTxn) != 0 &&
                   memory_write_of(b, start, MaintTxn) != 0,
                   "setup: A and B not rebuilt poisoned by the maintenance entry");
  snoop_delay(0, 0);
  hn_report::note($sformatf("purge ended %0d cycles after the isolation", ended - start));

  // the read of C after the purge
  run(20);
  requesters[2].issue(REQ_READ_SHARED, c, '0);
  read_sent = hn_report::cycle;
  wait_line(2, c, 2000);
  hn_report::check(maint_snoop(1, c, start) != 0 || entry_snoop(1, c, read_sent) != 0,
                   "setup: C's way was never pending (no rebuild and no broadcast of C)");
  if (maint_snoop(1, c, start) != 0)
    hn_report::note($sformatf("C rebuilt by the maintenance entry %0d cycles after the isolation",
                              maint_snoop(1, c, start) - start));
  else
    hn_report::note("C's pending way reached first by the read");
  hn_report::check(requesters[2].poison[c] == '1, $sformatf(
                   "C delivered with poison %02h, expected every granule poisoned",
                   requesters[2].poison[c]));
  issue_wait(3, REQ_READ_SHARED, c);
  hn_report::check(requesters[3].poison[c] == '1, "C not poisoned on a later read");
endtask

// READ FIRST ON A PENDING WAY AFTER THE WALK
// As above, but the read of C is sent as soon as the walk has made C's way
// pending, while the maintenance entry still rebuilds A and B waits in the
// rebuild register. The read then reaches C's pending way before any rebuild
// of C, and cluster 3 answers its broadcast late. Cluster 0 owned C dirty, so
// C must be delivered poisoned, and the purge may not end before the read.
localparam int unsigned LateBroadcastAnswer = 1500;

task test_purge_passed_broadcast();
  line_addr_t used[$];
  line_addr_t a;
  line_addr_t b;
  line_addr_t c;
  line_addr_t a_other;
  line_addr_t b_other;
  logic [31:0] doubles;
  logic [31:0] count;
  longint unsigned start;
  longint unsigned snooped;
  longint unsigned read_sent;
  longint unsigned broadcast;
  longint unsigned answered;
  longint unsigned acked;
  longint unsigned ended = 0;

  hn_report::check(clusters == 4 && sf_ways == 1,
                   "purge_passed_broadcast runs on the reduced slice of one filter way");
  a = reduced_line(2'd0, used);
  used.push_back(a);
  b = reduced_line(2'd1, used);
  used.push_back(b);
  c = reduced_line(2'd2, used);
  used.push_back(c);
  a_other = reduced_line(2'd0, used);
  b_other = reduced_line(2'd1, used);
  cfg_write(12'h090, 32'h0);
  clear_record();
  foreach (used[i]) begin
    make_dirty(0, used[i]);
    hn_report::check(requesters[0].state_of(used[i]) == ST_UD, "setup: line not UD at cluster 0");
  end
  wait_idle();
  run(50);

  // A taken by the maintenance entry, B kept for the next rebuild
  start_log();
  cfg_read(InjDoubleCount, doubles);
  snoop_delay(0, IsolatedAnswer);
  vector_doubles_on();
  requesters[1].issue(REQ_READ_SHARED, a_other, '0);
  wait_maint_snoop(1, a, 0, 300, snooped);
  hn_report::check(snooped != 0, "setup: no rebuild of A by the maintenance entry");
  requesters[1].issue(REQ_READ_SHARED, b_other, '0);
  run(20);

  // the walk makes C pending, and the read of C follows at once
  isolate(0);
  foreach (used[i]) ref_model.set_value(used[i], '0, '1);
  start = hn_report::cycle;
  run(InjectWindow);
  vector_doubles_off();
  cfg_read(InjDoubleCount, count);
  hn_report::check(count >= doubles + 3, $sformatf("%0d vector doubles injected, 3 or more needed",
                                                   count - doubles));
  expect_vector_double("A, B and C");
  hn_report::check(vif.hn_cp_purge_busy[0] === 1'b1, "setup: no purge running for cluster 0");

  // Cluster 3 answers snoops in arrival order, so the delay is lifted once
  // it has the broadcast of C, and only that snoop waits.
  snoop_delay(3, LateBroadcastAnswer);
  requesters[2].issue(REQ_READ_SHARED, c, '0);
  read_sent = hn_report::cycle;
  wait_until_snooped(3, c, read_sent, 500);
  snoop_delay(3, 0);
  broadcast = entry_snoop(1, c, read_sent);
  hn_report::check(broadcast != 0 && maint_snoop(1, c, start) == 0,
                   "setup: the read of C did not reach C's pending way before its rebuild");
  hn_report::check(maint_snoop(1, b, start) == 0 || maint_snoop(1, b, start) > broadcast,
                   "setup: B's rebuild started before the read of C met its pending way");

  // the read of C waits for cluster 3 while A and B are rebuilt
  request_timeout = ReviewBound;
  acked = 0;
  while (acked == 0 && hn_report::cycle - read_sent < LateBroadcastAnswer + 2000) begin
    if (ended == 0 && vif.hn_cp_purge_busy[0] === 1'b0) ended = hn_report::cycle;
    acked = first_event(0, 1, requesters[2].id, int'(RSP_COMP_ACK), read_sent);
    if (acked == 0) tick();
  end
  wait_line(2, c, 1);
  hn_report::check(acked != 0, "no CompAck of the read of C");
  answered = snoop_answer_in(3, broadcast);
  hn_report::check(answered != 0, "cluster 3 never answered the broadcast of C");
  hn_report::check(requesters[2].poison[c] == '1, $sformatf(
                   "C delivered with poison %02h, expected every granule poisoned",
                   requesters[2].poison[c]));
  hn_report::check(ended == 0 || ended >= acked, $sformatf(
                   "purge ended %0d cycles after the isolation, before the read of C completed",
                   ended - start));
  if (ended == 0) purge_end(0, ReviewBound, ended);
  hn_report::check(ended != 0, "purge still busy after the read of C");
  wait_line(1, a_other, 1000);
  wait_line(1, b_other, 1000);
  hn_report::check(memory_write_of(a, start, MaintTxn) != 0 &&
                   memory_write_of(b, start, MaintTxn) != 0,
                   "A and B not rebuilt poisoned by the maintenance entry");
  for (int r = 0; r < clusters; r++)
    hn_report::check(maint_snoop(r, c, start) == 0, $sformatf(
                     "C rebuilt by the maintenance entry after the read had served it (%s)",
                     requesters[r].name));
  hn_report::note($sformatf(
                  "broadcast of C answered %0d cycles and the purge ended %0d cycles after the isolation",
                  answered - start, ended - start));
  snoop_delay(0, 0);
  request_timeout = 20000;

  // a later read of C
  issue_wait(1, REQ_READ_SHARED, c);
  hn_report::check(requesters[1].poison[c] == '1, "C not poisoned on a later read");
endtask
