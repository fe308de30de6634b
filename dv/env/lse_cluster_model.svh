typedef enum int {
  LINK_STOP,
  LINK_ACTIVATE,
  LINK_RUN,
  LINK_DEACTIVATE
} link_state_e;

// channel index on each direction of the link
localparam int ChReq = 0;  // up: REQ, RSP, DAT
localparam int ChRsp = 1;
localparam int ChDat = 2;
localparam int ChDnRsp = 0;  // down: RSP, DAT, SNP
localparam int ChDnDat = 1;
localparam int ChDnSnp = 2;

// OUTSTANDING REQUEST
class lse_cl_txn;
  int unsigned txn_id;
  req_op_e op;
  dv_line_t line;
  qos_t qos;
  bit exp_comp_ack;
  bit allow_retry;
  pcrd_type_t pcrd_type = '0;  // an unset class would make the header parity unknown
  longint unsigned queued;
  longint unsigned issue;  // cycle the first REQ flit left
  longint unsigned sent;  // cycle the latest REQ flit left
  longint unsigned first_data;
  bit waiting_grant;
  node_id_t retry_src;
  int unsigned retries;
  bit [1:0] beats;
  node_id_t data_home;
  node_id_t data_source;
  dbid_t data_dbid;
  dv_data_t data;
  dv_poison_t poison;
  resp_e resp;
  resp_err_e err;
  bit got_comp;
  bit got_dbid;
  bit data_sent;
  bit had_copy;  // CleanUnique whose copy was still valid at completion
  bit lost_copy;  // snooped to I while outstanding
  bit met_clean_invalid;  // a SnpCleanInvalid of the line arrived while open
  dv_data_t wdata;
  dv_mask_t wmask;
  dv_poison_t wpoison = '0;
  bit done;
  // atomic, exclusive and stash fields of the request
  atomic_op_e atomic_op = ATOMIC_ADD;
  bit [2:0] size = 3'd6;
  bit [5:0] offset = '0;
  bit endian = 0;
  bit excl = 0;
  lpid_t lpid = '0;
  bit stash_valid = 0;
  node_id_t stash_nid = '0;
endclass

class lse_cluster_model;
  virtual lse_cluster_if vif;
  lse_ref_model ref_model;
  lse_rng rng;
  build_e build;
  int index;
  node_id_t node_id;

  // KNOBS
  int unsigned rx_depth = 8;
  int unsigned credit_hold_pct = 0;  // chance that a due credit is held back in a cycle
  int unsigned consume_stall_pct = 0;  // chance that received flits are not taken in a cycle
  int unsigned send_stall_pct = 0;
  int unsigned snoop_delay_max = 3;
  int unsigned max_outstanding = 16;
  int unsigned issue_pct = 50;
  int unsigned local_op_pct = 20;
  int unsigned qos_max = 15;
  bit auto_down_ack = 1;
  bit reads_only = 0;
  bit no_ptl = 0;
  bit stop = 0;  // ends run_random early without its completion check
  bit hold_comp_acks = 0;  // CompAcks wait in the held queue until released
  bit hold_resends = 0;  // retried requests keep their grants unused until released
  node_id_t req_tgt_id = '0;
  dv_line_t line_pool[$];

  // SILENT MODE
  // A silent cluster answers nothing and sends no flit, but by default its
  // link layer still takes flits and returns their credits. Every item it
  // then owes starts at a delivery seen here, so the isolation delay can be
  // measured from the first of them.
  bit silent_request = 0;  // go silent at the next cycle with nothing queued or held
  bit silent_holds_credits = 0;  // stop returning credits as well
  bit silent = 0;
  longint unsigned silent_since = 0;
  longint unsigned first_owed = '1;
  int unsigned owed_items = 0;
  int fwd_beats_then_silent = -1;  // forwarded CompData beats sent before going silent
  bit silent_after_drain = 0;
  int unsigned fwd_cut = 0;
  snp_op_e fwd_cut_op = SNP_LCRD_RETURN;

  // FAULTS ON REQUEST
  bit bad_hdr_next_req = 0;
  int bad_parity_byte_next_dat = -1;  // byte sent with bad parity in the next DAT flit

  // LINK STATE
  link_state_e up_state;
  link_state_e down_state;
  bit up_req;
  bit down_ack;
  bit syscoreq;
  bit rst_n;
  int unsigned up_credits[3];
  int unsigned down_owed[3];
  int unsigned down_out[3];
  bit saw_ready;

  // QUEUES
  lse_cl_txn req_q[$];
  rsp_flit_t rsp_q[$];
  dat_flit_t dat_q[$];
  rsp_flit_t rsp_in[$];
  dat_flit_t dat_in[$];
  snp_flit_t snp_in[$];
  longint unsigned snp_arrival[$];
  longint unsigned snoop_arrival;  // of the snoop being answered
  int unsigned snoop_wait;

  // CACHE AND REQUESTS
  cl_state_e cache_state[dv_line_t];
  dv_data_t cache_data[dv_line_t];
  dv_poison_t cache_poison[dv_line_t];
  lse_cl_txn txns[int unsigned];
  bit line_busy[dv_line_t];
  int unsigned pcrd_grants[int unsigned];
  int unsigned next_txn_id;
  lse_cl_txn held_ack_txn[$];
  node_id_t held_ack_home[$];
  dbid_t held_ack_dbid[$];

  // STATISTICS
  int unsigned issued = 0;
  int unsigned finished = 0;
  int unsigned retried = 0;
  int unsigned snoops = 0;
  int unsigned lines_read = 0;
  int unsigned lcrd_returned[3];
  int unsigned lcrd_received[3];
  longint unsigned latency_last = 0;
  node_id_t last_home = '0;
  int unsigned wb_snoop_races = 0;
  int unsigned snoops_with_writeback = 0;
  int unsigned clean_invalid_races = 0;  // with a ReadUnique or CleanUnique of the line open
  int unsigned clean_unique_lost_copy = 0;
  longint unsigned dvm_arrived[$];  // SnpDVMOp log, one entry per answer
  longint unsigned dvm_answered[$];
  bit dvm_sync[$];  // Sync by its payload, addr[13:11] of 4
  int unsigned poisoned_deliveries = 0;
  int unsigned stash_snoops = 0;
  int unsigned stash_pulls = 0;
  bit stash_pull = 1;  // answer a stash snoop by reading the line
  int unsigned cancel_atomic_data = 0;  // atomics whose operand is sent as WriteDataCancel

  function new(int index, build_e build, virtual lse_cluster_if vif, lse_ref_model ref_model,
               longint unsigned seed);
    this.index = index;
    this.build = build;
    this.vif = vif;
    this.ref_model = ref_model;
    this.node_id = cluster_node_id(build, index);
    rng = new(seed * 131 + 64'(index) * 7919 + 1);
    reset_state();
    rst_n = 1;
  endfunction

  function void reset_state();
    up_state = LINK_STOP;
    down_state = LINK_STOP;
    up_req = 0;
    down_ack = 0;
    syscoreq = 0;
    foreach (up_credits[i]) begin
      up_credits[i] = 0;
      down_owed[i] = 0;
      down_out[i] = 0;
      lcrd_returned[i] = 0;
      lcrd_received[i] = 0;
    end
    dvm_arrived.delete();
    dvm_answered.delete();
    dvm_sync.delete();
    req_q.delete();
    rsp_q.delete();
    dat_q.delete();
    rsp_in.delete();
    dat_in.delete();
    snp_in.delete();
    snp_arrival.delete();
    snoop_wait = 0;
    silent_request = 0;
    silent_holds_credits = 0;
    silent = 0;
    silent_after_drain = 0;
    first_owed = '1;
    owed_items = 0;
    fwd_beats_then_silent = -1;
    bad_hdr_next_req = 0;
    bad_parity_byte_next_dat = -1;
    cache_state.delete();
    cache_data.delete();
    cache_poison.delete();
    txns.delete();
    line_busy.delete();
    pcrd_grants.delete();
    held_ack_txn.delete();
    held_ack_home.delete();
    held_ack_dbid.delete();
    next_txn_id = 0;
  endfunction

  function cl_state_e state_of(dv_line_t line);
    return cache_state.exists(line) ? cache_state[line] : CL_I;
  endfunction

  function void set_state(dv_line_t line, cl_state_e state);
    if (state == CL_I) begin
      cache_state.delete(line);
      cache_data.delete(line);
      cache_poison.delete(line);
    end else cache_state[line] = state;
    ref_model.set_state(index, line, state);
  endfunction

  function int unsigned outstanding();
    return txns.size();
  endfunction

  function bit idle();
    return txns.size() == 0 && req_q.size() == 0 && rsp_q.size() == 0 && dat_q.size() == 0 &&
        snp_in.size() == 0 && held_ack_txn.size() == 0;
  endfunction

  // FLIT BUILDERS
  function rsp_flit_t make_rsp(rsp_op_e op, node_id_t tgt, int unsigned txn_id);
    rsp_flit_t flit = '0;
    flit.opcode = op;
    flit.tgt_id = tgt;
    flit.src_id = node_id;
    flit.txn_id = txn_id_t'(txn_id);
    return flit;
  endfunction

  function void push_line(dat_op_e op, node_id_t tgt, int unsigned txn_id, node_id_t home,
                          resp_e resp, resp_e fwd_state, dbid_t dbid, dv_data_t data,
                          dv_mask_t mask, dv_poison_t poison, bit comp_ack_req);
    for (int beat = 0; beat < 2; beat++) begin
      dat_flit_t flit = '0;
      flit.opcode = op;
      flit.tgt_id = tgt;
      flit.src_id = node_id;
      flit.txn_id = txn_id_t'(txn_id);
      flit.home_nid = home;
      flit.resp = resp;
      flit.fwd_state = fwd_state;
      flit.dbid = dbid;
      flit.data_id = beat[0];
      flit.comp_ack_req = comp_ack_req;
      flit.byte_en = mask[32*beat+:32];
      flit.poison = poison[4*beat+:4];
      flit.data = data[256*beat+:256];
      dat_q.push_back(flit);
    end
  endfunction

  // REQUESTS
  function int unsigned alloc_txn_id();
    while (txns.exists(next_txn_id)) next_txn_id = (next_txn_id + 1) % 1024;
    alloc_txn_id = next_txn_id;
    next_txn_id  = (next_txn_id + 1) % 1024;
  endfunction

  function lse_cl_txn start(req_op_e op, dv_line_t line);
    lse_cl_txn txn = new();
    txn.txn_id = alloc_txn_id();
    txn.op = op;
    txn.line = line;
    txn.qos = qos_t'(rng.below(qos_max + 1));
    txn.exp_comp_ack = op inside {REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY,
                                  REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE};
    txn.allow_retry = 1;
    txn.queued = dv_cycle;
    txn.resp = RESP_I;
    txn.err = RESP_ERR_OK;
    txns[txn.txn_id] = txn;
    if (op != REQ_DVM_OP) line_busy[line] = 1;
    if (op == REQ_EVICT) set_state(line, CL_I);
    if (op inside {REQ_WRITE_UNIQUE_FULL, REQ_WRITE_NO_SNP_FULL, REQ_WRITE_UNIQUE_FULL_STASH}) begin
      txn.wdata = rng.line_data();
      txn.wmask = '1;
    end
    if (op inside {REQ_WRITE_UNIQUE_PTL, REQ_WRITE_NO_SNP_PTL, REQ_WRITE_UNIQUE_PTL_STASH}) begin
      txn.wdata = rng.line_data();
      txn.wmask = dv_mask_t'(rng.next());
    end
    req_q.push_back(txn);
    issued++;
    lse_report::debug($sformatf("cluster %0d starts %s line %0h", index, op.name(), line));
    return txn;
  endfunction

  task automatic wait_done(lse_cl_txn txn);
    while (!txn.done) @(posedge vif.clk);
  endtask

  task automatic request(req_op_e op, dv_line_t line, output lse_cl_txn txn);
    txn = start(op, line);
    wait_done(txn);
  endtask

  function req_flit_t req_flit(lse_cl_txn txn);
    req_flit_t flit = '0;
    flit.qos = txn.qos;
    flit.tgt_id = txn.op == REQ_PCRD_RETURN ? txn.retry_src : req_tgt_id;
    flit.src_id = node_id;
    flit.txn_id = txn_id_t'(txn.txn_id);
    flit.opcode = txn.op;
    flit.addr = line_to_pa(txn.line) | pa_t'(txn.offset);
    flit.size = txn.size;
    flit.allow_retry = txn.allow_retry;
    flit.pcrd_type = txn.pcrd_type;
    flit.order = ORDER_NONE;
    flit.mem_attr = '{allocate: 1'b1, cacheable: 1'b1, device: 1'b0, early_wr_ack: 1'b0};
    flit.snp_attr = !(txn.op inside {REQ_READ_NO_SNP, REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL});
    flit.exp_comp_ack = txn.exp_comp_ack;
    flit.atomic_op = txn.atomic_op;
    flit.endian = txn.endian;
    flit.excl = txn.excl;
    flit.lpid = txn.lpid;
    flit.stash_nid_valid = txn.stash_valid;
    flit.stash_nid = txn.stash_nid;
    return flit;
  endfunction

  function void finish(lse_cl_txn txn);
    txn.done = 1;
    txns.delete(txn.txn_id);
    if (txn.op != REQ_DVM_OP) line_busy.delete(txn.line);
    finished++;
  endfunction

  function void send_comp_ack(lse_cl_txn txn, node_id_t home, dbid_t dbid);
    if (hold_comp_acks) begin
      held_ack_txn.push_back(txn);
      held_ack_home.push_back(home);
      held_ack_dbid.push_back(dbid);
      return;
    end
    rsp_q.push_back(make_rsp(RSP_COMP_ACK, home, dbid));
    ref_model.comp_ack_sent(index, txn.txn_id);
  endfunction

  // oldest held CompAcks first
  function void release_comp_acks(int unsigned count);
    for (int unsigned i = 0; i < count && held_ack_txn.size() != 0; i++) begin
      lse_cl_txn txn = held_ack_txn.pop_front();
      rsp_q.push_back(make_rsp(RSP_COMP_ACK, held_ack_home.pop_front(), held_ack_dbid.pop_front()));
      ref_model.comp_ack_sent(index, txn.txn_id);
    end
  endfunction

  // RESPONSES
  function void take_rsp(rsp_flit_t flit);
    lse_cl_txn txn;
    ref_model.observe_rsp(index, flit);
    lse_dv_cov::sample_rsp(flit.opcode, flit.resp, flit.resp_err);
    if (flit.opcode == RSP_PCRD_GRANT) begin
      int unsigned k = (int'(flit.src_id) << 2) | flit.pcrd_type;
      if (!pcrd_grants.exists(k)) pcrd_grants[k] = 0;
      pcrd_grants[k]++;
      return;
    end
    if (!txns.exists(flit.txn_id)) return;
    txn = txns[flit.txn_id];
    case (flit.opcode)
      RSP_RETRY_ACK: begin
        txn.waiting_grant = 1;
        txn.retry_src = flit.src_id;
        txn.pcrd_type = flit.pcrd_type;
        txn.retries++;
        retried++;
        lse_dv_cov::sample_retry(txn.op, flit.pcrd_type);
      end
      RSP_COMP_DBID_RESP, RSP_DBID_RESP, RSP_COMP: begin
        if (flit.opcode != RSP_DBID_RESP) begin
          txn.got_comp = 1;
          txn.err = flit.resp_err;
        end
        if (flit.opcode != RSP_COMP && !txn.got_dbid) begin
          txn.got_dbid = 1;
          send_write_data(txn, flit.src_id, flit.dbid);
        end
        if (txn.op == REQ_DVM_OP) begin
          if (txn.got_comp && (!txn.got_dbid || txn.data_sent)) begin
            if (txn.exp_comp_ack) send_comp_ack(txn, flit.src_id, flit.dbid);
            finish(txn);
          end
        end else if (op_is_dataless(txn.op) && flit.opcode == RSP_COMP) dataless_done(txn, flit);
        else if (op_has_comp_data(txn.op)) begin
          if (txn.got_dbid && txn.beats == 2'b11) finish(txn);
        end else if (txn.got_comp && txn.got_dbid) finish(txn);
      end
      default: ;
    endcase
  endfunction

  function void send_write_data(lse_cl_txn txn, node_id_t home, dbid_t dbid);
    if (op_is_copyback(txn.op)) begin
      cl_state_e  state = state_of(txn.line);
      dv_data_t   data = state == CL_I ? '0 : cache_data[txn.line];
      dv_poison_t poison = state == CL_I ? '0 : cache_poison[txn.line];
      push_line(DAT_COPY_BACK_WR_DATA, home, dbid, home, copyback_resp(state), RESP_I, '0, data,
                state == CL_I ? '0 : '1, poison, 0);
      if (state == CL_I) wb_snoop_races++;
      lse_dv_cov::sample_copyback(txn.op, state);
      if (txn.op == REQ_WRITE_CLEAN_FULL) begin
        if (state == CL_UD) set_state(txn.line, CL_UC);
        if (state == CL_SD) set_state(txn.line, CL_SC);
      end else if (state != CL_I) set_state(txn.line, CL_I);
      ref_model.write_data_sent(index, txn.txn_id, data, '1);
    end else if (op_is_atomic(txn.op) && cancel_atomic_data != 0) begin
      cancel_atomic_data--;
      push_line(DAT_WRITE_DATA_CANCEL, home, dbid, home, RESP_I, RESP_I, '0, '0, '0, '0, 0);
      ref_model.atomics.operand_cancelled(index, txn.txn_id);
      ref_model.write_data_sent(index, txn.txn_id, '0, '0);
    end else begin
      push_line(DAT_NON_COPY_BACK_WR_DATA, home, dbid, home, RESP_I, RESP_I, '0, txn.wdata,
                txn.wmask, txn.wpoison, 0);
      if (op_is_atomic(txn.op))
        ref_model.atomics.operand_sent(index, txn.txn_id, txn.wdata, txn.wpoison);
      ref_model.write_data_sent(index, txn.txn_id, txn.wdata, txn.wmask);
    end
    txn.data_sent = 1;
  endfunction

  function void dataless_done(lse_cl_txn txn, rsp_flit_t flit);
    // a failed exclusive CleanUnique gets Comp I and keeps the state it holds
    // A CleanUnique whose copy a snoop took must get CompData UC (home rules).
    if (txn.op == REQ_CLEAN_UNIQUE && txn.lost_copy && flit.resp != RESP_I) begin
      clean_unique_lost_copy++;
      lse_report::fail($sformatf(
                       "cluster %0d CleanUnique line %0h: Comp %s after a snoop took the copy",
                       index, txn.line, flit.resp.name()));
    end
    if (txn.op inside {REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE} &&
        flit.resp_err inside {RESP_ERR_OK, RESP_ERR_EXOK} && flit.resp != RESP_I) begin
      cl_state_e prior = state_of(txn.line);
      txn.had_copy = txn.op == REQ_CLEAN_UNIQUE && prior != CL_I;
      set_state(txn.line, prior == CL_SD ? CL_UD : CL_UC);
      if (!txn.had_copy) begin
        // The copy was lost to a snoop (or never held), so write the whole line.
        cache_data[txn.line]   = rng.line_data();
        cache_poison[txn.line] = '0;
        set_state(txn.line, CL_UD);
        ref_model.store(index, txn.line, cache_data[txn.line]);
        ref_model.store_poison(index, txn.line, '0);
      end
    end
    if (txn.exp_comp_ack) send_comp_ack(txn, flit.src_id, flit.dbid);
    finish(txn);
  endfunction

  function void take_dat(dat_flit_t flit);
    lse_cl_txn txn;
    ref_model.observe_dat(index, flit);
    if (!txns.exists(flit.txn_id)) return;
    txn = txns[flit.txn_id];
    if (txn.beats == 0) begin
      txn.first_data = dv_cycle;
      txn.data_home = flit.home_nid;
      txn.data_source = flit.src_id;
      txn.data_dbid = flit.dbid;
      last_home = flit.home_nid;
      latency_last = dv_cycle - txn.sent;
    end else begin
      lse_report::check(flit.home_nid == txn.data_home && flit.dbid == txn.data_dbid, $sformatf(
                        "cluster %0d TxnID %0h: CompData beats name home %0h DBID %0h, then %0h %0h",
                        index,
                        txn.txn_id,
                        txn.data_home,
                        txn.data_dbid,
                        flit.home_nid,
                        flit.dbid
                        ));
    end
    txn.beats[flit.data_id] = 1;
    txn.data[256*flit.data_id+:256] = flit.data;
    txn.poison[4*flit.data_id+:4] = flit.poison;
    txn.resp = flit.resp;
    if (flit.resp_err != RESP_ERR_OK) txn.err = flit.resp_err;
    if (txn.beats != 2'b11) return;
    // the returned old value is checked against the atomic model by the reference model
    if (op_is_atomic(txn.op)) begin
      if (txn.got_dbid) finish(txn);
      return;
    end
    lse_dv_cov::sample_comp_data(txn.op, flit.resp, txn.err, flit.src_id != flit.home_nid);
    ref_model.check_read(index, txn.line, txn.data, txn.poison, txn.issue, txn.op.name());
    ref_model.check_delivered_poison(index, txn.line, txn.poison, txn.first_data, txn.op.name());
    if (txn.poison != 0) poisoned_deliveries++;
    lines_read++;
    if (txn.op inside {REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY,
                       REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE} && txn.err inside {RESP_ERR_OK, RESP_ERR_EXOK}) begin
      cache_data[txn.line]   = txn.data;
      cache_poison[txn.line] = txn.poison;
      set_state(txn.line, comp_resp_state(flit.resp));
    end
    if (txn.exp_comp_ack) send_comp_ack(txn, flit.home_nid, flit.dbid);
    finish(txn);
  endfunction

  // SNOOPS
  function void take_snoop(snp_flit_t snoop);
    dv_line_t line = pa_to_line(snoop.addr);
    cl_state_e prior = state_of(line);
    cl_state_e final_state = prior;
    resp_e resp = RESP_I;
    resp_e fwd = RESP_I;
    bit with_data = 0;
    bit forward = 0;
    int requester = cluster_index(build, snoop.fwd_nid);
    bit wb_pending;
    bit wb_to_i;
    ref_model.observe_snoop(index, snoop, requester);
    lse_report::debug($sformatf("cluster %0d %s line %0h in %s, arrived %0d", index,
                                snoop.opcode.name(), line, state_name(prior), snoop_arrival));
    snoops++;
    wb_pending = 0;
    wb_to_i = 0;
    foreach (txns[k])
    if (txns[k].line == line && op_is_copyback(txns[k].op)) begin
      wb_pending = 1;
      if (txns[k].op inside {REQ_WRITE_BACK_FULL, REQ_WRITE_EVICT_FULL}) wb_to_i = 1;
    end
    if (wb_pending) wb_snoop_races++;
    if (wb_pending && snoop.opcode != SNP_DVM_OP) snoops_with_writeback++;
    if (snoop.opcode == SNP_CLEAN_INVALID)
      foreach (txns[k])
      if (txns[k].line == line && txns[k].op inside {REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE}) begin
        txns[k].met_clean_invalid = 1;
        clean_invalid_races++;
      end
    // A SnpDVMOp carries a DVM payload, not a line, so it is sampled with no line state.
    lse_dv_cov::sample_snoop(snoop.opcode, snoop.opcode == SNP_DVM_OP ? CL_I : prior, wb_pending,
                             line_busy.exists(line));

    // A holder with a WriteBackFull or WriteEvictFull outstanding goes to I,
    // returns dirty data to the home and never forwards (home rules). Other
    // CopyBacks answer from the current state.
    if (wb_to_i && snoop.opcode != SNP_DVM_OP) begin
      final_state = CL_I;
      with_data = is_dirty(prior) || (prior != CL_I && snoop.ret_to_src);
      resp = is_dirty(prior) ? RESP_I_PD : RESP_I;
    end else
      case (snoop.opcode)
        SNP_DVM_OP: begin
          rsp_q.push_back(make_rsp(RSP_SNP_RESP, snoop.src_id, snoop.txn_id));
          dvm_arrived.push_back(snoop_arrival);
          dvm_answered.push_back(dv_cycle);
          dvm_sync.push_back(snoop.addr[13:11] == 3'd4);
          return;
        end
        SNP_SHARED, SNP_CLEAN, SNP_NOT_SHARED_DIRTY: begin
          if (is_dirty(prior)) begin
            with_data = 1;
            if (snoop.opcode == SNP_SHARED && !snoop.do_not_go_to_sd && rng.chance(50)) begin
              final_state = CL_SD;
              resp = RESP_SD;
            end else begin
              final_state = CL_SC;
              resp = RESP_SC_PD;
            end
          end else if (prior != CL_I) begin
            final_state = CL_SC;
            resp = RESP_SC;
            with_data = snoop.ret_to_src;
          end
        end
        SNP_UNIQUE, SNP_CLEAN_INVALID, SNP_UNIQUE_STASH: begin
          final_state = CL_I;
          if (is_dirty(prior)) begin
            with_data = 1;
            resp = RESP_I_PD;
          end else with_data = prior != CL_I && snoop.ret_to_src;
        end
        SNP_MAKE_INVALID, SNP_MAKE_INVALID_STASH: final_state = CL_I;
        SNP_CLEAN_SHARED: begin
          case (prior)
            CL_UD: begin
              final_state = CL_UC;
              resp = RESP_UC_PD;
              with_data = 1;
            end
            CL_SD: begin
              final_state = CL_SC;
              resp = RESP_SC_PD;
              with_data = 1;
            end
            CL_UC:   resp = RESP_UC;
            CL_SC:   resp = RESP_SC;
            default: ;
          endcase
          if (!with_data && prior != CL_I) with_data = snoop.ret_to_src;
        end
        SNP_ONCE: begin
          case (prior)
            CL_UD, CL_SD: begin
              final_state = CL_SD;
              resp = RESP_SD;
              with_data = 1;
            end
            CL_UC:   resp = RESP_UC;
            CL_SC:   resp = RESP_SC;
            default: ;
          endcase
          if (!with_data && prior != CL_I) with_data = snoop.ret_to_src;
        end
        SNP_STASH_UNIQUE, SNP_STASH_SHARED: begin
          // stash declined, copy kept
          case (prior)
            CL_UC, CL_UD: resp = RESP_UC;
            CL_SC: resp = RESP_SC;
            CL_SD: resp = RESP_SD;
            default: ;
          endcase
        end
        SNP_SHARED_FWD, SNP_CLEAN_FWD, SNP_NOT_SHARED_DIRTY_FWD: begin
          if (prior != CL_I) begin
            forward = 1;
            fwd = RESP_SC;
            if (is_dirty(prior) && (snoop.opcode != SNP_SHARED_FWD || snoop.do_not_go_to_sd)) begin
              final_state = CL_SC;
              resp = RESP_SC_PD;
              with_data = 1;
            end else begin
              final_state = is_dirty(prior) ? CL_SD : CL_SC;
              resp = is_dirty(prior) ? RESP_SD : RESP_SC;
              with_data = snoop.ret_to_src;
            end
          end
        end
        SNP_ONCE_FWD: begin
          if (prior != CL_I) begin
            forward = 1;
            fwd = RESP_I;
            case (prior)
              CL_UC, CL_UD: resp = RESP_UC;
              CL_SC: resp = RESP_SC;
              default: resp = RESP_SD;
            endcase
            with_data = snoop.ret_to_src;
          end
        end
        SNP_UNIQUE_FWD: begin
          if (prior != CL_I) begin
            forward = 1;
            fwd = is_dirty(prior) ? RESP_UD_PD : RESP_UC;
            final_state = CL_I;
            with_data = snoop.ret_to_src;
          end
        end
        default:
        lse_report::fail($sformatf("cluster %0d got reserved snoop opcode %0h", index, snoop.opcode
                         ));
      endcase

    begin
      dv_data_t   data = prior == CL_I ? '0 : cache_data[line];
      dv_poison_t poison = prior == CL_I ? '0 : cache_poison[line];
      if (final_state != prior) set_state(line, final_state);
      if (final_state == CL_I && prior != CL_I)
        foreach (txns[k]) if (txns[k].line == line && !txns[k].done) txns[k].lost_copy = 1;

      // forward cut short: some beats leave, then the cluster goes silent
      if (forward && fwd_beats_then_silent >= 0) begin
        fwd_cut++;
        fwd_cut_op = snoop.opcode;
        first_owed = snoop_arrival;
        owed_items++;
        if (fwd_beats_then_silent == 0) begin
          silent = 1;
          silent_since = dv_cycle;
          return;
        end
        push_line(DAT_COMP_DATA, snoop.fwd_nid, snoop.fwd_txn_id, snoop.src_id, fwd, RESP_I,
                  snoop.txn_id, data, '1, poison, 1);
        void'(dat_q.pop_back());
        silent_after_drain = 1;
        return;
      end

      if (forward)
        push_line(DAT_COMP_DATA, snoop.fwd_nid, snoop.fwd_txn_id, snoop.src_id, fwd, RESP_I,
                  snoop.txn_id, data, '1, poison, 1);
      if (with_data)
        push_line(forward ? DAT_SNP_RESP_DATA_FWDED : DAT_SNP_RESP_DATA, snoop.src_id, snoop.txn_id,
                  snoop.src_id, resp, fwd, '0, data, '1, poison, 0);
      else begin
        rsp_flit_t flit = make_rsp(
            forward ? RSP_SNP_RESP_FWDED : RSP_SNP_RESP, snoop.src_id, snoop.txn_id
        );
        flit.resp = resp;
        flit.fwd_state = fwd;
        rsp_q.push_back(flit);
      end
    end
    if (snoop.opcode inside {SNP_UNIQUE_STASH, SNP_MAKE_INVALID_STASH, SNP_STASH_UNIQUE,
                             SNP_STASH_SHARED})
      pull_stash(line, snoop.opcode);
  endfunction

  // A stash snoop is a hint. The line is pulled with a read when this cluster
  // has no request open on it and does not hold it already in the state asked for.
  function void pull_stash(dv_line_t line, snp_op_e op);
    cl_state_e state = state_of(line);
    bit shared = op == SNP_STASH_SHARED;
    stash_snoops++;
    if (!stash_pull || line_busy.exists(line) || up_state != LINK_RUN) return;
    if (is_unique(state) || (shared && state != CL_I)) return;
    void'(start(shared ? REQ_READ_SHARED : REQ_READ_UNIQUE, line));
    stash_pulls++;
  endfunction

  // ATOMICS, EXCLUSIVES AND STASH
  function lse_cl_txn start_atomic(req_op_e op, dv_line_t line, atomic_op_e kind,
                                  int unsigned size, int unsigned offset, bit big_endian,
                                  dv_data_t operand, dv_poison_t poison = '0);
    lse_cl_txn txn = start(op, line);
    dv_mask_t lanes = lse_atomic_model::operand_lanes(op, size, offset);
    txn.atomic_op = kind;
    txn.size = 3'(size);
    txn.offset = 6'(offset);
    txn.endian = big_endian;
    txn.wdata = mask_bytes(operand, lanes);
    txn.wmask = lanes;
    txn.wpoison = poison;
    return txn;
  endfunction

  function lse_cl_txn start_exclusive(req_op_e op, dv_line_t line, int unsigned lpid);
    lse_cl_txn txn = start(op, line);
    txn.excl = 1;
    txn.lpid = lpid_t'(lpid);
    return txn;
  endfunction

  function lse_cl_txn start_stash(req_op_e op, dv_line_t line, bit target_valid,
                                 node_id_t target);
    lse_cl_txn txn = start(op, line);
    txn.stash_valid = target_valid;
    txn.stash_nid = target;
    return txn;
  endfunction

  // LOCAL ACCESSES
  function void local_load(dv_line_t line);
    if (state_of(line) == CL_I) return;
    ref_model.check_read(index, line, cache_data[line], cache_poison[line], dv_cycle, "load");
  endfunction

  function void local_store(dv_line_t line);
    dv_mask_t mask = dv_mask_t'(rng.next()) | 64'h1;
    if (!is_unique(state_of(line))) return;
    cache_data[line] = merge_bytes(cache_data[line], rng.line_data(), mask);
    cache_poison[line] &= ~poison_mask_of(mask);
    if (state_of(line) != CL_UD) set_state(line, CL_UD);
    ref_model.store(index, line, cache_data[line]);
    ref_model.store_poison(index, line, cache_poison[line]);
  endfunction

  // a store clears poison only from granules it fully rewrites
  function dv_poison_t poison_mask_of(dv_mask_t mask);
    dv_poison_t result = '0;
    for (int g = 0; g < 8; g++) result[g] = &mask[8*g+:8];
    return result;
  endfunction

  // RANDOM TRAFFIC
  function req_op_e pick_op(cl_state_e state, output bit ok);
    int unsigned roll = rng.below(100);
    ok = 1;
    if (reads_only) begin
      if (state != CL_I)
        return (state == CL_UD || state == CL_SD) ? REQ_WRITE_BACK_FULL : REQ_EVICT;
      return roll < 60 ? REQ_READ_SHARED : (roll < 80 ? REQ_READ_CLEAN : REQ_READ_ONCE);
    end
    case (state)
      CL_I: begin
        if (roll < 28) return REQ_READ_SHARED;
        if (roll < 46) return REQ_READ_UNIQUE;
        if (roll < 53) return REQ_READ_CLEAN;
        if (roll < 60) return REQ_READ_NOT_SHARED_DIRTY;
        if (roll < 68) return REQ_READ_ONCE;
        if (roll < 76) return REQ_WRITE_UNIQUE_FULL;
        if (roll < 84 && !no_ptl) return REQ_WRITE_UNIQUE_PTL;
        if (roll < 90) return REQ_MAKE_UNIQUE;
        if (roll < 96) return REQ_CLEAN_SHARED;
        return REQ_CLEAN_INVALID;
      end
      CL_SC: begin
        if (roll < 25) return REQ_READ_UNIQUE;
        if (roll < 55) return REQ_CLEAN_UNIQUE;
        if (roll < 90) return REQ_EVICT;
        return REQ_CLEAN_SHARED;
      end
      CL_SD: begin
        if (roll < 30) return REQ_CLEAN_UNIQUE;
        if (roll < 75) return REQ_WRITE_BACK_FULL;
        return REQ_WRITE_CLEAN_FULL;
      end
      CL_UC: begin
        if (roll < 45) return REQ_EVICT;
        if (roll < 80) return REQ_WRITE_EVICT_FULL;
        return REQ_CLEAN_SHARED;
      end
      default: begin
        if (roll < 70) return REQ_WRITE_BACK_FULL;
        return REQ_WRITE_CLEAN_FULL;
      end
    endcase
  endfunction

  // Issues count requests on the pool with local loads and stores between them,
  // then waits until every one has completed.
  task automatic run_random(int unsigned count, int unsigned timeout = 200000);
    int unsigned started = 0;
    longint unsigned deadline = dv_cycle + timeout;
    stop = 0;
    while ((started < count || outstanding() != 0) && dv_cycle < deadline && !stop) begin
      @(posedge vif.clk);
      if (line_pool.size() == 0) break;
      if (rng.chance(local_op_pct)) begin
        dv_line_t line = line_pool[rng.below(line_pool.size())];
        if (!line_busy.exists(line)) begin
          if (rng.chance(50) && !reads_only) local_store(line);
          else local_load(line);
        end
      end
      if (started < count && outstanding() < max_outstanding && rng.chance(
              issue_pct
          ) && up_state == LINK_RUN) begin
        dv_line_t line = line_pool[rng.below(line_pool.size())];
        bit ok;
        req_op_e op;
        if (line_busy.exists(line)) continue;
        op = pick_op(state_of(line), ok);
        if (!ok) continue;
        void'(start(op, line));
        started++;
      end
    end
    if (stop) return;
    lse_report::check(
        outstanding() == 0, $sformatf(
        "cluster %0d: %0d requests still open after %0d cycles", index, outstanding(), timeout));
  endtask

  // Writes back or evicts every line held, for domain exit.
  task automatic flush(int unsigned timeout = 50000);
    dv_line_t held[$];
    longint unsigned deadline = dv_cycle + timeout;
    foreach (cache_state[line]) held.push_back(line);
    foreach (held[i]) begin
      while (line_busy.exists(held[i]) && dv_cycle < deadline) @(posedge vif.clk);
      case (state_of(
          held[i]
      ))
        CL_UD, CL_SD: void'(start(REQ_WRITE_BACK_FULL, held[i]));
        CL_UC, CL_SC: void'(start(REQ_EVICT, held[i]));
        default: ;
      endcase
    end
    while (outstanding() != 0 && dv_cycle < deadline) @(posedge vif.clk);
    lse_report::check(outstanding() == 0, $sformatf("cluster %0d: flush did not finish", index));
  endtask

  // LINK AND DOMAIN
  task automatic link_up(int unsigned timeout = 5000);
    longint unsigned deadline = dv_cycle + timeout;
    if (up_state == LINK_STOP) begin
      up_req   = 1;
      up_state = LINK_ACTIVATE;
      note_link(0, LINK_ACTIVATE);
    end
    while ((up_state != LINK_RUN || down_state != LINK_RUN) && dv_cycle < deadline)
      @(posedge vif.clk);
    lse_report::check(
        up_state == LINK_RUN && down_state == LINK_RUN, $sformatf(
        "cluster %0d: link not up (up %s, down %s)", index, up_state.name(), down_state.name()));
  endtask

  task automatic link_down_up(int unsigned timeout = 5000);
    longint unsigned deadline = dv_cycle + timeout;
    if (up_state == LINK_RUN) begin
      up_req   = 0;
      up_state = LINK_DEACTIVATE;
      note_link(0, LINK_DEACTIVATE);
    end
    while (up_state != LINK_STOP && dv_cycle < deadline) @(posedge vif.clk);
    lse_report::check(up_state == LINK_STOP, $sformatf(
                      "cluster %0d: upward link did not stop", index));
  endtask

  task automatic enter_domain(int unsigned timeout = 5000);
    longint unsigned deadline = dv_cycle + timeout;
    syscoreq = 1;
    ref_model.in_domain[index] = 1;
    while (!vif.noc_cl_syscoack && dv_cycle < deadline) @(posedge vif.clk);
    lse_report::check(vif.noc_cl_syscoack === 1'b1, $sformatf(
                      "cluster %0d: SYSCOACK did not rise", index));
    lse_dv_cov::sample_domain(1);
  endtask

  task automatic exit_domain(int unsigned timeout = 5000);
    longint unsigned deadline = dv_cycle + timeout;
    syscoreq = 0;
    while (vif.noc_cl_syscoack !== 1'b0 && dv_cycle < deadline) @(posedge vif.clk);
    lse_report::check(vif.noc_cl_syscoack === 1'b0, $sformatf(
                      "cluster %0d: SYSCOACK did not fall", index));
    // Snoops already in the receive queue were sent prior the exit completed.
    while (snp_in.size() != 0 && dv_cycle < deadline) @(posedge vif.clk);
    ref_model.in_domain[index] = 0;
    lse_dv_cov::sample_domain(0);
  endtask

  // Cluster reset alone: both link directions stop at once and all is dropped.
  task automatic reset_alone(int unsigned cycles);
    rst_n = 0;
    reset_state();
    ref_model.cluster_reset(index);
    repeat (cycles) @(posedge vif.clk);
    rst_n = 1;
  endtask

  // CYCLE
  task automatic run();
    drive_idle();
    forever begin
      @(posedge vif.clk);
      tick();
    end
  endtask

  function void note_link(int direction, link_state_e state);
    lse_dv_cov::sample_link(direction, state);
    lse_report::debug($sformatf(
                      "cluster %0d %s link %s", index, direction ? "down" : "up", state.name()));
  endfunction

  function void tick();
    bit noc_ready_seen = saw_ready;
    bit [2:0] up_crd_in;
    rsp_chan_t rsp_in_ch;
    dat_chan_t dat_in_ch;
    snp_chan_t snp_in_ch;
    bit [2:0] crd_out = '0;
    req_chan_t req_out = '0;
    rsp_chan_t rsp_out = '0;
    dat_chan_t dat_out = '0;

    // SAMPLE
    up_crd_in = {
      vif.noc_cl_dat_crd === 1'b1, vif.noc_cl_rsp_crd === 1'b1, vif.noc_cl_req_crd === 1'b1
    };
    rsp_in_ch = vif.noc_cl_rsp;
    dat_in_ch = vif.noc_cl_dat;
    snp_in_ch = vif.noc_cl_snp;

    if (!rst_n) begin
      drive_idle();
      return;
    end

    // SILENCE
    if (silent_after_drain && dat_q.size() == 0) begin
      silent_after_drain = 0;
      silent = 1;
      silent_since = dv_cycle;
    end
    if (silent_request && !silent && quiet()) begin
      silent = 1;
      silent_since = dv_cycle;
    end
    if (silent) begin
      silent_tick(up_crd_in, rsp_in_ch, dat_in_ch, snp_in_ch);
      return;
    end

    // UPWARD LINK
    for (int ch = 0; ch < 3; ch++) begin
      if (!up_crd_in[ch]) continue;
      lse_report::check(up_state != LINK_STOP, $sformatf(
                        "cluster %0d: credit on upward channel %0d while stopped", index, ch));
      up_credits[ch]++;
    end
    if (up_state == LINK_ACTIVATE && vif.noc_cl_up_active_ack === 1'b1) begin
      up_state = LINK_RUN;
      note_link(0, LINK_RUN);
    end
    if (up_state == LINK_DEACTIVATE && vif.noc_cl_up_active_ack === 1'b0) begin
      lse_report::check(up_credits[0] == 0 && up_credits[1] == 0 && up_credits[2] == 0, $sformatf(
                        "cluster %0d: ack fell before every credit was returned", index));
      up_state = LINK_STOP;
      note_link(0, LINK_STOP);
    end
    if (up_state == LINK_STOP)
      lse_report::check(vif.noc_cl_up_active_ack !== 1'b1 || up_req, $sformatf(
                        "cluster %0d: upward ack raised without a request", index));

    // DOWNWARD LINK
    if (down_state == LINK_STOP && vif.noc_cl_down_active_req === 1'b1) begin
      down_state = LINK_ACTIVATE;
      down_owed[ChDnRsp] = rx_depth - rsp_in.size();
      down_owed[ChDnDat] = rx_depth - dat_in.size();
      down_owed[ChDnSnp] = rx_depth - snp_in.size();
      note_link(1, LINK_ACTIVATE);
    end
    if (down_state == LINK_ACTIVATE && auto_down_ack && down_owed[0] == 0 && down_owed[1] == 0 &&
        down_owed[2] == 0) begin
      down_ack   = 1;
      down_state = LINK_RUN;
      note_link(1, LINK_RUN);
    end
    if (down_state == LINK_RUN && vif.noc_cl_down_active_req === 1'b0) begin
      down_state = LINK_DEACTIVATE;
      foreach (down_owed[ch]) down_owed[ch] = 0;
      note_link(1, LINK_DEACTIVATE);
    end

    // RECEIVE
    if (rsp_in_ch.valid === 1'b1) receive_rsp(rsp_in_ch.flit);
    if (dat_in_ch.valid === 1'b1) receive_dat(dat_in_ch.flit);
    if (snp_in_ch.valid === 1'b1) receive_snp(snp_in_ch.flit);

    if (down_state == LINK_DEACTIVATE && down_out[0] == 0 && down_out[1] == 0 &&
        down_out[2] == 0) begin
      down_ack   = 0;
      down_state = LINK_STOP;
      note_link(1, LINK_STOP);
    end

    // PROCESS
    if (!rng.chance(consume_stall_pct)) begin
      if (rsp_in.size() != 0) begin
        take_rsp(rsp_in.pop_front());
        free_slot(ChDnRsp);
      end
      if (dat_in.size() != 0) begin
        take_dat(dat_in.pop_front());
        free_slot(ChDnDat);
      end
    end
    if (snp_in.size() != 0) begin
      if (snoop_wait == 0) snoop_wait = 1 + rng.below(snoop_delay_max + 1);
      snoop_wait--;
      if (snoop_wait == 0) begin
        snoop_arrival = snp_arrival.pop_front();
        take_snoop(snp_in.pop_front());
        free_slot(ChDnSnp);
      end
    end
    resend_retried();

    // CREDITS TO THE FABRIC
    if (down_state inside {LINK_ACTIVATE, LINK_RUN}) begin
      for (int ch = 0; ch < 3; ch++) begin
        if (down_owed[ch] != 0 && !rng.chance(credit_hold_pct)) begin
          down_owed[ch]--;
          down_out[ch]++;
          crd_out[ch] = 1;
        end
      end
    end

    // SEND
    if (up_state == LINK_RUN) begin
      if (up_credits[ChReq] != 0 && req_q.size() != 0 && !rng.chance(send_stall_pct)) begin
        lse_cl_txn txn = req_q.pop_front();
        req_out.valid = 1;
        req_out.flit  = seal_req(req_flit(txn));
        if (bad_hdr_next_req) begin
          req_out.flit.hdr_par = ~req_out.flit.hdr_par;
          bad_hdr_next_req = 0;
        end
        up_credits[ChReq]--;
        if (txn.retries == 0) txn.issue = dv_cycle;
        txn.sent = dv_cycle;
        ref_model.observe_req(index, req_out.flit);
        lse_dv_cov::sample_req(txn.op, txn.qos[3:2], !txn.allow_retry);
      end
      if (up_credits[ChRsp] != 0 && rsp_q.size() != 0 && !rng.chance(send_stall_pct)) begin
        rsp_out.valid = 1;
        rsp_out.flit  = seal_rsp(rsp_q.pop_front());
        up_credits[ChRsp]--;
      end
      if (up_credits[ChDat] != 0 && dat_q.size() != 0 && !rng.chance(send_stall_pct)) begin
        dat_out.valid = 1;
        dat_out.flit  = seal_dat(dat_q.pop_front());
        if (bad_parity_byte_next_dat >= 0) begin
          dat_out.flit.data_par[bad_parity_byte_next_dat] ^= 1'b1;
          bad_parity_byte_next_dat = -1;
        end
        up_credits[ChDat]--;
      end
    end else if (up_state == LINK_DEACTIVATE) begin
      // every credit held goes back as an LCrdReturn flit
      if (up_credits[ChReq] != 0) begin
        req_flit_t flit = '0;
        flit.opcode   = REQ_LCRD_RETURN;
        flit.src_id   = node_id;
        req_out.valid = 1;
        req_out.flit  = seal_req(flit);
        up_credits[ChReq]--;
        lcrd_returned[ChReq]++;
      end
      if (up_credits[ChRsp] != 0) begin
        rsp_out.valid = 1;
        rsp_out.flit  = seal_rsp(make_rsp(RSP_LCRD_RETURN, '0, 0));
        up_credits[ChRsp]--;
        lcrd_returned[ChRsp]++;
      end
      if (up_credits[ChDat] != 0) begin
        dat_flit_t flit = '0;
        flit.opcode   = DAT_LCRD_RETURN;
        flit.src_id   = node_id;
        dat_out.valid = 1;
        dat_out.flit  = seal_dat(flit);
        up_credits[ChDat]--;
        lcrd_returned[ChDat]++;
      end
    end

    // DRIVE
    vif.cl_noc_rst_n <= 1'b1;
    vif.cl_noc_req <= req_out;
    vif.cl_noc_rsp <= rsp_out;
    vif.cl_noc_dat <= dat_out;
    vif.cl_noc_rsp_crd <= crd_out[ChDnRsp];
    vif.cl_noc_dat_crd <= crd_out[ChDnDat];
    vif.cl_noc_snp_crd <= crd_out[ChDnSnp];
    vif.cl_noc_up_active_req <= up_req;
    vif.cl_noc_down_active_ack <= down_ack;
    vif.cl_noc_syscoreq <= syscoreq;
  endfunction

  function void drive_idle();
    vif.cl_noc_rst_n <= rst_n;
    vif.cl_noc_req <= '0;
    vif.cl_noc_rsp <= '0;
    vif.cl_noc_dat <= '0;
    vif.cl_noc_rsp_crd <= 1'b0;
    vif.cl_noc_dat_crd <= 1'b0;
    vif.cl_noc_snp_crd <= 1'b0;
    vif.cl_noc_up_active_req <= 1'b0;
    vif.cl_noc_down_active_ack <= 1'b0;
    vif.cl_noc_syscoreq <= 1'b0;
  endfunction

  function void free_slot(int ch);
    if (down_state inside {LINK_ACTIVATE, LINK_RUN}) down_owed[ch]++;
  endfunction

  function bit arrival(int ch, string what);
    lse_report::check(down_state != LINK_STOP, $sformatf(
                      "cluster %0d: %s arrived on a stopped link", index, what));
    lse_report::check(down_out[ch] != 0, $sformatf(
                      "cluster %0d: %s arrived without a credit", index, what));
    if (down_out[ch] != 0) down_out[ch]--;
    return 1;
  endfunction

  function void receive_rsp(rsp_flit_t flit);
    void'(arrival(ChDnRsp, "RSP flit"));
    lse_report::check(rsp_flit_ok(flit), $sformatf(
                      "cluster %0d: RSP %s with bad header parity", index, flit.opcode.name()));
    if (flit.opcode == RSP_LCRD_RETURN) begin
      lcrd_received[ChDnRsp]++;
      return;
    end
    rsp_in.push_back(flit);
  endfunction

  function void receive_dat(dat_flit_t flit);
    void'(arrival(ChDnDat, "DAT flit"));
    lse_report::check(dat_flit_ok(flit), $sformatf(
                      "cluster %0d: DAT %s with bad parity", index, flit.opcode.name()));
    if (flit.opcode == DAT_LCRD_RETURN) begin
      lcrd_received[ChDnDat]++;
      return;
    end
    dat_in.push_back(flit);
  endfunction

  function void receive_snp(snp_flit_t flit);
    void'(arrival(ChDnSnp, "SNP flit"));
    lse_report::check(snp_flit_ok(flit), $sformatf(
                      "cluster %0d: SNP %s with bad header parity", index, flit.opcode.name()));
    if (flit.opcode == SNP_LCRD_RETURN) begin
      lcrd_received[ChDnSnp]++;
      return;
    end
    lse_report::check(flit.tgt_id == node_id, $sformatf(
                      "cluster %0d: snoop with TgtID %0h", index, flit.tgt_id));
    snp_in.push_back(flit);
    snp_arrival.push_back(dv_cycle);
  endfunction

  // SILENT CYCLE
  function bit quiet();
    int unsigned grants_held = 0;
    foreach (pcrd_grants[k]) grants_held += pcrd_grants[k];
    return rsp_in.size() == 0 && dat_in.size() == 0 && snp_in.size() == 0 && rsp_q.size() == 0 &&
        dat_q.size() == 0 && grants_held == 0 && held_ack_txn.size() == 0;
  endfunction

  function void note_owed();
    owed_items++;
    if (dv_cycle < first_owed) first_owed = dv_cycle;
  endfunction

  // Flits are taken and dropped, and their credits go back while the port
  // still requests the down direction. Link levels stay as they were.
  function void silent_tick(bit [2:0] up_crd_in, rsp_chan_t rsp_in_ch, dat_chan_t dat_in_ch,
                            snp_chan_t snp_in_ch);
    bit [2:0] crd_out = '0;
    for (int ch = 0; ch < 3; ch++) if (up_crd_in[ch]) up_credits[ch]++;

    if (rsp_in_ch.valid === 1'b1) begin
      rsp_flit_t flit = rsp_in_ch.flit;
      void'(arrival(ChDnRsp, "RSP flit"));
      if (flit.opcode != RSP_LCRD_RETURN) begin
        if (flit.opcode inside {RSP_PCRD_GRANT, RSP_COMP_DBID_RESP, RSP_DBID_RESP} ||
            (flit.opcode == RSP_COMP && flit.comp_ack_req))
          note_owed();
        down_owed[ChDnRsp]++;
      end
    end
    if (dat_in_ch.valid === 1'b1) begin
      dat_flit_t flit = dat_in_ch.flit;
      void'(arrival(ChDnDat, "DAT flit"));
      if (flit.opcode != DAT_LCRD_RETURN) begin
        if (flit.opcode == DAT_COMP_DATA && flit.comp_ack_req) note_owed();
        down_owed[ChDnDat]++;
      end
    end
    if (snp_in_ch.valid === 1'b1) begin
      void'(arrival(ChDnSnp, "SNP flit"));
      if (snp_in_ch.flit.opcode != SNP_LCRD_RETURN) begin
        lse_report::debug($sformatf("cluster %0d silent, leaves %s line %0h unanswered", index,
                                    snp_in_ch.flit.opcode.name(), pa_to_line(snp_in_ch.flit.addr)));
        note_owed();
        down_owed[ChDnSnp]++;
      end
    end

    if (vif.noc_cl_down_active_req === 1'b1 && !silent_holds_credits) begin
      for (int ch = 0; ch < 3; ch++) begin
        if (down_owed[ch] == 0) continue;
        down_owed[ch]--;
        down_out[ch]++;
        crd_out[ch] = 1;
      end
    end

    vif.cl_noc_rst_n <= 1'b1;
    vif.cl_noc_req <= '0;
    vif.cl_noc_rsp <= '0;
    vif.cl_noc_dat <= '0;
    vif.cl_noc_rsp_crd <= crd_out[ChDnRsp];
    vif.cl_noc_dat_crd <= crd_out[ChDnDat];
    vif.cl_noc_snp_crd <= crd_out[ChDnSnp];
    vif.cl_noc_up_active_req <= up_req;
    vif.cl_noc_down_active_ack <= down_ack;
    vif.cl_noc_syscoreq <= syscoreq;
  endfunction

  // A held grant goes back to its home with PCrdReturn. The flit is not a
  // transaction, so it waits in the request queue with no TxnID taken.
  function void return_grant(node_id_t home, pcrd_type_t kind, qos_t qos);
    lse_cl_txn flit = new();
    int unsigned key = (int'(home) << 2) | kind;
    if (pcrd_grants.exists(key) && pcrd_grants[key] != 0) pcrd_grants[key]--;
    flit.op = REQ_PCRD_RETURN;
    flit.retry_src = home;
    flit.pcrd_type = kind;
    flit.qos = qos;
    flit.size = '0;
    flit.queued = dv_cycle;
    req_q.push_back(flit);
  endfunction

  function int unsigned grants_held(node_id_t home, pcrd_type_t kind);
    int unsigned key = (int'(home) << 2) | kind;
    return pcrd_grants.exists(key) ? pcrd_grants[key] : 0;
  endfunction

  function void resend_retried();
    if (hold_resends) return;
    foreach (txns[k]) begin
      lse_cl_txn   txn = txns[k];
      int unsigned key;
      if (!txn.waiting_grant) continue;
      key = (int'(txn.retry_src) << 2) | txn.pcrd_type;
      if (!pcrd_grants.exists(key) || pcrd_grants[key] == 0) continue;
      pcrd_grants[key]--;
      txn.waiting_grant = 0;
      txn.allow_retry   = 0;
      req_q.push_back(txn);
    end
  endfunction
endclass
