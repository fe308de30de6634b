// Home slice policy tests of tb, included inside the module.

// ADDRESSES AND REGISTERS
localparam pa_t HomeBase = 48'h0000_0600_0000;
localparam int unsigned HomeClassMin = 'h200;
localparam int unsigned HomeStatus = 'h240;
localparam int unsigned HomeClassUsed = 'h244;
localparam int unsigned HomeClassGranted = 'h248;
localparam int unsigned HomeCpTimeout = 'h300;
localparam int unsigned HomeGap = 48;  // cycles between the retried requesters
localparam int unsigned HomeReleaseGap = 64;  // cycles between freed entries

// Lines that the reset hash sends to slice 0, from the given offset on.
function automatic void home_lines(int unsigned first, int unsigned count, ref dv_line_t lines[$]);
  lines.delete();
  for (dv_line_t line = pa_to_line(HomeBase) + dv_line_t'(first); lines.size() < count; line++)
    if (atom_home_slice(line) == 0) lines.push_back(line);
endfunction

function automatic lse_cl_txn home_start(int c, req_op_e op, dv_line_t line,
                                         int unsigned class_index);
  lse_cl_txn txn = cluster[c].start(op, line);
  txn.qos = qos_t'(class_index * 4);
  return txn;
endfunction

// CompAcks are held for a few thousand cycles to keep tracker entries busy,
// so the snoop-response timeout is raised well past that.
task automatic home_setup();
  for (int c = 0; c < Clusters; c++) begin
    cfg_write(cluster_page(c), HomeCpTimeout, 32'h40000);
    cluster[c].hold_comp_acks = 1;
  end
endtask

task automatic home_release_all();
  for (int c = 0; c < Clusters; c++) begin
    cluster[c].hold_comp_acks = 0;
    cluster[c].release_comp_acks(TrackerEntries * 4);
  end
  wait_idle(20000);
endtask

// Waits until every request has its data or waits for a grant.
task automatic home_settle(ref lse_cl_txn sent[$], input int unsigned timeout = 5000);
  longint unsigned deadline = dv_cycle + timeout;
  bit open = 1;
  while (open && dv_cycle < deadline) begin
    @(posedge clk);
    open = 0;
    foreach (sent[i]) if (!sent[i].done && !sent[i].waiting_grant) open = 1;
  end
  lse_report::check(!open, "requests neither completed nor retried");
endtask

// Cluster c sends reads of one class to slice 0, one every four cycles, until
// the slice retries one. The class then holds every entry it can get.
task automatic home_fill(int c, int unsigned class_index, int unsigned first,
                         ref lse_cl_txn sent[$]);
  dv_line_t lines[$];
  bit retried = 0;
  home_lines(first, TrackerEntries + 16, lines);
  foreach (lines[i]) begin
    sent.push_back(home_start(c, REQ_READ_SHARED, lines[i], class_index));
    repeat (4) @(posedge clk);
    foreach (sent[j]) if (sent[j].retries != 0) retried = 1;
    if (retried) break;
  end
  home_settle(sent);
  retried = 0;
  foreach (sent[j]) if (sent[j].retries != 0) retried = 1;
  lse_report::check(retried, $sformatf("class %0d never retried after %0d requests", class_index,
                                       sent.size()));
endtask

task automatic home_registers(output logic [31:0] used, output logic [31:0] granted,
                              output logic [31:0] status);
  cfg_read(slice_page(0), HomeClassUsed, used);
  cfg_read(slice_page(0), HomeClassGranted, granted);
  cfg_read(slice_page(0), HomeStatus, status);
endtask

// GRANT ORDER
// RetryAcks and PCrdGrants of slice 0 in one class, as the cluster ports
// deliver them.
typedef struct {
  longint unsigned cycle;
  int cluster;
  bit grant;
} home_credit_t;

home_credit_t home_credits[$];
bit home_watching = 0;

task automatic home_watch_credits(int unsigned class_index);
  node_id_t slice = slice_node_id(Build, 0);
  while (home_watching) begin
    @(posedge clk);
    for (int c = 0; c < Clusters; c++)
    if (noc_cl_rsp[c].valid === 1'b1 && noc_cl_rsp[c].flit.src_id == slice &&
        noc_cl_rsp[c].flit.pcrd_type == class_index &&
        noc_cl_rsp[c].flit.opcode inside {RSP_RETRY_ACK, RSP_PCRD_GRANT})
      home_credits.push_back('{dv_cycle, c, noc_cl_rsp[c].flit.opcode == RSP_PCRD_GRANT});
  end
endtask

// Cluster 0 fills class 0 of slice 0 and keeps every entry it got. The other
// clusters are then retried one at a time, HomeGap cycles apart, and cluster
// 1 a second time last. Entries are freed one at a time, each grant is used
// at once and its entry kept, so every grant follows its own freed entry.
// Grants must go to the retried requesters oldest first, and a requester owed
// two goes back to the end of the queue after the first.
task automatic test_grant_order();
  lse_cl_txn filler[$];
  lse_cl_txn retried[$];
  dv_line_t lines[$];
  int queue[$];
  int unsigned owed[int];
  int unsigned total = 0;
  int unsigned grants = 0;
  int unsigned out_of_order = 0;
  string order = "";
  fabric_reset();
  bring_up();
  home_setup();
  home_watching = 1;
  fork
    home_watch_credits(0);
  join_none

  home_fill(0, 0, 0, filler);

  // retried requesters at known times
  home_lines(2048, Clusters, lines);
  for (int i = 1; i <= Clusters; i++) begin
    int c = i == Clusters ? 1 : i;
    retried.push_back(home_start(c, REQ_READ_SHARED, lines[i-1], 0));
    repeat (HomeGap) @(posedge clk);
  end
  foreach (retried[i])
  lse_report::check(retried[i].waiting_grant, $sformatf(
                    "case not made: retried request %0d (cluster %0d) was %s", i,
                    i == Clusters - 1 ? 1 : i + 1, retried[i].done ? "accepted" : "not answered"));

  foreach (home_credits[i]) if (!home_credits[i].grant) total++;
  for (int g = 0; g < total; g++) begin
    cluster[0].release_comp_acks(1);
    repeat (HomeReleaseGap) @(posedge clk);
  end

  // the queue rule, replayed on the ports' record
  foreach (home_credits[i]) begin
    int c = home_credits[i].cluster;
    if (!home_credits[i].grant) begin
      if (!owed.exists(c) || owed[c] == 0) begin
        owed[c] = 0;
        queue.push_back(c);
      end
      owed[c]++;
    end else begin
      int expected = queue.size() != 0 ? queue[0] : -1;
      grants++;
      order = {order, $sformatf(" %0d", c)};
      if (c != expected) begin
        out_of_order++;
        lse_report::info($sformatf("grant %0d at cycle %0d to cluster %0d, expected cluster %0d",
                                   grants, home_credits[i].cycle, c, expected));
      end
      // the grant is taken from the requester it reached
      foreach (queue[q])
      if (queue[q] == c) begin
        queue.delete(q);
        break;
      end
      if (owed.exists(c) && owed[c] != 0) owed[c]--;
      if (owed.exists(c) && owed[c] != 0) queue.push_back(c);
    end
  end
  lse_report::info($sformatf("%0d RetryAcks, %0d grants, clusters in grant order:%s", total,
                             grants, order));
  lse_report::check(grants == total, $sformatf("%0d grants for %0d RetryAcks", grants, total));
  lse_report::check(out_of_order == 0, $sformatf(
                    "%0d of %0d grants out of the order of the retried requesters", out_of_order,
                    grants));
  home_watching = 0;
  home_release_all();
  foreach (retried[i])
  lse_report::check(retried[i].done, $sformatf("retried request %0d never completed", i));
endtask

// CLASS MINIMUMS
// The filler class of cluster 0 takes every entry it can. Each other class
// then sends as many requests as its minimum from a cluster of its own while
// the filler keeps its entries. Every one must be accepted as sent, with no
// RetryAck, and each class must then hold its minimum.
task automatic home_min_round(int unsigned filler_class, int unsigned first);
  logic [31:0] minimum;
  logic [31:0] used;
  logic [31:0] granted;
  logic [31:0] status;
  logic [31:0] used_after;
  lse_cl_txn filler[$];
  lse_cl_txn sent[$];
  int unsigned owner[$];
  int unsigned filler_held;
  int unsigned reserved = 0;
  int unsigned index = 0;
  int unsigned retried[4] = '{default: 0};
  longint unsigned deadline;
  bit open = 1;
  cfg_read(slice_page(0), HomeClassMin, minimum);
  home_fill(0, filler_class, first, filler);
  home_registers(used, granted, status);
  for (int k = 0; k < 4; k++) if (k != filler_class) reserved += minimum[8*k+:7];
  filler_held = used[8*filler_class+:8];
  lse_report::info($sformatf(
                   "class %0d full: CLASS_MIN %08h CLASS_USED %08h CLASS_GRANTED %08h, %0d entries in use, %0d reserved for the others",
                   filler_class, minimum, used, granted, status[7:0], reserved));

  for (int k = 0; k < 4; k++) begin
    dv_line_t lines[$];
    int c;
    if (k == filler_class) continue;
    c = 1 + index++ % (Clusters - 1);
    home_lines(first + 1024 + 128 * k, minimum[8*k+:7], lines);
    foreach (lines[i]) begin
      sent.push_back(home_start(c, REQ_READ_SHARED, lines[i], k));
      owner.push_back(k);
    end
  end
  deadline = dv_cycle + 4000;
  while (open && dv_cycle < deadline) begin
    @(posedge clk);
    open = 0;
    foreach (sent[i]) if (!sent[i].done) open = 1;
  end
  foreach (sent[i]) begin
    if (sent[i].retries != 0) retried[owner[i]]++;
    if (sent[i].retries != 0)
      lse_report::info($sformatf("class %0d line %0h: sent at cycle %0d, RetryAck, resent at %0d, %s",
                                 owner[i], sent[i].line, sent[i].issue, sent[i].sent,
                                 sent[i].done ? "completed" : "still open"));
  end
  for (int k = 0; k < 4; k++)
  if (k != filler_class)
    lse_report::check(retried[k] == 0, $sformatf(
                      "class %0d: %0d of its minimum of %0d retried while class %0d filled the tracker",
                      k, retried[k], minimum[8*k+:7], filler_class));
  lse_report::check(!open, $sformatf(
                    "requests of the minimums still open %0d cycles after they were sent", 4000));

  home_registers(used_after, granted, status);
  for (int k = 0; k < 4; k++) begin
    int unsigned expected = k == filler_class ? filler_held : minimum[8*k+:7];
    lse_report::check(used_after[8*k+:8] == expected, $sformatf(
                      "class %0d holds %0d entries, expected %0d (CLASS_USED %08h)", k,
                      used_after[8*k+:8], expected, used_after));
  end
  lse_report::check(status[7:0] == used_after[7:0] + used_after[15:8] + used_after[23:16] +
                    used_after[31:24], $sformatf(
                    "STATUS %08h does not add up to CLASS_USED %08h", status, used_after));
  home_release_all();
  for (int c = 0; c < Clusters; c++) cluster[c].hold_comp_acks = 1;
endtask

task automatic test_class_min();
  logic [31:0] status;
  longint unsigned deadline;
  fabric_reset();
  bring_up();
  home_setup();
  home_min_round(0, 0);

  // minimums of their own, written while the slice is idle
  deadline = dv_cycle + 4000;
  do cfg_read(slice_page(0), HomeStatus, status); while (status[7:0] != 0 && dv_cycle < deadline);
  lse_report::check(status[7:0] == 0, $sformatf("slice 0 not idle, STATUS %08h", status));
  cfg_write(slice_page(0), HomeClassMin, 32'h03_01_06_02);
  home_min_round(3, 4096);
  for (int c = 0; c < Clusters; c++) cluster[c].hold_comp_acks = 0;
endtask

// SYSTEM CACHE REPLACEMENT
// Lines of one system cache set of slice 0 are read and evicted at once by
// cluster 1, so only the cache keeps them, and a memory read tells a miss.
// The replacement order within sixteen ways is not specified beyond
// pseudo-LRU, so only what any such order gives is checked: invalid ways are
// taken first, the most recently used line is never the victim, and with two
// ways allowed the victim is exactly the least recently used one.
task automatic home_touch(dv_line_t line, int unsigned misses, string what);
  dv_line_t one[$];
  int unsigned earlier;
  one.push_back(line);
  earlier = atom_reads_of(one);
  atom_touch(1, line);
  lse_report::check(atom_reads_of(one) - earlier == misses, $sformatf(
                    "%s: line %0h read %0d times from memory, expected %0d", what, line,
                    atom_reads_of(one) - earlier, misses));
endtask

task automatic test_plru_victim();
  dv_line_t lines[$];
  dv_line_t recent;
  dv_line_t pair[$];
  lse_rng rng = new(seed);
  int unsigned hits = 0;
  int unsigned misses = 0;
  fabric_reset();
  bring_up();
  atom_count_memory_reads();
  atom_set_lines(11, 16 + 8 + 4, 0, lines);

  // sixteen lines fill the sixteen ways
  for (int i = 0; i < 16; i++) home_touch(lines[i], 1, "first read");
  for (int i = 0; i < 16; i++) home_touch(lines[i], 0, "second read of a full set");

  // a fill never takes the line used last
  recent = lines[15];
  for (int r = 0; r < 8; r++) begin
    home_touch(recent, 0, "line used last");
    home_touch(lines[16+r], 1, "new line");
    home_touch(recent, 0, "line used before the fill");
    recent = lines[16+r];
  end

  // two ways: exact LRU between them
  atom_partition_write(RegPartMask, 32'h0000_0003);
  for (int a = 0; a < 32; a++) begin
    dv_line_t line = lines[24+rng.below(4)];
    int found = -1;
    foreach (pair[i]) if (pair[i] == line) found = i;
    home_touch(line, found < 0, $sformatf("access %0d with ways 0 and 1", a));
    if (found >= 0) begin
      pair.delete(found);
      hits++;
    end else begin
      if (pair.size() == 2) void'(pair.pop_front());
      misses++;
    end
    pair.push_back(line);
  end
  lse_report::info($sformatf("two-way accesses: %0d hits, %0d misses", hits, misses));
  lse_report::check(hits != 0 && misses > 2, "two-way accesses gave no hit or no eviction");
  atom_partition_write(RegPartMask, 32'h0000_ffff);
  atom_watch_memory = 0;
endtask
