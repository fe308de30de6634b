// TESTBENCH ENVIRONMENT AND TESTS

class hn_env;
  virtual hn_dev_if vif;
  node_id_t         home_id;
  node_id_t         mem_ids        [$];
  int unsigned      clusters;
  int unsigned      slices              = 2;
  int unsigned      tracker_entries     = TrackerEntries;
  int unsigned      sf_ways             = SfWays;  // filter ways of the slice under test
  bit               check_ids           = 1;  // identifier ranges of the slice
  longint unsigned  ready_bound         = 514;  // cycles from reset release to hn_ready

  // flits crossing the port, kept while a directed test asks for them
  bit               logging             = 0;
  hn_port_event_t   port_log       [$];

  hn_ref_model      ref_model;
  hn_requester      requesters     [$];
  hn_mem_model      mem;
  hn_xp_model       xp;
  hn_atomic_agent   atomics;

  int unsigned      counts[string];
  int unsigned      completed_total     = 0;
  longint unsigned  latency_sum         = 0;
  longint unsigned  latency_max         = 0;
  int unsigned      retry_ack_slack     = 0;
  longint unsigned  cycle_limit         = 200000;
  longint unsigned  request_timeout     = 20000;
  string            test_name;

  // random traffic
  int unsigned      weight[string];
  line_addr_t       pool           [$];
  int unsigned      issue_percent       = 50;
  int unsigned      max_outstanding     = 8;
  int unsigned      issued_random       = 0;
  bit               clusters_only       = 0;

  // event trace of one line, from +trace_line=<hex byte address>
  bit               tracing             = 0;
  line_addr_t       trace_line;

  // hit latency probe
  bit               watch               = 0;
  node_id_t         watch_tgt;
  txn_id_t          watch_txn;
  longint unsigned  watch_first_dat     = 0;

  function new(virtual hn_dev_if vif, node_id_t home_id, node_id_t cluster_ids[$],
               node_id_t io_ids[$], node_id_t mem_ids[$]);
    string names[];
    this.vif = vif;
    this.home_id = home_id;
    this.mem_ids = mem_ids;
    this.clusters = cluster_ids.size();
    names = new[cluster_ids.size() + io_ids.size()];
    foreach (cluster_ids[i]) begin
      hn_requester q = new(this, i, cluster_ids[i], 1, $sformatf("cluster%0d", i));
      requesters.push_back(q);
      names[i] = q.name;
    end
    foreach (io_ids[i]) begin
      hn_requester q = new(this, clusters + i, io_ids[i], 0, $sformatf("io%0d", i));
      requesters.push_back(q);
      names[clusters+i] = q.name;
    end
    ref_model = new(requesters.size(), names);
    begin
      pa_t traced;
      if ($value$plusargs("trace_line=%h", traced)) begin
        tracing = 1;
        trace_line = line_of(traced);
      end
    end
    mem = new(this, mem_ids);
    xp  = new(this, vif);
    atomics = new(this);
  endfunction

  // ROUTING
  function void trace(line_addr_t line, string what);
    if (tracing && line == trace_line)
      $display("trace %0d 0x%0h: %s", hn_report::cycle, addr_of(line), what);
  endfunction

  function void count(string what);
    if (counts.exists(what)) counts[what]++;
    else counts[what] = 1;
  endfunction

  function int unsigned counted(string what);
    return counts.exists(what) ? counts[what] : 0;
  endfunction

  function int requester_of(node_id_t id);
    foreach (requesters[r]) if (requesters[r].id == id) return r;
    return -1;
  endfunction

  function bit is_cluster(node_id_t id);
    int r = requester_of(id);
    return r >= 0 && requesters[r].cluster;
  endfunction

  function void send_req(req_flit_t flit);
    xp.req_out.push_back(flit);
  endfunction

  function void send_rsp(rsp_flit_t flit);
    xp.rsp_out.push_back(flit);
  endfunction

  function void send_dat(dat_flit_t flit);
    xp.dat_out.push_back(flit);
  endfunction

  // direct cache transfer travels between requesters, outside the slice
  function void forward_dat(dat_flit_t flit);
    int r = requester_of(flit.tgt_id);
    if (r >= 0) requesters[r].dat_in.push_back(flit);
    else hn_report::fail($sformatf("forward to node 0x%0h, no requester", flit.tgt_id));
  endfunction

  function void slice_dat_seen(dat_flit_t flit);
    if (watch && watch_first_dat == 0 && flit.tgt_id == watch_tgt && flit.txn_id == watch_txn &&
        flit.opcode == DAT_COMP_DATA)
      watch_first_dat = hn_report::cycle;
  endfunction

  function void port_event(bit from_slice, int channel, node_id_t node, int opcode, int txn_id,
                           pa_t addr);
    hn_port_event_t event_record;
    if (!logging) return;
    event_record.cycle = hn_report::cycle;
    event_record.from_slice = from_slice;
    event_record.channel = channel;
    event_record.node = node;
    event_record.opcode = opcode;
    event_record.txn_id = txn_id;
    event_record.line = line_of(addr);
    port_log.push_back(event_record);
  endfunction

  // first cycle of a matching flit at or after a cycle, or zero
  function longint unsigned first_event(bit from_slice, int channel, node_id_t node, int opcode,
                                        longint unsigned after = 0, int txn_id = -1);
    foreach (port_log[i])
    if (port_log[i].from_slice == from_slice && port_log[i].channel == channel &&
          port_log[i].node == node && port_log[i].opcode == opcode && port_log[i].cycle >= after &&
          (txn_id < 0 || port_log[i].txn_id == txn_id))
      return port_log[i].cycle;
    return 0;
  endfunction

  function void start_log();
    port_log = {};
    logging  = 1;
  endfunction

  // ISOLATION SIDEBAND
  function void isolate(int r);
    vif.cp_hn_isolate[r] <= 1'b1;
    requesters[r].isolate();
    count("cluster isolated");
  endfunction

  // ARRAY BACKDOOR
  // Bank 0 and the first macro column only, which holds way 0 of a tag or
  // filter row and granule 0 of a data word, in the small build.
  task flip_stored(int array, int unsigned row, int unsigned bit_index);
    vif.bd_array <= 2'(array);
    vif.bd_row   <= 12'(row);
    vif.bd_bit   <= 8'(bit_index);
    vif.bd_flip  <= 1'b1;
    tick();
    vif.bd_flip <= 1'b0;
    tick();
  endtask

  task stored_bit(int array, int unsigned row, int unsigned bit_index, output bit value);
    vif.bd_array <= 2'(array);
    vif.bd_row   <= 12'(row);
    vif.bd_bit   <= 8'(bit_index);
    tick();
    tick();
    value = vif.bd_value;
  endtask

  // a snoop with no request of another requester on its line came from the home itself
  function bit other_request(line_addr_t line, int self);
    foreach (requesters[r]) if (r != self && requesters[r].busy(line)) return 1;
    return 0;
  endfunction

  // CYCLE
  task tick();
    @(posedge vif.clk);
    hn_report::cycle++;
    xp.sample();
    xp.deliver();
    foreach (requesters[r]) requesters[r].step();
    mem.step();
    xp.drive();
    if (hn_report::cycle % 512 == 0) check_timeouts();
    if (hn_report::cycle >= cycle_limit) begin
      hn_report::fail($sformatf(
                      "watchdog: test %s still running after %0d cycles", test_name, cycle_limit));
      list_outstanding();
      finish();
    end
  endtask

  task run(int unsigned cycles);
    repeat (cycles) tick();
  endtask

  function void check_timeouts();
    foreach (requesters[r]) begin
      foreach (requesters[r].by_txn[key]) begin
        hn_txn txn = requesters[r].by_txn[key];
        if (txn.issued + request_timeout < hn_report::cycle && txn.retries < 1000) begin
          hn_report::fail($sformatf(
                          "%s %s 0x%0h waits over %0d cycles",
                          requesters[r].name,
                          txn.op.name(),
                          addr_of(
                              txn.line
                          ),
                          request_timeout
                          ));
          txn.retries = 1000;
        end
      end
    end
  endfunction

  function void list_outstanding();
    int shown = 0;
    foreach (requesters[r]) begin
      foreach (requesters[r].by_txn[key]) begin
        hn_txn txn = requesters[r].by_txn[key];
        if (shown++ < 12)
          $display(
              "  outstanding: %s %s 0x%0h TxnID 0x%0h since %0d, retried %0b, beats %b, comp %0b dbid %0b",
              requesters[r].name,
              txn.op.name(),
              addr_of(
                  txn.line
              ),
              txn.txn_id,
              txn.issued,
              txn.retried,
              txn.beats,
              txn.comp,
              txn.dbid_seen
          );
      end
    end
    $display("  memory reads %0d writes %0d waiting, crosspoint idle %0b", mem.reads.size(),
             mem.writes.size(), xp.idle());
  endfunction

  function bit requesters_idle();
    foreach (requesters[r]) begin
      if (requesters[r].outstanding() != 0 || requesters[r].late_dat.size() != 0 ||
          requesters[r].late_ack.size() != 0 || requesters[r].snp_in.size() != 0)
        return 0;
    end
    return 1;
  endfunction

  task wait_idle(int unsigned limit = 20000);
    longint unsigned start = hn_report::cycle;
    while (!(requesters_idle() && xp.idle()) && hn_report::cycle - start < limit) tick();
    if (!(requesters_idle() && xp.idle())) begin
      hn_report::fail($sformatf("traffic did not drain within %0d cycles", limit));
      list_outstanding();
    end
  endtask

  // RESET
  task reset_slice();
    int unsigned waited = 0;
    vif.rst_n <= 1'b0;
    vif.noc_ready <= 1'b0;
    vif.cp_hn_isolate <= '0;
    vif.bd_flip <= 1'b0;
    vif.xp_hn_cfg <= '0;
    xp.idle_outputs();
    repeat (8) @(posedge vif.clk);
    vif.rst_n <= 1'b1;
    xp.reset();
    while (vif.hn_ready !== 1'b1 && waited < 2100) begin
      tick();
      waited++;
    end
    hn_report::check(vif.hn_ready === 1'b1 && waited <= ready_bound, $sformatf(
                     "hn_ready after %0d cycles, bound %0d", waited, ready_bound));
    hn_report::note($sformatf("hn_ready after %0d cycles", waited));
    vif.noc_ready <= 1'b1;
    tick();
  endtask

  // CONFIGURATION ACCESS
  task cfg_access(bit write, int unsigned offset, logic [31:0] wdata, logic [3:0] strb,
                  output logic [31:0] rdata, output logic err);
    int unsigned waited = 0;
    vif.xp_hn_cfg <= '{
        valid: 1'b1,
        write: write,
        offset: CfgOffsetWidth'(offset >> 2),
        strb: strb,
        wdata: wdata
    };
    tick();
    vif.xp_hn_cfg <= '0;
    while (vif.hn_xp_cfg.valid !== 1'b1 && waited < 64) begin
      tick();
      waited++;
    end
    hn_report::check(vif.hn_xp_cfg.valid === 1'b1, $sformatf(
                     "no answer to the configuration access at 0x%03h", offset));
    rdata = vif.hn_xp_cfg.rdata;
    err   = vif.hn_xp_cfg.err;
    tick();
  endtask

  task cfg_read(int unsigned offset, output logic [31:0] rdata);
    logic err;
    cfg_access(0, offset, '0, '0, rdata, err);
    hn_report::check(err === 1'b0, $sformatf("configuration read of 0x%03h answered err", offset));
  endtask

  task cfg_write(int unsigned offset, logic [31:0] wdata, logic [3:0] strb = 4'hf);
    logic [31:0] rdata;
    logic err;
    cfg_access(1, offset, wdata, strb, rdata, err);
    hn_report::check(err === 1'b0, $sformatf("configuration write of 0x%03h answered err", offset));
  endtask

  task cfg_expect(int unsigned offset, logic [31:0] expected, string name, logic [31:0] mask = '1);
    logic [31:0] rdata;
    cfg_read(offset, rdata);
    hn_report::check(
        (rdata & mask) === (expected & mask), $sformatf(
        "%s (0x%03h) reads %08h, expected %08h under mask %08h", name, offset, rdata, expected, mask
        ));
  endtask

  // node information word of the slice page
  task check_page();
    int unsigned waited = 0;
    vif.xp_hn_cfg <= '{valid: 1'b1, write: 1'b0, offset: '0, strb: '0, wdata: '0};
    tick();
    vif.xp_hn_cfg <= '0;
    while (vif.hn_xp_cfg.valid !== 1'b1 && waited < 32) begin
      tick();
      waited++;
    end
    hn_report::check(
        vif.hn_xp_cfg.valid === 1'b1 && vif.hn_xp_cfg.err === 1'b0 &&
                     vif.hn_xp_cfg.rdata[3:0] == 4'(NODE_SLICE) &&
                     vif.hn_xp_cfg.rdata[14:8] == home_id,
        $sformatf(
        "NODE_INFO read gave valid %0b err %0b data %08h",
        vif.hn_xp_cfg.valid,
        vif.hn_xp_cfg.err,
        vif.hn_xp_cfg.rdata
        ));
  endtask

  // LINES
  function line_addr_t random_line();
    line_addr_t line;
    line = {hn_rng::next(), hn_rng::next()};
    line[LineAddrWidth-1:26] = '0;
    return line;
  endfunction

  // lines that agree in PA[19:6], so they share a cache set and a filter set
  function void set_lines(int n, output line_addr_t lines[$]);
    logic [13:0] set = 14'(hn_rng::next());
    lines = {};
    for (int k = 1; k <= n; k++)
    lines.push_back({line_addr_t'(k * 37 + hn_rng::below(16) * 4096), set});
  endfunction

  function void random_pool(int n);
    pool = {};
    while (pool.size() < n) begin
      line_addr_t line = random_line();
      if (!(line inside {pool})) pool.push_back(line);
    end
  endfunction

  // RANDOM TRAFFIC
  function void default_mix();
    weight.delete();
    weight["ReadShared"] = 30;
    weight["ReadUnique"] = 12;
    weight["CleanUnique"] = 8;
    weight["Evict"] = 6;
    weight["WriteBackFull"] = 10;
    weight["WriteEvictFull"] = 4;
    weight["store"] = 20;
    weight["drop"] = 3;
    weight["ReadOnce"] = 10;
    weight["WriteUniqueFull"] = 4;
    weight["WriteUniquePtl"] = 4;
  endfunction

  function bit action_legal(hn_requester q, string action, cache_state_e st);
    case (action)
      "store": return q.cluster && is_unique(st);
      "drop":  return q.cluster && (st == ST_SC || st == ST_UC);
      default: return q.legal_op(op_of(action), st);
    endcase
  endfunction

  static function req_op_e op_of(string action);
    case (action)
      "ReadShared": return REQ_READ_SHARED;
      "ReadClean": return REQ_READ_CLEAN;
      "ReadUnique": return REQ_READ_UNIQUE;
      "CleanUnique": return REQ_CLEAN_UNIQUE;
      "MakeUnique": return REQ_MAKE_UNIQUE;
      "Evict": return REQ_EVICT;
      "WriteBackFull": return REQ_WRITE_BACK_FULL;
      "WriteEvictFull": return REQ_WRITE_EVICT_FULL;
      "ReadOnce": return REQ_READ_ONCE;
      "WriteUniqueFull": return REQ_WRITE_UNIQUE_FULL;
      "WriteUniquePtl": return REQ_WRITE_UNIQUE_PTL;
      default: return REQ_LCRD_RETURN;
    endcase
  endfunction

  function qos_t random_qos();
    return qos_t'(hn_rng::next());
  endfunction

  function void act(hn_requester q, string action, line_addr_t line);
    case (action)
      "store": q.store(line);
      "drop":  q.silent_drop(line);
      default: begin
        q.issue(op_of(action), line, random_qos());
        issued_random++;
      end
    endcase
  endfunction

  function void random_issue();
    int r = clusters_only ? hn_rng::below(clusters) : hn_rng::below(requesters.size());
    hn_requester q = requesters[r];
    line_addr_t line = pool[hn_rng::below(pool.size())];
    cache_state_e st = q.state_of(line);
    string choices[$];
    int unsigned total = 0;
    int unsigned pick;
    if (q.busy(line) || q.outstanding() >= max_outstanding) return;
    foreach (weight[action]) begin
      if (weight[action] > 0 && action_legal(q, action, st)) begin
        choices.push_back(action);
        total += weight[action];
      end
    end
    if (total == 0) return;
    pick = hn_rng::below(total);
    foreach (choices[i]) begin
      if (pick < weight[choices[i]]) begin
        act(q, choices[i], line);
        return;
      end
      pick -= weight[choices[i]];
    end
  endfunction

  task random_traffic(int unsigned requests);
    int unsigned target = issued_random + requests;
    while (issued_random < target) begin
      if (hn_rng::chance(issue_percent)) random_issue();
      tick();
    end
  endtask

  // every line of the pool read once by an I/O requester and checked
  task final_sweep(line_addr_t lines[$]);
    hn_requester io = requesters[clusters];
    foreach (lines[i]) begin
      while (io.outstanding() >= 8) tick();
      io.issue(REQ_READ_ONCE, lines[i], '0);
      tick();
    end
    wait_idle();
  endtask

  // DIRECTED HELPERS
  task issue_wait(int r, req_op_e op, line_addr_t line, int unsigned limit = 5000);
    longint unsigned start = hn_report::cycle;
    requesters[r].issue(op, line, random_qos());
    while (requesters[r].busy(line) && hn_report::cycle - start < limit) tick();
    hn_report::check(!requesters[r].busy(line), $sformatf(
                     "%s %s 0x%0h not complete in %0d cycles",
                     requesters[r].name,
                     op.name(),
                     addr_of(
                         line
                     ),
                     limit
                     ));
  endtask

  // brings a line into the system cache with a ReadShared and an Evict
  task warm_line(int r, line_addr_t line);
    if (requesters[r].state_of(line) == ST_I) issue_wait(r, REQ_READ_SHARED, line);
    if (requesters[r].state_of(line) inside {ST_SC, ST_UC}) issue_wait(r, REQ_EVICT, line);
  endtask

  // unique and dirty at one requester
  task make_dirty(int r, line_addr_t line);
    cache_state_e st = requesters[r].state_of(line);
    if (!is_unique(st))
      issue_wait(r, (st == ST_SC || st == ST_SD) ? REQ_CLEAN_UNIQUE : REQ_READ_UNIQUE, line);
    if (is_unique(requesters[r].state_of(line))) requesters[r].store(line);
  endtask

  // END OF TEST
  function void final_checks();
    xp.check_credits_home();
    foreach (requesters[r]) begin
      for (int c = 0; c < QosClasses; c++) begin
        if (requesters[r].isolated) continue;
        hn_report::check(requesters[r].grants[c] == 0, $sformatf(
                         "%s holds %0d unused PCrdGrants of class %0d",
                         requesters[r].name,
                         requesters[r].grants[c],
                         c
                         ));
        hn_report::check(
            requesters[r].grant_total[c] == requesters[r].retry_acks[c] || requesters[r].isolated,
            $sformatf(
            "%s class %0d: %0d RetryAcks, %0d PCrdGrants",
            requesters[r].name,
            c,
            requesters[r].retry_acks[c],
            requesters[r].grant_total[c]
            ));
      end
    end
  endfunction

  function void summary();
    $display("---- %s: %0d requests completed, %0d values checked (%0d poisoned)", test_name,
             completed_total, ref_model.observed, ref_model.poisoned_reads);
    $display("---- memory: %0d reads, %0d writes, %0d error beats", mem.read_count,
             mem.write_count, mem.error_beats);
    foreach (mem.max_reads[p])
    $display("---- memory port %0d: at most %0d reads in flight", p, mem.max_reads[p]);
    foreach (mem.max_writes[p])
    $display(
        "---- memory port %0d: at most %0d writes waiting for CompDBIDResp", p, mem.max_writes[p]
    );
    $display("---- slice credits held by the crosspoint at most: REQ %0d RSP %0d DAT %0d",
             xp.max_credits[0], xp.max_credits[1], xp.max_credits[3]);
    if (completed_total > 0)
      $display("---- mean request latency %0d cycles, longest %0d", latency_sum / completed_total,
               latency_max);
    foreach (counts[what]) $display("cover %s: %0d", what, counts[what]);
  endfunction

  function void finish();
    summary();
    $display("%0d passed, %0d failed", hn_report::passed, hn_report::failed);
    if (hn_report::failed != 0 || hn_report::passed == 0) $fatal(1, "test %s failed", test_name);
    $finish;
  endfunction

  // TESTS
  task run_test(string name);
    test_name = name;
    hn_report::note($sformatf(
                    "test %s, slice 0x%0h, %0d clusters, %0d memory ports",
                    name,
                    home_id,
                    clusters,
                    mem_ids.size()
                    ));
    reset_slice();
    check_page();
    mem.read_limit  = 64 / slices;
    mem.write_limit = 32 / slices;
    case (name)
      "smoke": test_smoke();
      "core": test_core();
      "random_core": test_random_core();
      "random": test_random(4000, 64, 20, 10);
      "random_backpressure": test_random(2500, 32, 60, 40);
      "retry": test_retry();
      "collide": test_collide();
      "writeback_race": test_writeback_race();
      "filter_evict": test_filter_evict();
      "one_line_per_slot": test_one_line_per_slot();
      "busy_victim": test_busy_victim();
      "victim_after_cam": test_victim_after_cam();
      "unique_after_invalidate": test_unique_after_invalidate();
      "memory_errors": test_memory_errors();
      "throughput": test_throughput();
      "hit_latency": test_hit_latency();
      default: begin
        bit known;
        run_more_tests(name, known);
        if (!known) run_atomic_tests(name, known);
        if (!known) run_ras_tests(name, known);
        if (!known) run_cam_tests(name, known);
        if (!known) run_closure_tests(name, known);
        if (!known) run_review_tests(name, known);
        if (!known) run_decide_tests(name, known);
        if (!known) run_retry_tests(name, known);
        if (!known) hn_report::fail({"unknown test ", name});
      end
    endcase
    wait_idle();
    // Dirty cache victims drain to memory after the last request completes,
    // so the port must be quiet for 100 cycles.
    begin
      int unsigned quiet = 0;
      for (int waited = 0; waited < 5000 && quiet < 100; waited++) begin
        quiet = (mem.idle() && xp.idle()) ? quiet + 1 : 0;
        tick();
      end
    end
    run(20);
    final_checks();
    finish();
  endtask

  task test_smoke();
    line_addr_t line = random_line();
    issue_wait(0, REQ_READ_SHARED, line);
    issue_wait(1, REQ_READ_SHARED, line);
    issue_wait(1, REQ_READ_UNIQUE, line);
    requesters[1].store(line);
    issue_wait(0, REQ_READ_SHARED, line);
    issue_wait(clusters, REQ_READ_ONCE, line);
    make_dirty(0, line);
    issue_wait(0, REQ_WRITE_BACK_FULL, line);
    issue_wait(clusters, REQ_WRITE_UNIQUE_FULL, line);
    issue_wait(1, REQ_READ_SHARED, line);
    issue_wait(clusters + 1, REQ_WRITE_UNIQUE_PTL, line);
    issue_wait(2, REQ_READ_UNIQUE, line);
    requesters[2].store(line);
    issue_wait(2, REQ_WRITE_BACK_FULL, line);
    issue_wait(3, REQ_READ_SHARED, line);
    hn_report::check(completed_total == 13, $sformatf("smoke completed %0d of 13", completed_total
                     ));
  endtask

  // the coherent core: ReadShared, ReadUnique, CleanUnique, WriteBackFull, Evict
  task test_core();
    line_addr_t line = random_line();
    issue_wait(0, REQ_READ_SHARED, line);
    issue_wait(1, REQ_READ_SHARED, line);
    issue_wait(1, REQ_READ_UNIQUE, line);
    requesters[1].store(line);
    issue_wait(0, REQ_READ_SHARED, line);
    issue_wait(2, REQ_READ_UNIQUE, line);
    requesters[2].store(line);
    issue_wait(2, REQ_WRITE_BACK_FULL, line);
    issue_wait(3, REQ_READ_SHARED, line);
    issue_wait(0, REQ_READ_SHARED, line);
    if (requesters[0].state_of(line) inside {ST_SC, ST_SD}) issue_wait(0, REQ_CLEAN_UNIQUE, line);
    if (is_unique(requesters[0].state_of(line))) requesters[0].store(line);
    issue_wait(1, REQ_READ_SHARED, line);
    if (requesters[1].state_of(line) inside {ST_SC, ST_UC}) issue_wait(1, REQ_EVICT, line);
    issue_wait(3, REQ_READ_UNIQUE, line);
    requesters[3].store(line);
    issue_wait(3, REQ_WRITE_BACK_FULL, line);
    issue_wait(2, REQ_READ_SHARED, line);
  endtask

  task test_random_core();
    weight.delete();
    weight["ReadShared"] = 30;
    weight["ReadUnique"] = 12;
    weight["CleanUnique"] = 8;
    weight["Evict"] = 6;
    weight["WriteBackFull"] = 10;
    weight["store"] = 20;
    weight["drop"] = 3;
    random_pool(48);
    clusters_only = 1;
    xp.stall_percent = 20;
    xp.idle_percent = 10;
    foreach (requesters[r]) requesters[r].snoop_delay_max = 8;
    issue_percent = 60;
    random_traffic(3000);
    wait_idle();
    clusters_only = 0;
  endtask

  task test_random(int unsigned requests, int unsigned lines, int unsigned stall,
                   int unsigned idle);
    default_mix();
    random_pool(lines);
    xp.stall_percent = stall;
    xp.idle_percent = idle;
    mem.read_latency_min = 10;
    mem.read_latency_max = 120;
    foreach (requesters[r]) begin
      requesters[r].snoop_delay_max = (stall > 30) ? 40 : 8;
      requesters[r].wb_data_delay = (r % 2) * 30;
      requesters[r].store_poison_percent = 2;
    end
    issue_percent = 60;
    random_traffic(requests);
    wait_idle();
    final_sweep(pool);
  endtask

  // far more requests than tracker entries, held by slow snoop answers
  task test_retry();
    int unsigned acks = 0;
    default_mix();
    weight["ReadUnique"] = 30;
    weight["ReadShared"] = 20;
    random_pool(16);
    foreach (requesters[r]) begin
      requesters[r].snoop_delay_min = 100;
      requesters[r].snoop_delay_max = 300;
    end
    mem.read_latency_min = 200;
    mem.read_latency_max = 400;
    max_outstanding = 16;
    issue_percent = 100;
    random_traffic(2000);
    wait_idle(60000);
    foreach (requesters[r])
      foreach (requesters[r].retry_acks[c]) acks += requesters[r].retry_acks[c];
    hn_report::check(acks > 0, "no RetryAck seen: the tracker never filled");
    hn_report::note($sformatf("%0d RetryAcks", acks));
    final_sweep(pool);
  endtask

  task test_collide();
    line_addr_t lines[$];
    default_mix();
    set_lines(4, lines);
    pool = lines;
    pool.push_back(lines[0]);
    xp.stall_percent = 20;
    foreach (requesters[r]) requesters[r].snoop_delay_max = 20;
    issue_percent = 80;
    random_traffic(2500);
    wait_idle();
    final_sweep(lines);
  endtask

  task test_writeback_race();
    weight.delete();
    weight["ReadShared"] = 20;
    weight["ReadUnique"] = 20;
    weight["CleanUnique"] = 5;
    weight["store"] = 30;
    weight["WriteBackFull"] = 30;
    weight["WriteEvictFull"] = 15;
    weight["Evict"] = 5;
    weight["ReadOnce"] = 5;
    random_pool(4);
    foreach (requesters[r]) begin
      requesters[r].wb_data_delay = (r < 2) ? 40 : 0;
      requesters[r].snoop_delay_max = 10;
      requesters[r].fwd_percent = 50;
    end
    issue_percent = 80;
    random_traffic(2500);
    wait_idle();
    final_sweep(pool);
    hn_report::check(counted("snoop meets a request in flight") > 0,
                     "no snoop met a writeback in flight");
  endtask

  // more lines in one filter set than it has ways, all kept by their holders
  task test_filter_evict();
    line_addr_t lines[$];
    weight.delete();
    weight["ReadShared"] = 40;
    weight["ReadUnique"] = 20;
    weight["store"] = 30;
    set_lines(40, lines);
    pool = lines;
    clusters_only = 1;
    foreach (requesters[r]) requesters[r].snoop_delay_max = 10;
    issue_percent = 70;
    random_traffic(2000);
    wait_idle();
    clusters_only = 0;
    final_sweep(lines);
    hn_report::check(counted("home snoop with no request on the line") > 0,
                     "no back-invalidation seen in a full filter set");
  endtask

  // dirty back-invalidation beside a fill of the same entry
  task test_one_line_per_slot();
    line_addr_t lines[$];
    set_lines(24, lines);
    for (int i = 0; i < 16; i++) make_dirty(0, lines[i]);
    for (int i = 16; i < 24; i++) requesters[1].issue(REQ_READ_SHARED, lines[i], '0);
    wait_idle();
    for (int i = 0; i < 24; i++)
      if (requesters[2].state_of(lines[i]) == ST_I)
        requesters[2].issue(REQ_READ_SHARED, lines[i], '0);
    wait_idle();
    hn_report::check(counted("home snoop with no request on the line") > 0,
                     "no back-invalidation of a dirty line seen");
  endtask

  // writebacks in flight must not be chosen as victims
  task test_busy_victim();
    line_addr_t lines[$];
    set_lines(20, lines);
    for (int i = 0; i < 16; i++) make_dirty(0, lines[i]);
    requesters[0].wb_data_delay = 400;
    for (int i = 0; i < 16; i++) requesters[0].issue(REQ_WRITE_BACK_FULL, lines[i], '0);
    run(20);
    for (int i = 16; i < 20; i++) requesters[1].issue(REQ_READ_SHARED, lines[i], '0);
    wait_idle();
    requesters[0].wb_data_delay = 0;
    for (int i = 0; i < 20; i++)
      if (requesters[2].state_of(lines[i]) == ST_I)
        requesters[2].issue(REQ_READ_SHARED, lines[i], '0);
    wait_idle();
  endtask

  // a read that passed the CAM while its line leaves for the victim buffer
  task test_victim_after_cam();
    line_addr_t lines[$];
    mem.write_latency_min = 150;
    mem.write_latency_max = 300;
    mem.read_latency_min  = 5;
    mem.read_latency_max  = 20;
    for (int trial = 0; trial < 6; trial++) begin
      set_lines(24, lines);
      make_dirty(0, lines[0]);
      issue_wait(0, REQ_WRITE_BACK_FULL, lines[0]);
      for (int i = 1; i < 24; i++) begin
        requesters[3].issue(REQ_READ_SHARED, lines[i], '0);
        if (i == 8 + 2 * trial) requesters[2].issue(REQ_READ_SHARED, lines[0], '0);
        tick();
      end
      wait_idle();
      for (int i = 1; i < 24; i++)
      if (requesters[3].state_of(lines[i]) inside {ST_SC, ST_UC})
        requesters[3].issue(REQ_EVICT, lines[i], '0);
      if (requesters[2].state_of(lines[0]) inside {ST_SC, ST_UC})
        issue_wait(2, REQ_EVICT, lines[0]);
      wait_idle();
      warm_line(1, lines[0]);
    end
  endtask

  // no unique grant while another copy has not answered its snoop
  task test_unique_after_invalidate();
    line_addr_t line;
    for (int trial = 0; trial < 4; trial++) begin
      // sharers, then a ReadUnique or CleanUnique against a slow sharer
      line = random_line();
      issue_wait(2, REQ_READ_SHARED, line);
      issue_wait(3, REQ_READ_SHARED, line);
      issue_wait(1, REQ_READ_SHARED, line);
      requesters[2].snoop_delay_min = 200;
      requesters[2].snoop_delay_max = 200;
      if (trial % 2 == 0) issue_wait(1, REQ_READ_UNIQUE, line);
      else if (requesters[1].state_of(line) inside {ST_SC, ST_SD})
        issue_wait(1, REQ_CLEAN_UNIQUE, line);
      if (is_unique(requesters[1].state_of(line))) requesters[1].store(line);
      requesters[2].snoop_delay_min = 0;
      requesters[2].snoop_delay_max = 0;
      wait_idle();

      // dirty owner shared with a slow sharer, then a ReadUnique
      line = random_line();
      make_dirty(0, line);
      issue_wait(2, REQ_READ_SHARED, line);
      requesters[2].snoop_delay_min = 200;
      requesters[2].snoop_delay_max = 200;
      issue_wait(1, REQ_READ_UNIQUE, line);
      if (is_unique(requesters[1].state_of(line))) requesters[1].store(line);
      requesters[2].snoop_delay_min = 0;
      requesters[2].snoop_delay_max = 0;
      wait_idle();
      issue_wait(3, REQ_READ_SHARED, line);
    end
    hn_report::check(counted("snoop SNP_UNIQUE") + counted("snoop SNP_CLEAN_INVALID") + counted(
                     "snoop SNP_UNIQUE_FWD") > 0, "no invalidating snoop seen");
  endtask

  task test_memory_errors();
    default_mix();
    random_pool(24);
    for (int i = 0; i < 6; i++) mem.read_error_lines[pool[i]] = 1;
    for (int i = 6; i < 12; i++) mem.write_error_lines[pool[i]] = 1;
    issue_percent = 60;
    random_traffic(1500);
    wait_idle();
    final_sweep(pool);
    hn_report::check(mem.error_beats > 0, "no memory read error was returned");
    hn_report::check(ref_model.poisoned_reads > 0, "no poisoned line reached a requester");
    hn_report::check(counted("CompData beat with DERR") > 0,
                     "no CompData made from a failed memory read carried DERR");
  endtask

  // ReadShared and Evict on lines the cache holds, no snoops
  task test_throughput();
    int unsigned per_cluster = 32;
    longint unsigned start;
    int unsigned done_start;
    int unsigned shared_start;
    int unsigned window = 2000;
    real passes;
    real lines_rate;
    random_pool(per_cluster * clusters);
    for (int c = 0; c < clusters; c++)
      for (int i = 0; i < per_cluster; i++)
        requesters[c].issue(REQ_READ_SHARED, pool[c*per_cluster+i], '0);
    wait_idle();
    for (int c = 0; c < clusters; c++)
      for (int i = 0; i < per_cluster; i++)
        if (requesters[c].state_of(pool[c*per_cluster+i]) inside {ST_SC, ST_UC})
          requesters[c].issue(REQ_EVICT, pool[c*per_cluster+i], '0);
    wait_idle();
    start = hn_report::cycle;
    while (hn_report::cycle < start + 500 + window) begin
      if (hn_report::cycle == start + 500) begin
        done_start   = completed_total;
        shared_start = counted("complete REQ_READ_SHARED");
      end
      for (int c = 0; c < clusters; c++) begin
        line_addr_t  line = pool[c*per_cluster+hn_rng::below(per_cluster)];
        hn_requester q = requesters[c];
        if (q.busy(line) || q.outstanding() >= 16) continue;
        if (q.state_of(line) == ST_I) q.issue(REQ_READ_SHARED, line, '0);
        else if (q.state_of(line) inside {ST_SC, ST_UC}) q.issue(REQ_EVICT, line, '0);
      end
      tick();
    end
    passes = real'(completed_total - done_start) / window;
    lines_rate = real'(counted("complete REQ_READ_SHARED") - shared_start) / window;
    $display("RESULT passes per cycle %0.3f (target 0.8), ReadShared lines per cycle %0.3f",
             passes, lines_rate);
    hn_report::check(passes >= 0.8, $sformatf("%0.3f passes per cycle, below 0.8", passes));
    wait_idle();
  endtask

  // first CompData beat after an unloaded ReadShared hit
  task test_hit_latency();
    longint unsigned worst = 0;
    longint unsigned best = 1000;
    for (int trial = 0; trial < 8; trial++) begin
      line_addr_t line = random_line();
      longint unsigned sent;
      longint unsigned latency;
      int unsigned reads_before;
      warm_line(1, line);
      run(100);
      reads_before = mem.read_count;
      requesters[0].issue(REQ_READ_SHARED, line, '0);
      watch = 1;
      watch_tgt = requesters[0].id;
      watch_txn = requesters[0].by_line[line].txn_id;
      watch_first_dat = 0;
      while (xp.last_req.txn_id != watch_txn || xp.last_req.src_id != watch_tgt) tick();
      sent = xp.last_req_sent;
      while (watch_first_dat == 0 && hn_report::cycle < sent + 500) tick();
      watch   = 0;
      latency = watch_first_dat - 1 - sent;
      if (latency > worst) worst = latency;
      if (latency < best) best = latency;
      wait_idle();
      hn_report::check(
          mem.read_count == reads_before, $sformatf(
          "ReadShared of 0x%0h after a fill and an Evict read memory again", addr_of(line)));
      issue_wait(0, REQ_EVICT, line);
    end
    $display(
        "RESULT ReadShared hit latency through the slice %0d to %0d cycles (slice budget 10, limit 13)",
        best, worst);
    hn_report::check(worst <= 13, $sformatf("hit latency %0d cycles in the slice, over 13", worst));
  endtask

  `include "hn_tests.svh"
  `include "hn_atomic_tests.svh"
  `include "hn_ras_tests.svh"
  `include "hn_cam_tests.svh"
  `include "hn_closure_tests.svh"
  `include "hn_review_tests.svh"
  `include "hn_decide_tests.svh"
  `include "hn_retry_tests.svh"
endclass
