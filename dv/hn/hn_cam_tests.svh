// SERIALIZATION AGAINST VICTIM RELEASES
// Included in hn_env: a request to a line whose back-invalidation is still
// open, taken while another entry's victim is released.

task run_cam_tests(string name, output bit known);
  known = 1;
  case (name)
    "victim_release_alloc": test_victim_release_alloc();
    default: known = 0;
  endcase
endtask

// first snoop to requester r at or after a cycle, any line
function bit first_snoop(int r, longint unsigned after, output line_addr_t line,
                         output longint unsigned cycle);
  foreach (port_log[i]) begin
    if (port_log[i].from_slice && port_log[i].channel == 2 &&
        port_log[i].node == requesters[r].id && port_log[i].cycle >= after) begin
      line  = port_log[i].line;
      cycle = port_log[i].cycle;
      return 1;
    end
  end
  return 0;
endfunction

task wait_first_snoop(int r, longint unsigned after, output line_addr_t line,
                      output longint unsigned cycle);
  longint unsigned start = hn_report::cycle;
  while (!first_snoop(r, after, line, cycle) && hn_report::cycle - start < 2000) tick();
  hn_report::check(first_snoop(r, after, line, cycle), $sformatf(
                   "no back-invalidation to %s within 2000 cycles", requesters[r].name));
endtask

// One trial: clusters 0 and 1 share a full filter set and answer snoops late,
// cluster 2 holds another full set alone and answers early. A read of each
// set by cluster 3 evicts one line of it. A WriteUniqueFull of the shared
// evicted line is sent at an offset from cluster 2's snoop answer, so that
// over the offsets it is taken in the cycle the other victim is released. It
// must wait until both sharers have given up their copies.
localparam int unsigned CamSlowAnswer = 400;
localparam int unsigned CamFastAnswer = 60;

task victim_release_trial(int offset, output int delta);
  line_addr_t      shared_set[$];
  line_addr_t      owned_set [$];
  line_addr_t      shared_victim;
  line_addr_t      owned_victim;
  longint unsigned start;
  longint unsigned shared_snoop;
  longint unsigned owned_snoop;
  longint unsigned answer_in;
  longint unsigned write_in;
  int              io = clusters;

  // two full filter sets
  set_lines(SfWays + 1, shared_set);
  do set_lines(SfWays + 1, owned_set); while (owned_set[0][13:0] == shared_set[0][13:0]);
  for (int i = 0; i < SfWays; i++) share_line(0, 1, shared_set[i]);
  for (int i = 0; i < SfWays; i++) issue_wait(2, REQ_READ_SHARED, owned_set[i]);
  wait_idle();

  // evictions from both sets
  snoop_delay(0, CamSlowAnswer);
  snoop_delay(1, CamSlowAnswer);
  snoop_delay(2, CamFastAnswer);
  start_log();
  start = hn_report::cycle;
  requesters[3].issue(REQ_READ_SHARED, shared_set[SfWays], '0);
  wait_first_snoop(0, start, shared_victim, shared_snoop);
  requesters[3].issue(REQ_READ_SHARED, owned_set[SfWays], '0);
  wait_first_snoop(2, shared_snoop, owned_victim, owned_snoop);

  // the write, timed from the early answer
  while (longint'(hn_report::cycle) < longint'(owned_snoop) + longint'(CamFastAnswer) + offset)
    tick();
  hn_report::check(requesters[0].state_of(shared_victim) == ST_SC &&
                   requesters[1].state_of(shared_victim) == ST_SC,
                   "back-invalidation of the shared line answered before the write");
  requesters[io].issue(REQ_WRITE_UNIQUE_FULL, shared_victim, '0);
  wait_line(io, shared_victim, 4000);

  answer_in = snoop_answer_in(2, owned_snoop);
  write_in  = first_event(0, 0, requesters[io].id, REQ_WRITE_UNIQUE_FULL, owned_snoop);
  hn_report::check(answer_in != 0 && write_in != 0, "early snoop answer or write not seen");
  delta = int'(write_in) - int'(answer_in);

  snoop_delay(0, 0);
  snoop_delay(1, 0);
  snoop_delay(2, 0);
  wait_idle();
endtask

task test_victim_release_alloc();
  int deltas[$];
  int delta;
  int lowest;
  int highest;
  behave_all(100, 100);
  for (int offset = -8; offset <= 12; offset++) begin
    victim_release_trial(offset, delta);
    deltas.push_back(delta);
  end

  // Reduce by hand: Verilator's queue min() and max() compare the stored
  // words unsigned, so -1 would rank above every positive offset.
  lowest  = deltas[0];
  highest = deltas[0];
  foreach (deltas[i]) begin
    if (deltas[i] < lowest) lowest = deltas[i];
    if (deltas[i] > highest) highest = deltas[i];
  end

  hn_report::note($sformatf("the write entered %0d to %0d cycles after the early snoop answer",
                            lowest, highest));
  hn_report::check(lowest <= -4 && highest >= 8, $sformatf(
                   "offsets covered %0d to %0d cycles, not -4 to 8", lowest, highest));
endtask
