// SLICE ERROR AND RECOVERY TESTS
// Included in hn_env: cache tag doubles on dirty lines, the purge of a set that
// stays busy, the filter rebuild by the maintenance entry, and CleanUnique from
// a held copy on a LOST or rebuild-pending way.

task run_ras_tests(string name, output bit known);
  known = 1;
  case (name)
    "tag_dirty_flip": test_tag_dirty_flip();
    "purge_busy_set": test_purge_busy_set();
    "vector_rebuild": test_vector_rebuild();
    "broadcast_clean_unique": test_broadcast_clean_unique();
    "broadcast_atomic": test_broadcast_atomic();
    "error_syndromes": test_error_syndromes();
    "filter_injector_words": test_filter_injector_words();
    "error_sources": test_error_sources();
    default: known = 0;
  endcase
endtask

// stored word of a small-build cache tag: valid, dirty, 33 tag bits, then the
// two more copies of the dirty bit
localparam int unsigned TagDirtyBit = 1;
localparam int unsigned TagDirtyCopy = 35;

task clear_record();
  cfg_write(12'h080, 32'h1);
  run(4);
endtask

// CACHE TAG DOUBLES
// Each case flips two stored bits of way 0 of a cache tag row and looks the
// row up through another line of its set, so the line itself is not read
// again. A line written back dirty must be reported uncontainable whichever
// bits flip, the dirty bit among them. A clean line is contained unless the
// flips could have come from a dirty one.
task tag_double_case(line_addr_t line, bit dirty, int unsigned first, int unsigned second, int cls,
                     string what);
  if (dirty) begin
    make_dirty(1, line);
    issue_wait(1, REQ_WRITE_BACK_FULL, line);
  end else begin
    warm_line(1, line);
  end
  run(50);
  flip_stored(0, tag_row(line), first);
  flip_stored(0, tag_row(line), second);
  issue_wait(2, REQ_READ_SHARED, line ^ line_addr_t'(1 << 9));
  expect_irq(0, cls == 2, cls == 3, what);
  expect_record(cls, 3, what);
  clear_record();
endtask

task test_tag_dirty_flip();
  hn_report::check(clusters == 4, "tag_dirty_flip runs in the small build only");
  cfg_write(12'h090, 32'h0);
  cfg_write(12'h094, 32'h0);
  clear_record();
  ref_model.poison_may_grow = 1;

  tag_double_case(bank0_line(), 1, TagDirtyBit, TagBit, 3, "dirty line, dirty bit and a tag bit");
  tag_double_case(bank0_line(), 1, TagDirtyBit, TagDirtyCopy, 3, "dirty line, two dirty copies");
  tag_double_case(bank0_line(), 1, TagBit, TagBit + 1, 3, "dirty line, two tag bits");
  tag_double_case(bank0_line(), 1, TagDirtyCopy, TagBit, 3,
                  "dirty line, a dirty copy and a tag bit");
  tag_double_case(bank0_line(), 0, TagBit, TagBit + 1, 2, "clean line, two tag bits");
  tag_double_case(bank0_line(), 0, TagDirtyBit, TagBit, 2, "clean line, dirty bit and a tag bit");
  tag_double_case(bank0_line(), 0, TagDirtyCopy + 1, TagBit, 2,
                  "clean line, a dirty copy and a tag bit");
  tag_double_case(bank0_line(), 0, TagDirtyBit, TagDirtyCopy, 3, "clean line, two dirty copies");
  expect_ce(0, "tag doubles only");
endtask

// PURGE OF A SET THAT STAYS BUSY
// Three clusters keep reading and evicting lines of the purged cluster's
// filter set until the purge has ended, so the walk always finds it busy. The
// purge must end while the traffic still runs.
task test_purge_busy_set();
  line_addr_t lines[$];
  line_addr_t traffic[$];
  line_addr_t owned;
  line_addr_t shared;
  line_data_t shared_value;
  line_poison_t shared_poison;
  bit seen = 0;
  longint unsigned start;
  longint unsigned purge_end = 0;
  int unsigned issued = 0;
  set_lines(12, lines);
  foreach (lines[i]) lines[i][10:0] = 11'h010;
  owned  = lines[0];
  shared = lines[1];
  for (int i = 2; i < 12; i++) traffic.push_back(lines[i]);
  make_dirty(0, owned);
  share_line(0, 1, shared);
  shared_value  = requesters[1].data[shared];
  shared_poison = requesters[1].poison[shared];
  // the forward of the shared line must be answered before the isolation
  wait_idle();
  run(50);
  mem.read_latency_min = 100;
  mem.read_latency_max = 200;

  isolate(0);
  ref_model.set_value(owned, '0, '1);
  start = hn_report::cycle;
  while (hn_report::cycle - start < 60000) begin
    for (int r = 1; r < clusters; r++) begin
      line_addr_t line = traffic[hn_rng::below(traffic.size())];
      if (!requesters[r].busy(line) && requesters[r].outstanding() < 6) begin
        if (requesters[r].state_of(line) == ST_I) requesters[r].issue(REQ_READ_SHARED, line, '0);
        else if (requesters[r].state_of(line) inside {ST_SC, ST_UC})
          requesters[r].issue(REQ_EVICT, line, '0);
        issued++;
      end
    end
    if (vif.hn_cp_purge_busy[0] === 1'b1) seen = 1;
    if (seen && vif.hn_cp_purge_busy[0] === 1'b0 && purge_end == 0) purge_end = hn_report::cycle;
    // a little traffic after the purge shows it ended under load
    if (purge_end != 0 && hn_report::cycle - purge_end > 200) break;
    tick();
  end
  hn_report::check(seen, "no purge for the isolated cluster");
  hn_report::check(purge_end != 0, "purge of a busy set did not end in 60,000 cycles of traffic");
  if (purge_end != 0)
    hn_report::note($sformatf(
                    "purge took %0d cycles with the set busy throughout, %0d requests",
                    purge_end - start,
                    issued
                    ));
  wait_idle();
  mem.read_latency_min = 5;
  mem.read_latency_max = 20;

  issue_wait(2, REQ_READ_SHARED, owned);
  hn_report::check(requesters[2].poison[owned] == '1,
                   "line held UD by the isolated cluster not poisoned");
  issue_wait(2, REQ_READ_SHARED, shared);
  hn_report::check(
      same_value(
      requesters[2].data[shared], requesters[2].poison[shared], shared_value, shared_poison),
      "line shared with the isolated cluster changed");
  final_sweep(traffic);
endtask

// FILTER VECTOR REBUILD
function bit holders_left(line_addr_t line, int first, int last);
  for (int r = first; r <= last; r++) if (requesters[r].state_of(line) != ST_I) return 1;
  return 0;
endfunction

// SD at cluster 1 and SC at clusters 2 and 3. An owner may pass the dirty line
// home on a forward, so lines are tried until one stays SD.
task sd_sc_sc(inout line_addr_t line);
  for (int attempt = 0; attempt < 8; attempt++) begin
    make_dirty(1, line);
    issue_wait(2, REQ_READ_SHARED, line);
    issue_wait(3, REQ_READ_SHARED, line);
    if (requesters[1].state_of(line) == ST_SD) break;
    line = bank0_line();
  end
  hn_report::check(requesters[1].state_of(line) == ST_SD && requesters[2].state_of(line
                   ) == ST_SC && requesters[3].state_of(line) == ST_SC, "setup: not SD, SC, SC");
endtask

// SC at clusters 1 and 2. A forward may leave the first reader in I, so lines
// are tried until both keep SC.
task sc_sc(inout line_addr_t line);
  for (int attempt = 0; attempt < 8; attempt++) begin
    issue_wait(1, REQ_READ_SHARED, line);
    issue_wait(2, REQ_READ_SHARED, line);
    if (requesters[1].state_of(line) == ST_SC && requesters[2].state_of(line) == ST_SC) break;
    line = bank0_line();
  end
  hn_report::check(requesters[1].state_of(line) == ST_SC && requesters[2].state_of(line) == ST_SC,
                   "setup: not SC, SC");
endtask

// A line is SD at one cluster and SC at two others when its vector word takes
// a double-bit error, found by a read of another line of its filter set. The
// maintenance entry must snoop every cluster, keep the dirty data in the
// system cache and free the way, and the line must then read its dirty value
// without a memory read.
task test_vector_rebuild();
  line_addr_t w = bank0_line();
  line_addr_t other = w ^ line_addr_t'(1 << 11);
  line_data_t dirty_value;
  line_data_t memory_value;
  line_poison_t memory_poison;
  logic [31:0] status;
  logic [31:0] syndrome;
  bit stored;
  longint unsigned start;
  int unsigned memory_reads = 0;
  hn_report::check(clusters == 4, "vector_rebuild runs in the small build only");
  cfg_write(12'h090, 32'h0);
  clear_record();

  sd_sc_sc(w);
  other = w ^ line_addr_t'(1 << 11);
  dirty_value = requesters[1].data[w];

  flip_stored(3, filter_row(w), VecBase + 1);
  flip_stored(3, filter_row(w), VecBase + 2);
  start_log();
  requesters[0].issue(REQ_READ_SHARED, other, '0);
  // a read of the line itself arrives while the rebuild holds it
  run(20);
  requesters[clusters].issue(REQ_READ_ONCE, w, '0);
  wait_line(0, other);
  wait_line(clusters, w);
  start = hn_report::cycle;
  while (hn_report::cycle - start < 3000 && holders_left(w, 1, 3)) tick();
  run(200);

  // record
  cfg_read(12'h080, status);
  cfg_read(12'h08c, syndrome);
  hn_report::check(
      status[0] && status[5:4] == 2'd2 && syndrome[23:16] == 8'd4 && syndrome[12] && syndrome[13],
      $sformatf(
      "record ERR_STATUS %08h ERR_SYNDROME %08h, expected an uncorrected filter vector double",
      status,
      syndrome
      ));
  expect_irq(0, 1, 0, "filter vector double");
  clear_record();
  expect_ce(0, "a filter vector double");

  // every cluster snooped by the maintenance entry, every copy gone
  for (int r = 0; r < clusters; r++) begin
    hn_report::check(first_event(
                     1, 2, requesters[r].id, int'(SNP_CLEAN_INVALID), 0, tracker_entries - 1) != 0,
                     $sformatf("no SnpCleanInvalid of the rebuild to %s", requesters[r].name));
  end
  for (int r = 1; r < clusters; r++) begin
    hn_report::check(
        requesters[r].state_of(w) == ST_I, $sformatf(
        "%s keeps %s after the rebuild", requesters[r].name, state_name(requesters[r].state_of(w))
        ));
  end

  // the way is free, and the dirty data is in the cache, not in memory
  stored_bit(1, filter_row(w), 0, stored);
  hn_report::check(!stored, "filter way still valid after the rebuild");
  stored_bit(1, filter_row(w), 2, stored);
  hn_report::check(!stored, "filter way still waits for a rebuild");
  mem.value_of(w, memory_value, memory_poison);
  hn_report::check(memory_value != dirty_value, "dirty data went to memory, not to the cache");
  issue_wait(0, REQ_READ_SHARED, w);
  hn_report::check(requesters[0].data[w] == dirty_value && requesters[0].poison[w] == '0,
                   "line does not read its dirty value after the rebuild");
  foreach (port_log[i])
    if (port_log[i].from_slice && port_log[i].channel == 0 && port_log[i].line == w &&
      port_log[i].opcode == int'(REQ_READ_NO_SNP))
      memory_reads++;
  // the reference model has checked the value the read returned
  hn_report::check(first_event(1, 3, requesters[clusters].id, int'(DAT_COMP_DATA), 0) > first_event(
                   1, 2, requesters[clusters-1].id, int'(SNP_CLEAN_INVALID), 0, tracker_entries - 1
                   ), "read of the line was served before the rebuild snooped every cluster");
  hn_report::check(memory_reads == 0, $sformatf("%0d memory reads of the rebuilt line", memory_reads
                   ));
  hn_report::check(count_snoops(0) >= clusters, "too few snoops");

  // A read of the line itself finds the error first. Its broadcast gets the
  // dirty data, the pending way becomes its entry, and the maintenance entry
  // finds nothing left to do.
  w = bank0_line();
  sd_sc_sc(w);
  dirty_value = requesters[1].data[w];
  flip_stored(3, filter_row(w), VecBase + 1);
  flip_stored(3, filter_row(w), VecBase + 2);
  start_log();
  issue_wait(0, REQ_READ_SHARED, w);
  run(300);
  hn_report::check(requesters[0].data[w] == dirty_value,
                   "reader of the line did not get its dirty value");
  for (int r = 1; r < clusters; r++) begin
    hn_report::check(
        requesters[r].state_of(w) == ST_I, $sformatf(
        "%s keeps %s after the broadcast", requesters[r].name, state_name(requesters[r].state_of(w))
        ));
  end
  for (int r = 0; r < clusters; r++) begin
    hn_report::check(
        first_event(1, 2, requesters[r].id, int'(SNP_CLEAN_INVALID), 0, tracker_entries - 1) == 0,
        $sformatf("maintenance entry snooped %s for a line already rebuilt", requesters[r].name));
  end
  stored_bit(1, filter_row(w), 0, stored);
  hn_report::check(stored, "way of the reader not valid");
  stored_bit(1, filter_row(w), 2, stored);
  hn_report::check(!stored, "way of the reader still waits for a rebuild");
  clear_record();

  // the rebuilt entry names the reader, so a unique request snoops it
  issue_wait(2, REQ_READ_UNIQUE, w);
  hn_report::check(requesters[0].state_of(w) == ST_I && requesters[2].data[w] == dirty_value,
                   "rebuilt entry lost the reader");

  // Clean holders only. The rebuild invalidates them and frees the way, where
  // a LOST way would have stayed until software released it.
  w = bank0_line();
  sc_sc(w);
  other = w ^ line_addr_t'(1 << 11);
  flip_stored(3, filter_row(w), VecBase + 1);
  flip_stored(3, filter_row(w), VecBase + 2);
  start_log();
  issue_wait(3, REQ_READ_SHARED, other);
  start = hn_report::cycle;
  while (hn_report::cycle - start < 3000 && holders_left(w, 1, 2)) tick();
  run(200);
  hn_report::check(!holders_left(w, 1, 2), "clean holders kept after the rebuild");
  stored_bit(1, filter_row(w), 0, stored);
  hn_report::check(!stored, "filter way of clean holders still valid after the rebuild");
  clear_record();
  start_log();
  issue_wait(0, REQ_READ_SHARED, other ^ line_addr_t'(2 << 11));
  hn_report::check(count_snoops(0) == 0, "a miss in the rebuilt set still sent snoops");
  issue_wait(0, REQ_READ_SHARED, w);
endtask

// CLEANUNIQUE FROM A HELD COPY ON A LOST OR PENDING WAY
// The requester holds the line in SD or SC when its CleanUnique finds the
// line's filter way waiting for a rebuild, or misses a set whose way of the
// line became LOST. The broadcast must snoop the requester too, so that its
// dirty data comes back and it is in I when CompData UC arrives. The
// reference model checks the CompData value, and the line must then hold the
// newest value at the requester alone.
task broadcast_case(bit lost, bit dirty, int r, string what);
  line_addr_t w = bank0_line();
  line_data_t newest;
  line_poison_t newest_poison;
  line_data_t known;
  line_poison_t known_poison;
  line_data_t stored_value;
  longint unsigned start;

  if (dirty) sd_sc_sc(w);
  else sc_sc(w);
  hn_report::check(ref_model.only_value(w, newest, newest_poison), {
                   what, ": setup leaves more than one value"});
  if (dirty) hn_report::check(newest == requesters[1].data[w], {what, ": setup value not SD"});

  // the error, found by another line of the set or by the CleanUnique itself
  if (lost) begin
    flip_stored(1, filter_row(w), TagBit);
    flip_stored(1, filter_row(w), TagBit + 1);
    issue_wait(0, REQ_READ_SHARED, w ^ line_addr_t'(1 << 11));
  end else begin
    flip_stored(3, filter_row(w), VecBase + 1);
    flip_stored(3, filter_row(w), VecBase + 2);
  end
  start_log();
  start = hn_report::cycle;
  issue_wait(r, REQ_CLEAN_UNIQUE, w);
  run(200);

  // the requester alone holds the newest value
  hn_report::check(first_event(1, 2, requesters[r].id, int'(SNP_CLEAN_INVALID), start) != 0, {
                   what, ": requester not snooped by the broadcast"});
  for (int q = 0; q < clusters; q++)
    hn_report::check(
        first_event(1, 2, requesters[q].id, int'(SNP_CLEAN_INVALID), start, tracker_entries - 1
        ) == 0, $sformatf(
        "%s: maintenance entry snooped %s before the CleanUnique", what, requesters[q].name));
  hn_report::check(requesters[r].state_of(w) == ST_UC, $sformatf(
                   "%s: requester ends %s, not UC", what, state_name(requesters[r].state_of(w))));
  hn_report::check(requesters[r].data[w] == newest && requesters[r].poison[w] == newest_poison, {
                   what, ": requester does not hold the newest value"});
  for (int q = 0; q < clusters; q++)
    if (q != r)
      hn_report::check(
          requesters[q].state_of(w) == ST_I, $sformatf(
          "%s: %s keeps %s", what, requesters[q].name, state_name(requesters[q].state_of(w))));
  hn_report::check(ref_model.only_value(w, known, known_poison
                   ) && known == newest && known_poison == newest_poison, {
                   what, ": reference model lost the value"});
  expect_record(2, 4, what);

  // a store at the requester reaches the next reader
  requesters[r].store(w);
  stored_value = requesters[r].data[w];
  issue_wait(3 - r, REQ_READ_SHARED, w);
  hn_report::check(requesters[3-r].data[w] == stored_value, {
                   what, ": store after the CleanUnique not read back"});
endtask

task test_broadcast_clean_unique();
  hn_report::check(clusters == 4, "broadcast_clean_unique runs in the small build only");
  clear_record();

  broadcast_case(0, 1, 1, "pending way, requester SD");
  broadcast_case(0, 1, 2, "pending way, requester SC, owner SD");
  broadcast_case(0, 0, 1, "pending way, requester SC, clean line");
  broadcast_case(1, 1, 1, "LOST way, requester SD");
  broadcast_case(1, 1, 2, "LOST way, requester SC, owner SD");
  broadcast_case(1, 0, 1, "LOST way, requester SC, clean line");
endtask

// ATOMICS ON A LOST OR PENDING WAY
// An atomic finds its line's filter way waiting for a rebuild, or misses a set
// whose way of the line became LOST, while a cluster may hold the line dirty.
// It must send SnpCleanInvalid to every cluster, its requester too, and run
// the ALU once every answer is in, so the old value comes from the dirty copy.
// The atomic model checks the old and new values, and no cluster may hold the
// line afterwards. A pending way that found no dirty copy is rebuilt by the
// maintenance entry after the atomic, and one that did is freed. The holders are SC
// at clusters 1 and 2 (holding 0), SD at 1 with SC at 2 and 3 (holding 1), or
// UD at 1 alone (holding 2), whose value the system cache has never seen.
task broadcast_atomic_case(bit lost, int holding, int r, req_op_e op, atomic_op_e atomic_op,
                           string what);
  line_addr_t w = bank0_line();
  line_data_t newest;
  line_poison_t newest_poison;
  int unsigned size = (op == REQ_ATOMIC_COMPARE) ? 4 : 3;
  int unsigned offset;
  longint unsigned start;
  longint unsigned done_cycle;
  hn_ext_txn txn;

  case (holding)
    0: sc_sc(w);
    1: sd_sc_sc(w);
    default: begin
      // every granule new, so no old value can be taken from the system cache
      make_dirty(1, w);
      requesters[1].store_value(w, hn_rng::data(), '0);
    end
  endcase
  hn_report::check(ref_model.only_value(w, newest, newest_poison), {
                   what, ": setup leaves more than one value"});
  if (holding != 0)
    hn_report::check(newest == requesters[1].data[w], {what, ": setup value not at cluster 1"});

  if (lost) begin
    flip_stored(1, filter_row(w), TagBit);
    flip_stored(1, filter_row(w), TagBit + 1);
    issue_wait(0, REQ_READ_SHARED, w ^ line_addr_t'(1 << 11));
  end else begin
    flip_stored(3, filter_row(w), VecBase + 1);
    flip_stored(3, filter_row(w), VecBase + 2);
  end
  start_log();
  start = hn_report::cycle;
  offset = aligned_offset(op, size);
  txn = atomics.issue_atomic(r, op, atomic_op, addr_of(w) + offset, size, hn_rng::chance(50),
                             make_operand(op, size, offset, 1, w));
  wait_line(r, w);
  run(200);
  done_cycle = (op == REQ_ATOMIC_STORE) ?
      first_event(1, 1, requesters[r].id, RSP_COMP_DBID_RESP, start) :
      first_event(1, 3, requesters[r].id, DAT_COMP_DATA, start);
  hn_report::check(txn.done, {what, ": atomic not complete"});

  // every cluster snooped before the completion, the requester included
  for (int q = 0; q < clusters; q++) begin
    int opcode;
    longint unsigned snooped = snoop_to(q, w, start, opcode);
    longint unsigned answered = snoop_answer_in(q, start);
    longint unsigned rebuilt = first_event(
        1, 2, requesters[q].id, int'(SNP_CLEAN_INVALID), start, tracker_entries - 1);
    hn_report::check(
        snooped != 0 && opcode == SNP_CLEAN_INVALID, $sformatf(
        "%s: %s got snoop opcode 0x%0h, expected SnpCleanInvalid of the broadcast",
        what,
        requesters[q].name,
        opcode
        ));
    hn_report::check(
        answered != 0 && done_cycle > answered, $sformatf(
        "%s: completion at %0d before the answer of %s at %0d",
        what,
        done_cycle,
        requesters[q].name,
        answered
        ));
    if (holding != 0 || lost)
      hn_report::check(rebuilt == 0, $sformatf(
                       "%s: maintenance entry snooped %s", what, requesters[q].name));
    else
      hn_report::check(rebuilt == 0 || rebuilt > done_cycle, $sformatf(
                       "%s: maintenance entry snooped %s before the atomic completed", what,
                       requesters[q].name));
    hn_report::check(
        requesters[q].state_of(w) == ST_I, $sformatf(
        "%s: %s keeps %s after the atomic", what, requesters[q].name,
        state_name(requesters[q].state_of(w))));
  end
  expect_record(2, 4, what);
  read_back('{w});
endtask

task test_broadcast_atomic();
  hn_report::check(clusters == 4, "broadcast_atomic runs in the small build only");
  clear_record();

  broadcast_atomic_case(0, 2, 2, REQ_ATOMIC_LOAD, ATOMIC_ADD, "pending way, owner UD");
  broadcast_atomic_case(0, 2, 1, REQ_ATOMIC_SWAP, ATOMIC_ADD, "pending way, requester UD");
  broadcast_atomic_case(1, 2, clusters, REQ_ATOMIC_LOAD, ATOMIC_SMAX,
                        "LOST way, I/O requester, owner UD");
  broadcast_atomic_case(1, 2, 1, REQ_ATOMIC_COMPARE, ATOMIC_ADD, "LOST way, requester UD");
  broadcast_atomic_case(0, 1, 1, REQ_ATOMIC_LOAD, ATOMIC_ADD, "pending way, requester SD");
  broadcast_atomic_case(0, 1, 2, REQ_ATOMIC_SWAP, ATOMIC_ADD,
                        "pending way, requester SC, owner SD");
  broadcast_atomic_case(0, 1, clusters, REQ_ATOMIC_STORE, ATOMIC_EOR,
                        "pending way, I/O requester, owner SD");
  broadcast_atomic_case(0, 0, 1, REQ_ATOMIC_COMPARE, ATOMIC_ADD,
                        "pending way, requester SC, clean line");
  broadcast_atomic_case(1, 1, 1, REQ_ATOMIC_STORE, ATOMIC_SET, "LOST way, requester SD");
  broadcast_atomic_case(1, 1, 2, REQ_ATOMIC_LOAD, ATOMIC_UMAX,
                        "LOST way, requester SC, owner SD");
  broadcast_atomic_case(1, 1, clusters, REQ_ATOMIC_COMPARE, ATOMIC_ADD,
                        "LOST way, I/O requester, owner SD");
  broadcast_atomic_case(1, 0, 0, REQ_ATOMIC_SWAP, ATOMIC_ADD,
                        "LOST way, cluster without a copy, clean line");
endtask

// ERROR RECORD SOURCES, ADDRESSES AND SYNDROMES
// Each array takes two single-bit errors in way 0 (or granule 0) and then
// both bits at once. Besides class and source, the record must give the
// address and syndrome fields of the source table. The code is linear, so
// the double's syndrome is the XOR of the two singles' syndromes.
task record_fields(int cls, int source, bit double_bit, bit vector_word, bit addr_valid,
                   line_addr_t line, string what, output logic [7:0] syndrome_bits);
  logic [31:0] status;
  logic [31:0] addr_lo;
  logic [31:0] addr_hi;
  logic [31:0] syndrome;
  pa_t recorded;
  cfg_read(12'h080, status);
  cfg_read(12'h084, addr_lo);
  cfg_read(12'h088, addr_hi);
  cfg_read(12'h08c, syndrome);
  recorded = {addr_hi[15:0], addr_lo};
  syndrome_bits = syndrome[7:0];
  hn_report::check(
      status[0] && status[5:4] == 2'(cls) && syndrome[23:16] == 8'(source), $sformatf(
      "%s: ERR_STATUS %08h ERR_SYNDROME %08h, expected class %0d from source %0d",
      what,
      status,
      syndrome,
      cls,
      source
      ));
  hn_report::check(status[2] == addr_valid, $sformatf(
                   "%s: ADDR_VALID %0b, expected %0b", what, status[2], addr_valid));
  // without ADDR_VALID only the filter source gives the address a meaning
  if (addr_valid || source == 4)
    hn_report::check(line_of(recorded) == line, $sformatf(
                     "%s: address 0x%0h, expected line 0x%0h", what, recorded, addr_of(line)));
  hn_report::check(syndrome[13] == double_bit && syndrome[12] == vector_word &&
                       syndrome[11:8] == 4'd0 && syndrome[7:0] != 8'd0,
                   $sformatf(
                   "%s: ERR_SYNDROME %08h, expected double %0b, vector word %0b, way or granule 0 and a syndrome",
                   what,
                   syndrome,
                   double_bit,
                   vector_word
                   ));
  cfg_write(12'h080, 32'h1);
  run(4);
endtask

task check_linear(logic [7:0] first, logic [7:0] second, logic [7:0] both, string what);
  hn_report::check(both == (first ^ second), $sformatf(
                   "%s: double-bit syndrome %02h, the single-bit syndromes %02h and %02h give %02h",
                   what,
                   both,
                   first,
                   second,
                   first ^ second
                   ));
endtask

task test_error_syndromes();
  line_addr_t lines[12];
  logic [7:0] found[12];
  logic [31:0] value;
  longint unsigned start;
  hn_report::check(clusters == 4, "error_syndromes runs in the small build only");
  foreach (lines[i]) lines[i] = bank0_line();
  cfg_write(12'h090, 32'h0);
  clear_record();
  ref_model.poison_may_grow = 1;

  // cache tag word
  for (int i = 0; i < 3; i++) begin
    warm_line(1, lines[i]);
    if (i != 1) flip_stored(0, tag_row(lines[i]), TagBit);
    if (i != 0) flip_stored(0, tag_row(lines[i]), TagBit + 1);
    issue_wait(2, REQ_READ_SHARED, lines[i]);
    if (i < 2)
      record_fields(0, 3, 0, 0, 1, lines[i], $sformatf("cache tag single %0d", i), found[i]);
    else record_fields(2, 3, 1, 0, 0, '0, "cache tag double, clean line", found[i]);
    issue_wait(2, REQ_EVICT, lines[i]);
  end
  check_linear(found[0], found[1], found[2], "cache tag");

  // cache data granule, read by a hit
  for (int i = 3; i < 6; i++) begin
    warm_line(1, lines[i]);
    if (i != 4) flip_stored(2, data_word(lines[i]), DataBit);
    if (i != 3) flip_stored(2, data_word(lines[i]), DataBit + 9);
    issue_wait(2, REQ_READ_SHARED, lines[i]);
    if (i < 5)
      record_fields(0, 5, 0, 0, 1, lines[i], $sformatf("cache data single %0d", i - 3), found[i]);
    else record_fields(1, 5, 1, 0, 1, lines[i], "cache data double", found[i]);
    issue_wait(2, REQ_EVICT, lines[i]);
  end
  check_linear(found[3], found[4], found[5], "cache data");

  // filter tag word, looked up by another line of the set
  for (int i = 6; i < 9; i++) begin
    line_addr_t other = lines[i] ^ line_addr_t'(1 << 11);
    issue_wait(1, REQ_READ_SHARED, lines[i]);
    if (i != 7) flip_stored(1, filter_row(lines[i]), TagBit);
    if (i != 6) flip_stored(1, filter_row(lines[i]), TagBit + 1);
    issue_wait(3, REQ_READ_SHARED, other);
    if (i < 8)
      record_fields(0, 4, 0, 0, 0, other, $sformatf("filter tag single %0d", i - 6), found[i]);
    else record_fields(2, 4, 1, 0, 0, other, "filter tag double", found[i]);
    issue_wait(3, REQ_EVICT, other);
  end
  check_linear(found[6], found[7], found[8], "filter tag");

  // filter vector word
  for (int i = 9; i < 12; i++) begin
    line_addr_t other = lines[i] ^ line_addr_t'(1 << 11);
    issue_wait(1, REQ_READ_SHARED, lines[i]);
    if (i != 10) flip_stored(3, filter_row(lines[i]), VecBase + 1);
    if (i != 9) flip_stored(3, filter_row(lines[i]), VecBase + 2);
    issue_wait(3, REQ_READ_SHARED, other);
    if (i < 11)
      record_fields(0, 4, 0, 1, 0, other, $sformatf("filter vector single %0d", i - 9), found[i]);
    else record_fields(2, 4, 1, 1, 0, other, "filter vector double", found[i]);
    issue_wait(3, REQ_EVICT, other);
  end
  check_linear(found[9], found[10], found[11], "filter vector");
  run(2000);
  expect_ce(8, "eight single-bit errors");

  cfg_write(12'h274, 32'h1);
  start = hn_report::cycle;
  do begin
    run(64);
    cfg_read(12'h274, value);
  end while (value[0] && hn_report::cycle - start < 20000);
  hn_report::check(!value[0], "LOST_RELEASE still busy");
endtask

// WORDS HIT BY THE FILTER INJECTOR
// With a single-bit error on every filter read, each request's record tells
// which of the 32 words of the row took it: a tag or a vector word (syndrome
// bit 12) and its way (bits 11 to 8). Over 48 requests both kinds and most
// ways must be seen, every error corrected and counted, and INJ_LAST must name
// the recorded word. Then WORD_SEL aims the injector at each kind alone.
task test_filter_injector_words();
  int unsigned words[2][16];
  int unsigned kinds = 0;
  int unsigned ways = 0;
  int unsigned single_injections = 0;
  logic [31:0] status;
  logic [31:0] syndrome;
  logic [31:0] injected;
  line_addr_t lines[$];
  cfg_write(12'h090, 32'h0);
  clear_record();
  cfg_write(12'h184, 32'h2468_ace1);
  cfg_write(12'h188, 32'h1357_9bdf);
  cfg_write(12'h180, 32'h0000_0001);  // single-bit errors on every read
  fresh_lines(48, lines);

  foreach (lines[i]) begin
    issue_wait(i % clusters, REQ_READ_SHARED, lines[i]);
    cfg_read(12'h080, status);
    cfg_read(12'h08c, syndrome);
    hn_report::check(status[0] && status[5:4] == 2'd0 && syndrome[23:16] == 8'd4 &&
                         !syndrome[13], $sformatf(
                     "request %0d: ERR_STATUS %08h ERR_SYNDROME %08h, expected a corrected filter error",
                     i,
                     status,
                     syndrome
                     ));
    words[syndrome[12]][syndrome[11:8]]++;
    clear_record();
  end
  cfg_write(12'h180, 32'h0);
  run(20);

  for (int kind = 0; kind < 2; kind++) begin
    int unsigned seen = 0;
    for (int way = 0; way < 16; way++) if (words[kind][way] != 0) seen++;
    if (seen != 0) kinds++;
    ways += seen;
  end
  hn_report::note($sformatf("filter injector: %0d of 32 words hit over %0d requests", ways,
                            lines.size()));
  hn_report::check(kinds == 2, "the injector hit only tag words or only vector words");
  hn_report::check(ways >= 16, $sformatf("the injector hit only %0d of the 32 words", ways));
  cfg_read(12'h18c, injected);
  hn_report::check(injected >= lines.size(), $sformatf(
                   "INJ_SINGLE_COUNT %0d for %0d requests", injected, lines.size()));
  cfg_expect(12'h090, injected, "ERR_CE_COUNT against INJ_SINGLE_COUNT", 32'h0000_ffff);

  // One read in four takes an error. After a request that took exactly one,
  // INJ_LAST names the word of the record.
  begin
    line_addr_t sparse[$];
    fresh_lines(48, sparse);
    cfg_write(12'h180, 32'h0000_0201);
    foreach (sparse[i]) begin
      logic [31:0] count_before;
      logic [31:0] count_after;
      logic [31:0] last;
      clear_record();
      cfg_read(12'h18c, count_before);
      issue_wait(i % clusters, REQ_READ_SHARED, sparse[i]);
      cfg_read(12'h18c, count_after);
      cfg_read(12'h194, last);
      cfg_read(12'h08c, syndrome);
      if (count_after == count_before + 1) begin
        hn_report::check(
            last[31] && !last[8] && last[4:0] == {syndrome[12], syndrome[11:8]}, $sformatf(
            "request %0d: INJ_LAST %08h, the record names word %0d", i, last,
            {syndrome[12], syndrome[11:8]}));
        single_injections++;
      end
    end
    cfg_write(12'h180, 32'h0);
    clear_record();
    hn_report::check(single_injections > 0, "no request took exactly one injected error");
    final_sweep(sparse);
  end

  // aimed at one kind of word
  for (int kind = 1; kind <= 2; kind++) begin
    line_addr_t more[$];
    fresh_lines(12, more);
    cfg_write(12'h198, 32'(kind));
    cfg_expect(12'h198, 32'(kind), "INJ_WORD_SEL");
    cfg_write(12'h180, 32'h0000_0001);
    foreach (more[i]) begin
      issue_wait(i % clusters, REQ_READ_SHARED, more[i]);
      cfg_read(12'h08c, syndrome);
      hn_report::check(syndrome[23:16] == 8'd4 && syndrome[12] == (kind == 2), $sformatf(
                       "WORD_SEL %0d: ERR_SYNDROME %08h", kind, syndrome));
      clear_record();
    end
    cfg_write(12'h180, 32'h0);
    final_sweep(more);
  end
  cfg_write(12'h198, 32'h0);
  final_sweep(lines);
endtask

// PARITY AND PROTOCOL RECORDS
// Header parity on each channel towards the slice, a data byte with bad parity
// in write data, and RSP and DAT opcodes the slice does not take. A flit with
// bad header parity is used as received, so its request completes as usual.
task expect_source(int cls, int source, bit addr_valid, pa_t address, logic [15:0] syndrome_low,
                   string what);
  logic [31:0] status;
  logic [31:0] addr_lo;
  logic [31:0] addr_hi;
  logic [31:0] syndrome;
  cfg_read(12'h080, status);
  cfg_read(12'h084, addr_lo);
  cfg_read(12'h088, addr_hi);
  cfg_read(12'h08c, syndrome);
  hn_report::check(
      status[0] && status[5:4] == 2'(cls) && status[2] == addr_valid &&
          syndrome == {8'h00, 8'(source), syndrome_low} &&
          (!addr_valid || {addr_hi[15:0], addr_lo} == address), $sformatf(
      "%s: ERR_STATUS %08h ERR_ADDR %04h_%08h ERR_SYNDROME %08h, expected class %0d, source %0d, syndrome %04h%s",
      what, status, addr_hi[15:0], addr_lo, syndrome, cls, source, syndrome_low,
      addr_valid ? $sformatf(", address %0h", address) : ""));
  cfg_write(12'h080, 32'h1);
  run(4);
endtask

task test_error_sources();
  line_addr_t lines[$];
  logic [31:0] value;
  int unsigned granule = 2;
  fresh_lines(6, lines);
  clear_record();
  cfg_write(12'h24c, 32'h0);

  // header parity: REQ with the request's address, then RSP and DAT
  xp.bad_header_next[0] = 1'b1;
  issue_wait(0, REQ_READ_SHARED, lines[0]);
  expect_source(3, 0, 1, addr_of(lines[0]), 16'd1, "REQ header parity");
  xp.bad_header_next[1] = 1'b1;
  issue_wait(1, REQ_READ_SHARED, lines[1]);
  run(50);
  expect_source(3, 0, 0, '0, 16'd2, "RSP header parity");
  xp.bad_header_next[3] = 1'b1;
  issue_wait(clusters, REQ_WRITE_UNIQUE_FULL, lines[2]);
  run(50);
  expect_source(3, 0, 0, '0, 16'd3, "DAT header parity");
  issue_wait(2, REQ_READ_SHARED, lines[2]);

  // data parity: the granule of the bad byte is poisoned, and the record
  // names the beat's granules and data_id
  ref_model.poison_may_grow = 1;
  xp.bad_data_byte_next = 8 * granule + 5;
  issue_wait(clusters, REQ_WRITE_UNIQUE_FULL, lines[3]);
  run(50);
  begin
    logic [31:0] syndrome;
    int unsigned beat;
    cfg_read(12'h08c, syndrome);
    beat = syndrome[8];
    expect_source(1, 1, 0, '0, {7'b0, syndrome[8], 4'b0, 4'(1 << granule)},
                  "data parity in write data");
    issue_wait(3, REQ_READ_SHARED, lines[3]);
    hn_report::check(requesters[3].poison[lines[3]][4*beat+granule], $sformatf(
                     "granule %0d of beat %0d not poisoned after a data parity error, poison %02h",
                     granule, beat, requesters[3].poison[lines[3]]));
  end

  // RSP and DAT opcodes the slice does not take
  begin
    rsp_flit_t bad_rsp = '0;
    dat_flit_t bad_dat = '0;
    bad_rsp.tgt_id = home_id;
    bad_rsp.src_id = requesters[0].id;
    bad_rsp.opcode = rsp_op_e'(4'hf);
    send_rsp(seal_rsp(bad_rsp));
    run(20);
    expect_source(3, 2, 0, '0, 16'd1, "RSP opcode not taken");
    bad_dat.tgt_id = home_id;
    bad_dat.src_id = requesters[0].id;
    bad_dat.opcode = dat_op_e'(4'h9);
    send_dat(seal_dat(bad_dat));
    run(20);
    expect_source(3, 2, 0, '0, 16'd2, "DAT opcode not taken");
  end
  cfg_read(12'h24c, value);
  hn_report::check(value == 2, $sformatf("PROTOCOL_ERRORS %0d after two bad opcodes", value));
  final_sweep(lines);
endtask
