// ATOMICS, EXCLUSIVES AND STASH

typedef enum int {
  EXT_ATOMIC,
  EXT_STASH,
  EXT_EXCL
} hn_ext_kind_e;

class hn_ext_txn extends hn_txn;
  hn_ext_kind_e    kind;
  int              requester;
  req_flit_t       fields;  // opcode and every field beyond the plain request
  longint unsigned seq;  // order of the last send among all requests
  int unsigned     bytes;  // n, zero for a refused atomic
  data_t           operand;
  poison_t         operand_poison;
  byte_en_t        operand_be;
  bit              first_rsp_seen;
  rsp_flit_t       first_rsp;  // DBIDResp or CompDBIDResp
  bit              comp_rsp_seen;
  rsp_flit_t       comp_rsp;  // Comp or CompDBIDResp that completes the request
  bit              data_seen;
  bit              done;
  bit              in_batch;  // a read ordered among the atomics of its line
  bit              cancel;  // operand sent as WriteDataCancel, so the atomic is not performed
endclass

// bytes an atomic reads and writes, or zero when its size or alignment is refused
function automatic int unsigned atomic_bytes(req_op_e op, int unsigned size, int unsigned offset);
  int unsigned n;
  if (op == REQ_ATOMIC_COMPARE) begin
    if (size < 1 || size > 5) return 0;
    n = 1 << (size - 1);
  end else begin
    if (size > 3) return 0;
    n = 1 << size;
  end
  if (offset % n != 0) return 0;
  return n;
endfunction

function automatic bit is_atomic(req_op_e op);
  return op inside {REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE};
endfunction

// n-byte integer from bytes in address order
function automatic logic [63:0] bytes_value(logic [7:0] bytes[32], int unsigned n, bit endian);
  logic [63:0] value = '0;
  for (int i = 0; i < n && i < 8; i++) value |= 64'(bytes[i]) << (endian ? 8 * (n - 1 - i) : 8 * i);
  return value;
endfunction

function automatic logic [7:0] value_byte(logic [63:0] value, int unsigned i, int unsigned n,
                                          bit endian);
  return 8'(value >> (endian ? 8 * (n - 1 - i) : 8 * i));
endfunction

function automatic logic signed [63:0] sign_extend(logic [63:0] value, int unsigned n);
  logic signed [63:0] wide = value << (64 - 8 * n);
  return wide >>> (64 - 8 * n);
endfunction

// ATOMIC OPERATION
// Old line in, new line and the CompData line out, poison included. A refused
// atomic leaves the line and returns zero with every granule poisoned.
function automatic void atomic_result(
    input req_op_e op, input atomic_op_e atomic_op, input int unsigned size, input bit endian,
    input int unsigned offset, input line_data_t old_line, input line_poison_t old_poison,
    input data_t operand, input poison_t operand_poison, output line_data_t new_line,
    output line_poison_t new_poison, output line_data_t returned,
    output line_poison_t returned_poison);
  int unsigned n = atomic_bytes(op, size, offset);
  int unsigned lane = offset % 32;
  int unsigned beat_base = offset - lane;
  logic [7:0] old_bytes[32];
  logic [7:0] arg_bytes[32];
  logic [7:0] new_bytes[32];
  logic [63:0] old_value;
  logic [63:0] arg_value;
  logic [63:0] next_value;
  logic [63:0] mask;
  bit poisoned = 0;
  int unsigned block_lane;
  int unsigned block_bytes;

  new_line = old_line;
  new_poison = old_poison;
  returned = '0;
  returned_poison = '0;
  if (n == 0) begin
    returned_poison = '1;
    return;
  end

  for (int i = 0; i < n; i++) begin
    old_bytes[i] = old_line[8*(offset+i)+:8];
    arg_bytes[i] = operand[8*(lane+i)+:8];
  end

  // poison of the target and operand granules
  block_bytes = (op == REQ_ATOMIC_COMPARE) ? 2 * n : n;
  block_lane  = lane - lane % block_bytes;
  for (int g = offset / 8; g <= (offset + n - 1) / 8; g++) if (old_poison[g]) poisoned = 1;
  for (int g = block_lane / 8; g <= (block_lane + block_bytes - 1) / 8; g++)
  if (operand_poison[g]) poisoned = 1;

  case (op)
    REQ_ATOMIC_SWAP: for (int i = 0; i < n; i++) new_bytes[i] = arg_bytes[i];
    REQ_ATOMIC_COMPARE: begin
      int unsigned swap_lane = (lane == block_lane) ? block_lane + n : block_lane;
      bit equal = 1;
      for (int i = 0; i < n; i++) if (old_bytes[i] !== arg_bytes[i]) equal = 0;
      for (int i = 0; i < n; i++) new_bytes[i] = equal ? operand[8*(swap_lane+i)+:8] : old_bytes[i];
    end
    default: begin
      mask = (n == 8) ? '1 : (64'h1 << (8 * n)) - 1;
      old_value = bytes_value(old_bytes, n, endian);
      arg_value = bytes_value(arg_bytes, n, endian);
      case (atomic_op)
        ATOMIC_ADD: next_value = old_value + arg_value;
        ATOMIC_CLR: next_value = old_value & ~arg_value;
        ATOMIC_EOR: next_value = old_value ^ arg_value;
        ATOMIC_SET: next_value = old_value | arg_value;
        ATOMIC_SMAX:
        next_value = (sign_extend(old_value, n) > sign_extend(arg_value, n)) ? old_value :
            arg_value;
        ATOMIC_SMIN:
        next_value = (sign_extend(old_value, n) < sign_extend(arg_value, n)) ? old_value :
            arg_value;
        ATOMIC_UMAX: next_value = (old_value > arg_value) ? old_value : arg_value;
        default: next_value = (old_value < arg_value) ? old_value : arg_value;
      endcase
      next_value &= mask;
      for (int i = 0; i < n; i++) new_bytes[i] = value_byte(next_value, i, n, endian);
    end
  endcase

  for (int i = 0; i < n; i++) begin
    new_line[8*(offset+i)+:8] = new_bytes[i];
    returned[8*(offset+i)+:8] = old_bytes[i];
  end
  if (poisoned) begin
    for (int g = offset / 8; g <= (offset + n - 1) / 8; g++) begin
      new_poison[g] = 1'b1;
      returned_poison[g] = 1'b1;
    end
  end
endfunction

// atomics of one line since the line was last quiet
class hn_atomic_batch;
  line_data_t   base;
  line_poison_t base_poison;
  hn_ext_txn    txns        [$];
  int unsigned  pending          = 0;
endclass

// EXCLUSIVE MONITOR
// One entry per cluster and LPID, each a line address or clear. A request is
// applied when the slice serves it, and the result says whether an exclusive
// request passes.
class hn_excl_monitor;
  bit         valid[int];
  line_addr_t line[int];

  static function int key(int cluster, int lpid);
    return cluster * 4 + lpid;
  endfunction

  function bit holds(int cluster, int lpid, line_addr_t addr);
    int k = key(cluster, lpid);
    return valid.exists(k) && valid[k] && line[k] == addr;
  endfunction

  function void clear_others(line_addr_t addr, int cluster, int lpid);
    int own = (cluster < 0) ? -1 : key(cluster, lpid);
    foreach (valid[k]) if (valid[k] && line[k] == addr && k != own) valid[k] = 0;
  endfunction

  function void clear_cluster(int cluster);
    for (int l = 0; l < 4; l++) valid[key(cluster, l)] = 0;
  endfunction

  // cluster is -1 for a requester that is not a cluster port, and granted_unique
  // is set when the request was granted unique state
  function bit serve(int cluster, req_op_e op, line_addr_t addr, int lpid, bit excl,
                     bit granted_unique);
    bit exclusive = excl && cluster >= 0;
    bit pass = 0;
    if (exclusive && op inside {REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY}) begin
      valid[key(cluster, lpid)] = 1;
      line[key(cluster, lpid)] = addr;
      pass = 1;
    end else if (exclusive && op == REQ_CLEAN_UNIQUE) begin
      pass = holds(cluster, lpid, addr);
      if (!pass) return 0;
      granted_unique = 1;
    end
    if (granted_unique || is_atomic(
            op
        ) || op inside {REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL, REQ_WRITE_UNIQUE_FULL_STASH,
                        REQ_WRITE_UNIQUE_PTL_STASH, REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL})
      clear_others(addr, cluster, lpid);
    return pass;
  endfunction
endclass

// Requests that the plain requester model does not send go through this agent,
// which builds their flits, takes their responses and keeps the expected value
// of every line that atomics work on.
class hn_atomic_agent;
  hn_env           env;
  longint unsigned sent                          = 0;
  hn_atomic_batch  batches        [line_addr_t];
  int unsigned     atomics_checked               = 0;
  int unsigned     refused_checked               = 0;
  int unsigned     cancelled_checked             = 0;

  function new(hn_env env);
    this.env = env;
  endfunction

  function bit owns(hn_txn txn);
    hn_ext_txn ext;
    return $cast(ext, txn);
  endfunction

  // ISSUE
  function hn_ext_txn start(int r, hn_ext_kind_e kind, req_op_e op, pa_t addr, qos_t qos);
    hn_requester q = env.requesters[r];
    hn_ext_txn   txn = new();
    line_addr_t  line = line_of(addr);
    if (q.busy(line)) $fatal(1, "%s: second request to 0x%0h", q.name, addr_of(line));
    txn.kind = kind;
    txn.requester = r;
    txn.op = op;
    txn.line = line;
    txn.txn_id = q.fresh_txn_id();
    txn.qos = qos;
    txn.allow_retry = 1;
    txn.pcrd_type = '0;
    txn.issued = hn_report::cycle;
    txn.start_state = q.state_of(line);
    txn.beats = '0;
    txn.resp = RESP_I;
    txn.resp_err = RESP_ERR_OK;
    txn.data = '0;
    txn.poison = '0;
    txn.slot = -1;
    txn.retries = 0;
    txn.retried = 0;
    txn.fields = '0;
    txn.fields.opcode = op;
    txn.fields.addr = addr;
    txn.fields.order = ORDER_NONE;
    txn.fields.mem_attr = '{allocate: 1'b1, cacheable: 1'b1, device: 1'b0, early_wr_ack: 1'b0};
    txn.fields.snp_attr = 1'b1;
    return txn;
  endfunction

  function void launch(hn_ext_txn txn);
    hn_requester q = env.requesters[txn.requester];
    q.by_line[txn.line] = txn;
    q.by_txn[int'(txn.txn_id)] = txn;
    q.issued_count++;
    env.count({"issue ", txn.op.name(), txn.fields.excl ? " exclusive" : ""});
    send(q, txn);
  endfunction

  function hn_ext_txn issue_atomic(int r, req_op_e op, atomic_op_e atomic_op, pa_t addr,
                                   int unsigned size, bit endian, data_t operand,
                                   poison_t operand_poison = '0, qos_t qos = '0,
                                   bit cancel = 0);
    hn_ext_txn txn = start(r, EXT_ATOMIC, op, addr, qos);
    int unsigned offset = addr[5:0];
    int unsigned n = atomic_bytes(op, size, offset);
    hn_atomic_batch batch;
    txn.fields.atomic_op = atomic_op;
    txn.fields.size = 3'(size);
    txn.fields.endian = endian;

    // fields an atomic ignores
    txn.fields.exp_comp_ack = hn_rng::chance(10);
    txn.fields.excl = hn_rng::chance(10);
    txn.fields.lpid = lpid_t'(hn_rng::next());
    txn.bytes = n;
    txn.operand = operand;
    txn.operand_poison = operand_poison;
    txn.cancel = cancel;
    txn.operand_be = '0;
    if (n != 0) begin
      int unsigned block = (op == REQ_ATOMIC_COMPARE) ? 2 * n : n;
      int unsigned lane = (offset % 32) - (offset % 32) % block;
      for (int i = 0; i < block; i++) txn.operand_be[lane+i] = 1'b1;
    end
    if (hn_rng::chance(10)) txn.operand_be = byte_en_t'(hn_rng::next());
    join_batch(txn);
    launch(txn);
    return txn;
  endfunction

  function void join_batch(hn_ext_txn txn);
    hn_atomic_batch batch;
    if (!batches.exists(txn.line) || batches[txn.line].pending == 0) begin
      batch = new();
      hn_report::check(env.ref_model.only_value(txn.line, batch.base, batch.base_poison), $sformatf(
                       "atomic setup: 0x%0h has more than one legal value", addr_of(txn.line)));
      batches[txn.line] = batch;
    end
    batch = batches[txn.line];
    batch.txns.push_back(txn);
    batch.pending++;
  endfunction

  // a ReadShared whose data must be the line as the atomics before it left it
  function hn_ext_txn issue_batch_read(int r, line_addr_t line, qos_t qos = '0);
    hn_ext_txn txn = start(r, EXT_EXCL, REQ_READ_SHARED, addr_of(line), qos);
    txn.fields.size = 3'd6;
    txn.exp_comp_ack = 1;
    txn.fields.exp_comp_ack = 1;
    txn.in_batch = 1;
    join_batch(txn);
    launch(txn);
    return txn;
  endfunction

  function hn_ext_txn issue_stash(int r, req_op_e op, line_addr_t line, bit nid_valid,
                                  node_id_t nid, line_be_t wbe = '1, qos_t qos = '0);
    hn_ext_txn txn = start(r, EXT_STASH, op, addr_of(line), qos);
    txn.fields.stash_nid_valid = nid_valid;
    txn.fields.stash_nid = nid;
    txn.fields.size = 3'd6;
    if (op inside {REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH}) begin
      txn.wdata = hn_rng::data();
      txn.wbe = (op == REQ_WRITE_UNIQUE_FULL_STASH) ? '1 : wbe;
      txn.wpoison = '0;
      txn.slot = env.ref_model.add_write(
          line,
          txn.wdata,
          txn.wbe,
          txn.wpoison,
          $sformatf(
              "%s:%s", env.requesters[r].name, op.name())
      );
    end
    launch(txn);
    return txn;
  endfunction

  function hn_ext_txn issue_excl(int r, req_op_e op, line_addr_t line, int lpid, bit excl = 1,
                                 qos_t qos = '0);
    hn_ext_txn txn = start(r, EXT_EXCL, op, addr_of(line), qos);
    txn.fields.lpid = lpid_t'(lpid);
    txn.fields.excl = excl;
    txn.fields.size = 3'd6;
    txn.exp_comp_ack = op inside {REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY,
                                  REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE};
    txn.fields.exp_comp_ack = txn.exp_comp_ack;
    if (op inside {REQ_READ_ONCE, REQ_READ_NO_SNP}) txn.watch = env.ref_model.watch_start(line);
    launch(txn);
    return txn;
  endfunction

  function void send(hn_requester q, hn_txn base);
    hn_ext_txn txn;
    req_flit_t flit;
    void'($cast(txn, base));
    flit = txn.fields;
    flit.qos = txn.qos;
    flit.tgt_id = env.home_id;
    flit.src_id = q.id;
    flit.txn_id = txn.txn_id;
    flit.allow_retry = txn.allow_retry;
    flit.pcrd_type = txn.pcrd_type;
    if (txn.retries == 0) txn.first_sent = hn_report::cycle;
    txn.seq = sent++;
    if (txn.kind == EXT_ATOMIC) predict(txn.line);
    env.trace(txn.line, $sformatf("%s sends %s TxnID 0x%0h", q.name, txn.op.name(), txn.txn_id));
    env.send_req(seal_req(flit));
  endfunction

  // RESPONSES
  function void take_rsp(hn_requester q, hn_txn base, rsp_flit_t rsp);
    hn_ext_txn txn;
    string what;
    int cls = int'(rsp.pcrd_type);
    void'($cast(txn, base));
    what = $sformatf("%s %s 0x%0h", q.name, txn.op.name(), txn.fields.addr);
    hn_report::check(rsp.src_id == env.home_id, $sformatf(
                     "%s: %s from node 0x%0h", what, rsp.opcode.name(), rsp.src_id));
    case (rsp.opcode)
      RSP_RETRY_ACK: begin
        hn_report::check(
            txn.allow_retry && !txn.retried && !txn.comp && !txn.dbid_seen && txn.beats == 0, {
            what, ": RetryAck for a request that cannot be retried"});
        txn.retried   = 1;
        txn.pcrd_type = rsp.pcrd_type;
        q.retry_acks[cls]++;
        env.count("RetryAck");
      end
      RSP_DBID_RESP, RSP_COMP_DBID_RESP: take_dbid(q, txn, rsp, what);
      RSP_COMP: begin
        hn_report::check(!txn.comp, {what, ": second completion"});
        txn.comp = 1;
        txn.comp_rsp_seen = 1;
        txn.comp_rsp = rsp;
        take_comp(q, txn, rsp, what);
      end
      default: hn_report::fail({what, ": unexpected ", rsp.opcode.name()});
    endcase
  endfunction

  function void take_dbid(hn_requester q, hn_ext_txn txn, rsp_flit_t rsp, string what);
    bit writes = txn.kind == EXT_ATOMIC ||
        txn.op inside {REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH};
    if (!writes) begin
      hn_report::fail({what, ": ", rsp.opcode.name(), " for a request without write data"});
      return;
    end
    if (txn.dbid_seen) begin
      hn_report::fail({what, ": second ", rsp.opcode.name()});
      return;
    end
    txn.dbid_seen = 1;
    txn.first_rsp_seen = 1;
    txn.first_rsp = rsp;
    if (txn.kind == EXT_ATOMIC && txn.op != REQ_ATOMIC_STORE)
      hn_report::check(rsp.opcode == RSP_DBID_RESP, {
                       what, ": ", rsp.opcode.name(), ", where the atomic gets DBIDResp"});
    else
      hn_report::check(rsp.opcode == RSP_COMP_DBID_RESP, {
                       what, ": ", rsp.opcode.name(), ", where the request gets CompDBIDResp"});
    hn_report::check(
        rsp.resp == RESP_I && !rsp.comp_ack_req, $sformatf(
        "%s: %s state %0d CompAck flag %0b", what, rsp.opcode.name(), rsp.resp, rsp.comp_ack_req));
    send_data(q, txn, rsp);
    if (txn.kind == EXT_STASH) begin
      if (rsp.resp_err == RESP_ERR_OK) env.ref_model.complete_write(txn.line, txn.slot);
      else env.ref_model.cancel_write(txn.line, txn.slot);
      hn_report::check(rsp.resp_err == RESP_ERR_OK, $sformatf(
                       "%s: CompDBIDResp error %s", what, rsp.resp_err.name()));
    end
    if (rsp.opcode == RSP_COMP_DBID_RESP && (txn.kind == EXT_STASH || txn.op == REQ_ATOMIC_STORE))
    begin
      txn.comp = 1;
      txn.comp_rsp_seen = 1;
      txn.comp_rsp = rsp;
    end
    close(q, txn);
  endfunction

  function void send_data(hn_requester q, hn_ext_txn txn, rsp_flit_t rsp);
    bit swap = hn_rng::chance(20);
    for (int b = 0; b < 2; b++) begin
      dat_flit_t beat;
      int order = swap ? 1 - b : b;
      beat = '0;
      beat.qos = txn.qos;
      beat.tgt_id = rsp.src_id;
      beat.src_id = q.id;
      beat.txn_id = rsp.dbid;
      beat.opcode = txn.cancel ? DAT_WRITE_DATA_CANCEL : DAT_NON_COPY_BACK_WR_DATA;
      beat.resp = RESP_I;
      beat.data_id = order[0];
      if (txn.cancel) begin
        // no data and no byte enables
      end else if (txn.kind == EXT_ATOMIC) begin
        if (order == int'(txn.fields.addr[5])) begin
          beat.data = txn.operand;
          beat.byte_en = txn.operand_be;
          beat.poison = txn.operand_poison;
        end
      end else begin
        beat.data = txn.wdata[256*order+:256];
        beat.byte_en = txn.wbe[32*order+:32];
        beat.poison = txn.wpoison[4*order+:4];
      end
      env.send_dat(seal_dat(beat));
    end
    txn.data_sent = 1;
  endfunction

  function void take_comp(hn_requester q, hn_ext_txn txn, rsp_flit_t rsp, string what);
    cache_state_e st = q.state_of(txn.line);
    case (txn.op)
      REQ_STASH_ONCE_UNIQUE, REQ_STASH_ONCE_SHARED: begin
        hn_report::check(rsp.resp == RESP_I && rsp.resp_err == RESP_ERR_OK && !rsp.comp_ack_req,
                         $sformatf(
                         "%s: Comp state %0d error %s CompAck flag %0b",
                         what,
                         rsp.resp,
                         rsp.resp_err.name(),
                         rsp.comp_ack_req
                         ));
      end
      REQ_CLEAN_UNIQUE: begin
        // a pass gets Comp UC and a failure Comp I, both asking for a CompAck
        hn_report::check(rsp.comp_ack_req, {what, ": Comp without the CompAck flag"});
        if (rsp.resp == RESP_UC) begin
          hn_report::check(st == ST_SC || st == ST_SD, $sformatf(
                           "%s: Comp UC while the copy is %s", what, state_name(st)));
          if (st == ST_SC) q.set_line(txn.line, ST_UC, "exclusive CleanUnique Comp");
          else if (st == ST_SD) q.set_line(txn.line, ST_UD, "exclusive CleanUnique Comp");
        end else begin
          hn_report::check(rsp.resp == RESP_I, $sformatf("%s: Comp state %0d", what, rsp.resp));
        end
        if (rsp.comp_ack_req) q.send_comp_ack(rsp.src_id, rsp.dbid, txn.qos);
      end
      default: hn_report::fail({what, ": Comp for this request"});
    endcase
    txn.resp = rsp.resp;
    txn.resp_err = rsp.resp_err;
    close(q, txn);
  endfunction

  // DATA
  function void take_dat(hn_requester q, hn_txn base, dat_flit_t dat);
    hn_ext_txn txn;
    string what;
    int beat = int'(dat.data_id);
    void'($cast(txn, base));
    what = $sformatf("%s %s 0x%0h", q.name, txn.op.name(), txn.fields.addr);
    if (dat.opcode != DAT_COMP_DATA || txn.kind == EXT_STASH || txn.op == REQ_ATOMIC_STORE) begin
      hn_report::fail({what, ": unexpected ", dat.opcode.name()});
      return;
    end
    if (txn.beats[beat]) begin
      hn_report::fail({what, $sformatf(": beat %0d twice", beat)});
      return;
    end
    if (txn.beats != 0)
      hn_report::check(
          dat.src_id == txn.data_src && dat.resp == txn.resp && dat.resp_err == txn.resp_err, {
          what, ": beats of one line disagree"});
    txn.beats[beat] = 1'b1;
    txn.data_src = dat.src_id;
    txn.resp = dat.resp;
    txn.resp_err = dat.resp_err;
    txn.data_dbid = dat.dbid;
    txn.home_nid = dat.home_nid;
    txn.comp_ack_req = dat.comp_ack_req;
    txn.data[256*beat+:256] = dat.data;
    txn.poison[4*beat+:4] = dat.poison;
    if (txn.beats != 2'b11) return;
    hn_report::check(!txn.comp, {what, ": second completion"});
    txn.comp = 1;
    txn.data_seen = 1;
    if (txn.kind == EXT_ATOMIC) begin
      hn_report::check(dat.src_id == env.home_id && txn.resp == RESP_I && !txn.comp_ack_req,
                       $sformatf(
                       "%s: CompData from 0x%0h state %0d CompAck flag %0b",
                       what,
                       dat.src_id,
                       txn.resp,
                       txn.comp_ack_req
                       ));
    end else begin
      take_excl_line(q, txn, what);
    end
    close(q, txn);
  endfunction

  function void take_excl_line(hn_requester q, hn_ext_txn txn, string what);
    cache_state_e granted = comp_state(txn.resp);
    bit legal;
    case (txn.op)
      REQ_READ_NOT_SHARED_DIRTY: legal = txn.resp inside {RESP_SC, RESP_UC, RESP_UC_PD};
      REQ_READ_SHARED, REQ_READ_CLEAN: legal = txn.resp inside {RESP_SC, RESP_UC};
      REQ_READ_UNIQUE: legal = txn.resp inside {RESP_UC, RESP_UC_PD};
      REQ_CLEAN_UNIQUE: legal = txn.resp == RESP_UC;
      default: legal = txn.resp == RESP_I;
    endcase
    hn_report::check(legal, $sformatf("%s: CompData state code %0d", what, txn.resp));
    if (txn.in_batch) begin
      // the value is checked once the atomics of the line are done
    end else if (txn.op inside {REQ_READ_ONCE, REQ_READ_NO_SNP})
      void'(env.ref_model.observe_once(txn.line, txn.data, txn.poison, txn.watch, what));
    else void'(env.ref_model.observe(txn.line, txn.data, txn.poison, what));
    if (!(txn.op inside {REQ_READ_ONCE, REQ_READ_NO_SNP}) && granted != ST_I) begin
      q.data[txn.line]   = txn.data;
      q.poison[txn.line] = txn.poison;
      q.state[txn.line]  = granted;
      env.ref_model.set_state(txn.line, txn.requester, granted, txn.data, txn.poison, {
                              what, " CompData"});
    end
    if (txn.data_src != env.home_id) env.count("exclusive CompData forwarded");
    if (txn.comp_ack_req)
      q.send_comp_ack(txn.data_src == env.home_id ? txn.data_src : txn.home_nid, txn.data_dbid,
                      txn.qos);
  endfunction

  // the request is over once its completion is in and its write data is out
  function void close(hn_requester q, hn_ext_txn txn);
    bit writes = txn.kind == EXT_ATOMIC ||
        txn.op inside {REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH};
    if (txn.done || !txn.comp || (writes && !txn.data_sent)) return;
    txn.done = 1;
    q.finish(txn);
    if (txn.kind == EXT_ATOMIC || txn.in_batch) atomic_done(txn);
  endfunction

  // EXPECTED LINE VALUES
  // Atomics to one line take effect in the order the slice took them, which is
  // the order of their last REQ flits on the one REQ channel.
  function void chain(line_addr_t line, output line_data_t data, output line_poison_t poison,
                      output hn_ext_txn order[$], output line_data_t ret[$],
                      output line_poison_t ret_poison[$]);
    hn_atomic_batch batch = batches[line];
    order = {};
    foreach (batch.txns[i]) begin
      int at = order.size();
      while (at > 0 && order[at-1].seq > batch.txns[i].seq) at--;
      order.insert(at, batch.txns[i]);
    end
    data = batch.base;
    poison = batch.base_poison;
    ret = {};
    ret_poison = {};
    foreach (order[i]) begin
      line_data_t   next;
      line_poison_t next_poison;
      line_data_t   value;
      line_poison_t value_poison;
      if (order[i].in_batch || order[i].cancel) begin
        ret.push_back(data);
        ret_poison.push_back(poison);
        continue;
      end
      atomic_result(order[i].op, order[i].fields.atomic_op, order[i].fields.size,
                    order[i].fields.endian, order[i].fields.addr[5:0], data, poison,
                    order[i].operand, order[i].operand_poison, next, next_poison, value,
                    value_poison);
      data   = next;
      poison = next_poison;
      ret.push_back(value);
      ret_poison.push_back(value_poison);
    end
  endfunction

  // values the line may take, so memory writes of them are known values
  function void predict(line_addr_t line);
    line_data_t data;
    line_poison_t poison;
    hn_ext_txn order[$];
    line_data_t ret[$];
    line_poison_t ret_poison[$];
    hn_atomic_batch batch = batches[line];
    hn_line_record rec = env.ref_model.get(line);
    line_data_t value = batch.base;
    line_poison_t value_poison = batch.base_poison;
    chain(line, data, poison, order, ret, ret_poison);
    env.ref_model.remember(rec, data, poison);
    foreach (order[i]) begin
      line_data_t   next;
      line_poison_t next_poison;
      line_data_t   value_ret;
      line_poison_t value_ret_poison;
      if (order[i].in_batch || order[i].cancel) continue;
      atomic_result(order[i].op, order[i].fields.atomic_op, order[i].fields.size,
                    order[i].fields.endian, order[i].fields.addr[5:0], value, value_poison,
                    order[i].operand, order[i].operand_poison, next, next_poison, value_ret,
                    value_ret_poison);
      value = next;
      value_poison = next_poison;
      env.ref_model.remember(rec, value, value_poison);
    end
  endfunction

  function void atomic_done(hn_ext_txn txn);
    hn_atomic_batch batch = batches[txn.line];
    line_data_t data;
    line_poison_t poison;
    hn_ext_txn order[$];
    line_data_t ret[$];
    line_poison_t ret_poison[$];
    bit changed = 0;
    bit cancelled = 0;
    bit read_last = 0;
    batch.pending--;
    if (batch.pending != 0) return;
    chain(txn.line, data, poison, order, ret, ret_poison);
    foreach (order[i]) begin
      hn_ext_txn t = order[i];
      atomic_op_e atomic_op = t.fields.atomic_op;
      string what = $sformatf(
          "%s %s %s size %0d endian %0d at 0x%0h",
          env.requesters[t.requester].name,
          t.op.name(),
          atomic_op.name(),
          t.fields.size,
          t.fields.endian,
          t.fields.addr
      );
      resp_err_e wanted = (t.bytes == 0) ? RESP_ERR_NDERR : RESP_ERR_OK;
      if (t.in_batch) begin
        hn_report::check(same_value(t.data, t.poison, ret[i], ret_poison[i]), $sformatf(
                         "%s read 0x%0h after %0d: %0128h/%02h, %s %0128h/%02h",
                         env.requesters[t.requester].name,
                         addr_of(
                             t.line
                         ),
                         i,
                         t.data,
                         t.poison,
                         "expected",
                         ret[i],
                         ret_poison[i]
                         ));
        env.count("ReadShared among atomics");
        read_last = 1;
        continue;
      end
      if (t.cancel) begin
        // Not performed. The CompDBIDResp of AtomicStore leaves before the
        // operand, so only a CompData can carry the error.
        if (t.op != REQ_ATOMIC_STORE)
          hn_report::check(
              t.resp_err == RESP_ERR_NDERR && t.data == '0 && t.poison == '1, $sformatf(
              "%s: cancelled, CompData error %s poison %02h, expected NDERR, zero data and full poison",
              what,
              t.resp_err.name(),
              t.poison
              ));
        cancelled = 1;
        cancelled_checked++;
        env.count("atomic cancelled");
        continue;
      end
      read_last = read_last && t.bytes == 0;
      if (t.bytes != 0) changed = 1;
      if (t.op == REQ_ATOMIC_STORE) begin
        hn_report::check(t.comp_rsp_seen && t.comp_rsp.resp_err == wanted, $sformatf(
                         "%s: CompDBIDResp error %s, expected %s",
                         what,
                         t.comp_rsp.resp_err.name(),
                         wanted.name()
                         ));
      end else begin
        hn_report::check(
            t.resp_err == wanted, $sformatf(
            "%s: CompData error %s, expected %s", what, t.resp_err.name(), wanted.name()));
        hn_report::check(same_value(t.data, t.poison, ret[i], ret_poison[i]), $sformatf(
                         "%s: returned %0128h poison %02h, expected %0128h poison %02h",
                         what,
                         t.data,
                         t.poison,
                         ret[i],
                         ret_poison[i]
                         ));
      end
      if (t.bytes == 0) refused_checked++;
      else atomics_checked++;
      env.count(t.bytes == 0 ? "atomic refused" : {"atomic ", t.op.name()});
    end
    if (!changed && !cancelled) return;
    if (changed) env.ref_model.set_value(txn.line, data, poison);
    if (read_last) return;
    foreach (env.requesters[r])
    hn_report::check(
        env.ref_model.state_of(txn.line, r) == ST_I, $sformatf(
        "%s still holds 0x%0h after an atomic", env.requesters[r].name, addr_of(txn.line)));
  endfunction
endclass
