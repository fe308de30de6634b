module tb;
  import lse_pkg::*;

  localparam node_id_t PortId = 7'h0A;
  localparam node_id_t HomeA = 7'h02;
  localparam node_id_t HomeB = 7'h12;
  localparam int unsigned ReadSlots = 64;
  localparam int unsigned WriteSlots = 32;
  localparam int unsigned HomeWriteLimit = 32;  // writes awaiting CompDBIDResp
  // The port's RSP and DAT outputs feed XP inputs of four flits each. An XP
  // pops a flit the cycle after it arrives and its registered credit pulse
  // follows a cycle later.
  localparam int unsigned RspCredits = 4;
  localparam int unsigned DatCredits = 4;
  localparam int unsigned XpCreditLag = 1;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   noc_ready = 1'b0;
  longint cycle = 0;

  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT CONNECTIONS
  req_chan_t mp_xp_req;
  logic xp_mp_req_crd;
  req_chan_t xp_mp_req;
  logic mp_xp_req_crd;
  rsp_chan_t mp_xp_rsp;
  logic xp_mp_rsp_crd;
  rsp_chan_t xp_mp_rsp;
  logic mp_xp_rsp_crd;
  snp_chan_t mp_xp_snp;
  logic xp_mp_snp_crd;
  snp_chan_t xp_mp_snp;
  logic mp_xp_snp_crd;
  dat_chan_t mp_xp_dat;
  logic xp_mp_dat_crd;
  dat_chan_t xp_mp_dat;
  logic mp_xp_dat_crd;
  cfg_req_t xp_mp_cfg;
  cfg_rsp_t mp_xp_cfg;
  ras_irq_t mp_misc_irq;
  axi_ax_t aw;
  logic awvalid;
  logic awready;
  axi_w_t w;
  logic wvalid;
  logic wready;
  axi_b_t b;
  logic bvalid;
  logic bready;
  axi_ax_t ar;
  logic arvalid;
  logic arready;
  axi_r_t r;
  logic rvalid;
  logic rready;

  int unsigned mem_latency;
  int unsigned mem_jitter;
  int unsigned mem_ready_percent;
  bit mem_reorder;
  int unsigned mem_read_error_beats;
  int unsigned mem_write_errors;

  lse_mem_port #(
      .NodeId(PortId)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .noc_ready(noc_ready),
      .mp_xp_req(mp_xp_req),
      .xp_mp_req_crd(xp_mp_req_crd),
      .xp_mp_req(xp_mp_req),
      .mp_xp_req_crd(mp_xp_req_crd),
      .mp_xp_rsp(mp_xp_rsp),
      .xp_mp_rsp_crd(xp_mp_rsp_crd),
      .xp_mp_rsp(xp_mp_rsp),
      .mp_xp_rsp_crd(mp_xp_rsp_crd),
      .mp_xp_snp(mp_xp_snp),
      .xp_mp_snp_crd(xp_mp_snp_crd),
      .xp_mp_snp(xp_mp_snp),
      .mp_xp_snp_crd(mp_xp_snp_crd),
      .mp_xp_dat(mp_xp_dat),
      .xp_mp_dat_crd(xp_mp_dat_crd),
      .xp_mp_dat(xp_mp_dat),
      .mp_xp_dat_crd(mp_xp_dat_crd),
      .xp_mp_cfg(xp_mp_cfg),
      .mp_xp_cfg(mp_xp_cfg),
      .mp_misc_irq(mp_misc_irq),
      .mp_mem_aw(aw),
      .mp_mem_awvalid(awvalid),
      .mem_mp_awready(awready),
      .mp_mem_w(w),
      .mp_mem_wvalid(wvalid),
      .mem_mp_wready(wready),
      .mem_mp_b(b),
      .mem_mp_bvalid(bvalid),
      .mp_mem_bready(bready),
      .mp_mem_ar(ar),
      .mp_mem_arvalid(arvalid),
      .mem_mp_arready(arready),
      .mem_mp_r(r),
      .mem_mp_rvalid(rvalid),
      .mp_mem_rready(rready)
  );

  mem_axi_model u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .aw(aw),
      .awvalid(awvalid),
      .awready(awready),
      .w(w),
      .wvalid(wvalid),
      .wready(wready),
      .b(b),
      .bvalid(bvalid),
      .bready(bready),
      .ar(ar),
      .arvalid(arvalid),
      .arready(arready),
      .r(r),
      .rvalid(rvalid),
      .rready(rready),
      .latency(mem_latency),
      .jitter(mem_jitter),
      .ready_percent(mem_ready_percent),
      .reorder(mem_reorder),
      .read_error_beats(mem_read_error_beats),
      .write_errors(mem_write_errors)
  );

  assign xp_mp_req_crd = 1'b0;
  assign xp_mp_rsp = '0;
  assign xp_mp_snp_crd = 1'b0;
  assign xp_mp_snp = '0;

  // RESULTS
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  // REFERENCE MODEL
  // Lines as the home sees them, applied in the order the requests leave the
  // home. The port orders writes and reads of one line in that order, so a read
  // must return the state current when its request was sent.
  typedef struct {
    bit [511:0] data;
    bit [7:0]   poison;
    bit         failed;
  } line_t;

  line_t shadow[line_addr_t];
  bit shadow_written[line_addr_t];

  function automatic line_t shadow_fetch(line_addr_t line);
    line_t value;
    if (shadow.exists(line)) return shadow[line];
    for (int i = 0; i < 16; i++) value.data[32*i+:32] = 32'(line) * 32'd2654435761 + 32'(i);
    value.poison = '0;
    value.failed = 1'b0;
    return value;
  endfunction

  function automatic bit [1:0] expected_error_beats(line_addr_t line, line_t value);
    if (value.failed) return 2'b11;
    if (line[LineAddrWidth-1-:6] != 6'h3F) return 2'b00;
    return (line[1:0] == 2'b00) ? 2'b11 : line[1:0];
  endfunction

  // HOME STATE
  typedef struct {
    line_addr_t line;
    node_id_t   home;
    line_t      expected;
    bit [1:0]   error_beats;
    bit [1:0]   got;
    longint     sent;
  } read_txn_t;

  typedef struct {
    line_addr_t line;
    node_id_t   home;
    bit         partial;
    bit [511:0] data;
    bit [63:0]  byte_en;
    bit [7:0]   poison;
    bit [1:0]   corrupt;  // a beat sent with one bad data parity byte
  } write_txn_t;

  typedef struct {
    txn_id_t txn_id;
    dbid_t   dbid;
    bit      beat;
    longint  not_before;
  } dat_send_t;

  read_txn_t reads[txn_id_t];
  write_txn_t writes[txn_id_t];  // awaiting CompDBIDResp
  write_txn_t writes_data[txn_id_t];  // by txn, data still to send
  int reads_per_line[line_addr_t];
  dat_send_t dat_sends[$];
  longint rsp_credit_due[$];
  longint dat_credit_due[$];
  int req_credits;
  int dat_credits;
  int port_rsp_credits;  // granted to the port and not yet used
  int port_dat_credits;
  txn_id_t next_txn;

  // traffic settings of the running phase
  int unsigned to_send;
  int unsigned read_percent;
  int unsigned issue_percent;
  int unsigned hot_lines;  // 0 for a fresh line on every request
  int unsigned error_percent;
  int unsigned partial_percent;
  int unsigned credit_delay;
  bit reads_first;  // issue a read whenever the read limit allows
  int unsigned home_read_limit;
  bit traffic_on;
  line_addr_t fresh_line;

  // statistics
  int unsigned reads_done;
  int unsigned writes_done;
  int unsigned read_beats_total;
  int unsigned read_error_beats_seen;
  int unsigned expected_write_errors;
  longint window_start;
  longint window_end;
  int unsigned window_beats;
  int unsigned ar_outstanding;
  int unsigned aw_outstanding;
  int unsigned ar_outstanding_max;
  int unsigned aw_outstanding_max;
  int unsigned b_count;
  int unsigned writes_sent;
  int unsigned req_stall_cycles;
  int unsigned read_hazard_waits;
  int unsigned write_hazard_waits;

  function automatic line_addr_t pick_line();
    bit [5:0] region;
    if (hot_lines == 0) begin
      fresh_line = fresh_line + 1;
      return fresh_line;
    end
    region = 6'h00;
    if ($urandom_range(99, 0) < error_percent) region = ($urandom_range(1, 0) == 1) ? 6'h3F : 6'h3E;
    return {region, 36'($urandom_range(hot_lines - 1, 0))};
  endfunction

  function automatic txn_id_t take_txn();
    while (reads.exists(
        next_txn
    ) || writes.exists(
        next_txn
    ) || writes_data.exists(
        next_txn
    )) begin
      next_txn = next_txn + 1;
    end
    next_txn = next_txn + 1;
    return next_txn - 1;
  endfunction

  function automatic void reset_home();
    reads.delete();
    writes.delete();
    writes_data.delete();
    reads_per_line.delete();
    dat_sends.delete();
    rsp_credit_due.delete();
    dat_credit_due.delete();
    shadow.delete();
    shadow_written.delete();
    req_credits = 0;
    dat_credits = 0;
    port_rsp_credits = 0;
    port_dat_credits = 0;
    for (int i = 0; i < RspCredits; i++) rsp_credit_due.push_back(0);
    for (int i = 0; i < DatCredits; i++) dat_credit_due.push_back(0);
    next_txn = '0;
    reads_done = 0;
    writes_done = 0;
    read_beats_total = 0;
    read_error_beats_seen = 0;
    expected_write_errors = 0;
    window_beats = 0;
    ar_outstanding = 0;
    aw_outstanding = 0;
    ar_outstanding_max = 0;
    aw_outstanding_max = 0;
    b_count = 0;
    writes_sent = 0;
    req_stall_cycles = 0;
    read_hazard_waits = 0;
    write_hazard_waits = 0;
    traffic_on = 1'b0;
  endfunction

  function automatic void apply_write(write_txn_t txn);
    line_t value;
    value = shadow_fetch(txn.line);
    if (txn.line[LineAddrWidth-1-:6] == 6'h3E && !shadow_written.exists(txn.line)) begin
      value.failed = 1'b1;
      expected_write_errors++;
    end else begin
      value.failed = 1'b0;
      for (int g = 0; g < 8; g++) begin
        if (txn.byte_en[8*g+:8] != '0)
          value.poison[g] = txn.poison[g] || (txn.corrupt[g/4] && (g % 4 == 0));
      end
      for (int i = 0; i < 64; i++) if (txn.byte_en[i]) value.data[8*i+:8] = txn.data[8*i+:8];
    end
    shadow_written[txn.line] = 1'b1;
    shadow[txn.line] = value;
  endfunction

  // HOME SIDE OF THE LINK
  always @(posedge clk) begin
    req_chan_t req_next;
    dat_chan_t dat_next;
    req_next = '0;
    dat_next = '0;

    if (!rst_n) begin
      xp_mp_req <= '0;
      xp_mp_dat <= '0;
      xp_mp_rsp_crd <= 1'b0;
      xp_mp_dat_crd <= 1'b0;
    end else begin
      if (mp_xp_req_crd) req_credits++;
      if (mp_xp_dat_crd) dat_credits++;

      // completion from the port
      if (mp_xp_rsp.valid) begin
        rsp_flit_t flit;
        bit swap;
        flit = mp_xp_rsp.flit;
        check(port_rsp_credits > 0, "RSP flit sent with a credit");
        port_rsp_credits--;
        check(flit.hdr_par == rsp_hdr_parity(flit), "RSP header parity");
        check(
            flit.opcode == RSP_COMP_DBID_RESP && flit.src_id == PortId &&
                  flit.resp_err == RESP_ERR_OK,
            $sformatf("RSP fields %p", flit));
        if (writes.exists(flit.txn_id) && writes[flit.txn_id].home == flit.tgt_id) begin
          writes_data[flit.txn_id] = writes[flit.txn_id];
          writes.delete(flit.txn_id);
          writes_done++;
          swap = ($urandom_range(1, 0) == 1);
          for (int k = 0; k < 2; k++) begin
            dat_send_t send;
            send.txn_id = flit.txn_id;
            send.dbid = flit.dbid;
            send.beat = k[0] ^ swap;
            send.not_before = cycle + longint'($urandom_range(credit_delay + 2, 0));
            dat_sends.push_back(send);
          end
          check(1'b1, "CompDBIDResp matched");
        end else begin
          check(1'b0, $sformatf("CompDBIDResp for unknown txn %0d", flit.txn_id));
        end
        rsp_credit_due.push_back(cycle + XpCreditLag + longint'($urandom_range(credit_delay, 0)));
      end

      // read data from the port
      if (mp_xp_dat.valid) begin
        dat_flit_t flit;
        flit = mp_xp_dat.flit;
        read_beats_total++;
        if (cycle >= window_start && cycle < window_end) window_beats++;
        check(port_dat_credits > 0, "DAT flit sent with a credit");
        port_dat_credits--;
        check(flit.hdr_par == dat_hdr_parity(flit), "DAT header parity");
        check(flit.data_par == data_byte_parity(flit.data), "DAT data parity");
        check(flit.opcode == DAT_COMP_DATA && flit.src_id == PortId, $sformatf(
              "DAT opcode %0d", flit.opcode));
        if (reads.exists(
                flit.txn_id
            ) && reads[flit.txn_id].home == flit.tgt_id &&
                !reads[flit.txn_id].got[flit.data_id]) begin
          read_txn_t txn;
          bit beat_error;
          txn = reads[flit.txn_id];
          beat_error = txn.error_beats[flit.data_id];
          if (beat_error) begin
            read_error_beats_seen++;
            check(flit.resp_err == RESP_ERR_DERR && flit.poison == 4'hF, $sformatf(
                  "line %h beat %0d: want DERR and poison, got %0d %h",
                  txn.line,
                  flit.data_id,
                  flit.resp_err,
                  flit.poison
                  ));
          end else begin
            check(flit.resp_err == RESP_ERR_OK, $sformatf(
                  "line %h beat %0d: resp_err %0d", txn.line, flit.data_id, flit.resp_err));
            check(flit.data == txn.expected.data[256*flit.data_id+:256], $sformatf(
                  "line %h beat %0d data", txn.line, flit.data_id));
            check(flit.poison == txn.expected.poison[4*flit.data_id+:4], $sformatf(
                  "line %h beat %0d poison %h want %h",
                  txn.line,
                  flit.data_id,
                  flit.poison,
                  txn.expected.poison[4*flit.data_id+:4]
                  ));
          end
          txn.got[flit.data_id] = 1'b1;
          reads[flit.txn_id] = txn;
          if (txn.got == 2'b11) begin
            reads.delete(flit.txn_id);
            reads_per_line[txn.line]--;
            reads_done++;
          end
        end else begin
          check(1'b0, $sformatf("CompData for unknown txn %0d", flit.txn_id));
        end
        dat_credit_due.push_back(cycle + XpCreditLag + longint'($urandom_range(credit_delay, 0)));
      end

      // credits back to the port, one pulse per cycle at most
      xp_mp_rsp_crd <= 1'b0;
      if (rsp_credit_due.size() > 0 && rsp_credit_due[0] <= cycle) begin
        void'(rsp_credit_due.pop_front());
        xp_mp_rsp_crd <= 1'b1;
        port_rsp_credits++;
      end
      xp_mp_dat_crd <= 1'b0;
      if (dat_credit_due.size() > 0 && dat_credit_due[0] <= cycle) begin
        void'(dat_credit_due.pop_front());
        xp_mp_dat_crd <= 1'b1;
        port_dat_credits++;
      end

      // write data
      if (dat_credits > 0) begin
        for (int i = 0; i < dat_sends.size(); i++) begin
          if (dat_sends[i].not_before <= cycle) begin
            dat_send_t  send;
            write_txn_t txn;
            dat_flit_t  flit;
            send = dat_sends[i];
            txn = writes_data[send.txn_id];
            flit = '0;
            flit.tgt_id = PortId;
            flit.src_id = txn.home;
            flit.txn_id = send.dbid;
            flit.opcode = DAT_NON_COPY_BACK_WR_DATA;
            flit.data_id = send.beat;
            flit.byte_en = txn.byte_en[32*send.beat+:32];
            flit.poison = txn.poison[4*send.beat+:4];
            flit.data = txn.data[256*send.beat+:256];
            flit.data_par = data_byte_parity(flit.data);
            if (txn.corrupt[send.beat]) flit.data_par[0] = !flit.data_par[0];
            flit.hdr_par   = dat_hdr_parity(flit);
            dat_next.valid = 1'b1;
            dat_next.flit  = flit;
            dat_credits--;
            dat_sends.delete(i);
            // the second beat out retires the write
            begin
              bit other_pending;
              other_pending = 1'b0;
              foreach (dat_sends[j]) if (dat_sends[j].txn_id == send.txn_id) other_pending = 1'b1;
              if (!other_pending) writes_data.delete(send.txn_id);
            end
            break;
          end
        end
      end

      // requests
      if (traffic_on && to_send > 0 && $urandom_range(99, 0) < issue_percent) begin
        bit want_read;
        bit can_read;
        bit can_write;
        line_addr_t line;
        can_read  = reads.size() < home_read_limit;
        can_write = writes.size() < HomeWriteLimit;
        if (reads_first) want_read = can_read;
        else want_read = $urandom_range(99, 0) < read_percent;
        line = pick_line();
        for (
            int attempt = 0;
            attempt < 4 && !want_read && reads_per_line.exists(line) && reads_per_line[line] > 0;
            attempt++
        ) begin
          line = pick_line();
        end
        if (!want_read && reads_per_line.exists(line) && reads_per_line[line] > 0) want_read = 1'b1;
        if (req_credits == 0) begin
          if (cycle >= window_start && cycle < window_end) req_stall_cycles++;
        end else if (want_read ? can_read : can_write) begin
          req_flit_t flit;
          txn_id_t   txn_id;
          node_id_t  home;
          home = ($urandom_range(1, 0) == 1) ? HomeA : HomeB;
          txn_id = take_txn();
          flit = '0;
          flit.qos = 4'($urandom_range(15, 0));
          flit.tgt_id = PortId;
          flit.src_id = home;
          flit.txn_id = txn_id;
          flit.addr = {line, 6'($urandom_range(63, 0))};
          flit.size = 3'd6;
          if (want_read) begin
            read_txn_t txn;
            flit.opcode = REQ_READ_NO_SNP;
            txn.line = line;
            txn.home = home;
            txn.expected = shadow_fetch(line);
            txn.error_beats = expected_error_beats(line, txn.expected);
            txn.got = 2'b00;
            txn.sent = cycle;
            reads[txn_id] = txn;
            if (!reads_per_line.exists(line)) reads_per_line[line] = 0;
            reads_per_line[line]++;
          end else begin
            write_txn_t txn;
            txn.line = line;
            txn.home = home;
            txn.partial = $urandom_range(99, 0) < partial_percent;
            flit.opcode = txn.partial ? REQ_WRITE_NO_SNP_PTL : REQ_WRITE_NO_SNP_FULL;
            for (int i = 0; i < 16; i++) txn.data[32*i+:32] = $urandom();
            txn.byte_en = '1;
            if (txn.partial) txn.byte_en = {$urandom(), $urandom()};
            for (int g = 0; g < 8; g++) txn.poison[g] = ($urandom_range(99, 0) < 10);
            txn.corrupt[0] = ($urandom_range(99, 0) < 5);
            txn.corrupt[1] = ($urandom_range(99, 0) < 5);
            writes[txn_id] = txn;
            writes_sent++;
            apply_write(txn);
          end
          flit.hdr_par   = req_hdr_parity(flit);
          req_next.valid = 1'b1;
          req_next.flit  = flit;
          req_credits--;
          to_send--;
        end
      end

      xp_mp_req <= req_next;
      xp_mp_dat <= dat_next;
    end
  end

  // AXI MONITOR
  // The hazard counts only show that the traffic reached the ordering logic.
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.dec_rd_alloc && dut.wr_dec_wait_valid) read_hazard_waits++;
      if (dut.dec_wr_alloc && dut.wr_dec_wait_valid) write_hazard_waits++;
      if (arvalid && arready) ar_outstanding++;
      if (rvalid && rready && r.last) ar_outstanding--;
      if (awvalid && awready) aw_outstanding++;
      if (bvalid && bready) begin
        aw_outstanding--;
        b_count++;
      end
      if (ar_outstanding > ar_outstanding_max) ar_outstanding_max = ar_outstanding;
      if (aw_outstanding > aw_outstanding_max) aw_outstanding_max = aw_outstanding;
    end
  end

  // RESPONSE READY AROUND RESET
  // The port's flops are unknown until the first edge with rst_n low.
  logic reset_seen_q = 1'b0;
  logic noc_ready_seen_q = 1'b0;

  always @(posedge clk) begin
    if (reset_seen_q) begin
      if (!rst_n || !noc_ready) check(!rready && !bready, "RREADY and BREADY low before noc_ready");
      else if (noc_ready_seen_q) check(rready && bready, "RREADY and BREADY high after noc_ready");
    end
    if (!rst_n) reset_seen_q <= 1'b1;
    noc_ready_seen_q <= rst_n && noc_ready;
  end

  // CONFIGURATION ACCESS
  task automatic cfg_access(input bit write, input logic [11:0] byte_offset,
                            input logic [31:0] wdata, output logic [31:0] rdata);
    int waited;
    @(posedge clk);
    xp_mp_cfg.valid  <= 1'b1;
    xp_mp_cfg.write  <= write;
    xp_mp_cfg.offset <= byte_offset[11:2];
    xp_mp_cfg.strb   <= 4'hF;
    xp_mp_cfg.wdata  <= wdata;
    @(posedge clk);
    xp_mp_cfg.valid <= 1'b0;
    waited = 0;
    while (!mp_xp_cfg.valid && waited < 20) begin
      @(posedge clk);
      waited++;
    end
    check(mp_xp_cfg.valid && !mp_xp_cfg.err, $sformatf("config answer at %h", byte_offset));
    rdata = mp_xp_cfg.rdata;
  endtask

  // PHASES
  task automatic start_phase(string name);
    $display("phase %s", name);
    rst_n <= 1'b0;
    noc_ready <= 1'b0;
    xp_mp_cfg <= '0;
    repeat (3) @(posedge clk);
    reset_home();
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    noc_ready <= 1'b1;
    @(posedge clk);
  endtask

  task automatic run_until_idle(int unsigned limit, string name);
    longint start;
    start = cycle;
    traffic_on = 1'b1;
    while ((to_send > 0 || reads.size() > 0 || writes.size() > 0 || writes_data.size() > 0 ||
            b_count != writes_sent) && (cycle - start) < limit) begin
      @(posedge clk);
    end
    traffic_on = 1'b0;
    check(
        to_send == 0 && reads.size() == 0 && writes.size() == 0 && writes_data.size() == 0 &&
              b_count == writes_sent,
        $sformatf(
        "%s finished within %0d cycles (left: %0d to send, %0d reads, %0d writes)",
        name,
        limit,
        to_send,
        reads.size(),
        writes.size() + writes_data.size()
        ));
    repeat (20) @(posedge clk);
  endtask

  task automatic check_counters(string name);
    logic [31:0] value;
    cfg_access(1'b0, 12'h100, '0, value);
    check(value == 0, $sformatf("%s: read slots idle, got %0d", name, value));
    cfg_access(1'b0, 12'h10C, '0, value);
    check(value == 0, $sformatf("%s: writes on AXI idle, got %0d", name, value));
    cfg_access(1'b0, 12'h110, '0, value);
    check(value == mem_read_error_beats, $sformatf(
          "%s: read errors %0d, memory gave %0d", name, value, mem_read_error_beats));
    check(read_error_beats_seen == mem_read_error_beats, $sformatf(
          "%s: DERR beats %0d, memory gave %0d", name, read_error_beats_seen, mem_read_error_beats
          ));
    cfg_access(1'b0, 12'h114, '0, value);
    check(value == expected_write_errors && mem_write_errors == expected_write_errors, $sformatf(
          "%s: write errors %0d, memory %0d, model %0d",
          name,
          value,
          mem_write_errors,
          expected_write_errors
          ));
    if (expected_write_errors > 0) check(mp_misc_irq.recovery, "write error raises recovery");
    if (mem_read_error_beats > 0) check(mp_misc_irq.fault, "read error raises fault");
    check(!mp_misc_irq.critical, "no uncontainable error");
    cfg_access(1'b1, 12'h110, '0, value);
    cfg_access(1'b0, 12'h110, '0, value);
    check(value == 0, "read error count clears on write");
  endtask

  initial begin
    int unsigned seed;
    real throughput;
    real read_only_throughput;
    logic [31:0] value;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    xp_mp_cfg = '0;
    fresh_line = '0;
    window_start = 0;
    window_end = 0;
    reset_home();

    // random traffic on a few hot lines, errors, backpressure, reordering
    start_phase("random");
    mem_latency = 20;
    mem_jitter = 100;
    mem_ready_percent = 70;
    mem_reorder = 1'b1;
    to_send = 4000;
    read_percent = 55;
    issue_percent = 60;
    hot_lines = 12;
    error_percent = 8;
    partial_percent = 50;
    credit_delay = 6;
    reads_first = 1'b0;
    home_read_limit = 64;
    run_until_idle(200000, "random");
    check_counters("random");
    $display("random: %0d reads, %0d writes, %0d DERR beats, %0d failed writes", reads_done,
             writes_done, read_error_beats_seen, expected_write_errors);
    $display("random: %0d reads and %0d writes waited on an earlier write", read_hazard_waits,
             write_hazard_waits);
    check(read_hazard_waits > 100 && write_hazard_waits > 100, "hazards exercised");

    // same with a wider line set and no backpressure on READY
    start_phase("spread");
    mem_latency = 60;
    mem_jitter = 60;
    mem_ready_percent = 100;
    mem_reorder = 1'b1;
    to_send = 3000;
    read_percent = 50;
    issue_percent = 90;
    hot_lines = 200;
    error_percent = 4;
    partial_percent = 30;
    credit_delay = 2;
    run_until_idle(200000, "spread");
    check_counters("spread");

    // read bandwidth against a 100-cycle memory, R beats back to back and DAT
    // credits returned as an XP returns them
    start_phase("read bandwidth");
    mem_latency = 100;
    mem_jitter = 0;
    mem_ready_percent = 100;
    mem_reorder = 1'b0;
    to_send = 3000;
    read_percent = 100;
    issue_percent = 100;
    hot_lines = 0;
    error_percent = 0;
    credit_delay = 0;
    reads_first = 1'b1;
    home_read_limit = 96;
    window_start = cycle + 1000;
    window_end = cycle + 5000;
    run_until_idle(100000, "read bandwidth");
    read_only_throughput = real'(window_beats) / 2.0 / real'(window_end - window_start);
    $display(
        "read bandwidth: %0.3f lines/cycle (%0d beats in %0d cycles), %0d reads on AXI at most",
        read_only_throughput, window_beats, window_end - window_start, ar_outstanding_max);
    check(window_beats >= window_end - window_start, $sformatf(
          "read throughput %0.3f below 0.5 lines/cycle", read_only_throughput));
    check(ar_outstanding_max == ReadSlots, $sformatf(
          "reads on AXI peaked at %0d", ar_outstanding_max));

    // writes streaming beside the same reads
    start_phase("mixed bandwidth");
    mem_latency = 100;
    mem_jitter = 0;
    mem_ready_percent = 100;
    mem_reorder = 1'b0;
    to_send = 6000;
    issue_percent = 100;
    hot_lines = 0;
    error_percent = 0;
    partial_percent = 20;
    credit_delay = 0;
    reads_first = 1'b1;
    home_read_limit = 64;
    window_start = cycle + 1000;
    window_end = cycle + 5000;
    run_until_idle(100000, "mixed bandwidth");
    throughput = real'(window_beats) / 2.0 / real'(window_end - window_start);
    $display("mixed bandwidth: reads %0.3f lines/cycle, %0d writes on AXI at most, %0d writes",
             throughput, aw_outstanding_max, writes_done);
    check(throughput >= 0.95 * read_only_throughput, $sformatf(
          "reads slowed by writes: %0.3f against %0.3f", throughput, read_only_throughput));
    check(aw_outstanding_max == WriteSlots, $sformatf(
          "writes on AXI peaked at %0d", aw_outstanding_max));
    check(req_stall_cycles == 0, $sformatf("REQ credits withheld for %0d cycles", req_stall_cycles
          ));

    // reset in mid-traffic, then a short random run
    start_phase("reset under traffic");
    mem_latency = 30;
    mem_jitter = 30;
    mem_ready_percent = 80;
    mem_reorder = 1'b1;
    to_send = 100000;
    read_percent = 50;
    issue_percent = 80;
    hot_lines = 16;
    error_percent = 0;
    partial_percent = 50;
    credit_delay = 3;
    reads_first = 1'b0;
    traffic_on = 1'b1;
    repeat (700) @(posedge clk);
    traffic_on = 1'b0;
    start_phase("after reset");
    check(!awvalid && !arvalid && !wvalid && !mp_xp_dat.valid && !mp_xp_rsp.valid,
          "quiet after reset");
    cfg_access(1'b0, 12'h100, '0, value);
    check(value == 0, "no read slot held after reset");
    to_send = 1000;
    run_until_idle(100000, "after reset");
    check_counters("after reset");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "memory port test failed");
    $finish;
  end

  // WATCHDOG
  initial begin
    #(2 * 1000000);
    $display("watchdog: no finish after 1000000 cycles");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
