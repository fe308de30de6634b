// ADMISSION BY CLASS AND PCRDRETURN
// Included in hn_env: the class of a returned grant, and requests of classes
// below their minimums while another class fills the tracker.

task run_retry_tests(string name, output bit known);
  known = 1;
  case (name)
    "retry_return_class": test_retry_return_class();
    "retry_class_min": test_retry_class_min();
    default: known = 0;
  endcase
endtask

localparam int unsigned RetryGrantLimit = 8;  // PCrdGrants outstanding per class, 64 entries
localparam int unsigned RetryLatency = 1500;  // memory read latency that keeps the fillers

function void send_pcrd_return(int r, int unsigned class_index, qos_t qos);
  req_flit_t flit;
  flit           = '0;
  flit.qos       = qos;
  flit.tgt_id    = home_id;
  flit.src_id    = requesters[r].id;
  flit.opcode    = REQ_PCRD_RETURN;
  flit.pcrd_type = pcrd_type_t'(class_index);
  requesters[r].grants[class_index]--;
  requesters[r].returned[class_index]++;
  send_req(seal_req(flit));
  count("PCrdReturn");
endfunction

// Retried requests whose grants were returned are sent again as new
// requests, with allow_retry set.
function void send_retried_again(int r);
  foreach (requesters[r].by_txn[key]) begin
    hn_txn txn = requesters[r].by_txn[key];
    if (!txn.retried) continue;
    txn.retried     = 0;
    txn.allow_retry = 1;
    txn.pcrd_type   = '0;
    requesters[r].send_request(txn);
  end
endfunction

function int unsigned class_retry_acks(int unsigned class_index);
  int unsigned acks = 0;
  foreach (requesters[r]) acks += requesters[r].retry_acks[class_index];
  return acks;
endfunction

// PCRDRETURN CLASS
// Cluster 0 holds eight unused grants of class 3 and returns each with a
// PCrdReturn of pcrd_type 3 and a qos of class 1. The return names its
// class by pcrd_type, so class 3 must end with no grant outstanding and
// class 1 is untouched.
task test_retry_return_class();
  line_addr_t      fillers[$];
  line_addr_t      own    [$];
  int unsigned     sent = 0;
  longint unsigned start;
  fresh_lines(72 + 16, fillers);
  for (int i = 0; i < 16; i++) own.push_back(fillers.pop_back());
  fill_tracker(fillers);
  requesters[0].hold_resend = 1;

  // class 3 requests, one at a time, until eight are retried
  while (requesters[0].retry_acks[3] < RetryGrantLimit && sent < own.size()) begin
    requesters[0].issue(REQ_READ_SHARED, own[sent++], qos_t'(4'hc));
    run(40);
  end
  start = hn_report::cycle;
  while (requesters[0].grants[3] < RetryGrantLimit && hn_report::cycle - start < 5000) tick();
  hn_report::check(requesters[0].retry_acks[3] == RetryGrantLimit &&
                   requesters[0].grants[3] == RetryGrantLimit, $sformatf(
                   "case not made: %0d RetryAcks and %0d unused grants of class 3 at %s",
                   requesters[0].retry_acks[3], requesters[0].grants[3], requesters[0].name));
  cfg_expect(12'h248, 32'h0800_0000, "CLASS_GRANTED with eight grants of class 3 held",
             32'hffff_ff00);

  for (int g = 0; g < RetryGrantLimit; g++) begin
    send_pcrd_return(0, 3, qos_t'(4'h4));
    run(2);
  end
  run(50);
  cfg_expect(12'h248, 32'h0, "CLASS_GRANTED after eight PCrdReturns of class 3 with qos 4",
             32'hffff_ff00);

  requesters[0].hold_resend = 0;
  send_retried_again(0);
endtask

// CLASS MINIMUMS
// The filler class takes every entry beyond the other classes' minimums
// with reads held by slow memory, and is then retried until it is owed as
// many grants as the limit. Cluster 1 then sends as many ReadOnce of each
// other class as its minimum, all in one burst, in the given order. Every
// one must be admitted as sent, with no RetryAck.
task class_min_round(int unsigned filler_class, bit grouped, ref line_addr_t lines[$]);
  logic        [31:0] minimum;
  logic        [31:0] used;
  logic        [31:0] expected_used;
  int unsigned        reserved = 0;
  int unsigned        acks_before = class_retry_acks(filler_class);
  int unsigned        r = 2;
  int unsigned        asked[QosClasses];
  int unsigned        retried_before[QosClasses];

  cfg_read(12'h200, minimum);
  for (int k = 0; k < QosClasses; k++) if (k != filler_class) reserved += minimum[8*k+:7];
  mem.read_latency_min = RetryLatency;
  mem.read_latency_max = RetryLatency;

  // filler, one read every four cycles so that no admission test is made a cycle late
  while (class_retry_acks(filler_class) - acks_before < RetryGrantLimit && lines.size() != 0) begin
    requesters[r].issue(REQ_READ_ONCE, lines.pop_front(), qos_t'(filler_class << 2));
    r = (r == 2 && clusters > 3) ? 3 : 2;
    run(4);
  end
  run(50);
  cfg_read(12'h244, used);
  hn_report::check(used == 32'(tracker_entries - 1 - reserved) << (8 * filler_class), $sformatf(
                   "case not made: CLASS_USED %08h with CLASS_MIN %08h, expected class %0d at %0d",
                   used, minimum, filler_class, tracker_entries - 1 - reserved));
  hn_report::check(class_retry_acks(filler_class) - acks_before >= RetryGrantLimit, $sformatf(
                   "case not made: class %0d retried %0d times", filler_class,
                   class_retry_acks(filler_class) - acks_before));

  // the burst of the other classes
  foreach (asked[k]) begin
    asked[k] = (k == filler_class) ? 0 : minimum[8*k+:7];
    retried_before[k] = requesters[1].retry_acks[k];
  end
  if (grouped) begin
    for (int k = 0; k < QosClasses; k++)
    for (int n = 0; n < asked[k]; n++)
    requesters[1].issue(REQ_READ_ONCE, lines.pop_front(), qos_t'(k << 2));
  end else begin
    for (int n = 0; n < TrackerEntries; n++)
    for (int k = 0; k < QosClasses; k++)
    if (n < asked[k]) requesters[1].issue(REQ_READ_ONCE, lines.pop_front(), qos_t'(k << 2));
  end
  run(300);

  expected_used = used;
  for (int k = 0; k < QosClasses; k++) begin
    if (k == filler_class) continue;
    hn_report::check(requesters[1].retry_acks[k] == retried_before[k], $sformatf(
                     "class %0d below its minimum of %0d: %0d of %0d requests got RetryAck",
                     k, asked[k], requesters[1].retry_acks[k] - retried_before[k], asked[k]));
    expected_used[8*k+:8] = 8'(asked[k]);
  end
  cfg_expect(12'h244, expected_used, "CLASS_USED with every class at its minimum or full");
  wait_idle(30000);
endtask

task test_retry_class_min();
  line_addr_t lines[$];
  fresh_lines(2 * (72 + 16), lines);

  // reset minimums, classes interleaved in the burst
  class_min_round(0, 0, lines);

  // minimums of their own, written while the slice is idle, classes grouped
  cfg_expect(12'h240, 32'h0001_0000, "STATUS before the second round", 32'h0001_00ff);
  cfg_write(12'h200, 32'h03_01_06_02);
  class_min_round(3, 1, lines);
endtask
