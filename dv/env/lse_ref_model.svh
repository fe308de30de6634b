// LINE VIEW
// An epoch is a stretch of time in which the line may hold any of its values.
class lse_line_epoch;
  longint unsigned start;
  dv_data_t values[$];
  bit loose;  // values were dropped, so reads are held to bytes the line held
endclass

// Overlapping I/O writes multiply the values a line may hold with every B, so
// the sets are cut at these sizes and the checks fall back to single bytes.
localparam int unsigned MaxEpochValues = 32;
localparam int unsigned MaxHistory = 1024;
localparam int unsigned MaxLegalValues = 4096;

class lse_pending_write;
  int cluster;
  int unsigned txn_id;
  dv_data_t data;
  dv_mask_t mask;
  longint unsigned issue;
  dv_line_t line;
  bit io;  // from an I/O port, pending until its B response
  longint unsigned finished;
endclass

class lse_line_view;
  dv_line_t line;
  lse_line_epoch epochs[$];
  lse_pending_write pending[$];
  lse_pending_write retired[$];  // I/O writes done, kept for reads issued before their B
  dv_data_t history[$];  // every value the line may have held, for memory write checks
  bit history_known[dv_data_t];
  bit history_loose;
  bit [255:0] byte_seen[64];  // every value each byte may have held
  dv_poison_t poison_possible;
  dv_poison_t poison_required;  // granules that a delivery must carry poisoned
  longint unsigned required_since;
  bit error_possible;
  longint unsigned last_change;
  bit cut;  // the last list of legal values was cut short
  cl_state_e state[MaxClusters];

  function new(dv_line_t line, dv_data_t value);
    lse_line_epoch first = new();
    this.line   = line;
    first.start = 0;
    first.values.push_back(value);
    epochs.push_back(first);
    add_history(value);
    poison_possible = '0;
    poison_required = '0;
    required_since = 0;
    error_possible = 0;
    last_change = 0;
    foreach (state[i]) state[i] = CL_I;
  endfunction

  function dv_data_t newest();
    return epochs[$].values[0];
  endfunction

  function void note_bytes(dv_data_t value);
    for (int b = 0; b < 64; b++) byte_seen[b][value[8*b+:8]] = 1;
  endfunction

  function void add_history(dv_data_t value);
    if (history_known.exists(value)) return;
    note_bytes(value);
    if (history.size() >= MaxHistory) begin
      history_loose = 1;
      return;
    end
    history_known[value] = 1;
    history.push_back(value);
  endfunction

  // Values derived from the newest epoch stay loose when it is.
  function void set_values(dv_data_t values[$], bit derived = 1);
    lse_line_epoch epoch = new();
    epoch.start = dv_cycle;
    epoch.loose = derived && epochs.size() != 0 && epochs[$].loose;
    foreach (values[i]) begin
      bit seen = 0;
      foreach (epoch.values[j]) if (epoch.values[j] == values[i]) seen = 1;
      if (seen) continue;
      if (epoch.values.size() >= MaxEpochValues) begin
        note_bytes(values[i]);
        epoch.loose = 1;
        history_loose = 1;
        continue;
      end
      epoch.values.push_back(values[i]);
      add_history(values[i]);
      // I/O writes waiting for B may land on any new value, one or two of
      // them in either order, and reach memory
      foreach (pending[p]) begin
        dv_data_t first;
        if (!pending[p].io) continue;
        first = merge_bytes(values[i], pending[p].data, pending[p].mask);
        add_history(first);
        foreach (pending[q])
        if (q != p) add_history(merge_bytes(first, pending[q].data, pending[q].mask));
      end
    end
    epochs.push_back(epoch);
    last_change = dv_cycle;
  endfunction

  // values a read that was issued at the given cycle may legally return now
  function void legal_values(longint unsigned issue, ref dv_data_t values[$]);
    lse_pending_write open[$];
    values.delete();
    cut = 0;
    // An I/O write that got its B after the read was issued may have landed
    // on any value the read can see.
    foreach (pending[p]) open.push_back(pending[p]);
    foreach (retired[r]) if (retired[r].finished > issue) open.push_back(retired[r]);
    for (int e = 0; e < epochs.size(); e++) begin
      if (e + 1 < epochs.size() && epochs[e+1].start <= issue) continue;
      foreach (epochs[e].values[v]) begin
        if (values.size() >= MaxLegalValues) begin
          cut = 1;
          return;
        end
        values.push_back(epochs[e].values[v]);
        foreach (open[p])
        values.push_back(merge_bytes(epochs[e].values[v], open[p].data, open[p].mask));
        // I/O writes stay pending until B, so two of them (or one and another
        // write) may both have landed, in either order.
        foreach (open[p]) begin
          if (!open[p].io) continue;
          foreach (open[q]) begin
            dv_data_t first;
            if (q == p) continue;
            first = merge_bytes(epochs[e].values[v], open[q].data, open[q].mask);
            values.push_back(merge_bytes(first, open[p].data, open[p].mask));
            first = merge_bytes(epochs[e].values[v], open[p].data, open[p].mask);
            values.push_back(merge_bytes(first, open[q].data, open[q].mask));
          end
        end
      end
    end
  endfunction

  function bit loose_after(longint unsigned issue);
    for (int e = 0; e < epochs.size(); e++)
      if ((e + 1 == epochs.size() || epochs[e+1].start > issue) && epochs[e].loose) return 1;
    return 0;
  endfunction

  // each byte alone, against every value it may have held
  function bit bytes_seen(dv_data_t data, dv_mask_t skip);
    for (int b = 0; b < 64; b++) begin
      bit found;
      if (skip[b]) continue;
      found = byte_seen[b][data[8*b+:8]];
      foreach (pending[p])
      if (pending[p].mask[b] && pending[p].data[8*b+:8] == data[8*b+:8]) found = 1;
      foreach (retired[r])
      if (retired[r].mask[b] && retired[r].data[8*b+:8] == data[8*b+:8]) found = 1;
      if (!found) return 0;
    end
    return 1;
  endfunction

  function int unsigned io_pending();
    int unsigned count = 0;
    foreach (pending[p]) if (pending[p].io) count++;
    return count;
  endfunction

  // With several I/O writes waiting for B, the orders they may land in are
  // too many to list, so each byte is checked on its own: it must come from
  // one of the given values or from a pending write that sets it.
  function bit bytes_explained(dv_data_t data, dv_mask_t skip, ref dv_data_t values[$]);
    for (int b = 0; b < 64; b++) begin
      bit found = 0;
      if (skip[b]) continue;
      foreach (values[i]) if (values[i][8*b+:8] == data[8*b+:8]) found = 1;
      foreach (pending[p])
      if (pending[p].mask[b] && pending[p].data[8*b+:8] == data[8*b+:8]) found = 1;
      foreach (retired[r])
      if (retired[r].mask[b] && retired[r].data[8*b+:8] == data[8*b+:8]) found = 1;
      if (!found) return 0;
    end
    return 1;
  endfunction

  function void prune(longint unsigned oldest_issue);
    while (epochs.size() > 1 && epochs[1].start <= oldest_issue) void'(epochs.pop_front());
    while (retired.size() != 0 && retired[0].finished <= oldest_issue) void'(retired.pop_front());
  endfunction
endclass

// TRANSACTION RECORD
class lse_txn_rec;
  int cluster;
  req_flit_t req;
  longint unsigned issue;
  bit awaiting_resend;
  int unsigned retries;
  int unsigned comps;
  int unsigned dbids;
  int unsigned receipts;
  bit [1:0] beats;
  resp_e data_resp;
  resp_err_e data_err;
  bit have_home;
  node_id_t home;
  bit data_sent;
  bit comp_ack_owed;
  bit comp_ack_sent;
  bit not_served;  // answered NDERR, so the line is unchanged
endclass

typedef enum {
  REBUILD_NONE,
  REBUILD_POISONED,
  REBUILD_CLEAN,
  REBUILD_EITHER
} rebuild_outcome_e;

// REFERENCE MODEL
class lse_ref_model;
  build_e build;
  int unsigned clusters;
  lse_line_view lines[dv_line_t];
  lse_txn_rec txns[int unsigned];
  int unsigned grants[int unsigned];  // PCrdGrants seen, by cluster, home and class
  longint unsigned io_reads[int unsigned];  // issue cycle of each I/O read in flight
  int unsigned io_next = 0;
  bit in_domain[MaxClusters];
  lse_atomic_checker atomics;

  // address windows answered with an error, by line
  dv_line_t err_base[$];
  dv_line_t err_limit[$];
  resp_err_e err_kind[$];

  int unsigned requests = 0;
  int unsigned completed = 0;
  int unsigned reads_checked = 0;
  int unsigned retries_seen = 0;
  longint unsigned read_latency_sum = 0;

  // With this set, a read that matches no legal value is counted in
  // lost_reads instead of failing, for tests in which an uncontainable error
  // may lose a line and the test then looks for its record.
  bit tolerate_lost_data = 0;
  int unsigned lost_reads = 0;
  int unsigned lost_by_line[dv_line_t];
  int unsigned lost_never_held = 0;  // lost reads whose data the line never held
  int unsigned poison_checked = 0;  // deliveries held to a required poison

  // SnpCleanInvalid at the cluster ports, by line, while a test watches
  bit watch_broadcasts = 0;
  longint unsigned clean_invalid_at[dv_line_t][$];
  node_id_t clean_invalid_from[dv_line_t][$];

  // Purges of each cluster, by slice node and over every slice, from the
  // purge sideband. A slice's own purge runs at least until the first one
  // ends and at most until the last one does.
  static int unsigned purges_busy[MaxClusters];
  static longint unsigned purge_start[MaxClusters];
  static longint unsigned purge_first_end[MaxClusters];
  static longint unsigned purge_last_end[MaxClusters];
  static longint unsigned slice_purge_start[int unsigned];
  static longint unsigned slice_purge_end[int unsigned];

  function new(build_e build);
    this.build = build;
    clusters   = num_clusters(build);
    foreach (in_domain[i]) in_domain[i] = 0;
    atomics = new(this);
  endfunction

  function int unsigned key(int cluster, int unsigned txn_id);
    return (cluster << TxnIdWidth) | txn_id;
  endfunction

  function lse_line_view view(dv_line_t line);
    if (!lines.exists(line)) lines[line] = new(line, dv_initial_line(line));
    return lines[line];
  endfunction

  function void add_error_window(pa_t base, pa_t limit, resp_err_e kind);
    err_base.push_back(pa_to_line(base));
    err_limit.push_back(pa_to_line(limit));
    err_kind.push_back(kind);
  endfunction

  function bit error_window(dv_line_t line, output resp_err_e kind);
    foreach (err_base[i]) begin
      if (line >= err_base[i] && line <= err_limit[i]) begin
        kind = err_kind[i];
        return 1;
      end
    end
    kind = RESP_ERR_OK;
    return 0;
  endfunction

  // fabric reset: caches and system cache are lost, memory keeps what it was written
  function void restart(ref dv_data_t memory[dv_line_t]);
    dv_line_t line;
    txns.delete();
    grants.delete();
    io_reads.delete();
    atomics = new(this);
    foreach (in_domain[i]) in_domain[i] = 0;
    if (lines.first(line)) begin
      do begin
        dv_data_t value = memory.exists(line) ? memory[line] : dv_initial_line(line);
        dv_data_t values[$];
        values.push_back(value);
        lines[line].pending.delete();
        lines[line].retired.delete();
        lines[line].set_values(values, 0);
        lines[line].prune(dv_cycle);
        foreach (lines[line].state[i]) lines[line].state[i] = CL_I;
        lines[line].poison_required = '0;
      end while (lines.next(
          line
      ));
    end
  endfunction

  function longint unsigned oldest_issue();
    longint unsigned oldest = dv_cycle;
    foreach (txns[k]) if (txns[k].issue < oldest) oldest = txns[k].issue;
    foreach (io_reads[k]) if (io_reads[k] < oldest) oldest = io_reads[k];
    return oldest;
  endfunction

  // REQUESTS
  function void observe_req(int cluster, req_flit_t flit);
    int unsigned k = key(cluster, flit.txn_id);
    lse_txn_rec  rec;
    if (flit.opcode == REQ_LCRD_RETURN) return;
    if (flit.opcode == REQ_PCRD_RETURN) return;
    if (txns.exists(k)) begin
      rec = txns[k];
      if (!rec.awaiting_resend) begin
        lse_report::fail($sformatf(
                         "cluster %0d reused TxnID %0h while in flight", cluster, flit.txn_id));
        return;
      end
      lse_report::check(flit.allow_retry == 0, $sformatf(
                        "cluster %0d resend of TxnID %0h has AllowRetry set", cluster, flit.txn_id
                        ));
      rec.awaiting_resend = 0;
      rec.req = flit;
      return;
    end
    foreach (txns[j]) begin
      if (txns[j].cluster == cluster && flit.opcode != REQ_DVM_OP &&
          txns[j].req.opcode != REQ_DVM_OP &&
          pa_to_line(
              txns[j].req.addr
          ) == pa_to_line(
              flit.addr
          ))
        lse_report::fail(
            $sformatf(
            "testbench: cluster %0d has two requests to line %0h", cluster, pa_to_line(flit.addr)));
    end
    rec = new();
    rec.cluster = cluster;
    rec.req = flit;
    rec.issue = dv_cycle;
    rec.data_resp = RESP_I;
    rec.data_err = RESP_ERR_OK;
    txns[k] = rec;
    requests++;
    atomics.observe_req(cluster, flit);
  endfunction

  // legal state of a completion for its request
  // ReadClean and ReadNotSharedDirty never carry a dirty line, and
  // CleanShared completes with Comp I like the other cleaning requests.
  function bit comp_state_ok(req_op_e op, resp_e resp);
    case (op)
      REQ_READ_SHARED: return resp inside {RESP_UC, RESP_UD_PD, RESP_SC, RESP_SD_PD};
      REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY: return resp inside {RESP_UC, RESP_SC};
      REQ_READ_UNIQUE: return resp inside {RESP_UC, RESP_UD_PD};
      REQ_READ_ONCE, REQ_READ_NO_SNP: return resp inside {RESP_UC, RESP_I};
      REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE: return resp == RESP_UC;
      default: return resp == RESP_I;
    endcase
  endfunction

  function bit err_ok(lse_txn_rec rec, resp_err_e err);
    resp_err_e kind;
    dv_line_t  line = pa_to_line(rec.req.addr);
    if (rec.req.opcode != REQ_DVM_OP && error_window(line, kind)) return err == kind;
    if (atomics.cancelled_atomic(rec)) return err == RESP_ERR_NDERR;
    if (atomics.nderr_expected(rec)) return err == RESP_ERR_NDERR;
    if (err == RESP_ERR_OK) return 1;
    if (err == RESP_ERR_EXOK) return rec.req.excl;
    // DERR only for data from a memory read that failed; poison alone is OK
    if (err == RESP_ERR_DERR) return lines.exists(line) && view(line).error_possible;
    return 0;
  endfunction

  function lse_txn_rec find(int cluster, int unsigned txn_id, string what);
    int unsigned k = key(cluster, txn_id);
    if (!txns.exists(k)) begin
      lse_report::fail(
          $sformatf(
          "cluster %0d got %s for TxnID %0h, which is not in flight", cluster, what, txn_id));
      return null;
    end
    return txns[k];
  endfunction

  function void note_home(lse_txn_rec rec, node_id_t home, string what);
    if (!rec.have_home) begin
      rec.have_home = 1;
      rec.home = home;
    end else
      lse_report::check(rec.home == home, $sformatf(
                        "cluster %0d TxnID %0h: %s from %0h, earlier responses from %0h",
                        rec.cluster,
                        rec.req.txn_id,
                        what,
                        home,
                        rec.home
                        ));
  endfunction

  function void observe_rsp(int cluster, rsp_flit_t flit);
    lse_txn_rec rec;
    string what = flit.opcode.name();
    lse_report::check(flit.tgt_id == cluster_node_id(build, cluster), $sformatf(
                      "cluster %0d got %s with TgtID %0h", cluster, what, flit.tgt_id));
    case (flit.opcode)
      RSP_PCRD_GRANT: begin
        int unsigned k = (cluster << 16) | (int'(flit.src_id) << 8) | flit.pcrd_type;
        if (!grants.exists(k)) grants[k] = 0;
        grants[k]++;
        return;
      end
      RSP_RETRY_ACK: begin
        rec = find(cluster, flit.txn_id, what);
        if (rec == null) return;
        lse_report::check(rec.req.allow_retry, $sformatf(
                          "cluster %0d TxnID %0h retried without AllowRetry", cluster, flit.txn_id
                          ));
        lse_report::check(
            rec.comps == 0 && rec.dbids == 0 && rec.beats == 0 && !rec.awaiting_resend, $sformatf(
            "cluster %0d TxnID %0h RetryAck after other responses", cluster, flit.txn_id));
        // A DVMOp is retried by kind (non-sync or Sync), and the I/O home has
        // one class. Everything else is retried by class.
        if (flit.src_id == io_home_node_id(build))
          lse_report::check(flit.pcrd_type == 0, $sformatf(
                            "cluster %0d TxnID %0h RetryAck class %0d from the I/O home",
                            cluster,
                            flit.txn_id,
                            flit.pcrd_type
                            ));
        else if (rec.req.opcode != REQ_DVM_OP)
          lse_report::check(flit.pcrd_type == rec.req.qos[3:2], $sformatf(
                            "cluster %0d TxnID %0h RetryAck class %0d, request QoS %0h",
                            cluster,
                            flit.txn_id,
                            flit.pcrd_type,
                            rec.req.qos
                            ));
        else
          lse_report::check(
              flit.pcrd_type == (rec.req.addr[13:11] == 3'd4), $sformatf(
              "cluster %0d TxnID %0h DVMOp RetryAck type %0d", cluster, flit.txn_id, flit.pcrd_type
              ));
        rec.awaiting_resend = 1;
        rec.retries++;
        retries_seen++;
        return;
      end
      RSP_COMP, RSP_COMP_DBID_RESP, RSP_DBID_RESP, RSP_READ_RECEIPT: ;
      default: begin
        lse_report::fail($sformatf(
                         "cluster %0d got %s, which a requester never receives", cluster, what));
        return;
      end
    endcase
    rec = find(cluster, flit.txn_id, what);
    if (rec == null) return;
    lse_report::check(
        !rec.awaiting_resend, $sformatf(
        "cluster %0d TxnID %0h: %s while waiting to resend", cluster, flit.txn_id, what));
    note_home(rec, flit.src_id, what);
    if (flit.opcode == RSP_READ_RECEIPT) begin
      rec.receipts++;
      lse_report::check(op_is_read(rec.req.opcode) && rec.receipts == 1, $sformatf(
                        "cluster %0d TxnID %0h: unexpected ReadReceipt", cluster, flit.txn_id));
      return;
    end
    if (flit.opcode inside {RSP_COMP, RSP_COMP_DBID_RESP}) begin
      rec.comps++;
      if (flit.resp_err == RESP_ERR_NDERR) rec.not_served = 1;
      lse_report::check(!op_has_comp_data(rec.req.opcode) && rec.comps == 1, $sformatf(
                        "cluster %0d TxnID %0h %s: %s is not its completion",
                        cluster,
                        flit.txn_id,
                        rec.req.opcode.name(),
                        what
                        ));
      lse_report::check(comp_state_ok(rec.req.opcode, flit.resp) ||
                        atomics.exclusive_fail_form(rec, flit), $sformatf(
                        "cluster %0d TxnID %0h %s: %s with state %s",
                        cluster,
                        flit.txn_id,
                        rec.req.opcode.name(),
                        what,
                        flit.resp.name()
                        ));
      lse_report::check(err_ok(rec, flit.resp_err), $sformatf(
                        "cluster %0d TxnID %0h %s line %0h: %s with %s",
                        cluster,
                        flit.txn_id,
                        rec.req.opcode.name(),
                        pa_to_line(
                            rec.req.addr
                        ),
                        what,
                        flit.resp_err.name()
                        ));
      if (op_is_dataless(rec.req.opcode) && rec.req.exp_comp_ack) begin
        lse_report::check(
            flit.comp_ack_req, $sformatf(
            "cluster %0d TxnID %0h: Comp without CompAck request", cluster, flit.txn_id));
        rec.comp_ack_owed = 1;
      end
    end
    if (flit.opcode inside {RSP_DBID_RESP, RSP_COMP_DBID_RESP}) begin
      rec.dbids++;
      lse_report::check((op_is_write(rec.req.opcode) || rec.req.opcode == REQ_WRITE_UNIQUE_PTL_STASH ||
                        op_is_copyback(rec.req.opcode
                        ) || op_is_atomic(rec.req.opcode
                        ) || rec.req.opcode == REQ_DVM_OP) && rec.dbids == 1, $sformatf(
                        "cluster %0d TxnID %0h %s: unexpected %s",
                        cluster,
                        flit.txn_id,
                        rec.req.opcode.name(),
                        what
                        ));
      lse_report::check(
          flit.opcode == RSP_DBID_RESP || !op_is_atomic(rec.req.opcode
          ) || rec.req.opcode == REQ_ATOMIC_STORE, $sformatf(
          "cluster %0d TxnID %0h: CompDBIDResp for %s", cluster, flit.txn_id, rec.req.opcode.name()
          ));
      lse_report::check(flit.opcode == RSP_COMP_DBID_RESP || !op_is_copyback(rec.req.opcode),
                        $sformatf(
                        "cluster %0d TxnID %0h: DBIDResp for a copyback", cluster, flit.txn_id));
    end
    atomics.observe_rsp(cluster, rec, flit);
    try_finish(rec);
  endfunction

  // a CompData beat; src is the home or the forwarding cluster
  function void observe_dat(int cluster, dat_flit_t flit);
    lse_txn_rec rec;
    string what = flit.opcode.name();
    lse_report::check(flit.tgt_id == cluster_node_id(build, cluster), $sformatf(
                      "cluster %0d got %s with TgtID %0h", cluster, what, flit.tgt_id));
    if (flit.opcode != DAT_COMP_DATA) begin
      lse_report::fail($sformatf(
                       "cluster %0d got %s, which a requester never receives", cluster, what));
      return;
    end
    rec = find(cluster, flit.txn_id, what);
    if (rec == null) return;
    lse_report::check(
        !rec.awaiting_resend, $sformatf(
        "cluster %0d TxnID %0h: CompData while waiting to resend", cluster, flit.txn_id));
    note_home(rec, flit.home_nid, what);
    atomics.observe_dat(cluster, rec, flit);
    // CleanUnique gets CompData_UC once its copy was invalidated (home rules)
    lse_report::check(op_has_comp_data(rec.req.opcode) || rec.req.opcode == REQ_CLEAN_UNIQUE,
                      $sformatf(
                      "cluster %0d TxnID %0h %s: CompData is not its completion",
                      cluster,
                      flit.txn_id,
                      rec.req.opcode.name()
                      ));
    lse_report::check(
        !rec.beats[flit.data_id], $sformatf(
        "cluster %0d TxnID %0h: CompData beat %0d twice", cluster, flit.txn_id, flit.data_id));
    if (rec.beats != 0) begin
      lse_report::check(
          rec.data_resp == flit.resp, $sformatf(
          "cluster %0d TxnID %0h: CompData beats disagree on state", cluster, flit.txn_id));
    end else begin
      // the default target answers every read NDERR with state I
      lse_report::check(comp_state_ok(rec.req.opcode, flit.resp) ||
                            (flit.resp_err == RESP_ERR_NDERR && flit.resp == RESP_I), $sformatf(
                        "cluster %0d TxnID %0h %s line %0h: CompData with state %s",
                        cluster,
                        flit.txn_id,
                        rec.req.opcode.name(),
                        pa_to_line(
                            rec.req.addr
                        ),
                        flit.resp.name()
                        ));
      lse_report::check(flit.comp_ack_req == rec.req.exp_comp_ack, $sformatf(
                        "cluster %0d TxnID %0h: CompData CompAck request %0b",
                        cluster,
                        flit.txn_id,
                        flit.comp_ack_req
                        ));
    end
    lse_report::check(err_ok(rec, flit.resp_err), $sformatf(
                      "cluster %0d TxnID %0h %s line %0h: CompData with %s",
                      cluster,
                      flit.txn_id,
                      rec.req.opcode.name(),
                      pa_to_line(
                          rec.req.addr
                      ),
                      flit.resp_err.name()
                      ));
    lse_report::check(flit.resp_err != RESP_ERR_DERR || flit.poison == '1, $sformatf(
                      "cluster %0d TxnID %0h: DERR beat %0d with poison %01h, expected every granule",
                      cluster, flit.txn_id, flit.data_id, flit.poison));
    rec.beats[flit.data_id] = 1;
    rec.data_resp = flit.resp;
    if (flit.resp_err != RESP_ERR_OK) rec.data_err = flit.resp_err;
    rec.comp_ack_owed = rec.req.exp_comp_ack;
    try_finish(rec);
  endfunction

  function void write_data_sent(int cluster, int unsigned txn_id, dv_data_t data, dv_mask_t mask);
    lse_txn_rec rec = find(cluster, txn_id, "write data");
    if (rec == null) return;
    rec.data_sent = 1;
    if (op_is_write(rec.req.opcode) || rec.req.opcode == REQ_WRITE_UNIQUE_PTL_STASH) begin
      lse_pending_write write = new();
      write.cluster = cluster;
      write.txn_id = txn_id;
      write.data = data;
      write.mask = mask;
      write.issue = rec.issue;
      view(pa_to_line(rec.req.addr)).pending.push_back(write);
    end
    try_finish(rec);
  endfunction

  function void comp_ack_sent(int cluster, int unsigned txn_id);
    lse_txn_rec rec = find(cluster, txn_id, "CompAck");
    if (rec == null) return;
    rec.comp_ack_sent = 1;
    try_finish(rec);
  endfunction

  function void try_finish(lse_txn_rec rec);
    req_op_e op = rec.req.opcode;
    bit done;
    if (op_is_read(op)) done = rec.beats == 2'b11;
    else if (op == REQ_CLEAN_UNIQUE) done = rec.comps == 1 || rec.beats == 2'b11;
    else if (op == REQ_ATOMIC_STORE || op_is_write(op) || op == REQ_WRITE_UNIQUE_PTL_STASH ||
             op_is_copyback(op))
      done = rec.comps == 1 && rec.dbids == 1 && rec.data_sent;
    else if (op_is_atomic(op)) done = rec.dbids == 1 && rec.beats == 2'b11 && rec.data_sent;
    else if (op == REQ_DVM_OP) done = rec.comps == 1 && (rec.dbids == 0 || rec.data_sent);
    else done = rec.comps == 1;
    if (!done) return;
    if (rec.comp_ack_owed && !rec.comp_ack_sent) return;
    if (op_is_write(op) || op == REQ_WRITE_UNIQUE_PTL_STASH) finish_write(rec);
    atomics.finished(rec);
    txns.delete(key(rec.cluster, rec.req.txn_id));
    completed++;
    read_latency_sum += dv_cycle - rec.issue;
  endfunction

  function void finish_write(lse_txn_rec rec);
    lse_line_view lv = view(pa_to_line(rec.req.addr));
    dv_data_t values[$];
    lse_pending_write write;
    bit overlapped;
    int index = -1;
    resp_err_e kind;
    foreach (lv.pending[i])
    if (lv.pending[i].cluster == rec.cluster && lv.pending[i].txn_id == rec.req.txn_id) index = i;
    if (index < 0) return;
    write = lv.pending[index];
    lv.pending.delete(index);
    if (error_window(lv.line, kind)) return;
    if (rec.not_served) return;

    // Another write or store during this one's flight may be ordered on either
    // side of it, so both outcomes stay legal.
    overlapped = lv.pending.size() != 0 || lv.last_change > write.issue;
    foreach (lv.epochs[$].values[v]) begin
      values.push_back(merge_bytes(lv.epochs[$].values[v], write.data, write.mask));
      if (overlapped) values.push_back(lv.epochs[$].values[v]);
      // an I/O write still waiting for B may already have landed before this one
      foreach (lv.pending[p])
      if (lv.pending[p].io)
        values.push_back(merge_bytes(
                         merge_bytes(lv.epochs[$].values[v], lv.pending[p].data, lv.pending[p].mask),
                         write.data,
                         write.mask
                         ));
    end
    lv.poison_required &= ~full_granules(write.mask);
    lv.set_values(values);
    lv.prune(oldest_issue());
  endfunction

  // DATA CHECKS
  function void check_read(int cluster, dv_line_t line, dv_data_t data, dv_poison_t poison,
                           longint unsigned issue, string what);
    lse_line_view lv = view(line);
    dv_data_t values[$];
    dv_mask_t skip = poison_to_mask(poison);
    dv_data_t newest;
    bit match = 0;
    resp_err_e kind;
    if (error_window(line, kind)) begin
      lse_report::check(data == '0, $sformatf(
                        "cluster %0d %s line %0h: error response with data", cluster, what, line));
      return;
    end
    lse_report::check((poison & ~lv.poison_possible) == 0, $sformatf(
                      "cluster %0d %s line %0h: poison %02h, none possible here (%02h)",
                      cluster,
                      what,
                      line,
                      poison,
                      lv.poison_possible
                      ));
    lv.legal_values(issue, values);
    foreach (values[i]) if (equal_outside(values[i], data, skip)) match = 1;
    if (!match && lv.io_pending() >= 3) match = lv.bytes_explained(data, skip, values);
    if (!match && (lv.cut || lv.loose_after(issue))) match = lv.bytes_seen(data, skip);
    reads_checked++;
    newest = lv.newest();
    if (!match && tolerate_lost_data) begin
      bit held = 0;
      foreach (lv.history[i]) if (equal_outside(lv.history[i], data, skip)) held = 1;
      if (!held && lv.history_loose) held = lv.bytes_seen(data, skip);
      lost_reads++;
      if (!lost_by_line.exists(line)) lost_by_line[line] = 0;
      lost_by_line[line]++;
      if (!held) lost_never_held++;
      lse_report::info($sformatf("cluster %0d %s line %0h: data lost, %s", cluster, what, line,
                                 held ? "an older value of the line" : "a value it never held"));
      return;
    end
    lse_report::check(match, $sformatf(
                      "cluster %0d %s line %0h: data %0h is none of %0d legal values (newest %0h)",
                      cluster,
                      what,
                      line,
                      data[63:0],
                      values.size(),
                      newest[63:0]
                      ));
  endfunction

  function void store(int cluster, dv_line_t line, dv_data_t value);
    lse_line_view lv = view(line);
    dv_data_t values[$];
    lse_report::check(is_unique(lv.state[cluster]), $sformatf(
                      "testbench: cluster %0d stores to line %0h in %s",
                      cluster,
                      line,
                      state_name(
                          lv.state[cluster]
                      )
                      ));
    values.push_back(value);
    lv.set_values(values, 0);
    lv.prune(oldest_issue());
  endfunction

  // STATES
  function void set_state(int cluster, dv_line_t line, cl_state_e state);
    lse_line_view lv = view(line);
    int dirty = 0;
    lv.state[cluster] = state;
    for (int other = 0; other < clusters; other++) begin
      if (other == cluster) continue;
      if (is_unique(state))
        lse_report::check(lv.state[other] == CL_I, $sformatf(
                          "line %0h: cluster %0d takes %s while cluster %0d holds %s",
                          line,
                          cluster,
                          state_name(
                              state
                          ),
                          other,
                          state_name(
                              lv.state[other]
                          )
                          ));
      else if (state != CL_I)
        lse_report::check(!is_unique(lv.state[other]), $sformatf(
                          "line %0h: cluster %0d takes %s while cluster %0d holds %s",
                          line,
                          cluster,
                          state_name(
                              state
                          ),
                          other,
                          state_name(
                              lv.state[other]
                          )
                          ));
    end
    for (int c = 0; c < clusters; c++) if (is_dirty(lv.state[c])) dirty++;
    lse_report::check(dirty <= 1, $sformatf("line %0h: %0d dirty holders", line, dirty));
  endfunction

  // a cluster reset alone loses its cache and its requests
  function void cluster_reset(int cluster);
    int unsigned open[$];
    foreach (txns[k]) if (txns[k].cluster == cluster) open.push_back(k);
    foreach (open[i]) txns.delete(open[i]);
    // Lines it held unique must come back poisoned, or else with its last value.
    foreach (lines[line]) begin
      if (is_unique(lines[line].state[cluster])) lines[line].poison_possible = '1;
      lines[line].state[cluster] = CL_I;
    end
    in_domain[cluster] = 0;
  endfunction

  function cl_state_e state_of(int cluster, dv_line_t line);
    if (!lines.exists(line)) return CL_I;
    return lines[line].state[cluster];
  endfunction

  // SNOOPS
  function void observe_snoop(int cluster, snp_flit_t flit, int requester);
    dv_line_t line = pa_to_line(flit.addr);
    lse_report::check(in_domain[cluster], $sformatf(
                      "cluster %0d out of the domain got %s", cluster, flit.opcode.name()));
    if (flit.opcode == SNP_DVM_OP) return;
    atomics.observe_snoop(cluster, flit);
    lse_report::check(flit.addr[5:0] == 0, $sformatf(
                      "cluster %0d got %s with address %0h not line aligned",
                      cluster,
                      flit.opcode.name(),
                      flit.addr
                      ));
    if (flit.opcode inside {SNP_UNIQUE_FWD, SNP_SHARED_FWD, SNP_CLEAN_FWD, SNP_ONCE_FWD,
                            SNP_NOT_SHARED_DIRTY_FWD}) begin
      bit to_bridge = 0;
      for (int b = 0; b < IoBridges; b++) if (flit.fwd_nid == io_bridge_node_id(build, b)) to_bridge = 1;
      lse_report::check(
          (requester >= 0 && requester != cluster) || (to_bridge && flit.opcode == SNP_ONCE_FWD),
          $sformatf(
          "cluster %0d got %s forwarding to node %0h", cluster, flit.opcode.name(), flit.fwd_nid));
      if (flit.opcode == SNP_UNIQUE_FWD && lines.exists(line)) begin
        for (int other = 0; other < clusters; other++)
        if (other != cluster && other != requester)
          lse_report::check(lines[line].state[other] == CL_I, $sformatf(
                            "line %0h: SnpUniqueFwd to cluster %0d while cluster %0d holds %s",
                            line,
                            cluster,
                            other,
                            state_name(
                                lines[line].state[other]
                            )
                            ));
      end
    end
  endfunction

  function void note_port_snoop(int cluster, snp_flit_t flit);
    dv_line_t line = pa_to_line(flit.addr);
    if (!watch_broadcasts || flit.opcode != SNP_CLEAN_INVALID) return;
    clean_invalid_at[line].push_back(dv_cycle);
    clean_invalid_from[line].push_back(flit.src_id);
  endfunction

  // PURGES AND REBUILDS
  // A slice given as -1 could not be told from its path.
  static function void purge_event(int slice, int cluster, bit busy);
    int unsigned key = (slice << 8) | cluster;
    if (busy) begin
      if (purges_busy[cluster] == 0) begin
        purge_start[cluster] = dv_cycle;
        purge_first_end[cluster] = 0;
        purge_last_end[cluster] = 0;
      end
      purges_busy[cluster]++;
      if (slice >= 0) begin
        slice_purge_start[key] = dv_cycle;
        slice_purge_end.delete(key);
      end
    end else if (purges_busy[cluster] != 0) begin
      purges_busy[cluster]--;
      if (purge_first_end[cluster] == 0) purge_first_end[cluster] = dv_cycle;
      if (purges_busy[cluster] == 0) purge_last_end[cluster] = dv_cycle;
      if (slice >= 0) slice_purge_end[key] = dv_cycle;
    end
  endfunction

  // Node ID of a slice from the path of a watch bound into it, which names
  // its crosspoint and device port (g_xp[N] and g_port[P]), or -1.
  static function int slice_of_path(string path, build_e build);
    int xp = -1;
    int port = -1;
    for (int i = 0; i + 6 < path.len(); i++) begin
      if (path.substr(i, i + 4) == "g_xp[") xp = path.substr(i + 5, path.len() - 1).atoi();
      if (path.substr(i, i + 6) == "g_port[") port = path.substr(i + 7, path.len() - 1).atoi();
    end
    if (xp < 0 || port < 0 || xp >= int'(num_xps(build)) || port >= int'(DevPortsMax)) return -1;
    return int'(make_node_id(xp_x(build, xp), xp_y(build, xp), port));
  endfunction

  // A broadcast for a lost vector word that gets no dirty data poisons its
  // line while the isolated cluster's purge has not ended, and the purge
  // cannot end while the broadcast waits for answers. A broadcast that
  // reached a port while its slice still purged the cluster therefore
  // poisons the line, and one that reached it after that purge ended does
  // not. Where the slice's own purge was not seen, the first and the last
  // end over every slice bound it. Cycles within Margin of a bound decide
  // nothing, to avoid counting the sideband's own delay.
  function rebuild_outcome_e rebuild_outcome(dv_line_t line, int isolated);
    localparam longint unsigned Margin = 4;
    bit poisoned = 0;
    bit unsure = 0;
    if (!clean_invalid_at.exists(line)) return REBUILD_NONE;
    foreach (clean_invalid_at[line][i]) begin
      longint unsigned at = clean_invalid_at[line][i];
      int unsigned key = (int'(clean_invalid_from[line][i]) << 8) | isolated;
      longint unsigned start = purge_start[isolated];
      longint unsigned early_end = purge_first_end[isolated];
      longint unsigned late_end = purge_last_end[isolated];
      if (slice_purge_start.exists(key)) begin
        start = slice_purge_start[key];
        early_end = slice_purge_end.exists(key) ? slice_purge_end[key] : 0;
        late_end = early_end;
      end
      if (start == 0 || at + Margin < start || (late_end != 0 && at > late_end + Margin)) continue;
      else if (at > start + Margin && (early_end == 0 || at + Margin < early_end)) poisoned = 1;
      else unsure = 1;
    end
    if (poisoned) return REBUILD_POISONED;
    return unsure ? REBUILD_EITHER : REBUILD_CLEAN;
  endfunction

  // the cycles of a line's broadcasts, for a log
  function string broadcasts_of(dv_line_t line);
    string text = "";
    if (!clean_invalid_at.exists(line)) return "none";
    foreach (clean_invalid_at[line][i])
      text = {text, $sformatf("%s%0d from %02h", i == 0 ? "" : ", ", clean_invalid_at[line][i],
                              clean_invalid_from[line][i])};
    return text;
  endfunction

  // MEMORY
  function void note_mem_write(dv_line_t line, dv_data_t data, dv_mask_t strobes,
                               dv_poison_t poison);
    lse_line_view lv = view(line);
    dv_mask_t skip = ~strobes | poison_to_mask(poison);
    bit match = 0;
    resp_err_e kind;
    if (error_window(line, kind)) return;
    // the value an open atomic writes is known only once its order is found
    if (atomics.busy(line)) return;
    foreach (lv.history[i]) if (equal_outside(lv.history[i], data, skip)) match = 1;
    if (!match && lv.io_pending() != 0) match = lv.bytes_explained(data, skip, lv.history);
    if (!match && lv.history_loose) match = lv.bytes_seen(data, skip);
    lse_report::check(match, $sformatf(
                      "memory write of line %0h carries a value the line never held", line));
  endfunction

  function void note_mem_poison(dv_line_t line, dv_poison_t poison);
    lse_line_view lv = view(line);
    lv.poison_possible |= poison;
  endfunction

  function void note_mem_read_error(dv_line_t line);
    view(line).error_possible = 1;
  endfunction

  function void note_mem_write_failed(dv_line_t line);
    lse_line_view lv = view(line);
    lv.error_possible  = 1;
    lv.poison_possible = '1;
  endfunction

  // I/O TRAFFIC
  // An I/O write is pending in its line from the moment it is queued until
  // its B response, because the bridge may make it visible at any time in
  // between. The values it can make are added to the history at once, so a
  // memory write that lands before B is recognized.
  function lse_pending_write io_write_start(int port, dv_line_t line, dv_data_t data,
                                            dv_mask_t mask, dv_poison_t poison, bit exclusive);
    lse_line_view lv = view(line);
    lse_pending_write write = new();
    write.cluster = -1 - port;
    write.txn_id = io_next++;
    write.data = data;
    write.mask = mask;
    write.issue = dv_cycle;
    write.line = line;
    write.io = 1;
    foreach (lv.epochs[$].values[v]) begin
      dv_data_t value = lv.epochs[$].values[v];
      dv_data_t merged = merge_bytes(value, data, mask);
      lv.add_history(merged);
      foreach (lv.pending[p]) begin
        lv.add_history(merge_bytes(merged, lv.pending[p].data, lv.pending[p].mask));
        lv.add_history(merge_bytes(merge_bytes(value, lv.pending[p].data, lv.pending[p].mask),
                                   data, mask));
      end
    end
    if (poison != 0) lv.poison_possible |= poison;
    lv.pending.push_back(write);
    return write;
  endfunction

  // landed: the write took effect; maybe: it may or may not have (an error)
  function void io_write_done(lse_pending_write write, bit landed, bit maybe);
    lse_line_view lv = view(write.line);
    dv_data_t values[$];
    int index = -1;
    bit overlapped;
    resp_err_e kind;
    foreach (lv.pending[i]) if (lv.pending[i] == write) index = i;
    if (index < 0) return;
    lv.pending.delete(index);
    if (error_window(lv.line, kind) || (!landed && !maybe)) return;
    write.finished = dv_cycle;
    lv.retired.push_back(write);
    overlapped = maybe || lv.pending.size() != 0 || lv.last_change > write.issue;
    foreach (lv.epochs[$].values[v]) begin
      dv_data_t value = lv.epochs[$].values[v];
      values.push_back(merge_bytes(value, write.data, write.mask));
      if (overlapped) values.push_back(value);
      foreach (lv.pending[p])
      values.push_back(merge_bytes(
                       merge_bytes(value, lv.pending[p].data, lv.pending[p].mask),
                       write.data,
                       write.mask
                       ));
    end
    if (landed) lv.poison_required &= ~full_granules(write.mask);
    lv.set_values(values);
    lv.prune(oldest_issue());
  endfunction

  function void io_write_dropped(lse_pending_write write);
    io_write_done(write, 0, 1);
  endfunction

  function int unsigned io_read_begin();
    io_reads[io_next] = dv_cycle;
    return io_next++;
  endfunction

  function void io_read_end(int unsigned handle);
    if (io_reads.exists(handle)) io_reads.delete(handle);
  endfunction

  function bit io_error_possible(dv_line_t line);
    if (!lines.exists(line)) return 0;
    return lines[line].error_possible || lines[line].poison_possible != 0;
  endfunction

  // Bytes outside the mask were not read, and poisoned granules carry no value.
  function void io_check_read(string who, dv_line_t line, dv_data_t data, dv_mask_t mask,
                              dv_poison_t poison, longint unsigned issue, string what);
    lse_line_view lv = view(line);
    dv_data_t values[$];
    dv_mask_t skip = ~mask | poison_to_mask(poison);
    dv_data_t newest;
    bit match = 0;
    resp_err_e kind;
    if (error_window(line, kind)) return;
    lse_report::check((poison & ~lv.poison_possible) == 0, $sformatf(
                      "%s %s line %0h: poison %02h, none possible here (%02h)",
                      who,
                      what,
                      line,
                      poison,
                      lv.poison_possible
                      ));
    lv.legal_values(issue, values);
    foreach (values[i]) if (equal_outside(values[i], data, skip)) match = 1;
    if (!match && lv.io_pending() >= 3) match = lv.bytes_explained(data, skip, values);
    if (!match && (lv.cut || lv.loose_after(issue))) match = lv.bytes_seen(data, skip);
    reads_checked++;
    newest = lv.newest();
    lse_report::check(match, $sformatf(
                      "%s %s line %0h: bytes %016h of %016h match none of %0d legal values (newest %0h)",
                      who,
                      what,
                      line,
                      mask,
                      data[63:0],
                      values.size(),
                      newest[63:0]
                      ));
  endfunction

  // POISON EXPECTED
  // Every delivery of the line whose first beat arrives from now on must
  // carry these granules poisoned, until a store or a write replaces them.
  function void require_poison(dv_line_t line, dv_poison_t poison);
    lse_line_view lv = view(line);
    lv.poison_possible |= poison;
    lv.poison_required |= poison;
    lv.required_since = dv_cycle;
  endfunction

  // a store leaves poisoned only what the storing cache still holds poisoned
  function void store_poison(int cluster, dv_line_t line, dv_poison_t poison);
    lse_line_view lv = view(line);
    lv.poison_required &= poison;
  endfunction

  function void check_delivered_poison(int cluster, dv_line_t line, dv_poison_t poison,
                                       longint unsigned first_data, string what);
    lse_line_view lv;
    if (!lines.exists(line)) return;
    lv = lines[line];
    if (lv.poison_required == 0 || first_data < lv.required_since) return;
    poison_checked++;
    lse_report::check((poison & lv.poison_required) == lv.poison_required, $sformatf(
                      "cluster %0d %s line %0h: poison %02h, expected at least %02h",
                      cluster,
                      what,
                      line,
                      poison,
                      lv.poison_required
                      ));
  endfunction

  // An uncontainable error may have dropped the line, so any value it held
  // is legal from now on.
  function void lose_line(dv_line_t line);
    lse_line_view lv = view(line);
    dv_data_t values[$];
    foreach (lv.history[i]) values.push_back(lv.history[i]);
    lv.poison_possible = '1;
    lv.set_values(values);
    lv.epochs[$].loose |= lv.history_loose;
  endfunction

  function dv_poison_t full_granules(dv_mask_t mask);
    dv_poison_t result = '0;
    for (int g = 0; g < 8; g++) result[g] = &mask[8*g+:8];
    return result;
  endfunction

  // END OF TEST
  function void final_check(bit expect_idle);
    int shown = 0;
    if (!expect_idle) return;
    lse_report::check(txns.size() == 0, $sformatf("%0d requests never completed", txns.size()));
    foreach (txns[k]) begin
      if (shown++ < 8)
        lse_report::info($sformatf(
                         "  open: cluster %0d TxnID %0h %s line %0h since %0d comps %0d dbids %0d beats %b",
                         txns[k].cluster,
                         txns[k].req.txn_id,
                         txns[k].req.opcode.name(),
                         pa_to_line(
                             txns[k].req.addr
                         ),
                         txns[k].issue,
                         txns[k].comps,
                         txns[k].dbids,
                         txns[k].beats
                         ));
    end
  endfunction
endclass
