// kind of home a bridge request goes to
typedef enum int {
  IO_TARGET_SLICE,
  IO_TARGET_IO_HOME,
  IO_TARGET_MISC,
  IO_TARGET_NONE
} io_target_e;

class lse_io_write_rec;
  req_op_e op;
  byte_en_t byte_en[2];
  bit [1:0] beats;
endclass

class lse_io_req_monitor;
  build_e build;

  // requester address map of both bridges, once a test has programmed it
  bit map_known = 0;
  pa_t device_base;
  int unsigned device_size;  // log2 bytes
  int unsigned hash_size;  // log2 bytes of the hashed group, from address 0

  // writes of each bridge by TxnID, then by home and DBID once granted
  req_op_e open_writes[int unsigned];
  lse_io_write_rec granted[int unsigned][$];

  // COUNTS
  int unsigned reads[3];  // by target kind
  int unsigned writes[3];
  int unsigned full_lines = 0;
  int unsigned partial_lines = 0;

  function new(build_e build);
    this.build = build;
  endfunction

  function void set_map(pa_t base, int unsigned size, int unsigned hashed);
    map_known = 1;
    device_base = base;
    device_size = size;
    hash_size = hashed;
  endfunction

  function void reset();
    map_known = 0;
    open_writes.delete();
    granted.delete();
  endfunction

  function int unsigned checked();
    int unsigned count = full_lines + partial_lines;
    foreach (reads[k]) count += reads[k] + writes[k];
    return count;
  endfunction

  function io_target_e kind_of(node_id_t id);
    for (int s = 0; s < num_slices(build); s++) if (slice_node_id(build, s) == id) return IO_TARGET_SLICE;
    if (id == io_home_node_id(build)) return IO_TARGET_IO_HOME;
    if (id == misc_node_id(build)) return IO_TARGET_MISC;
    return IO_TARGET_NONE;
  endfunction

  function io_target_e kind_of_address(pa_t addr);
    if (addr >= device_base && addr - device_base < (pa_t'(1) << device_size)) return IO_TARGET_IO_HOME;
    if (addr >= (pa_t'(1) << hash_size)) return IO_TARGET_MISC;
    return IO_TARGET_SLICE;
  endfunction

  function int unsigned key(int bridge, int unsigned id_a, int unsigned id_b);
    return (bridge << 24) | (id_a << 12) | id_b;
  endfunction

  // REQUESTS
  function void observe_req(int bridge, req_flit_t flit);
    io_target_e kind = kind_of(flit.tgt_id);
    bit device = kind inside {IO_TARGET_IO_HOME, IO_TARGET_MISC};
    bit read = op_is_read(flit.opcode);
    string what = $sformatf("bridge %0d %s TxnID %0d to node %0h address %012h", bridge,
                            flit.opcode.name(), flit.txn_id, flit.tgt_id, flit.addr);
    if (flit.opcode inside {REQ_LCRD_RETURN, REQ_PCRD_RETURN}) return;
    lse_report::check(flit.src_id == io_bridge_node_id(build, bridge), $sformatf(
                      "%s: SrcID %0h", what, flit.src_id));
    lse_report::check(kind != IO_TARGET_NONE, $sformatf("%s: target is no home", what));
    if (kind == IO_TARGET_NONE) return;
    if (map_known)
      lse_report::check(kind == kind_of_address(flit.addr), $sformatf(
                        "%s: the address map sends it to a %s", what,
                        kind_of_address(flit.addr).name()));

    // opcode by target
    if (device)
      lse_report::check(flit.opcode inside {REQ_READ_NO_SNP, REQ_WRITE_NO_SNP_FULL,
                                            REQ_WRITE_NO_SNP_PTL}, $sformatf(
                        "%s: expected ReadNoSnp or WriteNoSnp at a device target", what));
    else
      lse_report::check(flit.opcode inside {REQ_READ_ONCE, REQ_WRITE_UNIQUE_FULL,
                                            REQ_WRITE_UNIQUE_PTL}, $sformatf(
                        "%s: expected ReadOnce or WriteUnique at a slice", what));

    // fields by target
    if (device) begin
      lse_report::check(flit.order == ORDER_ENDPOINT && flit.mem_attr.device && !flit.snp_attr,
                        $sformatf("%s: order %s, device %b, snoop attribute %b", what,
                                  flit.order.name(), flit.mem_attr.device, flit.snp_attr));
      lse_report::check((flit.addr & ((pa_t'(1) << flit.size) - 1)) == 0 && flit.size <= 6,
                        $sformatf("%s: size %0d not aligned", what, flit.size));
    end else begin
      lse_report::check(flit.order == ORDER_NONE && !flit.mem_attr.device &&
                        flit.mem_attr.cacheable && flit.mem_attr.early_wr_ack && flit.snp_attr,
                        $sformatf("%s: order %s, attributes %04b, snoop attribute %b", what,
                                  flit.order.name(), flit.mem_attr, flit.snp_attr));
      lse_report::check(flit.size == 6 && flit.addr[5:0] == 0, $sformatf(
                        "%s: size %0d, expected a whole line", what, flit.size));
    end
    lse_report::check(!flit.excl && !flit.exp_comp_ack && !flit.likely_shared && flit.lpid == 0 &&
                      !flit.stash_nid_valid && flit.atomic_op == atomic_op_e'(0), $sformatf(
                      "%s: exclusive, CompAck, shared, LPID, stash or atomic field set", what));
    lse_report::check(read ? flit.txn_id < 32 : flit.txn_id >= 32 && flit.txn_id < 64, $sformatf(
                      "%s: TxnID outside its entry range", what));

    if (read) reads[kind]++;
    else begin
      writes[kind]++;
      open_writes[key(bridge, 0, flit.txn_id)] = flit.opcode;
    end
  endfunction

  // Write data follows DBIDResp or CompDBIDResp, in the order they came.
  function void observe_rsp(int bridge, rsp_flit_t flit);
    int unsigned k = key(bridge, 0, flit.txn_id);
    lse_io_write_rec rec;
    if (!(flit.opcode inside {RSP_DBID_RESP, RSP_COMP_DBID_RESP})) return;
    if (!open_writes.exists(k)) return;
    rec = new();
    rec.op = open_writes[k];
    rec.beats = '0;
    open_writes.delete(k);
    granted[key(bridge, flit.src_id, flit.dbid)].push_back(rec);
  endfunction

  function void observe_dat(int bridge, dat_flit_t flit);
    int unsigned k = key(bridge, flit.tgt_id, flit.txn_id);
    lse_io_write_rec rec = null;
    bit full;
    if (flit.opcode != DAT_NON_COPY_BACK_WR_DATA) return;
    if (!granted.exists(k)) begin
      lse_report::fail($sformatf("bridge %0d write data to node %0h TxnID %0d without a grant",
                                 bridge, flit.tgt_id, flit.txn_id));
      return;
    end
    foreach (granted[k][i]) begin
      if (granted[k][i].beats[flit.data_id]) continue;
      rec = granted[k][i];
      break;
    end
    if (rec == null) begin
      lse_report::fail($sformatf("bridge %0d write data beat %0d to node %0h TxnID %0d twice",
                                 bridge, flit.data_id, flit.tgt_id, flit.txn_id));
      return;
    end
    rec.beats[flit.data_id] = 1;
    rec.byte_en[flit.data_id] = flit.byte_en;
    if (rec.beats != 2'b11) return;

    // Full exactly when all 64 bytes are written
    full = &rec.byte_en[0] && &rec.byte_en[1];
    lse_report::check(full == (rec.op inside {REQ_WRITE_UNIQUE_FULL, REQ_WRITE_NO_SNP_FULL}),
                      $sformatf("bridge %0d %s to node %0h with byte enables %08h %08h", bridge,
                                rec.op.name(), flit.tgt_id, rec.byte_en[1], rec.byte_en[0]));
    if (full) full_lines++;
    else partial_lines++;
    foreach (granted[k][i]) if (granted[k][i] == rec) begin
      granted[k].delete(i);
      break;
    end
    if (granted[k].size() == 0) granted.delete(k);
  endfunction

  function string summary();
    return $sformatf(
        "bridge requests checked: slices %0d reads %0d writes, I/O home %0d reads %0d writes, misc node %0d reads %0d writes; write data %0d full %0d partial",
        reads[IO_TARGET_SLICE], writes[IO_TARGET_SLICE], reads[IO_TARGET_IO_HOME],
        writes[IO_TARGET_IO_HOME], reads[IO_TARGET_MISC], writes[IO_TARGET_MISC], full_lines,
        partial_lines);
  endfunction
endclass
