// ADMISSION BY CLASS AND PCRDRETURN
// Included in hn_env: the class of a returned grant.

task run_retry_tests(string name, output bit known);
  known = 1;
  case (name)
    "retry_return_class": test_retry_return_class();
    default: known = 0;
  endcase
endtask

localparam int unsigned RetryGrantLimit = 8;  // PCrdGrants outstanding per class, 64 entries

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
