// Request table, memory bandwidth and grant tests of tb, included inside the module.

// ADDRESSES AND REGISTERS
localparam pa_t CreditBwBase = 48'h0000_2000_0000;
localparam pa_t CreditGrantBase = 48'h0000_3000_0000;
localparam int unsigned CreditCpOccupancy = 'h308;
localparam int unsigned CreditDvmOps = 66;  // two past the requests a port keeps in flight
localparam int unsigned CreditBwLatency = 100;
localparam real CreditBwTarget = 0.5;
localparam int unsigned CreditKeeper = 0;  // the cluster that keeps its grants
localparam int unsigned CreditGrantCycles = 2500;

// STREAMS
// Each cluster sends ReadOnce to fresh lines of its own, one a cycle while it
// has fewer than its limit open, until the stream is stopped.
bit credit_streaming = 0;

task automatic credit_stream(int c, dv_line_t first, int unsigned limit);
  dv_line_t line = first;
  while (credit_streaming) begin
    @(posedge clk);
    if (!credit_streaming || cluster[c].up_state != LINK_RUN) continue;
    if (cluster[c].outstanding() >= limit) continue;
    void'(cluster[c].start(REQ_READ_ONCE, line));
    line++;
  end
endtask

task automatic credit_start_streams(pa_t base, int unsigned limit, int keeper = -1,
                                    int unsigned keeper_limit = 0);
  credit_streaming = 1;
  for (int i = 0; i < Clusters; i++) begin
    automatic int index = i;
    automatic dv_line_t first = pa_to_line(base) + (dv_line_t'(index) << 16);
    automatic int unsigned own = index == keeper ? keeper_limit : limit;
    fork
      credit_stream(index, first, own);
    join_none
  end
endtask

// one request, waited for, without ending the test when it hangs
task automatic credit_request(int c, req_op_e op, dv_line_t line, bit comp_ack,
                              int unsigned timeout, output lse_cl_txn txn);
  longint unsigned deadline = dv_cycle + timeout;
  txn = cluster[c].start(op, line);
  txn.exp_comp_ack = comp_ack;
  while (!txn.done && dv_cycle < deadline) @(posedge clk);
  if (txn.done && comp_ack)
    while (cluster[c].rsp_q.size() != 0 && dv_cycle < deadline) @(posedge clk);
endtask

// DVMOP ENTRIES
// Cluster c sends DVMOps one at a time, each after the Comp of the one
// before. OCCUPANCY of its port must read zero after each one, and after its
// CompAck where one is owed.
task automatic credit_dvm_run(int c, bit comp_ack, output bit stuck);
  string kind = comp_ack ? "with exp_comp_ack" : "without exp_comp_ack";
  int unsigned leaked = 0;
  int unsigned first_leak = 0;
  int unsigned completed = 0;
  logic [31:0] first_value = '0;
  logic [31:0] value = '0;
  stuck = 0;
  for (int n = 0; n < CreditDvmOps; n++) begin
    // non-sync types 0 to 3 in addr[13:11], the rest of the payload varied
    dv_line_t  payload = (dv_line_t'(n % 4) << 5) | dv_line_t'(n % 32);
    lse_cl_txn txn;
    credit_request(c, REQ_DVM_OP, payload, comp_ack, 4000, txn);
    if (!txn.done) begin
      cfg_read(cluster_page(c), CreditCpOccupancy, value);
      lse_report::fail($sformatf(
                       "cluster %0d DVMOp %0d of %0d %s %s after 4,000 cycles, cluster holds %0d REQ credits, OCCUPANCY %08h",
                       c,
                       n + 1,
                       CreditDvmOps,
                       kind,
                       txn.sent == 0 ? "never left the cluster" : "got no Comp",
                       cluster[c].up_credits[ChReq],
                       value
                       ));
      stuck = 1;
      break;
    end
    completed++;
    lse_report::check(txn.err == RESP_ERR_OK, $sformatf(
                      "cluster %0d DVMOp %0d %s completed with %s", c, n + 1, kind, txn.err.name()
                      ));
    cfg_read(cluster_page(c), CreditCpOccupancy, value);
    if (value != 0) begin
      if (leaked == 0) begin
        first_leak  = n + 1;
        first_value = value;
      end
      leaked++;
    end
  end
  lse_report::info($sformatf(
                   "cluster %0d: %0d of %0d DVMOps %s completed, OCCUPANCY %08h at the end",
                   c,
                   completed,
                   CreditDvmOps,
                   kind,
                   value
                   ));
  lse_report::check(leaked == 0, $sformatf(
                    "cluster %0d: OCCUPANCY not zero after %0d of %0d completed DVMOps %s (first after DVMOp %0d, %08h, last %08h)",
                    c,
                    leaked,
                    completed,
                    kind,
                    first_leak,
                    first_value,
                    value
                    ));
endtask

// A reset with the link up isolates the cluster, and the isolation must then
// clear once the filter purges are done.
task automatic credit_isolation_cycle(int c, output bit cleared);
  logic [7:0] page = cluster_page(c);
  logic [31:0] value;
  longint unsigned deadline;
  cluster[c].exit_domain();
  cluster[c].reset_alone(20);
  cfg_read(page, RegCpIsolation, value);
  lse_report::check(value[IsoIsolated] && value[IsoCauseLink], $sformatf(
                    "cluster %0d: reset with the link up, isolation register %08h", c, value));

  // the clear waits for every slice's purge, which walks the whole filter
  deadline = dv_cycle + 12000;
  do begin
    repeat (200) @(posedge clk);
    cfg_read(page, RegCpIsolation, value);
  end while (!value[IsoClearAllowed] && dv_cycle < deadline);
  lse_report::check(value[IsoClearAllowed], $sformatf(
                    "cluster %0d: isolation clear not allowed 12,000 cycles after the isolation (%08h, requests in flight %0b)",
                    c,
                    value,
                    value[5]
                    ));
  cfg_write(page, RegCpIsolation, 32'h8000_0000);
  cfg_read(page, RegCpIsolation, value);
  cleared = !value[IsoIsolated];
  lse_report::check(cleared, $sformatf("cluster %0d: isolation not cleared (%08h)", c, value));
endtask

// Cluster 0 sends DVMOps without exp_comp_ack and cluster 1 with it, more
// than the port's 64 requests in flight, then a ReadOnce each. Both are then
// isolated and cleared, and come back for one more DVMOp and ReadOnce.
task automatic test_dvm_entries();
  bit stuck[2];
  bit cleared[2];
  lse_cl_txn txn;
  logic [31:0] value;
  fabric_reset();
  bring_up();
  credit_dvm_run(0, 0, stuck[0]);
  credit_dvm_run(1, 1, stuck[1]);

  // a read behind the DVMOps
  for (int c = 0; c < 2; c++) begin
    credit_request(c, REQ_READ_ONCE, mem_line(7000 + c), 0, 4000, txn);
    cfg_read(cluster_page(c), CreditCpOccupancy, value);
    lse_report::check(txn.done && txn.err == RESP_ERR_OK, $sformatf(
                      "cluster %0d ReadOnce after the DVMOps %s, OCCUPANCY %08h",
                      c,
                      !txn.done ? (txn.sent == 0 ? "never left the cluster" :
                      "not completed") : txn.err.name(),
                      value
                      ));
  end

  // isolation set and cleared, then back in service
  for (int c = 0; c < 2; c++) credit_isolation_cycle(c, cleared[c]);
  for (int c = 0; c < 2; c++) begin
    if (!cleared[c]) continue;
    cluster[c].reset_state();
    cluster[c].link_up();
    cluster[c].enter_domain();
    credit_request(c, REQ_DVM_OP, '0, c == 1, 4000, txn);
    lse_report::check(txn.done && txn.err == RESP_ERR_OK, $sformatf(
                      "cluster %0d DVMOp after the isolation clear not completed OK", c));
    credit_request(c, REQ_READ_ONCE, mem_line(7010 + c), 0, 4000, txn);
    lse_report::check(txn.done && txn.err == RESP_ERR_OK, $sformatf(
                      "cluster %0d ReadOnce after the isolation clear not completed OK", c));
    cfg_read(cluster_page(c), CreditCpOccupancy, value);
    lse_report::check(
        value == 0, $sformatf(
        "cluster %0d: OCCUPANCY %08h after the isolation clear and two requests", c, value));
  end
endtask

// MEMORY PORT BANDWIDTH
// AXI transfers of every memory port, counted at the top-level ports.
int unsigned credit_ar[MemPorts];
int unsigned credit_r_lines[MemPorts];
int unsigned credit_r_beats[MemPorts];

task automatic credit_watch_memory();
  forever begin
    @(posedge clk);
    for (int p = 0; p < MemPorts; p++) begin
      if (noc_mem_arvalid[p] === 1'b1 && mem_noc_arready[p] === 1'b1) credit_ar[p]++;
      if (mem_noc_rvalid[p] === 1'b1 && noc_mem_rready[p] === 1'b1) begin
        credit_r_beats[p]++;
        if (mem_noc_r[p].last) credit_r_lines[p]++;
      end
    end
  end
endtask

// Every slice maps every line to memory port 0, whose memory answers after
// exactly 100 cycles and returns a beat every cycle. The clusters read fresh
// lines without pause, so every read misses. Lines per cycle with RLAST at
// port 0 are counted over a steady window.
task automatic test_mem_bandwidth();
  logic [7:0] port_page = dev_page(mem_node_id(Build, 0));
  int unsigned warm = 1000;
  int unsigned window = Build == BUILD_LARGE ? 3000 : 4000;
  int unsigned lines_before;
  int unsigned beats_before;
  int unsigned elsewhere = 0;
  int unsigned samples = 0;
  int unsigned slots_sum = 0;
  int unsigned on_axi_sum = 0;
  int unsigned port_out_sum = 0;
  int unsigned issued = 0;
  longint unsigned start;
  longint unsigned stop;
  int unsigned lines;
  int unsigned beats;
  longint unsigned elapsed;
  real rate;
  fabric_reset();
  bring_up();
  for (int p = 0; p < MemPorts; p++) begin
    mem[p].latency = CreditBwLatency;
    mem[p].jitter = 0;
    mem[p].ready_pct = 100;
  end
  for (int s = 0; s < num_slices(Build); s++) begin
    cfg_write(slice_page(s), SamControl, 32'd1);
    cfg_write(slice_page(s), SlicePortLimit, {
              17'b0, 7'(32 / num_slices(Build)), 1'b0, 7'(64 / num_slices(Build))});
  end
  fork
    credit_watch_memory();
  join_none

  credit_start_streams(CreditBwBase, 32);
  repeat (warm) @(posedge clk);
  lines_before = credit_r_lines[0];
  beats_before = credit_r_beats[0];
  start = dv_cycle;
  stop = start + window;

  // occupancy of the port, sampled through the window
  while (dv_cycle + 200 < stop) begin
    logic [31:0] slots;
    logic [31:0] on_axi;
    cfg_read(port_page, MemReadSlots, slots);
    cfg_read(port_page, MemReadsOnAxi, on_axi);
    slots_sum += slots;
    on_axi_sum += on_axi;
    for (int s = 0; s < num_slices(Build); s++) begin
      logic [31:0] port_out;
      cfg_read(slice_page(s), SlicePortOut, port_out);
      port_out_sum += port_out[6:0];
    end
    samples++;
    repeat (100) @(posedge clk);
  end
  // The samples' register reads can run past the planned end, so the rate is
  // taken over the cycles that really passed.
  while (dv_cycle < stop) @(posedge clk);
  lines = credit_r_lines[0] - lines_before;
  beats = credit_r_beats[0] - beats_before;
  elapsed = dv_cycle - start;
  rate = real'(lines) / real'(elapsed);
  credit_streaming = 0;

  $display(
      "TARGET memory port read bandwidth, %0d-cycle memory latency, %s build: %0.3f lines per cycle (target %0.1f)",
      CreditBwLatency, Build == BUILD_LARGE ? "large" : "small", rate, CreditBwTarget);
  lse_report::info($sformatf(
                   "memory port 0: %0d lines and %0d R beats in %0d cycles, on average over %0d samples READ_SLOTS %0.1f, READS_ON_AXI %0.1f and PORT_OUT0 reads %0.1f over the slices",
                   lines,
                   beats,
                   elapsed,
                   samples,
                   samples == 0 ? 0.0 : real'(slots_sum) / real'(samples),
                   samples == 0 ? 0.0 : real'(on_axi_sum) / real'(samples),
                   samples == 0 ? 0.0 : real'(port_out_sum) / real'(samples)
                   ));
  lse_report::check(
      rate >= CreditBwTarget, $sformatf(
      "memory port 0 delivers %0.3f lines per cycle, target %0.1f", rate, CreditBwTarget));

  // the map sent every read to port 0
  for (int p = 1; p < MemPorts; p++) elsewhere += credit_ar[p];
  lse_report::check(elsewhere == 0 && credit_ar[0] != 0, $sformatf(
                    "%0d reads at port 0 and %0d at the other ports with every stripe on port 0",
                    credit_ar[0],
                    elsewhere
                    ));

  // requests open at the stop must still complete
  wait_idle(40000);
  for (int i = 0; i < Clusters; i++) issued += cluster[i].issued;
  check_traffic(issued);
endtask

// GRANTS OF MANY HOME AND CLASS PAIRS
// RetryAcks and PCrdGrants delivered to the keeper, by home and class, and
// the most pairs and grants it held unused at once.
int unsigned credit_retries[int unsigned];
int unsigned credit_grants[int unsigned];
int unsigned credit_pairs_max = 0;
int unsigned credit_held_max = 0;

function automatic int unsigned credit_key(node_id_t home, pcrd_type_t kind);
  return (int'(home) << 2) | int'(kind);
endfunction

task automatic credit_watch_keeper(int k);
  forever begin
    int unsigned pairs = 0;
    int unsigned held = 0;
    @(posedge clk);
    if (noc_cl_rsp[k].valid === 1'b1 &&
        noc_cl_rsp[k].flit.opcode inside {RSP_RETRY_ACK, RSP_PCRD_GRANT}) begin
      int unsigned key = credit_key(noc_cl_rsp[k].flit.src_id, noc_cl_rsp[k].flit.pcrd_type);
      if (noc_cl_rsp[k].flit.opcode == RSP_RETRY_ACK) begin
        if (!credit_retries.exists(key)) credit_retries[key] = 0;
        credit_retries[key]++;
      end else begin
        if (!credit_grants.exists(key)) credit_grants[key] = 0;
        credit_grants[key]++;
      end
    end
    foreach (cluster[k].pcrd_grants[key])
    if (cluster[k].pcrd_grants[key] != 0) begin
      pairs++;
      held += cluster[k].pcrd_grants[key];
    end
    if (pairs > credit_pairs_max) credit_pairs_max = pairs;
    if (held > credit_held_max) credit_held_max = held;
  end
endtask

// Grants the keeper holds from one home and class.
function automatic int unsigned credit_held(int k, int unsigned key);
  return cluster[k].pcrd_grants.exists(key) ? cluster[k].pcrd_grants[key] : 0;
endfunction

// Retried requests of the keeper that wait on one home and class.
function automatic int unsigned credit_waiting(int k, int unsigned key);
  int unsigned count = 0;
  foreach (cluster[k].txns[t])
  if (cluster[k].txns[t].waiting_grant && credit_key(
          cluster[k].txns[t].retry_src, cluster[k].txns[t].pcrd_type
      ) == key)
    count++;
  return count;
endfunction

// Every retried request of the keeper holds its own grant, and no grant is spare.
function automatic bit credit_keeper_covered(int k);
  int unsigned keys[int unsigned];
  foreach (cluster[k].pcrd_grants[key]) keys[key] = 1;
  foreach (cluster[k].txns[t])
  if (cluster[k].txns[t].waiting_grant)
    keys[credit_key(cluster[k].txns[t].retry_src, cluster[k].txns[t].pcrd_type)] = 1;
  foreach (keys[key]) if (credit_held(k, key) != credit_waiting(k, key)) return 0;
  return 1;
endfunction

function automatic int unsigned credit_held_total(int k);
  int unsigned total = 0;
  foreach (cluster[k].pcrd_grants[key]) total += cluster[k].pcrd_grants[key];
  return total;
endfunction

// The keeper has its snoop-response timeout off and keeps every grant it
// gets, while every cluster reads fresh lines of every slice with random QoS.
// Once the others are idle and each retried request of the keeper holds its
// grant, the port and every slice must count exactly the grants the keeper
// holds. The keeper then resends, and every resend must find its grant.
task automatic test_grant_pairs();
  int k = CreditKeeper;
  int unsigned pairs = num_slices(Build) * 4;
  int unsigned wanted = pairs > 16 ? 17 : pairs / 2;
  int unsigned keeper_limit = Build == BUILD_LARGE ? 48 : 16;
  int unsigned issued = 0;
  int unsigned held;
  int unsigned waiting = 0;
  int unsigned mismatched = 0;
  int unsigned unmatched = 0;
  int unsigned keys[int unsigned];
  longint unsigned deadline;
  logic [31:0] value;
  bit busy;
  fabric_reset();
  bring_up();
  cfg_write(cluster_page(k), RegCpTimeout, 32'd0);
  cluster[k].hold_resends = 1;
  fork
    credit_watch_keeper(k);
  join_none

  credit_start_streams(CreditGrantBase, 64, k, keeper_limit);
  repeat (CreditGrantCycles) @(posedge clk);
  credit_streaming = 0;

  // the others drain, and the keeper's grants all arrive
  deadline = dv_cycle + 40000;
  do begin
    @(posedge clk);
    busy = 0;
    for (int c = 0; c < Clusters; c++) if (c != k && !cluster[c].idle()) busy = 1;
  end while (busy && dv_cycle < deadline);
  lse_report::check(!busy, "the other clusters did not drain while the keeper held its grants");
  deadline = dv_cycle + 10000;
  while (!credit_keeper_covered(k) && dv_cycle < deadline) @(posedge clk);
  repeat (50) @(posedge clk);
  foreach (cluster[k].txns[t]) if (cluster[k].txns[t].waiting_grant) waiting++;
  held = credit_held_total(k);
  lse_report::info($sformatf(
                   "keeper cluster %0d: grants of %0d home and class pairs and %0d grants held at most, now %0d grants for %0d retried requests",
                   k,
                   credit_pairs_max,
                   credit_held_max,
                   held,
                   waiting
                   ));
  lse_report::check(
      credit_keeper_covered(k), $sformatf(
      "keeper holds %0d grants for its %0d retried requests, not one each", held, waiting));
  lse_report::check(credit_pairs_max >= wanted, $sformatf(
                    "case not made: the keeper held grants of %0d pairs at most, %0d wanted",
                    credit_pairs_max,
                    wanted
                    ));

  // the port and the slices count what the keeper holds
  cfg_read(cluster_page(k), CreditCpOccupancy, value);
  lse_report::check(value[22:16] == held && value[31:24] == 0 && value[6:0] == 0, $sformatf(
                    "keeper port OCCUPANCY %08h: %0d unused grants and %0d awaited, expected %0d and 0",
                    value,
                    value[22:16],
                    value[31:24],
                    held
                    ));
  for (int s = 0; s < num_slices(Build); s++) begin
    node_id_t home = slice_node_id(Build, s);
    cfg_read(slice_page(s), SliceClassGranted, value);
    for (int cl = 0; cl < 4; cl++) begin
      int unsigned expected = credit_held(k, credit_key(home, pcrd_type_t'(cl)));
      if (value[8*cl+:8] != expected) begin
        mismatched++;
        lse_report::info($sformatf(
                         "slice %0d class %0d: CLASS_GRANTED %0d, the keeper holds %0d",
                         s,
                         cl,
                         value[8*cl+:8],
                         expected
                         ));
      end
    end
  end
  lse_report::check(mismatched == 0, $sformatf(
                    "%0d home and class pairs where CLASS_GRANTED differs from the grants the keeper holds",
                    mismatched
                    ));

  // resends with the grants held
  cluster[k].hold_resends = 0;
  wait_idle(20000);
  lse_report::check(credit_held_total(k) == 0, $sformatf(
                    "keeper still holds %0d grants after its resends", credit_held_total(k)));
  foreach (credit_retries[key]) keys[key] = 1;
  foreach (credit_grants[key]) keys[key] = 1;
  foreach (keys[key]) begin
    int unsigned retries = credit_retries.exists(key) ? credit_retries[key] : 0;
    int unsigned grants = credit_grants.exists(key) ? credit_grants[key] : 0;
    if (retries != grants) begin
      unmatched++;
      lse_report::info($sformatf(
                       "home %02h class %0d: %0d RetryAcks and %0d PCrdGrants to the keeper",
                       key >> 2,
                       key & 3,
                       retries,
                       grants
                       ));
    end
  end
  lse_report::check(
      unmatched == 0, $sformatf(
      "%0d home and class pairs where the keeper got other than one grant per RetryAck", unmatched
      ));

  // no resend went without its grant
  for (int s = 0; s < num_slices(Build); s++) begin
    logic [31:0] status;
    logic [31:0] syndrome;
    cfg_read(slice_page(s), SliceProtocolErrors, value);
    lse_report::check(value == 0, $sformatf("slice %0d: PROTOCOL_ERRORS %0d", s, value));
    cfg_read(slice_page(s), RegErrStatus, status);
    cfg_read(slice_page(s), RegErrSyndrome, syndrome);
    lse_report::check(!status[0], $sformatf(
                      "slice %0d: error recorded, ERR_STATUS %08h, source %0d, syndrome %04h",
                      s,
                      status,
                      syndrome[23:16],
                      syndrome[15:0]
                      ));
    cfg_read(slice_page(s), SliceClassGranted, value);
    lse_report::check(value == 0, $sformatf("slice %0d: CLASS_GRANTED %08h when idle", s, value));
  end
  for (int i = 0; i < Clusters; i++) issued += cluster[i].issued;
  check_traffic(issued);
endtask
