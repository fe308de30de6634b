// Home rule tests of tb, included inside the module.

// ADDRESSES
localparam pa_t RuleBase = 48'h0000_0800_0000;
localparam int unsigned RuleLostRounds = 16;  // spacings of the CopyBack race
localparam int unsigned RuleStashSpacings = 24;
localparam int unsigned RuleGrants = 8;  // grants a class may have outstanding
localparam logic [1:0] RuleGrantClass = 2'd3;
localparam qos_t RuleReturnQos = 4'd4;  // class 1, so qos and pcrd_type disagree

function automatic dv_line_t rule_line(int unsigned index);
  return pa_to_line(RuleBase) + dv_line_t'(index);
endfunction

task automatic rule_wait(int c, lse_cl_txn txn, string what, int unsigned timeout = 20000);
  longint unsigned deadline = dv_cycle + timeout;
  while (!txn.done && dv_cycle < deadline) @(posedge clk);
  lse_report::check(txn.done, $sformatf("cluster %0d %s did not complete", c, what));
  if (!txn.done) end_of_test();
endtask

// A read whose data must be the newest value of the line, checked here as
// well as by the reference model, so the failure names the rule.
task automatic rule_read_newest(int c, req_op_e op, dv_line_t line, string what,
                                output bit ok);
  lse_cl_txn txn;
  dv_data_t expected = ref_model.view(line).newest();
  do_req(c, op, line, txn);
  ok = txn.data == expected;
  lse_report::check(ok, $sformatf(
                    "%s: cluster %0d %s line %0h read %0h in its low bytes, expected %0h",
                    what, c, op.name(), line, txn.data[63:0], expected[63:0]));
endtask

// COPYBACK INTO A SET WITH A LOST WAY
// Cluster 0 fills the sixteen filter ways of one set, and a ReadOnce of a
// seventeenth line of the set looks the set up while the filter injector
// puts a double-bit error in a tag word on every read. Every way was valid,
// so each error marks a way LOST. Cluster 0 then evicts its lines, which
// leaves the set with LOST ways and free ones.
// Each round then races on a new line L of that set: cluster 1 holds L in UC
// and sends WriteEvictFull a few cycles after cluster 2 sends WriteUniquePtl.
// Where the WriteUniquePtl is served first, its SnpCleanInvalid meets the
// outstanding WriteEvictFull, the CopyBack carries I, and the home must
// discard it although L misses every way of a set with a LOST way. The next
// ReadUnique must see the WriteUniquePtl's bytes.
task automatic test_copyback_lost_way();
  dv_line_t lines[$];
  lse_cl_txn txn;
  logic [31:0] doubles;
  ras_record_t record;
  int s;
  int unsigned raced = 0;
  int unsigned lost = 0;
  bit ok;
  string what;
  fabric_reset();
  bring_up();
  same_set_lines(rule_line(0), 16 + 1 + RuleLostRounds, lines);
  s = home_slice(lines[0]);

  // LOST ways
  for (int i = 0; i < 16; i++) do_req(0, REQ_READ_UNIQUE, lines[i], txn);
  ras_write(slice_page(s), InjFilter + InjWordSel, InjTagWords);
  arm_injector(s, InjFilter, InjDoubleEvery, 3);
  do_req(3, REQ_READ_ONCE, lines[16], txn);
  ras_write(slice_page(s), InjFilter + InjCtrl, '0);
  ras_read(slice_page(s), InjFilter + InjDoubleCount, doubles);
  lse_report::info($sformatf("%0d double-bit errors in filter tag words of slice %0d", doubles, s));
  lse_report::check(doubles != 0 && doubles < 16, $sformatf(
                    "case not made: %0d filter tag errors injected, expected 1 to 15", doubles));
  read_record(slice_page(s), record);
  check_record_class("filter tag error", record, ClassUncorrected);
  check_slice_syndrome("filter tag error", record, SliceSourceFilter, 1, 0, lines[16]);
  lse_report::check(!record.syndrome[SyndromeVectorWord], $sformatf(
                    "filter tag error: ERR_SYNDROME %08h names a vector word", record.syndrome));
  clear_record(slice_page(s));
  for (int i = 0; i < 16; i++) do_req(0, REQ_EVICT, lines[i], txn);

  // the race, at spacings 0 to RuleLostRounds - 1
  for (int r = 0; r < RuleLostRounds; r++) begin
    dv_line_t line = lines[17+r];
    lse_cl_txn write;
    lse_cl_txn evict;
    what = $sformatf("CopyBack race on line %0h, spacing %0d", line, r);
    do_req(1, REQ_READ_UNIQUE, line, txn);
    lse_report::check(cluster[1].state_of(line) == CL_UC, $sformatf(
                      "%s: cluster 1 holds %s, expected UC", what,
                      state_name(cluster[1].state_of(line))));
    write = cluster[2].start(REQ_WRITE_UNIQUE_PTL, line);
    write.wmask[5] = 1'b1;
    repeat (r) @(posedge clk);
    evict = cluster[1].start(REQ_WRITE_EVICT_FULL, line);
    rule_wait(2, write, $sformatf("%s: WriteUniquePtl", what));
    rule_wait(1, evict, $sformatf("%s: WriteEvictFull", what));
    if (evict.lost_copy) begin
      raced++;
      lse_report::info($sformatf("%s: the SnpCleanInvalid met the WriteEvictFull", what));
    end
    rule_read_newest(2, REQ_READ_UNIQUE, line, what, ok);
    if (!ok) lost++;
    do_req(2, REQ_EVICT, line, txn);
  end
  lse_report::info($sformatf("%0d of %0d rounds sent the CopyBack with state I, %0d lost the write",
                             raced, RuleLostRounds, lost));
  lse_report::check(raced != 0, "case not made: no snoop met the outstanding WriteEvictFull");
  wait_idle(20000);
endtask

// STASH SNOOP AND A PENDING WRITE-BACK
// Cluster 3 holds line L dirty. Cluster 1 sends a StashOnce naming cluster 3,
// and cluster 3 sends WriteBackFull of L 0 to 23 cycles later. Where the
// stash snoop meets the outstanding WriteBackFull, cluster 3 answers
// SnpRespData_I_PD and its CopyBack carries I, so the dirty data reaches
// the home only with the snoop answer. A ReadOnce afterwards must return it.
task automatic rule_stash_round(req_op_e op, int unsigned spacing, dv_line_t line,
                                output bit raced, output bit ok);
  localparam int Requester = 1;
  int target = Clusters - 1;
  lse_cl_txn txn;
  lse_cl_txn stash;
  lse_cl_txn write_back;
  int unsigned stash_snoops;
  string what = $sformatf("%s line %0h, WriteBackFull %0d cycles later", op.name(), line,
                          spacing);
  do_req(target, REQ_READ_UNIQUE, line, txn);
  cluster[target].local_store(line);
  stash_snoops = cluster[target].stash_snoops;
  stash = cluster[Requester].start_stash(op, line, 1, cluster_node_id(Build, target));
  repeat (spacing) @(posedge clk);
  write_back = cluster[target].start(REQ_WRITE_BACK_FULL, line);
  rule_wait(Requester, stash, what);
  rule_wait(target, write_back, $sformatf("%s: WriteBackFull", what));
  lse_report::check(stash.err == RESP_ERR_OK && stash.resp == RESP_I, $sformatf(
                    "%s: Comp %s %s, expected OK with state I", what, stash.err.name(),
                    stash.resp.name()));
  lse_report::check(cluster[target].stash_snoops == stash_snoops + 1, $sformatf(
                    "%s: the target got %0d stash snoops, expected one", what,
                    cluster[target].stash_snoops - stash_snoops));
  raced = write_back.lost_copy;
  lse_report::info($sformatf("%s: sent at cycles %0d and %0d, the stash snoop %s", what,
                             stash.issue, write_back.issue,
                             raced ? "met the WriteBackFull" : "did not meet the WriteBackFull"));
  rule_read_newest(Requester, REQ_READ_ONCE, line, what, ok);
endtask

task automatic test_stash_pending_wb();
  req_op_e ops[2] = '{REQ_STASH_ONCE_SHARED, REQ_STASH_ONCE_UNIQUE};
  int unsigned raced[2] = '{default: 0};
  int unsigned index = 0;
  fabric_reset();
  bring_up();
  cluster[Clusters-1].stash_pull = 0;
  foreach (ops[k]) begin
    string missed = "";
    string lost = "";
    for (int unsigned spacing = 0; spacing < RuleStashSpacings; spacing++) begin
      bit met;
      bit ok;
      rule_stash_round(ops[k], spacing, rule_line(4096 + index++), met, ok);
      if (met) raced[k]++;
      else missed = {missed, $sformatf(" %0d", spacing)};
      if (!ok) lost = {lost, $sformatf(" %0d", spacing)};
    end
    lse_report::info($sformatf("%s: the stash snoop met the WriteBackFull at %0d of %0d spacings%s",
                               ops[k].name(), raced[k], RuleStashSpacings,
                               missed == "" ? "" : {", not at", missed}));
    lse_report::info($sformatf("%s: dirty data lost at spacings%s", ops[k].name(),
                               lost == "" ? " none" : lost));
    lse_report::check(raced[k] != 0, $sformatf(
                      "case not made: no %s snoop met an outstanding WriteBackFull",
                      ops[k].name()));
  end
  cluster[Clusters-1].stash_pull = 1;
  wait_idle(20000);
endtask

// PCRDRETURN CLASS
// Cluster 0 fills class 3 of slice 0, and cluster 1 is retried eight times
// in that class while it keeps every grant it gets. Freed entries give it
// eight grants, the class's limit. It returns them with PCrdReturn,
// pcrd_type 3 and qos 4, and CLASS_GRANTED must fall back to zero.
function automatic void rule_abandon(int c, lse_cl_txn txn);
  ref_model.txns.delete(ref_model.key(c, txn.txn_id));
  cluster[c].finish(txn);
endfunction

task automatic test_pcrd_return_class();
  localparam int Holder = 1;
  lse_cl_txn filler[$];
  lse_cl_txn retried[$];
  dv_line_t lines[$];
  node_id_t slice = slice_node_id(Build, 0);
  logic [31:0] used;
  logic [31:0] granted;
  logic [31:0] status;
  longint unsigned deadline;
  fabric_reset();
  bring_up();
  home_setup();
  home_fill(0, RuleGrantClass, 0, filler);

  // eight retried requests, grants kept
  cluster[Holder].hold_resends = 1;
  home_lines(2048, RuleGrants, lines);
  foreach (lines[i]) begin
    retried.push_back(home_start(Holder, REQ_READ_SHARED, lines[i], RuleGrantClass));
    repeat (4) @(posedge clk);
  end
  home_settle(retried);
  foreach (retried[i])
  lse_report::check(retried[i].waiting_grant, $sformatf(
                    "case not made: request %0d of cluster %0d was not retried", i, Holder));

  // freed entries bring the grants
  cluster[0].release_comp_acks(2 * RuleGrants);
  deadline = dv_cycle + 5000;
  while (cluster[Holder].grants_held(slice, RuleGrantClass) < RuleGrants && dv_cycle < deadline)
    @(posedge clk);
  repeat (64) @(posedge clk);
  home_registers(used, granted, status);
  lse_report::info($sformatf("cluster %0d holds %0d grants: CLASS_USED %08h CLASS_GRANTED %08h",
                             Holder, cluster[Holder].grants_held(slice, RuleGrantClass), used,
                             granted));
  lse_report::check(cluster[Holder].grants_held(slice, RuleGrantClass) == RuleGrants &&
                    granted == 32'(RuleGrants) << (8 * RuleGrantClass), $sformatf(
                    "case not made: cluster %0d holds %0d grants of class %0d, CLASS_GRANTED %08h",
                    Holder, cluster[Holder].grants_held(slice, RuleGrantClass), RuleGrantClass,
                    granted));

  // every grant returned
  for (int g = 0; g < RuleGrants; g++)
    cluster[Holder].return_grant(slice, RuleGrantClass, RuleReturnQos);
  repeat (200) @(posedge clk);
  home_registers(used, granted, status);
  lse_report::check(granted == '0, $sformatf(
                    "CLASS_GRANTED %08h after %0d PCrdReturns with pcrd_type %0d and qos %0h, expected 0",
                    granted, RuleGrants, RuleGrantClass, RuleReturnQos));

  // the requester gives its retried requests up with the grants
  foreach (retried[i]) if (!retried[i].done) rule_abandon(Holder, retried[i]);
  cluster[Holder].hold_resends = 0;
  home_release_all();
  for (int c = 0; c < Clusters; c++) cluster[c].hold_comp_acks = 0;
endtask
