// ATOMIC, EXCLUSIVE, STASH AND PARTITION TESTS
// Included in hn_env.

task run_atomic_tests(string name, output bit known);
  known = 1;
  case (name)
    "atomic_ops": test_atomic_ops();
    "atomic_bounds": test_atomic_bounds();
    "atomic_refused": test_atomic_refused();
    "atomic_holders": test_atomic_holders();
    "atomic_poison": test_atomic_poison();
    "atomic_parallel": test_atomic_parallel();
    "atomic_same_line": test_atomic_same_line();
    "atomic_retry": test_atomic_retry();
    "atomic_read_order": test_atomic_read_order();
    "atomic_victim": test_atomic_victim();
    "atomic_zero_partition": test_atomic_zero_partition();
    "atomic_cancel": test_atomic_cancel();
    "excl_pairs": test_excl_pairs();
    "excl_race": test_excl_race();
    "stash_targets": test_stash_targets();
    "partition_registers": test_partition_registers();
    "partition_fills": test_partition_fills();
    default: known = 0;
  endcase
endtask

// ATOMIC HELPERS
function data_t place_value(logic [63:0] value, int unsigned n, int unsigned lane, bit endian);
  data_t beat = '0;
  for (int i = 0; i < n; i++) beat[8*(lane+i)+:8] = value_byte(value, i, n, endian);
  return beat;
endfunction

function int unsigned aligned_offset(req_op_e op, int unsigned size);
  int unsigned n = atomic_bytes(op, size, 0);
  return hn_rng::below(64 / n) * n;
endfunction

// random operand bytes over the operand block, with the compare half of an
// AtomicCompare equal to the line's present bytes when match is set
function data_t make_operand(req_op_e op, int unsigned size, int unsigned offset, bit match,
                             line_addr_t line);
  data_t beat = '0;
  int unsigned n = atomic_bytes(op, size, offset);
  int unsigned lane = offset % 32;
  int unsigned block = (op == REQ_ATOMIC_COMPARE) ? 2 * n : n;
  int unsigned block_lane = lane - lane % block;
  line_data_t value;
  line_poison_t value_poison;
  for (int i = 0; i < block; i++) beat[8*(block_lane+i)+:8] = 8'(hn_rng::next());
  if (op == REQ_ATOMIC_COMPARE && match) begin
    void'(ref_model.only_value(line, value, value_poison));
    for (int i = 0; i < n; i++) beat[8*(lane+i)+:8] = value[8*(offset+i)+:8];
  end
  return beat;
endfunction

function int free_requester(line_addr_t line);
  int tries = 0;
  int r;
  do begin
    r = hn_rng::below(requesters.size());
    tries++;
  end while (requesters[r].busy(
      line
  ) && tries < 100);
  return requesters[r].busy(line) ? -1 : r;
endfunction

// the line's value as a cluster reads it, then dropped again
task read_back(line_addr_t lines[$]);
  foreach (lines[i]) begin
    int r = hn_rng::below(clusters);
    int tries = 0;
    while ((requesters[r].isolated || requesters[r].state_of(
        lines[i]
    ) != ST_I) && tries < clusters) begin
      r = (r + 1) % clusters;
      tries++;
    end
    hn_report::check(tries < clusters, $sformatf(
                     "no cluster free to read 0x%0h back", addr_of(lines[i])));
    if (tries == clusters) continue;
    issue_wait(r, REQ_READ_SHARED, lines[i]);
    if (requesters[r].state_of(lines[i]) inside {ST_SC, ST_UC}) issue_wait(r, REQ_EVICT, lines[i]);
  end
endtask

// a line set to a chosen value by a cluster store and a WriteBackFull
task put_line(int w, line_addr_t line, line_data_t value, line_poison_t value_poison);
  make_dirty(w, line);
  requesters[w].store_value(line, value, value_poison);
  issue_wait(w, REQ_WRITE_BACK_FULL, line);
endtask

task wait_outstanding(int unsigned limit);
  int unsigned total;
  do begin
    total = 0;
    foreach (requesters[r]) total += requesters[r].outstanding();
    if (total > limit) tick();
  end while (total > limit);
endtask

// EVERY OPCODE, OPERATION, SIZE AND BYTE ORDER
task test_atomic_ops();
  line_addr_t lines[$];
  req_op_e load_store[2] = '{REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD};
  int unsigned issued = 0;
  behave_all(0, 100);
  foreach (load_store[o])
    for (int a = 0; a < 8; a++)
      for (int size = 0; size < 4; size++)
        for (int e = 0; e < 2; e++) begin
          atomic_fresh(load_store[o], atomic_op_e'(a), size, e[0], 0, lines);
          issued++;
        end
  for (int size = 0; size < 4; size++)
    for (int e = 0; e < 2; e++) begin
      atomic_fresh(REQ_ATOMIC_SWAP, ATOMIC_ADD, size, e[0], 0, lines);
      issued++;
    end
  for (int size = 1; size < 6; size++)
    for (int e = 0; e < 2; e++)
      for (int match = 0; match < 2; match++) begin
        atomic_fresh(REQ_ATOMIC_COMPARE, ATOMIC_ADD, size, e[0], match[0], lines);
        issued++;
      end
  wait_idle();
  read_back(lines);
  hn_report::check(atomics.atomics_checked == issued, $sformatf(
                   "%0d of %0d atomics checked", atomics.atomics_checked, issued));
endtask

// one atomic on a line no one has touched, 16 in flight at most
task atomic_fresh(req_op_e op, atomic_op_e atomic_op, int unsigned size, bit endian, bit match,
                  inout line_addr_t lines[$]);
  line_addr_t line = random_line();
  int unsigned offset = aligned_offset(op, size);
  int r = hn_rng::below(requesters.size());
  data_t operand = make_operand(op, size, offset, match, line);
  wait_outstanding(15);
  void'(atomics.issue_atomic(
      r, op, atomic_op, addr_of(line) + offset, size, endian, operand, '0, random_qos()
  ));
  lines.push_back(line);
  tick();
endtask

// SIGNED AND UNSIGNED BOUNDS
// Six cases at offsets 0 to 40 of one line, one per requester, with old values
// stored by a cluster first.
task test_atomic_bounds();
  atomic_op_e arithmetic[5] = '{ATOMIC_ADD, ATOMIC_SMAX, ATOMIC_SMIN, ATOMIC_UMAX, ATOMIC_UMIN};
  line_addr_t lines[$];
  int unsigned expected = 0;
  behave_all(0, 100);
  foreach (arithmetic[a])
    for (int size = 0; size < 4; size++)
      for (int e = 0; e < 2; e++) begin
        int unsigned n = 1 << size;
        logic [63:0] ones = (n == 8) ? '1 : (64'h1 << (8 * n)) - 1;
        logic [63:0] top = 64'h1 << (8 * n - 1);
        logic [63:0] old_values[6] = '{top - 1, top, ones, top - 1, 0, top};
        logic [63:0] operands[6] = '{1, ones, 1, top, ones, top - 1};
        line_addr_t line = random_line();
        line_data_t value = hn_rng::data();
        int unsigned cases = (requesters.size() < 6) ? requesters.size() : 6;
        for (int k = 0; k < 6; k++) begin
          data_t slot = place_value(old_values[k], n, 0, e[0]);
          for (int i = 0; i < n; i++) value[8*(8*k+i)+:8] = slot[8*i+:8];
        end
        put_line(0, line, value, '0);
        for (int k = 0; k < cases; k++) begin
          int unsigned offset = 8 * k;
          data_t operand = place_value(operands[k], n, offset % 32, e[0]);
          void'(atomics.issue_atomic(
              k,
              (k < 4) ? REQ_ATOMIC_LOAD : REQ_ATOMIC_STORE,
              arithmetic[a],
              addr_of(
                  line
              ) + offset,
              size,
              e[0],
              operand
          ));
          expected++;
        end
        lines.push_back(line);
        wait_idle();
      end
  read_back(lines);
  hn_report::check(atomics.atomics_checked == expected, $sformatf(
                   "%0d of %0d atomics checked", atomics.atomics_checked, expected));
endtask

// REFUSED SIZES AND ALIGNMENTS
// The line is dirty at cluster 1, which must never be snooped.
task test_atomic_refused();
  typedef struct {
    req_op_e     op;
    int unsigned size;
    int unsigned offset;
  } refused_t;
  refused_t cases[$];
  line_addr_t line = random_line();
  longint unsigned start;
  int opcode;
  behave_all(0, 100);
  for (int size = 4; size < 8; size++) begin
    cases.push_back('{REQ_ATOMIC_STORE, size, 0});
    cases.push_back('{REQ_ATOMIC_LOAD, size, 0});
    cases.push_back('{REQ_ATOMIC_SWAP, size, 0});
  end
  cases.push_back('{REQ_ATOMIC_COMPARE, 0, 0});
  cases.push_back('{REQ_ATOMIC_COMPARE, 6, 0});
  cases.push_back('{REQ_ATOMIC_COMPARE, 7, 0});
  cases.push_back('{REQ_ATOMIC_STORE, 1, 1});
  cases.push_back('{REQ_ATOMIC_STORE, 3, 12});
  cases.push_back('{REQ_ATOMIC_LOAD, 2, 2});
  cases.push_back('{REQ_ATOMIC_LOAD, 3, 36});
  cases.push_back('{REQ_ATOMIC_SWAP, 1, 3});
  cases.push_back('{REQ_ATOMIC_SWAP, 3, 4});
  cases.push_back('{REQ_ATOMIC_COMPARE, 2, 1});
  cases.push_back('{REQ_ATOMIC_COMPARE, 4, 4});
  cases.push_back('{REQ_ATOMIC_COMPARE, 5, 8});
  make_dirty(1, line);
  start_log();
  start = hn_report::cycle;
  foreach (cases[i]) begin
    int r = (i % 2 == 0) ? 0 : clusters;
    void'(atomics.issue_atomic(
        r,
        cases[i].op,
        atomic_op_e'(hn_rng::below(
            8
        )),
        addr_of(
            line
        ) + cases[i].offset,
        cases[i].size,
        hn_rng::chance(
            50
        ),
        data_t'({
          hn_rng::data(), hn_rng::data()
        })
    ));
    wait_line(r, line);
  end
  hn_report::check(snoop_to(1, line, start, opcode) == 0, $sformatf(
                   "a refused atomic snooped the holder (opcode 0x%0h)", opcode));
  hn_report::check(requesters[1].state_of(line) == ST_UD, "the holder lost its copy");
  hn_report::check(atomics.refused_checked == cases.size(), $sformatf(
                   "%0d of %0d refused atomics checked", atomics.refused_checked, cases.size()));
  logging = 0;
  issue_wait(1, REQ_WRITE_BACK_FULL, line);
  read_back('{line});
endtask

// LINES HELD BY OTHER CLUSTERS AND BY THE REQUESTER
task test_atomic_holders();
  behave_all(0, 100);
  for (int round = 0; round < 2; round++) begin
    int slow = round * 120;
    atomic_holder_case("SC at two others", slow, REQ_ATOMIC_LOAD, ATOMIC_ADD, 3, 0, '{1, 2}, -1);
    atomic_holder_case("UC at another, I/O requester", slow, REQ_ATOMIC_STORE, ATOMIC_EOR, 2,
                       clusters, '{1}, -1);
    atomic_holder_case("UD at another", slow, REQ_ATOMIC_SWAP, ATOMIC_ADD, 1, 0, '{1}, 1);
    atomic_holder_case("SD and SC at others", slow, REQ_ATOMIC_COMPARE, ATOMIC_ADD, 4, 3, '{1, 2},
                       1);
    atomic_holder_case("SC at the requester and another", slow, REQ_ATOMIC_LOAD, ATOMIC_UMAX, 0, 0,
                       '{0, 1}, -1);
    atomic_holder_case("UC at the requester", slow, REQ_ATOMIC_STORE, ATOMIC_SET, 3, 0, '{0}, -1);
    atomic_holder_case("UD at the requester", slow, REQ_ATOMIC_LOAD, ATOMIC_SMIN, 2, 0, '{0}, 0);
    atomic_holder_case("SD at the requester and SC at another", slow, REQ_ATOMIC_STORE, ATOMIC_CLR,
                       3, 0, '{0, 2}, 0);
  end
endtask

// holders[0] is made dirty when dirty_holder names it, the rest read the line
task atomic_holder_case(string name, int slow, req_op_e op, atomic_op_e atomic_op,
                        int unsigned size, int r, int holders[$], int dirty_holder);
  line_addr_t line = random_line();
  int unsigned offset = aligned_offset(op, size);
  longint unsigned start;
  longint unsigned done_cycle;
  hn_ext_txn txn;
  if (dirty_holder >= 0 && holders.size() > 1) begin
    behave_all(100, 100);
    dirty_shared(dirty_holder, holders[1], line);
    behave_all(0, 100);
  end else begin
    if (dirty_holder >= 0) make_dirty(dirty_holder, line);
    foreach (holders[h])
    if (holders[h] != dirty_holder) issue_wait(holders[h], REQ_READ_SHARED, line);
  end
  foreach (holders[h])
    hn_report::check(requesters[holders[h]].state_of(line) != ST_I, $sformatf(
                     "%s: setup left %s without a copy", name, requesters[holders[h]].name));
  foreach (holders[h]) snoop_delay(holders[h], slow);
  start_log();
  start = hn_report::cycle;
  txn = atomics.issue_atomic(
      r,
      op,
      atomic_op,
      addr_of(
          line
      ) + offset,
      size,
      hn_rng::chance(
          50
      ),
      make_operand(
          op, size, offset, hn_rng::chance(50), line)
  );
  wait_line(r, line);
  foreach (holders[h]) begin
    int opcode;
    longint unsigned answered = snoop_answer_in(holders[h], start);
    hn_report::check(snoop_to(holders[h], line, start, opcode) != 0 && opcode == SNP_UNIQUE,
                     $sformatf(
                     "%s: %s got snoop opcode 0x%0h, expected SnpUnique",
                     name,
                     requesters[holders[h]].name,
                     opcode
                     ));
    if (op == REQ_ATOMIC_STORE) begin
      done_cycle = first_event(1, 1, requesters[r].id, RSP_COMP_DBID_RESP, start);
      hn_report::check(done_cycle > answered && answered != 0, $sformatf(
                       "%s: CompDBIDResp at %0d before the answer of %s at %0d",
                       name,
                       done_cycle,
                       requesters[holders[h]].name,
                       answered
                       ));
    end
    snoop_delay(holders[h], 0);
  end
  logging = 0;
  read_back('{line});
endtask

// POISON
task test_atomic_poison();
  line_addr_t lines[$];
  line_addr_t line;
  behave_all(0, 100);

  // target granule poisoned in the line
  line = random_line();
  put_line(0, line, hn_rng::data(), 8'b0000_0100);
  void'(atomics.issue_atomic(
      1, REQ_ATOMIC_LOAD, ATOMIC_ADD, addr_of(line) + 16, 3, 0, place_value(64'h1234, 8, 16, 0)
  ));
  lines.push_back(line);

  // poison outside the target granule is kept and does not spread
  line = random_line();
  put_line(0, line, hn_rng::data(), 8'b0010_0000);
  void'(atomics.issue_atomic(
      2, REQ_ATOMIC_LOAD, ATOMIC_UMIN, addr_of(line) + 4, 2, 1, place_value(64'h7, 4, 4, 1)
  ));
  lines.push_back(line);

  // poisoned operand granule
  line = random_line();
  void'(atomics.issue_atomic(
      3, REQ_ATOMIC_LOAD, ATOMIC_ADD, addr_of(line) + 34, 1, 0, place_value(64'h5, 2, 2, 0), 4'b0001
  ));
  lines.push_back(line);

  // a whole-granule swap over a poisoned granule leaves it poisoned
  line = random_line();
  put_line(0, line, hn_rng::data(), 8'b0000_0010);
  void'(atomics.issue_atomic(
      clusters,
      REQ_ATOMIC_SWAP,
      ATOMIC_ADD,
      addr_of(
          line
      ) + 8,
      3,
      0,
      place_value(
          64'hfeed_f00d_0bad_cafe, 8, 8, 0)
  ));
  lines.push_back(line);

  // poison in the swap half of a 16-byte AtomicCompare at offset 0x28
  line = random_line();
  void'(atomics.issue_atomic(
      1,
      REQ_ATOMIC_COMPARE,
      ATOMIC_ADD,
      addr_of(
          line
      ) + 40,
      4,
      0,
      make_operand(
          REQ_ATOMIC_COMPARE, 4, 40, 1, line
      ),
      4'b0001
  ));
  lines.push_back(line);

  // poison outside the operand granules of its beat does not count
  line = random_line();
  void'(atomics.issue_atomic(
      2,
      REQ_ATOMIC_STORE,
      ATOMIC_SET,
      addr_of(
          line
      ) + 2,
      1,
      0,
      place_value(
          64'h8001, 2, 2, 0
      ),
      4'b1000
  ));
  lines.push_back(line);

  // AtomicStore onto a poisoned target
  line = random_line();
  put_line(0, line, hn_rng::data(), 8'b1000_0000);
  void'(atomics.issue_atomic(
      clusters + 1,
      REQ_ATOMIC_STORE,
      ATOMIC_ADD,
      addr_of(
          line
      ) + 60,
      2,
      1,
      place_value(
          64'h1, 4, 28, 1)
  ));
  lines.push_back(line);

  wait_idle();
  read_back(lines);
  hn_report::check(atomics.atomics_checked == 7, $sformatf(
                   "%0d of 7 atomics checked", atomics.atomics_checked));
endtask

// a random valid atomic, with a refused one now and then
function void random_atomic(int r, line_addr_t line);
  req_op_e ops[4] = '{REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE};
  req_op_e op = ops[hn_rng::below(4)];
  int unsigned size = (op == REQ_ATOMIC_COMPARE) ? hn_rng::range(1, 5) : hn_rng::below(4);
  int unsigned offset = aligned_offset(op, size);
  data_t operand = make_operand(op, size, offset, hn_rng::chance(50), line);
  if (hn_rng::chance(5)) offset = offset | 1;
  if (hn_rng::chance(3)) size = 6;
  void'(atomics.issue_atomic(
      r,
      op,
      atomic_op_e'(hn_rng::below(
          8
      )),
      addr_of(
          line
      ) + offset,
      size,
      hn_rng::chance(
          50
      ),
      operand,
      '0,
      random_qos()
  ));
endfunction

// MANY LINES AT ONCE
task test_atomic_parallel();
  int unsigned issued = 0;
  behave_all(0, 100);
  random_pool(24);
  xp.stall_percent = 20;
  xp.idle_percent  = 10;
  while (issued < 600) begin
    if (hn_rng::chance(60)) begin
      line_addr_t line = pool[hn_rng::below(pool.size())];
      int r = free_requester(line);
      if (r >= 0 && requesters[r].outstanding() < 8) begin
        random_atomic(r, line);
        issued++;
      end
    end
    tick();
  end
  wait_idle();
  xp.stall_percent = 0;
  xp.idle_percent  = 0;
  read_back(pool);
  hn_report::check(
      atomics.atomics_checked + atomics.refused_checked == issued, $sformatf(
      "%0d of %0d atomics checked", atomics.atomics_checked + atomics.refused_checked, issued));
  hn_report::check(atomics.refused_checked > 0, "no refused atomic in the mix");
endtask

// READS AMONG ATOMICS
// Clusters without a copy send ReadShared into bursts of atomics to one line.
// Each read must return the line as the atomics taken before it left it.
task test_atomic_read_order();
  line_addr_t  line = random_line();
  int unsigned reads = 0;
  behave_all(0, 100);
  for (int round = 0; round < 30; round++) begin
    int members[$];
    foreach (requesters[r]) members.push_back(r);
    members.shuffle();
    foreach (members[i]) begin
      int r = members[i];
      if (requesters[r].cluster && requesters[r].state_of(line) == ST_I && hn_rng::chance(40)) begin
        void'(atomics.issue_batch_read(r, line));
        reads++;
      end else begin
        random_atomic(r, line);
      end
      if (round % 3 == 2) tick();
    end
    wait_idle();
  end
  for (int c = 0; c < clusters; c++)
    if (requesters[c].state_of(line) inside {ST_SC, ST_UC}) issue_wait(c, REQ_EVICT, line);
  read_back('{line});
  hn_report::check(
      counted("ReadShared among atomics") == reads && reads > 10, $sformatf(
      "%0d of %0d reads among atomics checked", counted("ReadShared among atomics"), reads));
endtask

// ATOMIC ON A LINE LEAVING FOR THE VICTIM BUFFER
// A line written back dirty into the cache is pushed out by fills of its set
// while memory writes are slow, and an atomic to it is sent among the fills.
task test_atomic_victim();
  line_addr_t lines[$];
  behave_all(0, 100);
  mem.write_latency_min = 150;
  mem.write_latency_max = 300;
  mem.read_latency_min  = 5;
  mem.read_latency_max  = 20;
  for (int trial = 0; trial < 8; trial++) begin
    int unsigned offset = 8 * trial;
    set_lines(24, lines);
    make_dirty(0, lines[0]);
    issue_wait(0, REQ_WRITE_BACK_FULL, lines[0]);
    for (int i = 1; i < 24; i++) begin
      requesters[3].issue(REQ_READ_SHARED, lines[i], '0);
      if (i == 6 + 2 * trial)
        void'(atomics.issue_atomic(
            clusters,
            REQ_ATOMIC_LOAD,
            ATOMIC_ADD,
            addr_of(
                lines[0]
            ) + offset,
            3,
            0,
            place_value(
                64'(trial + 1), 8, offset % 32, 0)
        ));
      tick();
    end
    wait_idle();
    for (int i = 1; i < 24; i++)
    if (requesters[3].state_of(lines[i]) inside {ST_SC, ST_UC})
      requesters[3].issue(REQ_EVICT, lines[i], '0);
    wait_idle();
    read_back('{lines[0]});
  end
  hn_report::check(atomics.atomics_checked == 8, $sformatf(
                   "%0d of 8 atomics checked", atomics.atomics_checked));
  hn_report::check(counted("memory write from the victim buffer") > 0,
                   "no dirty line left through the victim buffer");
endtask

// ATOMICS FROM A PARTITION THAT NEVER ALLOCATES
// The I/O requesters are in a partition with mask zero. On a miss the result
// must reach memory without a cache line, and a line another partition cached
// is updated in place.
task test_atomic_zero_partition();
  int io = clusters;
  behave_all(0, 100);
  set_partitions('{16'hffff, 16'hffff, 16'hffff, 16'h0000}, '{0, 1, 2, 0}, 3);
  for (int k = 0; k < 16; k++) begin
    line_addr_t line = random_line();
    bit cached = k % 2 == 1;
    int unsigned reads_before;
    line_data_t value;
    line_poison_t value_poison;
    line_data_t stored;
    line_poison_t stored_poison;
    if (cached) warm_line(0, line);
    quiet_memory();
    reads_before = mem.read_count;
    void'(atomics.issue_atomic(
        io + k % 2,
        (k % 4 < 2) ? REQ_ATOMIC_LOAD : REQ_ATOMIC_STORE,
        ATOMIC_ADD,
        addr_of(
            line
        ) + 8 * (k % 8),
        3,
        k % 3 == 0,
        place_value(
            64'(k + 1), 8, (8 * (k % 8)) % 32, k % 3 == 0)
    ));
    wait_line(io + k % 2, line);
    // AtomicStore completes before its memory read
    quiet_memory();
    hn_report::check((mem.read_count == reads_before) == cached, $sformatf(
                     "atomic on 0x%0h, %s: %0d memory reads",
                     addr_of(
                         line
                     ),
                     cached ? "cached" : "not cached",
                     mem.read_count - reads_before
                     ));
    quiet_memory();
    reads_before = mem.read_count;
    issue_wait(io, REQ_READ_ONCE, line);
    hn_report::check((mem.read_count == reads_before) == cached, $sformatf(
                     "ReadOnce after an atomic from the zero partition on 0x%0h %s the cache",
                     addr_of(
                         line
                     ),
                     cached ? "missed" : "hit"
                     ));
    if (!cached) begin
      void'(ref_model.only_value(line, value, value_poison));
      mem.value_of(line, stored, stored_poison);
      hn_report::check(same_value(stored, stored_poison, value, value_poison), $sformatf(
                       "memory does not hold the atomic result of 0x%0h", addr_of(line)));
    end
  end
  set_partitions('{16'hffff, 16'hffff, 16'hffff, 16'hffff}, '{0, 0, 0, 0}, 0);
endtask

// MORE ATOMICS THAN TRACKER ENTRIES
// Slow memory and slow snoop answers fill the tracker, so atomics are retried
// and resent, and the order of their last REQ flits decides their results.
task test_atomic_retry();
  int unsigned issued = 0;
  int unsigned acks = 0;
  behave_all(0, 100);
  random_pool(32);
  mem.read_latency_min = 200;
  mem.read_latency_max = 400;
  foreach (requesters[r]) begin
    requesters[r].snoop_delay_min = 50;
    requesters[r].snoop_delay_max = 150;
  end
  foreach (pool[i]) if (i % 4 == 0) issue_wait(i % clusters, REQ_READ_SHARED, pool[i]);
  while (issued < 800) begin
    line_addr_t line = pool[hn_rng::below(pool.size())];
    int r = free_requester(line);
    if (r >= 0 && requesters[r].outstanding() < 16) begin
      random_atomic(r, line);
      issued++;
    end
    if (hn_rng::chance(30)) tick();
  end
  wait_idle(60000);
  foreach (requesters[r]) foreach (requesters[r].retry_acks[c]) acks += requesters[r].retry_acks[c];
  hn_report::note($sformatf("%0d RetryAcks", acks));
  hn_report::check(acks > 0, "no atomic was retried: the tracker never filled");
  mem.read_latency_min = 20;
  mem.read_latency_max = 60;
  foreach (requesters[r]) snoop_delay(r, 0);
  read_back(pool);
  hn_report::check(
      atomics.atomics_checked + atomics.refused_checked == issued, $sformatf(
      "%0d of %0d atomics checked", atomics.atomics_checked + atomics.refused_checked, issued));
endtask

// ONE LINE, EVERY REQUESTER AT ONCE, THEN ONE REQUESTER BACK TO BACK
task test_atomic_same_line();
  line_addr_t  line = random_line();
  int unsigned issued = 0;
  behave_all(0, 100);
  for (int round = 0; round < 24; round++) begin
    foreach (requesters[r]) begin
      if (round % 3 == 0) begin
        void'(atomics.issue_atomic(
            r,
            REQ_ATOMIC_LOAD,
            ATOMIC_ADD,
            addr_of(
                line
            ) + 8,
            3,
            r % 2 == 1,
            place_value(
                64'(r + 1), 8, 8, r % 2 == 1)
        ));
      end else begin
        random_atomic(r, line);
      end
      issued++;
      if (round % 2 == 1) tick();
    end
    wait_idle();
    if (round % 6 == 5) read_back('{line});
  end
  for (int k = 0; k < 12; k++) begin
    random_atomic(k % 2 == 0 ? 0 : clusters, line);
    issued++;
    wait_idle();
  end
  read_back('{line});
  hn_report::check(
      atomics.atomics_checked + atomics.refused_checked == issued, $sformatf(
      "%0d of %0d atomics checked", atomics.atomics_checked + atomics.refused_checked, issued));
endtask

// EXCLUSIVE HELPERS
// Every request of the exclusive tests is applied to the monitor model in the
// order the slice serves it.
task excl_request(hn_excl_monitor monitor, int r, req_op_e op, line_addr_t line, int lpid,
                  bit excl = 1);
  hn_ext_txn txn;
  longint unsigned start;
  start_log();
  start = hn_report::cycle;
  txn   = atomics.issue_excl(r, op, line, lpid, excl);
  wait_line(r, line);
  check_excl(monitor, txn, start);
  logging = 0;
endtask

// applies a completed exclusive request to the monitor model and checks its answer
function void check_excl(hn_excl_monitor monitor, hn_ext_txn txn, longint unsigned start,
                         bit alone = 1);
  int r = txn.requester;
  int cluster = requesters[r].cluster ? r : -1;
  string what = $sformatf(
      "%s %s%s LPID %0d 0x%0h",
      requesters[r].name,
      txn.op.name(),
      txn.fields.excl ? " exclusive" : "",
      txn.fields.lpid,
      addr_of(
          txn.line
      )
  );
  bit granted = txn.resp inside {RESP_UC, RESP_UC_PD};
  bit pass;
  bit exclusive = txn.fields.excl && cluster >= 0 &&
      txn.op inside {REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY, REQ_CLEAN_UNIQUE};
  if (txn.op == REQ_CLEAN_UNIQUE && txn.fields.excl && cluster >= 0)
    pass = monitor.serve(cluster, txn.op, txn.line, txn.fields.lpid, 1, 0);
  else pass = monitor.serve(cluster, txn.op, txn.line, txn.fields.lpid, txn.fields.excl, granted);
  if (!txn.done) return;
  if (exclusive && txn.op == REQ_CLEAN_UNIQUE && !pass) begin
    int opcode = -1;
    bit snooped = 0;
    if (alone)
      for (int c = 0; c < clusters; c++) if (snoop_to(c, txn.line, start, opcode) != 0) snooped = 1;
    hn_report::check(
        txn.comp_rsp_seen && txn.resp == RESP_I && txn.resp_err == RESP_ERR_OK &&
                         txn.comp_rsp.comp_ack_req,
        $sformatf(
        "%s should fail: Comp %0b state %0d error %s",
        what,
        txn.comp_rsp_seen,
        txn.resp,
        txn.resp_err.name()
        ));
    hn_report::check(!snooped, {what, ": a failed exclusive CleanUnique sent a snoop"});
    count("exclusive fail");
  end else if (exclusive) begin
    hn_report::check(txn.resp_err == RESP_ERR_EXOK, $sformatf(
                     "%s should pass: state %0d error %s", what, txn.resp, txn.resp_err.name()));
    if (txn.op == REQ_CLEAN_UNIQUE)
      hn_report::check(txn.resp == RESP_UC, $sformatf("%s: state %0d, not UC", what, txn.resp));
    count(txn.op == REQ_CLEAN_UNIQUE ? "exclusive pass" : "exclusive read");
  end else begin
    hn_report::check(txn.resp_err == RESP_ERR_OK, $sformatf(
                     "%s: error %s, the exclusive bit is ignored here", what, txn.resp_err.name()));
  end
endfunction

// a plain request from the requester model, applied to the monitor model
task plain_request(hn_excl_monitor monitor, int r, req_op_e op, line_addr_t line);
  cache_state_e st;
  issue_wait(r, op, line);
  st = requesters[r].state_of(line);
  void'(monitor.serve(
      requesters[r].cluster ? r : -1, op, line, 0, 0, is_unique(st) && op != REQ_EVICT
  ));
endtask

// a line shared by two clusters, the first of them by an exclusive read
task excl_shared(hn_excl_monitor monitor, int r, int lpid, int other, line_addr_t line);
  plain_request(monitor, other, REQ_READ_SHARED, line);
  excl_request(monitor, r, REQ_READ_SHARED, line, lpid);
  hn_report::check(requesters[r].state_of(line) == ST_SC, $sformatf(
                   "setup: %s holds 0x%0h in %s, not SC",
                   requesters[r].name,
                   addr_of(
                       line
                   ),
                   state_name(
                       requesters[r].state_of(line)
                   )
                   ));
endtask

// PAIRS WITH AND WITHOUT INTERFERENCE
task test_excl_pairs();
  hn_excl_monitor monitor = new();
  line_addr_t line;
  int io = clusters;
  behave_all(0, 100);

  // no interference, then a pass again after a sharing read
  line = random_line();
  excl_shared(monitor, 0, 0, 1, line);
  excl_request(monitor, 0, REQ_CLEAN_UNIQUE, line, 0);
  requesters[0].store(line);
  plain_request(monitor, 2, REQ_READ_SHARED, line);
  excl_request(monitor, 0, REQ_CLEAN_UNIQUE, line, 0);

  // another cluster's CleanUnique, then ReadUnique, in between
  line = random_line();
  excl_shared(monitor, 0, 1, 1, line);
  plain_request(monitor, 1, REQ_CLEAN_UNIQUE, line);
  plain_request(monitor, 0, REQ_READ_SHARED, line);
  excl_request(monitor, 0, REQ_CLEAN_UNIQUE, line, 1);
  line = random_line();
  excl_shared(monitor, 0, 2, 1, line);
  plain_request(monitor, 2, REQ_READ_UNIQUE, line);
  plain_request(monitor, 0, REQ_READ_SHARED, line);
  excl_request(monitor, 0, REQ_CLEAN_UNIQUE, line, 2);

  // another LPID of the same cluster fails and leaves the first one set
  line = random_line();
  excl_shared(monitor, 0, 0, 1, line);
  excl_request(monitor, 0, REQ_CLEAN_UNIQUE, line, 3);
  excl_request(monitor, 0, REQ_CLEAN_UNIQUE, line, 0);

  // a pass of one LPID clears the other LPID of the cluster
  line = random_line();
  excl_shared(monitor, 0, 0, 1, line);
  plain_request(monitor, 0, REQ_EVICT, line);
  excl_request(monitor, 0, REQ_READ_SHARED, line, 1);
  excl_request(monitor, 0, REQ_CLEAN_UNIQUE, line, 1);
  plain_request(monitor, 2, REQ_READ_SHARED, line);
  excl_request(monitor, 0, REQ_CLEAN_UNIQUE, line, 0);

  // an I/O write clears, an I/O read does not
  line = random_line();
  excl_shared(monitor, 0, 0, 1, line);
  plain_request(monitor, io, REQ_WRITE_UNIQUE_FULL, line);
  plain_request(monitor, 0, REQ_READ_SHARED, line);
  plain_request(monitor, 1, REQ_READ_SHARED, line);
  excl_request(monitor, 0, REQ_CLEAN_UNIQUE, line, 0);
  line = random_line();
  excl_shared(monitor, 0, 0, 1, line);
  plain_request(monitor, io, REQ_READ_ONCE, line);
  excl_request(monitor, 0, REQ_CLEAN_UNIQUE, line, 0);

  // an atomic from another requester clears
  line = random_line();
  excl_shared(monitor, 2, 0, 1, line);
  void'(atomics.issue_atomic(
      io + 1, REQ_ATOMIC_STORE, ATOMIC_ADD, addr_of(line), 3, 0, place_value(64'h3, 8, 0, 0)
  ));
  wait_line(io + 1, line);
  void'(monitor.serve(-1, REQ_ATOMIC_STORE, line, 0, 0, 0));
  plain_request(monitor, 2, REQ_READ_SHARED, line);
  plain_request(monitor, 1, REQ_READ_SHARED, line);
  excl_request(monitor, 2, REQ_CLEAN_UNIQUE, line, 0);

  // a write-back changes no entry
  line = random_line();
  excl_request(monitor, 3 % clusters, REQ_READ_SHARED, line, 2);
  hn_report::check(requesters[3%clusters].state_of(line) == ST_UC,
                   "setup: exclusive read alone not UC");
  requesters[3%clusters].store(line);
  plain_request(monitor, 3 % clusters, REQ_WRITE_BACK_FULL, line);
  plain_request(monitor, 1, REQ_READ_SHARED, line);
  plain_request(monitor, 3 % clusters, REQ_READ_SHARED, line);
  excl_request(monitor, 3 % clusters, REQ_CLEAN_UNIQUE, line, 2);

  // a copy lost to cache maintenance still passes, with CompData UC
  line = random_line();
  excl_shared(monitor, 0, 1, 1, line);
  plain_request(monitor, io, REQ_CLEAN_INVALID, line);
  hn_report::check(requesters[0].state_of(line) == ST_I, "setup: CleanInvalid left a copy");
  excl_request(monitor, 0, REQ_CLEAN_UNIQUE, line, 1);
  hn_report::check(requesters[0].state_of(line) == ST_UC,
                   "a lost copy's pass did not give UC data");

  // ReadClean and ReadNotSharedDirty set the entry like ReadShared
  line = random_line();
  plain_request(monitor, 1, REQ_READ_SHARED, line);
  excl_request(monitor, 0, REQ_READ_CLEAN, line, 3);
  excl_request(monitor, 0, REQ_CLEAN_UNIQUE, line, 3);
  line = random_line();
  plain_request(monitor, 1, REQ_READ_SHARED, line);
  excl_request(monitor, 2, REQ_READ_NOT_SHARED_DIRTY, line, 1);
  excl_request(monitor, 2, REQ_CLEAN_UNIQUE, line, 1);

  // the exclusive bit on other opcodes and from an I/O requester is ignored
  line = random_line();
  excl_request(monitor, 1, REQ_READ_ONCE, line, 0);
  excl_request(monitor, io, REQ_READ_ONCE, line, 0);
  excl_request(monitor, 2, REQ_READ_UNIQUE, line, 0);

  // an exclusive read of a line dirty at another cluster, with forwarding allowed
  line = random_line();
  make_dirty(1, line);
  behave_all(100, 100);
  excl_request(monitor, 0, REQ_READ_SHARED, line, 0);
  behave_all(0, 100);
  if (requesters[0].state_of(line) == ST_SC) excl_request(monitor, 0, REQ_CLEAN_UNIQUE, line, 0);

  hn_report::check(
      counted("exclusive pass") >= 6 && counted("exclusive fail") >= 5, $sformatf(
      "%0d passes and %0d failures seen", counted("exclusive pass"), counted("exclusive fail")));
endtask

// RACING CLUSTERS
// Every cluster reads the line exclusively, then all send an exclusive
// CleanUnique in one burst. In odd rounds an I/O AtomicStore joins the burst.
task test_excl_race();
  hn_excl_monitor monitor = new();
  line_addr_t line = random_line();
  int io = clusters;
  behave_all(0, 100);
  for (int round = 0; round < 16; round++) begin
    hn_ext_txn burst[$];
    hn_ext_txn order[$];
    int passes = 0;
    int winner = -1;
    int first_cu = -1;
    longint unsigned start;

    // every cluster drops its copy, then reads exclusively
    for (int c = 0; c < clusters; c++) begin
      cache_state_e st = requesters[c].state_of(line);
      if (is_dirty(st)) plain_request(monitor, c, REQ_WRITE_BACK_FULL, line);
      else if (st != ST_I) plain_request(monitor, c, REQ_EVICT, line);
    end
    for (int c = 0; c < clusters; c++)
    excl_request(monitor, c, REQ_READ_SHARED, line, hn_rng::below(4));
    for (int c = 0; c < clusters; c++) begin
      // only the first reader may hold UC
      if (requesters[c].state_of(line) != ST_SC)
        hn_report::check(c == 0, $sformatf(
                         "round %0d: %s holds %s after the reads",
                         round,
                         requesters[c].name,
                         state_name(
                             requesters[c].state_of(line)
                         )
                         ));
    end
    if (requesters[0].state_of(line) == ST_UC) begin
      plain_request(monitor, 0, REQ_EVICT, line);
      excl_request(monitor, 0, REQ_READ_SHARED, line, hn_rng::below(4));
    end

    // the burst, in a random order
    start_log();
    start = hn_report::cycle;
    begin
      int members[$];
      for (int c = 0; c < clusters; c++) members.push_back(c);
      members.shuffle();
      foreach (members[i]) begin
        int c = members[i];
        if (round % 2 == 1 && i == ((round % 4 == 1) ? 0 : clusters / 2))
          burst.push_back(
              atomics.issue_atomic(
              io, REQ_ATOMIC_STORE, ATOMIC_ADD, addr_of(line), 3, 0, place_value(64'h1, 8, 0, 0)));
        burst.push_back(atomics.issue_excl(c, REQ_CLEAN_UNIQUE, line, monitor_lpid(monitor, c, line)
                        ));
      end
    end
    wait_idle();

    // the monitor model in the order the slice took the burst
    foreach (burst[i]) begin
      int at = order.size();
      while (at > 0 && order[at-1].seq > burst[i].seq) at--;
      order.insert(at, burst[i]);
    end
    foreach (order[i]) begin
      if (order[i].kind == EXT_ATOMIC) begin
        void'(monitor.serve(-1, REQ_ATOMIC_STORE, line, 0, 0, 0));
        continue;
      end
      if (first_cu < 0) first_cu = order[i].requester;
      if (monitor.holds(order[i].requester, order[i].fields.lpid, line))
        winner = order[i].requester;
      check_excl(monitor, order[i], start, 0);
      if (order[i].resp_err == RESP_ERR_EXOK) passes++;
    end
    if (round % 2 == 0)
      hn_report::check(passes == 1 && winner == first_cu, $sformatf(
                       "round %0d: %0d passes, the first served was %0d", round, passes, first_cu));
    else if (round % 4 == 1)
      hn_report::check(passes == 0, $sformatf(
                       "round %0d: %0d passes after an atomic served first", round, passes));
    else hn_report::check(passes <= 1, $sformatf("round %0d: %0d passes", round, passes));
    count($sformatf("race round with %0d passes", passes));
    logging = 0;
  end
endtask

// the LPID whose entry holds the line, or 0
function int monitor_lpid(hn_excl_monitor monitor, int c, line_addr_t line);
  for (int l = 0; l < 4; l++) if (monitor.holds(c, l, line)) return l;
  return 0;
endfunction

// STASH
// Targets: 0 a cluster holding the line, 1 a cluster without it, 2 a dirty
// holder, 3 stash_nid_valid clear, 4 the requester, 5 an I/O bridge, 6 a
// memory port node.
task test_stash_targets();
  req_op_e ops[4] = '{
      REQ_WRITE_UNIQUE_FULL_STASH,
      REQ_WRITE_UNIQUE_PTL_STASH,
      REQ_STASH_ONCE_UNIQUE,
      REQ_STASH_ONCE_SHARED
  };
  int target = 1;
  behave_all(0, 100);
  foreach (ops[o]) for (int kind = 0; kind < 7; kind++) stash_case(ops[o], kind, target, 0);
  isolate(target);
  run(20);
  foreach (ops[o]) stash_case(ops[o], 1, target, 1);
endtask

task stash_case(req_op_e op, int kind, int target, bit isolated);
  snp_op_e stash_snoops[4] = '{
      SNP_MAKE_INVALID_STASH,
      SNP_UNIQUE_STASH,
      SNP_STASH_UNIQUE,
      SNP_STASH_SHARED
  };
  snp_op_e expected;
  line_addr_t line = random_line();
  int r = 0;
  int sharer = 2;
  bit sent = !isolated && kind <= 2;
  bit nid_valid = kind != 3;
  node_id_t nid;
  string what;
  longint unsigned start;
  longint unsigned comp_cycle;
  longint unsigned answered;
  int snoops_to_target = 0;
  int stash_snoops_seen = 0;
  cache_state_e target_before;
  case (op)
    REQ_WRITE_UNIQUE_FULL_STASH: expected = SNP_MAKE_INVALID_STASH;
    REQ_WRITE_UNIQUE_PTL_STASH: expected = SNP_UNIQUE_STASH;
    REQ_STASH_ONCE_UNIQUE: expected = SNP_STASH_UNIQUE;
    default: expected = SNP_STASH_SHARED;
  endcase
  case (kind)
    4: nid = requesters[r].id;
    5: nid = requesters[clusters].id;
    6: nid = mem_ids[0];
    default: nid = requesters[target].id;
  endcase
  what = $sformatf(
      "%s to %s target kind %0d%s",
      requesters[r].name,
      op.name(),
      kind,
      isolated ? ", target isolated" : ""
  );

  // holders: the target (kinds 0 and 2) and another cluster beside it
  if (!isolated) begin
    if (kind == 2) make_dirty(target, line);
    else if (kind != 1) share_line(target, sharer, line);
  end
  target_before = requesters[target].state_of(line);

  start_log();
  start = hn_report::cycle;
  void'(atomics.issue_stash(r, op, line, nid_valid, nid, {hn_rng::next(), hn_rng::next()}));
  wait_line(r, line);
  foreach (port_log[i])
    if (port_log[i].from_slice && port_log[i].channel == 2 && port_log[i].line == line) begin
      if (port_log[i].node == requesters[target].id) snoops_to_target++;
      foreach (stash_snoops[s])
      if (port_log[i].opcode == int'(stash_snoops[s])) stash_snoops_seen++;
    end
  if (sent) begin
    int opcode;
    void'(snoop_to(target, line, start, opcode));
    hn_report::check(opcode == expected && snoops_to_target == 1 && stash_snoops_seen == 1,
                     $sformatf(
                     "%s: first snoop 0x%0h to the target, %0d snoops to it, %0d stash snoops",
                     what,
                     opcode,
                     snoops_to_target,
                     stash_snoops_seen
                     ));
    if (op inside {REQ_STASH_ONCE_UNIQUE, REQ_STASH_ONCE_SHARED}) begin
      answered   = snoop_answer_in(target, start);
      comp_cycle = first_event(1, 1, requesters[r].id, RSP_COMP, start);
      hn_report::check(answered != 0 && comp_cycle > answered, $sformatf(
                       "%s: Comp at %0d, target answered at %0d", what, comp_cycle, answered));
      hn_report::check(requesters[target].state_of(line) == target_before, {
                       what, ": the target's state changed"});
    end else begin
      hn_report::check(requesters[target].state_of(line) == ST_I, {what, ": the target kept a copy"
                       });
    end
    count($sformatf("stash snoop %s", expected.name()));
  end else begin
    hn_report::check(stash_snoops_seen == 0, $sformatf(
                     "%s: %0d stash snoops for a dropped stash", what, stash_snoops_seen));
    if (op inside {REQ_STASH_ONCE_UNIQUE, REQ_STASH_ONCE_SHARED}) begin
      int opcode;
      bit any = 0;
      for (int c = 0; c < clusters; c++) if (snoop_to(c, line, start, opcode) != 0) any = 1;
      hn_report::check(!any, {what, ": a dropped StashOnce sent a snoop"});
    end
    count("stash dropped");
  end
  logging = 0;
  if (op inside {REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH}) begin
    for (int c = 0; c < clusters; c++)
    hn_report::check(requesters[c].isolated || requesters[c].state_of(line) == ST_I, $sformatf(
                     "%s: %s kept a copy after the write", what, requesters[c].name));
  end
  for (int c = 0; c < clusters; c++) begin
    cache_state_e st = requesters[c].state_of(line);
    if (is_dirty(st)) issue_wait(c, REQ_WRITE_BACK_FULL, line);
    else if (st != ST_I) issue_wait(c, REQ_EVICT, line);
  end
  read_back('{line});
endtask

// PARTITION REGISTERS
task test_partition_registers();
  logic [31:0] cluster_fields = (clusters >= 16) ? 32'hffff_ffff : (32'h1 << (2 * clusters)) - 1;
  cfg_expect(12'h300, 32'h0, "PART_MAP_CLUSTER at reset");
  cfg_expect(12'h304, 32'h0, "PART_MAP_OTHER at reset");
  for (int p = 0; p < 4; p++)
    cfg_expect(12'h310 + 4 * p, 32'h0000_ffff, $sformatf("PART_MASK%0d at reset", p));
  cfg_write(12'h300, 32'hffff_ffff);
  cfg_expect(12'h300, cluster_fields, "PART_MAP_CLUSTER with every bit written");
  cfg_write(12'h300, 32'h9c63_1b1b);
  cfg_expect(12'h300, 32'h9c63_1b1b & cluster_fields, "PART_MAP_CLUSTER pattern");
  cfg_write(12'h304, 32'hffff_fffe);
  cfg_expect(12'h304, 32'h2, "PART_MAP_OTHER with every upper bit written");
  cfg_write(12'h304, 32'h1);
  cfg_expect(12'h304, 32'h1, "PART_MAP_OTHER");
  for (int p = 0; p < 4; p++) begin
    cfg_write(12'h310 + 4 * p, 32'hffff_0000 | (32'h1234 << p));
    cfg_expect(12'h310 + 4 * p, (32'h1234 << p) & 32'hffff, $sformatf("PART_MASK%0d", p));
  end
  cfg_write(12'h310, 32'h0);
  cfg_expect(12'h310, 32'h0, "PART_MASK0 zero");
  check_zero(12'h308);
  check_zero(12'h30c);
  check_zero(12'h320);
  check_zero(12'h33c);
  cfg_write(12'h300, 32'h0);
  cfg_write(12'h304, 32'h0);
  for (int p = 0; p < 4; p++) cfg_write(12'h310 + 4 * p, 32'h0000_ffff);
  cfg_expect(12'h300, 32'h0, "PART_MAP_CLUSTER restored");
  cfg_expect(12'h31c, 32'h0000_ffff, "PART_MASK3 restored");

  // at reset values every requester allocates as before
  behave_all(0, 100);
  warm_line(0, random_line());
endtask

// PARTITION FILLS
// Lines of one cache set are filled by clusters of different partitions. The
// bench knows from memory reads whether each access hit, and tracks for every
// line the mask it was allocated under and whether it is surely in the cache,
// surely not, or may have been replaced. Probes are ReadOnce from an I/O
// requester in a partition whose mask is zero, so they never allocate.
localparam int PartAbsent = 0;
localparam int PartMaybe = 1;
localparam int PartResident = 2;

logic [15:0] part_mask[4];
int part_of_cluster[int];
int part_other;
int part_status[line_addr_t];
logic [15:0] part_alloc[line_addr_t];

function int requester_partition(int r);
  return requesters[r].cluster ? part_of_cluster[r] : part_other;
endfunction

task set_partitions(logic [15:0] masks[4], int map[4], int other);
  logic [31:0] fields = '0;
  for (int c = 0; c < clusters && c < 16; c++) begin
    part_of_cluster[c] = map[c%4];
    fields[2*c+:2] = 2'(map[c%4]);
  end
  part_other = other;
  cfg_write(12'h300, fields);
  cfg_write(12'h304, 32'(other));
  for (int p = 0; p < 4; p++) begin
    part_mask[p] = masks[p];
    cfg_write(12'h310 + 4 * p, 32'(masks[p]));
  end
endtask

// lines of one cache and filter set, picked by the set bits PA[16:6]
function void part_lines(int unsigned set, int n, output line_addr_t lines[$]);
  lines = {};
  for (int k = 1; k <= n; k++) lines.push_back({line_addr_t'(k * 53 + 7), 11'(set)});
endfunction

task quiet_memory();
  int unsigned quiet = 0;
  for (int waited = 0; waited < 5000 && quiet < 40; waited++) begin
    quiet = (mem.idle() && xp.idle()) ? quiet + 1 : 0;
    tick();
  end
endtask

// a read (or a write-back after a ReadUnique) by requester r, and what it did to the cache
task part_access(int r, line_addr_t line, bit write_back);
  int p = requester_partition(r);
  int unsigned reads_before;
  int unsigned writes_before;
  bit missed;
  int status = part_status.exists(line) ? part_status[line] : PartAbsent;
  quiet_memory();
  reads_before  = mem.read_count;
  writes_before = mem.write_count;
  if (write_back) begin
    make_dirty(r, line);
    missed = mem.read_count != reads_before;
    issue_wait(r, REQ_WRITE_BACK_FULL, line);
  end else begin
    issue_wait(r, REQ_READ_SHARED, line);
    missed = mem.read_count != reads_before;
    if (requesters[r].state_of(line) inside {ST_SC, ST_UC}) issue_wait(r, REQ_EVICT, line);
  end
  if (status == PartResident)
    hn_report::check(!missed, $sformatf(
                     "partition %0d: 0x%0h read memory while it was in the cache", p, addr_of(line)
                     ));
  count(missed ? "partition fill" : "partition hit");
  if (missed && part_mask[p] != 0) begin
    foreach (part_status[other]) begin
      bit overlaps = (part_alloc[other] & part_mask[p]) != 0;
      if (other != line && part_status[other] == PartResident && overlaps)
        part_status[other] = PartMaybe;
    end
    part_alloc[line]  = part_mask[p];
    part_status[line] = PartResident;
  end else if (missed) begin
    part_status[line] = PartAbsent;
    if (write_back) begin
      quiet_memory();
      hn_report::check(
          mem.write_count > writes_before, $sformatf(
          "partition %0d, mask zero: write-back of 0x%0h not in memory", p, addr_of(line)));
    end
  end else begin
    hn_report::check(status != PartAbsent, $sformatf(
                     "partition %0d: 0x%0h hit, but no allocation could have put it in the cache",
                     p,
                     addr_of(
                         line
                     )
                     ));
    part_status[line] = PartResident;
  end
endtask

// every line probed, then no group of allocation masks holds more lines than ways
task part_probe(line_addr_t lines[$]);
  int io = clusters;
  logic [15:0] masks[$];
  int held[$];
  quiet_memory();
  foreach (lines[i]) begin
    int unsigned reads_before = mem.read_count;
    int status = part_status.exists(lines[i]) ? part_status[lines[i]] : PartAbsent;
    bit hit;
    issue_wait(io, REQ_READ_ONCE, lines[i]);
    hit = mem.read_count == reads_before;
    if (status == PartResident)
      hn_report::check(hit, $sformatf(
                       "0x%0h (allocated under mask %04h) left the cache",
                       addr_of(
                           lines[i]
                       ),
                       part_alloc[lines[i]]
                       ));
    if (status == PartAbsent)
      hn_report::check(
          !hit, $sformatf(
          "0x%0h is in the cache, but no allocation could have put it there", addr_of(lines[i])));
    part_status[lines[i]] = hit ? PartResident : PartAbsent;
    if (hit) begin
      int found = -1;
      foreach (masks[m]) if (masks[m] == part_alloc[lines[i]]) found = m;
      if (found < 0) begin
        masks.push_back(part_alloc[lines[i]]);
        held.push_back(1);
      end else held[found]++;
    end
  end
  for (int subset = 1; subset < (1 << masks.size()); subset++) begin
    logic [15:0] ways = '0;
    int lines_held = 0;
    foreach (masks[m])
    if (subset[m]) begin
      ways |= masks[m];
      lines_held += held[m];
    end
    hn_report::check(lines_held <= $countones(ways), $sformatf(
                     "%0d lines held in the ways %04h", lines_held, ways));
  end
  count("partition probe round");
endtask

task part_scenario(string name, int unsigned set, logic [15:0] masks[4], int map[4],
                   int unsigned accesses, bit keep_lines = 0);
  line_addr_t pools[4] [$];
  line_addr_t all  [$];
  hn_report::note({"partition scenario: ", name});
  if (!keep_lines) begin
    part_status.delete();
    part_alloc.delete();
  end
  set_partitions(masks, map, 3);
  for (int p = 0; p < 4; p++) begin
    line_addr_t lines[$];
    part_lines(set, 40, lines);
    for (int i = 0; i < 10; i++) pools[p].push_back(lines[10*p+i]);
    foreach (pools[p][i]) all.push_back(pools[p][i]);
  end
  for (int k = 0; k < accesses; k++) begin
    int c = hn_rng::below(clusters < 4 ? clusters : 4);
    int from = hn_rng::chance(85) ? c : hn_rng::below(4);
    line_addr_t line = pools[from][hn_rng::below(10)];
    part_access(c, line, hn_rng::chance(15));
    if (k % 40 == 39) part_probe(all);
  end
  part_probe(all);
endtask

task test_partition_fills();
  int map[4] = '{0, 1, 2, 3};
  behave_all(0, 100);
  part_scenario("disjoint masks", 11'h0a5, '{16'h000f, 16'h00f0, 16'h0f00, 16'h0000}, map, 120);
  part_scenario("masks changed, old lines stay", 11'h0a5, '{16'hf000, 16'h00f0, 16'h0f00, 16'h0000},
                map, 60, 1);
  part_scenario("overlapping masks", 11'h1c3, '{16'h00ff, 16'h0ff0, 16'hf000, 16'h0000}, map, 120);
  part_scenario("one way, two ways and two zero masks", 11'h2e1,
                '{16'h0001, 16'h0006, 16'h0000, 16'h0000}, '{0, 1, 2, 3}, 100);
  hn_report::check(
      counted("partition fill") > 50 && counted("partition hit") > 50, $sformatf(
      "%0d fills and %0d hits seen", counted("partition fill"), counted("partition hit")));
  set_partitions('{16'hffff, 16'hffff, 16'hffff, 16'hffff}, '{0, 0, 0, 0}, 0);
endtask

// WRITEDATACANCEL OF AN OPERAND
// Every atomic opcode cancels its operand, on a line no cluster holds and on a
// line dirty at another cluster. The atomic is not performed, its CompData is
// NDERR with zero data and full poison, and one record of source 2 is made. Eight cancels at once follow,
// then eight atomics whose operands must all be held at once, and a tracker
// filled with reads of every class.
task test_atomic_cancel();
  req_op_e ops[4] = '{REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE};
  line_addr_t lines[$];
  line_addr_t fillers[$];
  logic [31:0] status;
  logic [31:0] syndrome;
  longint unsigned start;
  longint unsigned first_answer;
  int unsigned early_dbids = 0;
  int unsigned most_in_use = 0;
  int unsigned cancels = 0;
  logic [31:0] address;
  cfg_write(12'h080, 32'h1);
  cfg_write(12'h24c, 32'h0);

  // one at a time
  foreach (ops[i]) begin
    for (int held = 0; held < 2; held++) begin
      line_addr_t line = random_line();
      int r = (held || i % 2) ? 0 : clusters;
      int unsigned size = (ops[i] == REQ_ATOMIC_COMPARE) ? 3 : 2;
      int unsigned offset = aligned_offset(ops[i], size);
      string what = $sformatf("%s cancelled on a line %s", ops[i].name(),
                              held ? "dirty at cluster 1" : "no cluster holds");
      hn_ext_txn txn;
      if (held) make_dirty(1, line);
      txn = atomics.issue_atomic(r, ops[i], ATOMIC_ADD, addr_of(line) + offset, size, 0,
                                 make_operand(ops[i], size, offset, 1, line), '0, '0, 1);
      wait_line(r, line);
      hn_report::check(txn.done, {what, ": not complete"});
      // AtomicStore is complete once its operand leaves, and the cancel is
      // recorded when the slice has taken it
      run(200);
      cfg_read(12'h080, status);
      cfg_read(12'h084, address);
      cfg_read(12'h08c, syndrome);
      hn_report::check(
          status[0] && !status[1] && status[2] && status[5:4] == 2'd2 &&
                         address == 32'(addr_of(line) + offset) && syndrome == 32'h0002_0005,
          $sformatf(
          "%s: ERR_STATUS %08h ERR_ADDR_LO %08h ERR_SYNDROME %08h, expected one uncorrected record of source 2 cause 5 at %08h",
          what,
          status,
          address,
          syndrome,
          32'(addr_of(line) + offset)
          ));
      cfg_expect(12'h24c, 32'(++cancels), "PROTOCOL_ERRORS after the cancels");
      cfg_write(12'h080, 32'h1);
      read_back('{line});
    end
  end

  // eight at once, one per operand entry
  for (int k = 0; k < 8; k++) lines.push_back(random_line());
  foreach (lines[k])
    void'(atomics.issue_atomic(k % requesters.size(), REQ_ATOMIC_LOAD, ATOMIC_ADD, addr_of(
          lines[k]) + 8 * k, 3, 0, make_operand(REQ_ATOMIC_LOAD, 3, 8 * k, 1, lines[k]), '0, '0, 1));
  wait_idle();
  run(20);
  cfg_expect(12'h240, 32'h0001_0000, "STATUS after eight cancels", 32'h0001_00ff);
  cfg_read(12'h24c, status);
  hn_report::check(status == 32'(cancels + 8), $sformatf(
                   "PROTOCOL_ERRORS %0d after %0d cancels", status, cancels + 8));
  cfg_write(12'h080, 32'h1);
  read_back(lines);

  // Every operand entry again. Each line is held by a cluster that answers
  // late, so all eight DBIDResps leave before the first snoop answer.
  lines = {};
  for (int k = 0; k < 8; k++) begin
    lines.push_back(random_line());
    issue_wait(3, REQ_READ_SHARED, lines[k]);
  end
  snoop_delay(3, 400);
  start_log();
  start = hn_report::cycle;
  foreach (lines[k])
    void'(atomics.issue_atomic(k % 3, REQ_ATOMIC_LOAD, ATOMIC_ADD, addr_of(lines[k]) + 8 * k, 3, 0,
                               make_operand(REQ_ATOMIC_LOAD, 3, 8 * k, 1, lines[k])));
  wait_idle();
  snoop_delay(3, 0);
  first_answer = snoop_answer_in(3, start);
  foreach (port_log[i])
    if (port_log[i].from_slice && port_log[i].channel == 1 &&
        port_log[i].opcode == int'(RSP_DBID_RESP) && port_log[i].cycle < first_answer)
      early_dbids++;
  logging = 0;
  hn_report::check(first_answer != 0 && early_dbids == 8, $sformatf(
                   "%0d DBIDResps before the first snoop answer at %0d, expected 8",
                   early_dbids,
                   first_answer
                   ));

  // every tracker entry again, reads of all four classes against slow memory
  fresh_lines(72, fillers);
  mem.read_latency_min = 1200;
  mem.read_latency_max = 1300;
  foreach (fillers[i]) begin
    requesters[i % 2 ? 3 : 2].issue(REQ_READ_SHARED, fillers[i], qos_t'((i % 4) << 2));
    tick();
  end
  for (int poll = 0; poll < 40; poll++) begin
    cfg_read(12'h240, status);
    if (int'(status[7:0]) > most_in_use) most_in_use = status[7:0];
    run(10);
  end
  hn_report::check(most_in_use == tracker_entries - 1, $sformatf(
                   "at most %0d tracker entries in use, expected %0d",
                   most_in_use,
                   tracker_entries - 1
                   ));
  wait_idle();
  mem.read_latency_min = 20;
  mem.read_latency_max = 60;
endtask
