class lse_axi_burst;
  axi_ax_t ax;
  longint unsigned accepted;
  longint unsigned due;
  int unsigned beat;
  logic [1:0] resp;
endclass

class lse_axi_mem_model;
  virtual lse_axi_if vif;
  lse_ref_model ref_model;
  lse_rng rng;
  string name;

  // KNOBS
  int unsigned latency = 100;
  int unsigned jitter = 16;
  int unsigned ready_pct = 100;  // chance that each READY output is high in a cycle
  int unsigned read_err_pct = 0;
  int unsigned poison_pct = 0;
  bit reorder = 1;
  bit active = 1;  // low while the fabric is in reset
  bit line_role = 1;  // memory port rules: one line per transfer, slot index as ID
  int unsigned read_slots = 64;
  int unsigned write_slots = 32;

  // STORAGE
  dv_data_t mem[dv_line_t];
  dv_poison_t mem_poison[dv_line_t];
  bit failed[dv_line_t];
  logic [1:0] inject_rresp[dv_line_t];
  dv_poison_t inject_ruser[dv_line_t];
  logic [1:0] inject_bresp[dv_line_t];

  // IN FLIGHT
  lse_axi_burst reads[$];
  lse_axi_burst aw_wait[$];
  axi_w_t w_beats[$];
  lse_axi_burst b_wait[$];
  lse_axi_burst r_cur;
  lse_axi_burst b_cur;
  bit read_id_busy[int unsigned];
  bit write_id_busy[int unsigned];

  // HANDSHAKE STATE
  bit awready_q, wready_q, arready_q;
  bit rvalid_q, bvalid_q;
  bit aw_pending, w_pending, ar_pending;
  axi_ax_t aw_last, ar_last;
  axi_w_t w_last;

  // STATISTICS
  int unsigned reads_done = 0;
  int unsigned writes_done = 0;
  int unsigned max_reads = 0;
  int unsigned max_writes = 0;
  int unsigned reordered = 0;
  int unsigned errors_sent = 0;
  int unsigned early_requests = 0;

  function new(string name, virtual lse_axi_if vif, lse_ref_model ref_model, longint unsigned seed);
    this.name = name;
    this.vif = vif;
    this.ref_model = ref_model;
    rng = new(seed * 977 + 64'(name.len()) * 31 + 5);
    reset();
  endfunction

  function void reset();
    reads.delete();
    aw_wait.delete();
    w_beats.delete();
    b_wait.delete();
    r_cur = null;
    b_cur = null;
    read_id_busy.delete();
    write_id_busy.delete();
    awready_q  = 0;
    wready_q   = 0;
    arready_q  = 0;
    rvalid_q   = 0;
    bvalid_q   = 0;
    aw_pending = 0;
    w_pending  = 0;
    ar_pending = 0;
  endfunction

  function bit in_flight();
    return reads.size() != 0 || aw_wait.size() != 0 || b_wait.size() != 0 || r_cur != null ||
        b_cur != null;
  endfunction

  // ERROR INJECTION
  function void inject_read_error(dv_line_t line, logic [1:0] resp);
    inject_rresp[line] = resp;
  endfunction

  function void inject_read_poison(dv_line_t line, dv_poison_t poison);
    inject_ruser[line] = poison;
  endfunction

  function void inject_write_error(dv_line_t line, logic [1:0] resp);
    inject_bresp[line] = resp;
  endfunction

  function dv_data_t read_line(dv_line_t line);
    return mem.exists(line) ? mem[line] : dv_initial_line(line);
  endfunction

  // AXI CHECKS
  function void check_ax(axi_ax_t ax, bit is_write);
    string kind = is_write ? "AW" : "AR";
    if (!line_role) return;
    lse_report::check(
        ax.len == 8'd1 && ax.size == 3'd5 && ax.burst == AxiBurstIncr, $sformatf(
        "%s %s: len %0d size %0d burst %0d, not one line", name, kind, ax.len, ax.size, ax.burst));
    lse_report::check(ax.addr[5:0] == 0, $sformatf(
                      "%s %s: address %0h not line aligned", name, kind, ax.addr));
    lse_report::check(ax.id < (is_write ? write_slots : read_slots), $sformatf(
                      "%s %s: ID %0d past the slot count", name, kind, ax.id));
    if (is_write)
      lse_report::check(!write_id_busy.exists(ax.id), $sformatf(
                        "%s AW: ID %0d reused while in flight", name, ax.id));
    else
      lse_report::check(!read_id_busy.exists(ax.id), $sformatf(
                        "%s AR: ID %0d reused while in flight", name, ax.id));
  endfunction

  function int unsigned beats_needed(lse_axi_burst burst);
    return int'(burst.ax.len) + 1;
  endfunction

  function pa_t beat_addr(axi_ax_t ax, int unsigned beat);
    pa_t step = pa_t'(1) << ax.size;
    if (ax.burst == AxiBurstFixed) return ax.addr;
    return ((ax.addr >> ax.size) << ax.size) + step * beat;
  endfunction

  // WRITES
  function void complete_write(lse_axi_burst burst);
    dv_line_t   line = pa_to_line(burst.ax.addr);
    dv_data_t   value = read_line(line);
    dv_data_t   written = '0;
    dv_mask_t   mask = '0;
    dv_poison_t poison = mem_poison.exists(line) ? mem_poison[line] : '0;
    for (int unsigned beat = 0; beat < beats_needed(burst); beat++) begin
      axi_w_t w = w_beats.pop_front();
      pa_t addr = beat_addr(burst.ax, beat);
      int unsigned half = addr[5];
      lse_report::check(
          w.last == (beat == beats_needed(burst) - 1), $sformatf(
          "%s W: WLAST %0b on beat %0d of %0d", name, w.last, beat, beats_needed(burst)));
      for (int b = 0; b < 32; b++) begin
        if (!w.strb[b]) continue;
        written[256*half+8*b+:8] = w.data[8*b+:8];
        mask[32*half+b] = 1;
      end
      for (int g = 0; g < 4; g++) begin
        if (&w.strb[8*g+:8]) poison[4*half+g] = w.user[g];
        else if (w.user[g] && w.strb[8*g+:8] != 0) poison[4*half+g] = 1;
      end
    end
    burst.resp = AxiRespOkay;
    if (inject_bresp.exists(line)) begin
      burst.resp = inject_bresp[line];
      inject_bresp.delete(line);
    end
    if (burst.resp == AxiRespOkay) begin
      if (ref_model != null) ref_model.note_mem_write(line, written, mask, poison);
      mem[line] = merge_bytes(value, written, mask);
      mem_poison[line] = poison;
      failed.delete(line);
    end else begin
      // the contract: later reads of this line fail until it is written again
      failed[line] = 1;
      errors_sent++;
      if (ref_model != null) ref_model.note_mem_write_failed(line);
    end
    burst.due = dv_cycle + latency / 4 + rng.below(jitter + 1);
    b_wait.push_back(burst);
    writes_done++;
    lse_dv_cov::sample_mem(1, burst.resp, 0);
  endfunction

  // RESPONSE CHOICE
  // Only the oldest response of each ID may go, and any of those that are due.
  function lse_axi_burst pick(ref lse_axi_burst waiting[$]);
    int eligible[$];
    int choice;
    for (int i = 0; i < waiting.size(); i++) begin
      bit older_same_id = 0;
      if (waiting[i].due > dv_cycle) continue;
      for (int j = 0; j < i; j++) if (waiting[j].ax.id == waiting[i].ax.id) older_same_id = 1;
      if (!older_same_id) eligible.push_back(i);
    end
    if (eligible.size() == 0) return null;
    choice = reorder ? eligible[rng.below(eligible.size())] : eligible[0];
    if (choice != 0) reordered++;
    pick = waiting[choice];
    waiting.delete(choice);
  endfunction

  function axi_r_t read_beat(lse_axi_burst burst);
    axi_r_t r = '0;
    pa_t addr = beat_addr(burst.ax, burst.beat);
    dv_line_t line = pa_to_line(addr);
    int unsigned half = addr[5];
    dv_data_t value = read_line(line);
    dv_poison_t poison = mem_poison.exists(line) ? mem_poison[line] : '0;
    r.id   = burst.ax.id;
    r.data = value[256*half+:256];
    r.user = poison[4*half+:4];
    r.resp = AxiRespOkay;
    r.last = burst.beat == beats_needed(burst) - 1;
    if (failed.exists(line)) r.resp = AxiRespSlvErr;
    if (burst.beat == 0 && inject_rresp.exists(line)) burst.resp = inject_rresp[line];
    if (burst.beat == 0 && inject_ruser.exists(line))
      mem_poison[line] = poison | inject_ruser[line];
    if (burst.beat == 0 && rng.chance(read_err_pct)) burst.resp = AxiRespSlvErr;
    if (burst.resp != AxiRespOkay) r.resp = burst.resp;
    if (inject_ruser.exists(line)) r.user |= inject_ruser[line][4*half+:4];
    if (rng.chance(poison_pct)) r.user |= 4'(1 << rng.below(4));
    if (r.last) begin
      inject_rresp.delete(line);
      inject_ruser.delete(line);
    end
    if (ref_model != null) begin
      if (r.resp != AxiRespOkay) begin
        ref_model.note_mem_poison(line, dv_poison_t'(4'hf) << (4 * half));
        ref_model.note_mem_read_error(line);
      end
      if (r.user != 0) ref_model.note_mem_poison(line, dv_poison_t'(r.user) << (4 * half));
    end
    if (r.resp != AxiRespOkay) errors_sent++;
    lse_dv_cov::sample_mem(0, r.resp, r.user != 0);
    return r;
  endfunction

  // CYCLE
  task automatic run();
    drive_idle();
    forever begin
      @(posedge vif.clk);
      tick();
    end
  endtask

  function void tick();
    bit aw_fire = vif.awvalid === 1'b1 && awready_q;
    bit w_fire = vif.wvalid === 1'b1 && wready_q;
    bit ar_fire = vif.arvalid === 1'b1 && arready_q;
    bit r_fire = rvalid_q && vif.rready === 1'b1;
    bit b_fire = bvalid_q && vif.bready === 1'b1;
    bit r_hold = rvalid_q && !r_fire;

    if (!active) begin
      reset();
      drive_idle();
      return;
    end

    // VALID HELD UNTIL READY
    if (aw_pending)
      lse_report::check(vif.awvalid === 1'b1 && vif.aw == aw_last, $sformatf(
                        "%s: AWVALID or AW changed before AWREADY", name));
    if (w_pending)
      lse_report::check(vif.wvalid === 1'b1 && vif.w == w_last, $sformatf(
                        "%s: WVALID or W changed before WREADY", name));
    if (ar_pending)
      lse_report::check(vif.arvalid === 1'b1 && vif.ar == ar_last, $sformatf(
                        "%s: ARVALID or AR changed before ARREADY", name));
    aw_pending = vif.awvalid === 1'b1 && !aw_fire;
    w_pending = vif.wvalid === 1'b1 && !w_fire;
    ar_pending = vif.arvalid === 1'b1 && !ar_fire;
    aw_last = vif.aw;
    w_last = vif.w;
    ar_last = vif.ar;

    // REQUESTS
    if (ar_fire) begin
      lse_axi_burst burst = new();
      check_ax(vif.ar, 0);
      burst.ax = vif.ar;
      burst.accepted = dv_cycle;
      burst.due = dv_cycle + latency + rng.below(jitter + 1);
      burst.resp = AxiRespOkay;
      reads.push_back(burst);
      read_id_busy[vif.ar.id] = 1;
      if (reads.size() > max_reads) max_reads = reads.size();
    end
    if (aw_fire) begin
      lse_axi_burst burst = new();
      check_ax(vif.aw, 1);
      burst.ax = vif.aw;
      burst.accepted = dv_cycle;
      aw_wait.push_back(burst);
      write_id_busy[vif.aw.id] = 1;
      if (write_id_busy.size() > max_writes) max_writes = write_id_busy.size();
    end
    if (w_fire) w_beats.push_back(vif.w);
    while (aw_wait.size() != 0 && w_beats.size() >= beats_needed(
        aw_wait[0]
    ))
    complete_write(aw_wait.pop_front());

    // RESPONSES
    if (r_fire) begin
      r_cur.beat++;
      if (r_cur.beat == beats_needed(r_cur)) begin
        read_id_busy.delete(r_cur.ax.id);
        reads_done++;
        r_cur = null;
      end
    end
    if (b_fire) begin
      write_id_busy.delete(b_cur.ax.id);
      b_cur = null;
    end
    if (r_cur == null) r_cur = pick(reads);
    if (b_cur == null) b_cur = pick(b_wait);

    rvalid_q = r_cur != null;
    bvalid_q = b_cur != null;
    if (rvalid_q && !r_hold) vif.r <= read_beat(r_cur);
    if (bvalid_q) begin
      axi_b_t b = '0;
      b.id   = b_cur.ax.id;
      b.resp = b_cur.resp;
      vif.b <= b;
    end
    vif.rvalid <= rvalid_q;
    vif.bvalid <= bvalid_q;

    // READY
    awready_q = rng.chance(ready_pct);
    wready_q  = rng.chance(ready_pct);
    arready_q = rng.chance(ready_pct);
    vif.awready <= awready_q;
    vif.wready  <= wready_q;
    vif.arready <= arready_q;
  endfunction

  function void drive_idle();
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.arready <= 1'b0;
    vif.rvalid <= 1'b0;
    vif.bvalid <= 1'b0;
    vif.r <= '0;
    vif.b <= '0;
  endfunction
endclass
