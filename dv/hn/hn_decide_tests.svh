// COPYBACK AND STASH ANSWER TESTS
// Included in hn_env: CopyBacks that carry I and stash snoops that meet a
// write-back, at the completion and write-data passes.

task run_decide_tests(string name, output bit known);
  known = 1;
  case (name)
    "stash_writeback": test_stash_writeback();
    "copyback_lost_way": test_copyback_lost_way();
    default: known = 0;
  endcase
endtask

// STASH SNOOP AGAINST A WRITE-BACK
// Cluster 3 holds a line in UD (or UC) when cluster 1 sends StashOnceShared
// or StashOnceUnique naming it, and cluster 3 sends WriteBackFull (or
// WriteEvictFull) some cycles later. The stash snoop finds the write-back
// outstanding, so cluster 3 answers I and returns any dirty data, and its
// CopyBack carries I. The home must keep that data and discard the CopyBack,
// so a later reader gets cluster 3's value. The CopyBack in I carries random
// data, which a cache install would expose.
localparam int unsigned StashGaps = 12;

task test_stash_writeback();
  req_op_e stash_ops[2] = '{REQ_STASH_ONCE_SHARED, REQ_STASH_ONCE_UNIQUE};
  req_op_e wb_ops[2] = '{REQ_WRITE_BACK_FULL, REQ_WRITE_EVICT_FULL};
  int target = 3;
  int r = 1;
  behave_all(0, 100);
  requesters[target].copy_back_i_data = 1;
  foreach (stash_ops[s])
    foreach (wb_ops[w])
      for (int gap = 0; gap < StashGaps; gap++) begin
        line_addr_t line = random_line();
        line_data_t held;
        line_data_t expected;
        line_poison_t expected_poison;
        int unsigned taken = counted("CopyBack after the copy was snooped away");
        string what = $sformatf(
            "%s to %s, %s %0d cycles later",
            stash_ops[s].name(),
            requesters[target].name,
            wb_ops[w].name(),
            gap
        );

        issue_wait(target, REQ_READ_UNIQUE, line);
        if (wb_ops[w] == REQ_WRITE_BACK_FULL) requesters[target].store(line);
        hn_report::check(requesters[target].state_of(line
                         ) == (wb_ops[w] == REQ_WRITE_BACK_FULL ? ST_UD : ST_UC), {
                         what, ": setup state"});
        held = requesters[target].data[line];
        wait_idle();

        void'(atomics.issue_stash(r, stash_ops[s], line, 1, requesters[target].id));
        run(gap);
        requesters[target].issue(wb_ops[w], line, random_qos());
        wait_line(r, line);
        wait_line(target, line);
        run(20);
        hn_report::check(counted("CopyBack after the copy was snooped away") == taken + 1, {
                         "setup: ", what, ": the stash snoop did not meet the write-back"});

        hn_report::check(requesters[target].state_of(line) == ST_I, {what, ": target keeps a copy"
                         });
        hn_report::check(ref_model.only_value(line, expected, expected_poison), {
                         what, ": more than one value allowed"});
        hn_report::check(expected == held && expected_poison == '0, {
                         what, ": reference model lost the target's value"});
        issue_wait(2, REQ_READ_SHARED, line);
        hn_report::check(requesters[2].data[line] == held, {
                         what, ": reader does not get the target's value"});
        count("stash snoop against a write-back");
      end
  requesters[target].copy_back_i_data = 0;
endtask

// COPYBACK IN I BESIDE A LOST WAY
// A filter set holds a LOST way (way 0, a tag double) while cluster 1 holds
// line L in another way of it, in UC or UD. Cluster 2 sends WriteUniquePtl of
// L, and cluster 1 sends WriteEvictFull, WriteBackFull or WriteBackPtl a few
// cycles later. The write-unique's SnpCleanInvalid takes cluster 1's copy and
// frees L's way, so the CopyBack carries I and misses every way of a set with
// a LOST way. The home must discard it, and a later reader gets the merged
// line of the write-unique. The CopyBack in I carries random data.
localparam int unsigned CopyBackGaps = 4;

task test_copyback_lost_way();
  req_op_e ops[3] = '{REQ_WRITE_EVICT_FULL, REQ_WRITE_BACK_FULL, REQ_WRITE_BACK_PTL};
  int unsigned rows[$];
  int writer = 1;
  int other = 2;
  hn_report::check(clusters == 4, "copyback_lost_way runs in the small build only");
  cfg_write(12'h090, 32'h0);
  clear_record();
  behave_all(0, 100);
  requesters[writer].copy_back_i_data = 1;
  foreach (ops[o])
    for (int gap = 1; gap <= CopyBackGaps; gap++) begin
      line_addr_t lost_line;
      line_addr_t line;
      line_data_t expected;
      line_poison_t expected_poison;
      int unsigned taken = counted("CopyBack after the copy was snooped away");
      string what = $sformatf("WriteUniquePtl, then %s %0d cycles later", ops[o].name(), gap);

      // an empty filter set of bank 0, so the first line takes way 0
      do lost_line = bank0_line(); while (filter_row(lost_line) inside {rows});
      rows.push_back(filter_row(lost_line));
      line = lost_line ^ line_addr_t'(1 << 11);

      issue_wait(0, REQ_READ_SHARED, lost_line);
      wait_idle();
      flip_stored(1, filter_row(lost_line), TagBit);
      flip_stored(1, filter_row(lost_line), TagBit + 1);
      issue_wait(writer, REQ_READ_UNIQUE, line);
      expect_record(2, 4, {what, ": filter tag double"});
      clear_record();
      if (ops[o] != REQ_WRITE_EVICT_FULL) requesters[writer].store(line);
      hn_report::check(requesters[writer].state_of(line
                       ) == (ops[o] == REQ_WRITE_EVICT_FULL ? ST_UC : ST_UD), {what, ": setup state"
                       });
      wait_idle();

      requesters[other].next_wbe = line_be_t'(1) << 5;
      requesters[other].issue(REQ_WRITE_UNIQUE_PTL, line, random_qos());
      requesters[other].next_wbe = '0;
      run(gap);
      requesters[writer].issue(ops[o], line, random_qos());
      wait_line(other, line);
      wait_line(writer, line);
      run(20);
      hn_report::check(counted("CopyBack after the copy was snooped away") == taken + 1, {
                       "setup: ", what, ": the CopyBack did not carry I"});

      hn_report::check(ref_model.only_value(line, expected, expected_poison), {
                       what, ": more than one value allowed"});
      issue_wait(3, REQ_READ_SHARED, line);
      hn_report::check(requesters[3].data[line] == expected && requesters[3].poison[line] == '0, {
                       what, ": reader does not get the write-unique's line"});
      count("CopyBack in I beside a LOST way");
    end
  requesters[writer].copy_back_i_data = 0;
  clear_record();
endtask
