// MEMORY PORTS
// One model answers for every memory port node. Contents are shared, because a
// line always maps to one port.

typedef struct {
  node_id_t        port;
  req_flit_t       req;
  longint unsigned due;
  longint unsigned order;
  bit              started;
  logic [1:0]      sent;
  line_data_t      data;
  line_poison_t    poison;
  bit              error;
} hn_mem_read_t;

typedef struct {
  node_id_t        port;
  req_flit_t       req;
  longint unsigned due;
  longint unsigned order;
  bit              answered;
  int              dbid;
  logic [1:0]      beats;
  line_data_t      data;
  line_be_t        be;
  line_poison_t    poison;
} hn_mem_write_t;

class hn_mem_model;
  hn_env           env;
  node_id_t        ids              [          $];
  line_data_t      contents         [line_addr_t];
  line_poison_t    contents_poison  [line_addr_t];
  bit              failed_write     [line_addr_t];
  bit              read_error_lines [line_addr_t];
  bit              write_error_lines[line_addr_t];

  hn_mem_read_t    reads            [          $];
  hn_mem_write_t   writes           [          $];
  longint unsigned arrivals                        = 0;

  int unsigned     read_latency_min                = 20;
  int unsigned     read_latency_max                = 60;
  int unsigned     write_latency_min               = 4;
  int unsigned     write_latency_max               = 16;

  int unsigned     read_count                      = 0;
  int unsigned     write_count                     = 0;
  int unsigned     error_beats                     = 0;
  int unsigned     max_reads[int];
  int unsigned     max_writes[int];
  int unsigned     read_limit                      = 64;  // per port, from PORT_LIMITp
  int unsigned     write_limit                     = 32;
  int unsigned     victim_writes                   = 0;
  int unsigned     max_victim_writes               = 0;

  function new(hn_env env, node_id_t ids[$]);
    this.env = env;
    this.ids = ids;
  endfunction

  function int port_index(node_id_t id);
    foreach (ids[i]) if (ids[i] == id) return i;
    return -1;
  endfunction

  function void value_of(line_addr_t line, output line_data_t data, output line_poison_t poison);
    if (contents.exists(line)) begin
      data   = contents[line];
      poison = contents_poison[line];
    end else begin
      data   = initial_value(line);
      poison = '0;
    end
  endfunction

  function int unsigned reads_at(node_id_t port);
    int unsigned n = 0;
    foreach (reads[i]) if (reads[i].port == port) n++;
    return n;
  endfunction

  // writes count from the REQ flit to CompDBIDResp
  function int unsigned writes_at(node_id_t port);
    int unsigned n = 0;
    foreach (writes[i]) if (writes[i].port == port && !writes[i].answered) n++;
    return n;
  endfunction

  // REQUESTS FROM THE HOME
  function void take_req(req_flit_t req);
    line_addr_t line = line_of(req.addr);
    int port = port_index(req.tgt_id);
    int expected = stripe_port(req.addr, ids.size());
    string what = $sformatf("memory %s 0x%0h TxnID 0x%0h", req.opcode.name(), req.addr, req.txn_id);
    hn_report::check(req.src_id == env.home_id, {what, ": source is not the slice"});
    hn_report::check(port == expected, $sformatf(
                     "%s: sent to port %0d, the map gives port %0d", what, port, expected));
    if (req.opcode == REQ_READ_NO_SNP) begin
      hn_mem_read_t entry;
      entry.port = req.tgt_id;
      entry.req = req;
      entry.due = hn_report::cycle + hn_rng::range(read_latency_min, read_latency_max);
      entry.order = arrivals++;
      entry.started = 0;
      entry.sent = '0;
      reads.push_back(entry);
      read_count++;
      if (reads_at(req.tgt_id) > (max_reads.exists(port) ? max_reads[port] : 0))
        max_reads[port] = reads_at(req.tgt_id);
      hn_report::check(reads_at(req.tgt_id) <= read_limit, $sformatf(
                       "%s: over %0d reads at one port", what, read_limit));
      env.count("memory read");
    end else if (req.opcode inside {REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL}) begin
      hn_mem_write_t entry;
      foreach (reads[i])
      hn_report::check(line_of(reads[i].req.addr) != line, {
                       what, ": write sent while a read of the line is outstanding"});
      entry.port = req.tgt_id;
      entry.req = req;
      entry.due = hn_report::cycle + hn_rng::range(write_latency_min, write_latency_max);
      entry.order = arrivals++;
      entry.answered = 0;
      entry.dbid = -1;
      entry.beats = '0;
      entry.be = '0;
      entry.data = '0;
      entry.poison = '0;
      writes.push_back(entry);
      write_count++;
      if (writes_at(req.tgt_id) > (max_writes.exists(port) ? max_writes[port] : 0))
        max_writes[port] = writes_at(req.tgt_id);
      hn_report::check(writes_at(req.tgt_id) <= write_limit, $sformatf(
                       "%s: over %0d writes at one port", what, write_limit));
      if (req.txn_id >= 64) begin
        victim_writes = 0;
        foreach (writes[i]) if (writes[i].req.txn_id >= 64) victim_writes++;
        if (victim_writes > max_victim_writes) max_victim_writes = victim_writes;
        env.count("memory write from the victim buffer");
      end
      env.count("memory write");
    end else begin
      hn_report::fail({what, ": opcode a memory port does not take"});
    end
  endfunction

  // WRITE DATA FROM THE HOME
  function void take_dat(dat_flit_t dat);
    int found = -1;
    foreach (writes[i])
    if (writes[i].answered && writes[i].port == dat.tgt_id && writes[i].dbid == int'(dat.txn_id))
      found = i;
    if (found < 0) begin
      hn_report::fail($sformatf(
                      "memory data TxnID 0x%0h to 0x%0h matches no write", dat.txn_id, dat.tgt_id));
      return;
    end
    hn_report::check(
        dat.opcode inside {DAT_NON_COPY_BACK_WR_DATA, DAT_NCB_WR_DATA_COMP_ACK,
                                        DAT_WRITE_DATA_CANCEL},
        $sformatf("memory data opcode %s", dat.opcode.name()));
    hn_report::check(!writes[found].beats[dat.data_id], "memory write beat twice");
    writes[found].beats[dat.data_id] = 1'b1;
    writes[found].data[256*dat.data_id+:256] = dat.data;
    writes[found].poison[4*dat.data_id+:4] = dat.poison;
    if (dat.opcode != DAT_WRITE_DATA_CANCEL)
      writes[found].be[32*dat.data_id+:32] = (writes[found].req.opcode == REQ_WRITE_NO_SNP_FULL) ?
          '1 : dat.byte_en;
    if (writes[found].beats == 2'b11) begin
      commit(writes[found]);
      writes.delete(found);
    end
  endfunction

  function void commit(hn_mem_write_t write);
    line_addr_t line = line_of(write.req.addr);
    line_data_t data;
    line_poison_t poison;
    bit known = env.ref_model.known_value(line, write.data, write.be, write.poison);
    hn_report::check(known, $sformatf(
                     "memory write of 0x%0h (enables %016h, poison %02h) is no value the line held",
                     write.req.addr,
                     write.be,
                     write.poison
                     ));
    if (write_error_lines.exists(line)) begin
      // the write fails, and later reads fail until a good write
      failed_write[line] = 1;
      write_error_lines.delete(line);
      env.count("memory write error");
      return;
    end
    value_of(line, data, poison);
    merge_write(data, poison, write.data, write.be, write.poison);
    contents[line] = data;
    contents_poison[line] = poison;
    if (failed_write.exists(line) && &write.be) failed_write.delete(line);
  endfunction

  // a read waits for every write of its line that arrived before it
  function bit read_blocked(hn_mem_read_t read);
    foreach (writes[i])
    if (writes[i].order < read.order && line_of(writes[i].req.addr) == line_of(read.req.addr))
      return 1;
    return 0;
  endfunction

  // CYCLE
  function void step();
    // write answers
    foreach (writes[i]) begin
      if (!writes[i].answered && writes[i].due <= hn_report::cycle) begin
        rsp_flit_t rsp;
        writes[i].answered = 1;
        writes[i].dbid = free_dbid(writes[i].port);
        rsp = '0;
        rsp.qos = writes[i].req.qos;
        rsp.tgt_id = writes[i].req.src_id;
        rsp.src_id = writes[i].port;
        rsp.txn_id = writes[i].req.txn_id;
        rsp.opcode = RSP_COMP_DBID_RESP;
        rsp.resp = RESP_I;
        rsp.dbid = dbid_t'(writes[i].dbid);
        env.send_rsp(seal_rsp(rsp));
        break;
      end
    end

    // read data, one beat per port and cycle, beats of reads interleaved
    begin
      bit port_used[int];
      for (int i = 0; i < reads.size(); i++) begin
        dat_flit_t beat;
        int b;
        if (port_used.exists(int'(reads[i].port))) continue;
        if (reads[i].due > hn_report::cycle || read_blocked(reads[i])) continue;
        if (!reads[i].started) begin
          line_addr_t line = line_of(reads[i].req.addr);
          reads[i].started = 1;
          reads[i].error   = read_error_lines.exists(line) || failed_write.exists(line);
          value_of(line, reads[i].data, reads[i].poison);
          if (reads[i].error) begin
            reads[i].poison = '1;
            env.ref_model.add_poisoned(line);
          end
        end
        port_used[int'(reads[i].port)] = 1;
        b = reads[i].sent[0] ? 1 : reads[i].sent[1] ? 0 : int'(hn_rng::chance(30));
        beat = '0;
        beat.qos = reads[i].req.qos;
        beat.tgt_id = reads[i].req.src_id;
        beat.src_id = reads[i].port;
        beat.txn_id = reads[i].req.txn_id;
        beat.home_nid = reads[i].port;
        beat.opcode = DAT_COMP_DATA;
        beat.resp_err = reads[i].error ? RESP_ERR_DERR : RESP_ERR_OK;
        beat.resp = RESP_UC;
        beat.data_id = b[0];
        beat.byte_en = '1;
        beat.poison = reads[i].poison[4*b+:4];
        beat.data = reads[i].data[256*b+:256];
        if (reads[i].error) error_beats++;
        env.send_dat(seal_dat(beat));
        reads[i].sent[b] = 1'b1;
        if (reads[i].sent == 2'b11) begin
          reads.delete(i);
          i--;
        end
      end
    end
  endfunction

  function int free_dbid(node_id_t port);
    for (int d = 0; d < 48; d++) begin
      bit used = 0;
      foreach (writes[i]) if (writes[i].port == port && writes[i].dbid == d) used = 1;
      if (!used) return d;
    end
    return 47;
  endfunction

  // a fabric reset drops every request, and memory keeps what was written
  function void reset();
    reads  = {};
    writes = {};
  endfunction

  function bit idle();
    return reads.size() == 0 && writes.size() == 0;
  endfunction
endclass
