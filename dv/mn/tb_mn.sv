// Unit testbench of the misc node.
module tb_mn;
  import lse_pkg::*;

  localparam build_e Build = BUILD_SMALL;
  localparam int unsigned Clusters = 4;
  localparam int unsigned Xps = 4;
  localparam int unsigned IrqSources = 12;
  localparam node_id_t MiscId = misc_node_id(Build);
  localparam node_id_t BridgeId = io_bridge_node_id(Build, 0);
  localparam int unsigned CycleLimit = 400000;
  localparam int unsigned ReqCredits = 4;
  localparam int unsigned RspCredits = 2;
  localparam int unsigned DatCredits = 2;
  localparam int unsigned EgressCredits = 4;
  localparam logic [2:0] DvmSync = 3'b100;

  function automatic logic [15:0][6:0] cluster_ids();
    logic [15:0][6:0] ids = '0;
    for (int unsigned i = 0; i < Clusters; i++) ids[i] = cluster_node_id(Build, i);
    return ids;
  endfunction

  localparam logic [15:0][6:0] ClusterIds = cluster_ids();

  // DUT SIGNALS
  logic clk;
  logic rst_n;
  logic noc_ready;
  req_chan_t mn_xp_req;
  logic xp_mn_req_crd;
  req_chan_t xp_mn_req;
  logic mn_xp_req_crd;
  rsp_chan_t mn_xp_rsp;
  logic xp_mn_rsp_crd;
  rsp_chan_t xp_mn_rsp;
  logic mn_xp_rsp_crd;
  snp_chan_t mn_xp_snp;
  logic xp_mn_snp_crd;
  snp_chan_t xp_mn_snp;
  logic mn_xp_snp_crd;
  dat_chan_t mn_xp_dat;
  logic xp_mn_dat_crd;
  dat_chan_t xp_mn_dat;
  logic mn_xp_dat_crd;
  cfg_req_t xp_mn_cfg;
  cfg_rsp_t mn_xp_cfg;
  ras_irq_t mn_misc_irq;
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrWidth-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  cfg_flit_t mn_mesh_cfg;
  cfg_flit_t mesh_mn_cfg;
  ras_irq_t [IrqSources-1:0] node_mn_irq;
  ras_irq_t [IrqSources-1:0] tb_irq;
  logic [Clusters-1:0] in_domain;
  logic irq_fault;
  logic irq_recovery;
  logic irq_critical;

  always_comb begin
    node_mn_irq = tb_irq;
    node_mn_irq[0] = mn_misc_irq;
  end

  lse_misc_node #(
      .NodeId(MiscId),
      .Clusters(Clusters),
      .ClusterIds(ClusterIds),
      .Xps(Xps),
      .IrqSources(IrqSources)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .noc_ready(noc_ready),
      .mn_xp_req(mn_xp_req),
      .xp_mn_req_crd(xp_mn_req_crd),
      .xp_mn_req(xp_mn_req),
      .mn_xp_req_crd(mn_xp_req_crd),
      .mn_xp_rsp(mn_xp_rsp),
      .xp_mn_rsp_crd(xp_mn_rsp_crd),
      .xp_mn_rsp(xp_mn_rsp),
      .mn_xp_rsp_crd(mn_xp_rsp_crd),
      .mn_xp_snp(mn_xp_snp),
      .xp_mn_snp_crd(xp_mn_snp_crd),
      .xp_mn_snp(xp_mn_snp),
      .mn_xp_snp_crd(mn_xp_snp_crd),
      .mn_xp_dat(mn_xp_dat),
      .xp_mn_dat_crd(xp_mn_dat_crd),
      .xp_mn_dat(xp_mn_dat),
      .mn_xp_dat_crd(mn_xp_dat_crd),
      .xp_mn_cfg(xp_mn_cfg),
      .mn_xp_cfg(mn_xp_cfg),
      .mn_misc_irq(mn_misc_irq),
      .apb_mn_psel(psel),
      .apb_mn_penable(penable),
      .apb_mn_pwrite(pwrite),
      .apb_mn_paddr(paddr),
      .apb_mn_pwdata(pwdata),
      .apb_mn_pstrb(pstrb),
      .apb_mn_pprot(3'b000),
      .mn_apb_prdata(prdata),
      .mn_apb_pready(pready),
      .mn_apb_pslverr(pslverr),
      .mn_mesh_cfg(mn_mesh_cfg),
      .mesh_mn_cfg(mesh_mn_cfg),
      .node_mn_irq(node_mn_irq),
      .cp_mn_in_domain(in_domain),
      .mn_irq_fault(irq_fault),
      .mn_irq_recovery(irq_recovery),
      .mn_irq_critical(irq_critical)
  );

  // RESULTS
  int unsigned passed = 0;
  int unsigned failed = 0;
  longint unsigned cycle = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  task automatic finish();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "misc node testbench failed");
    $finish;
  endtask

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (CycleLimit) @(posedge clk);
    check(1'b0, "watchdog expired");
    finish();
  end

  // ---------------------------------------------------------------------------
  // RING MODEL
  // Pages in ring_pages answer from a register store. Page RingErrPage answers
  // with an error. Any other page comes back unchanged.
  // ---------------------------------------------------------------------------
  localparam logic [7:0] RingErrPage = 8'h45;
  bit ring_pages[logic [7:0]];
  logic [31:0] ring_store[logic [17:0]];
  int unsigned ring_outstanding = 0;

  initial begin
    mesh_mn_cfg = '0;
    forever begin
      cfg_flit_t flit;
      @(negedge clk);
      if (mn_mesh_cfg.valid) begin
        flit = mn_mesh_cfg;
        repeat ($urandom_range(1, 12)) @(negedge clk);
        if (flit.page == RingErrPage) begin
          flit.is_rsp = 1'b1;
          flit.err = 1'b1;
          flit.data = 32'h0;
        end else if (ring_pages.exists(flit.page)) begin
          logic [17:0] key;
          logic [31:0] old;
          key = {flit.page, flit.offset};
          old = ring_store.exists(key) ? ring_store[key] : 32'h0;
          if (flit.write) begin
            for (int b = 0; b < 4; b++) if (flit.strb[b]) old[8*b+:8] = flit.data[8*b+:8];
            ring_store[key] = old;
            flit.data = 32'h0;
          end else begin
            flit.data = old;
          end
          flit.is_rsp = 1'b1;
        end
        mesh_mn_cfg = flit;
        @(negedge clk);
        mesh_mn_cfg = '0;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (mn_mesh_cfg.valid) begin
        check(ring_outstanding == 0, "second ring access while one is in flight");
        ring_outstanding = ring_outstanding + 1;
      end
      if (mesh_mn_cfg.valid && ring_outstanding != 0) ring_outstanding = ring_outstanding - 1;
    end
  end

  // ---------------------------------------------------------------------------
  // APB MASTER
  // Inputs change and outputs are sampled at the falling edge.
  // ---------------------------------------------------------------------------
  task automatic apb_access(input bit write, input logic [7:0] page, input logic [11:0] offset,
                            input logic [31:0] wdata, input logic [3:0] strb,
                            output logic [31:0] rdata, output bit err,
                            output int unsigned wait_cycles);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = {page, offset};
    pwdata = wdata;
    pstrb = write ? strb : 4'b0000;
    @(negedge clk);
    penable = 1'b1;
    wait_cycles = 0;
    forever begin
      @(negedge clk);
      if (pready) break;
      check(!pslverr, "PSLVERR without PREADY");
      wait_cycles++;
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    check(!pready, "PREADY held past the access");
  endtask

  task automatic apb_read(input logic [7:0] page, input logic [11:0] offset,
                          output logic [31:0] rdata, output bit err);
    int unsigned wait_cycles;
    apb_access(1'b0, page, offset, 32'h0, 4'h0, rdata, err, wait_cycles);
  endtask

  task automatic apb_write(input logic [7:0] page, input logic [11:0] offset,
                           input logic [31:0] wdata, input logic [3:0] strb, output bit err);
    logic [31:0] rdata;
    int unsigned wait_cycles;
    apb_access(1'b1, page, offset, wdata, strb, rdata, err, wait_cycles);
  endtask

  // own device page, reached directly as the crosspoint would
  task automatic dev_read(input logic [11:0] offset, output logic [31:0] rdata, output bit err);
    @(negedge clk);
    xp_mn_cfg = '0;
    xp_mn_cfg.valid = 1'b1;
    xp_mn_cfg.offset = offset[11:2];
    @(negedge clk);
    xp_mn_cfg = '0;
    for (int i = 0; i < 20; i++) begin
      if (mn_xp_cfg.valid) break;
      @(negedge clk);
    end
    check(mn_xp_cfg.valid, "device page answered");
    rdata = mn_xp_cfg.rdata;
    err   = mn_xp_cfg.err;
  endtask

  // ---------------------------------------------------------------------------
  // CROSSPOINT SIDE
  // ---------------------------------------------------------------------------
  req_flit_t req_queue[$];
  rsp_flit_t rsp_queue[$];
  dat_flit_t dat_queue[$];
  int unsigned req_credits = 0;
  int unsigned rsp_credits = 0;
  int unsigned dat_credits = 0;
  int unsigned egress_owed[3];  // rsp, dat, snp
  int unsigned credit_rate = 100;
  bit bad_parity_next = 1'b0;

  typedef struct {
    longint unsigned cycle;
    rsp_flit_t flit;
  } seen_rsp_t;
  typedef struct {
    longint unsigned cycle;
    dat_flit_t flit;
  } seen_dat_t;
  typedef struct {
    longint unsigned cycle;
    snp_flit_t flit;
  } seen_snp_t;

  seen_rsp_t seen_rsp[$];
  seen_dat_t seen_dat[$];
  seen_snp_t seen_snp[$];
  longint unsigned req_sent_cycle[$];

  function automatic req_flit_t req_seal(req_flit_t flit);
    flit.age = '0;
    flit.hdr_par = req_hdr_parity(flit);
    return flit;
  endfunction

  function automatic rsp_flit_t rsp_seal(rsp_flit_t flit);
    flit.age = '0;
    flit.hdr_par = rsp_hdr_parity(flit);
    return flit;
  endfunction

  function automatic dat_flit_t dat_seal(dat_flit_t flit);
    flit.age = '0;
    flit.data_par = data_byte_parity(flit.data);
    flit.hdr_par = dat_hdr_parity(flit);
    return flit;
  endfunction

  initial begin
    xp_mn_req = '0;
    xp_mn_rsp = '0;
    xp_mn_dat = '0;
    xp_mn_snp = '0;
    xp_mn_cfg = '0;
    xp_mn_req_crd = 1'b0;
    xp_mn_rsp_crd = 1'b0;
    xp_mn_dat_crd = 1'b0;
    xp_mn_snp_crd = 1'b0;
    for (int k = 0; k < 3; k++) egress_owed[k] = EgressCredits;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      req_credits = 0;
      rsp_credits = 0;
      dat_credits = 0;
      xp_mn_req   = '0;
      xp_mn_rsp   = '0;
      xp_mn_dat   = '0;
    end else begin
      // credits from the misc node
      if (mn_xp_req_crd) req_credits++;
      if (mn_xp_rsp_crd) rsp_credits++;
      if (mn_xp_dat_crd) dat_credits++;
      check(!mn_xp_snp_crd, "misc node granted a SNP credit");
      check(!mn_xp_req.valid, "misc node sent a REQ");

      // flits into the misc node
      xp_mn_req = '0;
      if (req_queue.size() != 0 && req_credits != 0) begin
        xp_mn_req.valid = 1'b1;
        xp_mn_req.flit  = req_queue.pop_front();
        if (bad_parity_next) begin
          xp_mn_req.flit.hdr_par = ~xp_mn_req.flit.hdr_par;
          bad_parity_next = 1'b0;
        end
        req_credits--;
        req_sent_cycle.push_back(cycle);
      end
      xp_mn_rsp = '0;
      if (rsp_queue.size() != 0 && rsp_credits != 0) begin
        xp_mn_rsp.valid = 1'b1;
        xp_mn_rsp.flit  = rsp_queue.pop_front();
        rsp_credits--;
        rsp_delivered(xp_mn_rsp.flit);
      end
      xp_mn_dat = '0;
      if (dat_queue.size() != 0 && dat_credits != 0) begin
        xp_mn_dat.valid = 1'b1;
        xp_mn_dat.flit  = dat_queue.pop_front();
        dat_credits--;
      end

      // flits out of the misc node
      if (mn_xp_rsp.valid) begin
        check(mn_xp_rsp.flit.hdr_par == rsp_hdr_parity(mn_xp_rsp.flit), "RSP header parity");
        seen_rsp.push_back('{cycle, mn_xp_rsp.flit});
        egress_owed[0]++;
      end
      if (mn_xp_dat.valid) begin
        check(mn_xp_dat.flit.hdr_par == dat_hdr_parity(mn_xp_dat.flit), "DAT header parity");
        check(mn_xp_dat.flit.data_par == data_byte_parity(mn_xp_dat.flit.data), "DAT data parity");
        seen_dat.push_back('{cycle, mn_xp_dat.flit});
        egress_owed[1]++;
      end
      if (mn_xp_snp.valid) begin
        check(mn_xp_snp.flit.hdr_par == snp_hdr_parity(mn_xp_snp.flit), "SNP header parity");
        seen_snp.push_back('{cycle, mn_xp_snp.flit});
        snoop_seen(mn_xp_snp.flit);
        egress_owed[2]++;
      end

      // credits to the misc node, throttled for backpressure
      xp_mn_rsp_crd = (egress_owed[0] != 0) && ($urandom_range(99) < credit_rate);
      xp_mn_dat_crd = (egress_owed[1] != 0) && ($urandom_range(99) < credit_rate);
      xp_mn_snp_crd = (egress_owed[2] != 0) && ($urandom_range(99) < credit_rate);
      if (xp_mn_rsp_crd) egress_owed[0]--;
      if (xp_mn_dat_crd) egress_owed[1]--;
      if (xp_mn_snp_crd) egress_owed[2]--;

      cluster_tick();
    end
  end

  // ---------------------------------------------------------------------------
  // CLUSTER RESPONDERS
  // Each SnpDVMOp is answered after a random delay, or held while hold_snoops.
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned due;
    rsp_flit_t flit;
  } due_rsp_t;

  due_rsp_t due_rsp[$];
  bit hold_snoops = 1'b0;
  int unsigned rsp_delay_max = 20;

  // DVM SCOREBOARD
  typedef struct {
    int unsigned cluster;
    txn_id_t txn;
    bit sync;
    pa_t addr;
    bit retried;
    bit resent;
    bit accepted_send;
    int unsigned send_seq;
    bit done;
    longint unsigned first_snoop;
    longint unsigned last_response;
    longint unsigned comp_cycle;
    logic [Clusters-1:0] expected;
    logic [Clusters-1:0] snooped;
    logic [Clusters-1:0] answered;
    int unsigned comps;
  } dvm_op_t;

  dvm_op_t ops[$];
  int unsigned req_seq = 0;
  int unsigned grants_seen[2];
  int unsigned retries_seen[2];
  int unsigned grants_held[Clusters][2];  // arrived ahead of their RetryAck

  function automatic int find_op_by_addr(pa_t addr);
    foreach (ops[i]) if (ops[i].addr == addr) return i;
    return -1;
  endfunction

  function automatic int find_op_by_txn(node_id_t cluster_id, txn_id_t txn);
    foreach (ops[i]) begin
      if (ClusterIds[ops[i].cluster] == cluster_id && ops[i].txn == txn && !ops[i].done) return i;
    end
    return -1;
  endfunction

  function automatic int cluster_of(node_id_t id);
    for (int c = 0; c < Clusters; c++) if (ClusterIds[c] == id) return c;
    return -1;
  endfunction

  function automatic void snoop_seen(snp_flit_t flit);
    int op;
    int c;
    rsp_flit_t rsp;
    check(flit.opcode == SNP_DVM_OP, "snoop is SnpDVMOp");
    check(flit.src_id == MiscId, "snoop source is the misc node");
    op = find_op_by_addr(flit.addr);
    c  = cluster_of(flit.tgt_id);
    check(op >= 0, "snoop belongs to a DVMOp");
    check(c >= 0, "snoop targets a cluster");
    if (op < 0 || c < 0) return;
    check(ops[op].expected[c], $sformatf("snoop to cluster %0d in the domain", c));
    check(!ops[op].snooped[c], "one snoop per cluster and operation");
    if (ops[op].snooped == '0) ops[op].first_snoop = cycle;
    ops[op].snooped[c] = 1'b1;
    rsp = '0;
    rsp.qos = flit.qos;
    rsp.tgt_id = MiscId;
    rsp.src_id = flit.tgt_id;
    rsp.txn_id = flit.txn_id;
    rsp.opcode = RSP_SNP_RESP;
    rsp.resp = RESP_I;
    due_rsp.push_back('{cycle + longint'($urandom_range(1, rsp_delay_max)), rsp_seal(rsp)});
  endfunction

  function automatic void cluster_tick();
    if (hold_snoops) return;
    for (int i = 0; i < due_rsp.size(); i++) begin
      if (due_rsp[i].due <= cycle) begin
        rsp_queue.push_back(due_rsp[i].flit);
        due_rsp.delete(i);
        i--;
      end
    end
  endfunction

  // A snoop response counts as answered when it enters the misc node.
  function automatic void rsp_delivered(rsp_flit_t flit);
    if (flit.opcode != RSP_SNP_RESP) return;
    foreach (ops[i]) begin
      int c = cluster_of(flit.src_id);
      if (!ops[i].done && c >= 0 && ops[i].snooped[c] && !ops[i].answered[c] && seen_snoop_txn(
              i, c, flit.txn_id
          )) begin
        ops[i].answered[c]   = 1'b1;
        ops[i].last_response = cycle;
        return;
      end
    end
  endfunction

  // the snoop for (op, cluster) carried this TxnID
  function automatic bit seen_snoop_txn(int op, int c, txn_id_t txn);
    foreach (seen_snp[i]) begin
      if (seen_snp[i].flit.addr == ops[op].addr && seen_snp[i].flit.tgt_id == ClusterIds[c]
          && seen_snp[i].flit.txn_id == txn)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // REQUEST HELPERS
  // ---------------------------------------------------------------------------
  txn_id_t next_txn = 10'd1;

  function automatic req_flit_t make_req(req_op_e opcode, node_id_t src, pa_t addr);
    req_flit_t flit = '0;
    flit.qos = 4'($urandom_range(15));
    flit.tgt_id = MiscId;
    flit.src_id = src;
    flit.txn_id = next_txn;
    next_txn = next_txn + 10'd1;
    flit.opcode = opcode;
    flit.addr = addr;
    flit.size = 3'd6;
    flit.allow_retry = 1'b1;
    return flit;
  endfunction

  function automatic void send_dvm(int unsigned cluster, bit sync);
    req_flit_t flit;
    pa_t addr;
    dvm_op_t op;
    addr = {
      16'($urandom), 16'($urandom), 2'b00, sync ? DvmSync : 3'($urandom_range(3)), 11'(ops.size())
    };
    flit = make_req(REQ_DVM_OP, ClusterIds[cluster], addr);
    op = '{default: '0};
    op.cluster = cluster;
    op.txn = flit.txn_id;
    op.sync = sync;
    op.addr = addr;
    op.send_seq = req_seq++;
    op.expected = in_domain;
    ops.push_back(op);
    req_queue.push_back(req_seal(flit));
  endfunction

  function automatic void resend_dvm(int op);
    req_flit_t flit;
    flit = make_req(REQ_DVM_OP, ClusterIds[ops[op].cluster], ops[op].addr);
    flit.txn_id = ops[op].txn;
    flit.allow_retry = 1'b0;
    next_txn = next_txn - 10'd1;
    ops[op].retried = 1'b0;
    ops[op].resent = 1'b1;
    ops[op].send_seq = req_seq++;
    ops[op].expected = in_domain;
    req_queue.push_back(req_seal(flit));
  endfunction

  // RSP PROCESSING FOR DVM
  int unsigned rsp_scan = 0;

  // first sends of a cluster and type with neither RetryAck nor Comp yet
  function automatic int unsigned unanswered_sends(int c, bit sync);
    int unsigned count = 0;
    foreach (ops[i]) begin
      if (ops[i].cluster == c && ops[i].sync == sync && !ops[i].done && !ops[i].retried
          && !ops[i].resent)
        count++;
    end
    return count;
  endfunction

  task automatic dvm_rsp_scan();
    while (rsp_scan < seen_rsp.size()) begin
      rsp_flit_t flit = seen_rsp[rsp_scan].flit;
      longint unsigned when = seen_rsp[rsp_scan].cycle;
      int c = cluster_of(flit.tgt_id);
      int op;
      rsp_scan++;
      if (c < 0) continue;
      case (flit.opcode)
        RSP_RETRY_ACK: begin
          op = find_op_by_txn(flit.tgt_id, flit.txn_id);
          check(op >= 0, "RetryAck for a DVMOp");
          if (op >= 0) begin
            check(flit.pcrd_type == pcrd_type_t'(ops[op].sync), "RetryAck credit type");
            ops[op].retried = 1'b1;
            retries_seen[ops[op].sync]++;
            if (grants_held[c][ops[op].sync] != 0) begin
              grants_held[c][ops[op].sync]--;
              resend_dvm(op);
            end
          end
        end
        RSP_PCRD_GRANT: begin
          int oldest = -1;
          check(flit.pcrd_type < 2, "PCrdGrant credit type");
          grants_seen[flit.pcrd_type[0]]++;
          foreach (ops[i]) begin
            if (oldest < 0 && ops[i].retried && ops[i].cluster == c
                && pcrd_type_t'(ops[i].sync) == flit.pcrd_type)
              oldest = i;
          end
          // A grant may overtake its RetryAck, so it is kept for the next
          // RetryAck of that cluster and type.
          if (oldest >= 0) begin
            resend_dvm(oldest);
          end else begin
            check(unanswered_sends(c, flit.pcrd_type[0]) > grants_held[c][flit.pcrd_type[0]],
                  "PCrdGrant to a requester with an unanswered DVMOp");
            grants_held[c][flit.pcrd_type[0]]++;
          end
        end
        RSP_COMP: begin
          op = find_op_by_txn(flit.tgt_id, flit.txn_id);
          if (op >= 0) begin
            check(flit.resp_err == RESP_ERR_OK, "DVM Comp is OK");
            check(ops[op].answered == ops[op].expected, $sformatf(
                  "DVM Comp after every response (op %0d)", op));
            ops[op].done = 1'b1;
            ops[op].comp_cycle = when;
            ops[op].comps++;
          end
        end
        default: ;
      endcase
    end
  endtask

  // ---------------------------------------------------------------------------
  // DEFAULT TARGET MODEL
  // ---------------------------------------------------------------------------
  typedef struct {
    bit is_dat;
    rsp_op_e rsp_opcode;
    logic data_id;
    node_id_t tgt;
    txn_id_t txn;
    logic comp_ack_req;
    poison_t poison;
  } expect_t;

  expect_t expected_default[$];
  int unsigned default_count = 0;
  pa_t last_default_addr;
  node_id_t last_default_src;
  req_op_e last_default_opcode;

  function automatic bit is_read(req_op_e op);
    return op inside {REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_ONCE, REQ_READ_NO_SNP,
                      REQ_READ_UNIQUE, REQ_READ_NOT_SHARED_DIRTY};
  endfunction

  function automatic bit is_write(req_op_e op);
    return op inside {REQ_WRITE_EVICT_FULL, REQ_WRITE_CLEAN_FULL, REQ_WRITE_UNIQUE_PTL,
                      REQ_WRITE_UNIQUE_FULL, REQ_WRITE_BACK_PTL, REQ_WRITE_BACK_FULL,
                      REQ_WRITE_NO_SNP_PTL, REQ_WRITE_NO_SNP_FULL, REQ_WRITE_UNIQUE_FULL_STASH,
                      REQ_WRITE_UNIQUE_PTL_STASH,
                      REQ_ATOMIC_STORE};
  endfunction

  function automatic bit is_atomic_return(req_op_e op);
    return op inside {REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE};
  endfunction

  // Expected answer of the default target to one request.
  function automatic void send_default(req_flit_t flit);
    expect_t e;
    e = '{default: '0, rsp_opcode: RSP_COMP};
    e.tgt = flit.src_id;
    e.txn = flit.txn_id;
    if (flit.opcode == REQ_PCRD_RETURN) begin
      req_queue.push_back(req_seal(flit));
      return;
    end
    if (is_read(flit.opcode) || is_atomic_return(flit.opcode)) begin
      e.is_dat = 1'b1;
      e.comp_ack_req = is_read(flit.opcode) ? flit.exp_comp_ack : 1'b0;
      e.poison = is_atomic_return(flit.opcode) ? '1 : '0;
      e.data_id = 1'b0;
      expected_default.push_back(e);
      e.data_id = 1'b1;
      expected_default.push_back(e);
    end
    if (is_atomic_return(flit.opcode)) begin
      e.is_dat = 1'b0;
      e.rsp_opcode = RSP_DBID_RESP;
      e.comp_ack_req = 1'b0;
      expected_default.push_back(e);
    end else if (is_write(flit.opcode)) begin
      e.is_dat = 1'b0;
      e.rsp_opcode = RSP_COMP_DBID_RESP;
      e.comp_ack_req = flit.exp_comp_ack;
      expected_default.push_back(e);
    end else if (!is_read(flit.opcode)) begin
      e.is_dat = 1'b0;
      e.rsp_opcode = RSP_COMP;
      e.comp_ack_req = flit.exp_comp_ack;
      expected_default.push_back(e);
    end
    default_count++;
    last_default_addr = flit.addr;
    last_default_src = flit.src_id;
    last_default_opcode = flit.opcode;
    req_queue.push_back(req_seal(flit));
  endfunction

  // Match every response seen since the mark against the expectations, and
  // send the write data and CompAcks that the responses ask for.
  task automatic check_default(int unsigned rsp_mark, int unsigned dat_mark);
    expect_t left[$];
    left = expected_default;
    for (int i = rsp_mark; i < seen_rsp.size(); i++) begin
      rsp_flit_t f = seen_rsp[i].flit;
      int hit = -1;
      foreach (left[k]) begin
        if (hit < 0 && !left[k].is_dat && left[k].tgt == f.tgt_id && left[k].txn == f.txn_id
            && left[k].rsp_opcode == f.opcode)
          hit = k;
      end
      check(hit >= 0, $sformatf(
            "unexpected RSP opcode %0h to %0h txn %0d", f.opcode, f.tgt_id, f.txn_id));
      if (hit >= 0) begin
        check(f.resp_err == RESP_ERR_NDERR, "default target RSP carries NDERR");
        check(f.src_id == MiscId, "RSP source is the misc node");
        check(f.comp_ack_req == left[hit].comp_ack_req, "RSP comp_ack_req");
        if (f.opcode != RSP_COMP) begin
          for (int b = 0; b < 2; b++) begin
            dat_flit_t d = '0;
            d.tgt_id = MiscId;
            d.src_id = f.tgt_id;
            d.txn_id = f.dbid;
            d.opcode = DAT_NON_COPY_BACK_WR_DATA;
            d.data_id = 1'(b);
            d.byte_en = '1;
            d.data = {8{32'($urandom)}};
            dat_queue.push_back(dat_seal(d));
          end
        end
        if (f.comp_ack_req) send_comp_ack(f.tgt_id, f.dbid);
        left.delete(hit);
      end
    end
    for (int i = dat_mark; i < seen_dat.size(); i++) begin
      dat_flit_t f = seen_dat[i].flit;
      int hit = -1;
      foreach (left[k]) begin
        if (hit < 0 && left[k].is_dat && left[k].tgt == f.tgt_id && left[k].txn == f.txn_id
            && left[k].data_id == f.data_id)
          hit = k;
      end
      check(hit >= 0, $sformatf("unexpected DAT to %0h txn %0d", f.tgt_id, f.txn_id));
      if (hit >= 0) begin
        check(f.opcode == DAT_COMP_DATA, "DAT is CompData");
        check(f.resp_err == RESP_ERR_NDERR, "CompData carries NDERR");
        check(f.data == '0, "CompData is zero");
        check(f.poison == left[hit].poison, $sformatf(
              "CompData poison %b, expected %b", f.poison, left[hit].poison));
        check(f.comp_ack_req == left[hit].comp_ack_req, "CompData comp_ack_req");
        check(f.home_nid == MiscId && f.src_id == MiscId, "CompData home and source");
        if (f.comp_ack_req && f.data_id) send_comp_ack(f.tgt_id, f.dbid);
        left.delete(hit);
      end
    end
    check(left.size() == 0, $sformatf("%0d expected default responses missing", left.size()));
    expected_default.delete();
  endtask

  function automatic void send_comp_ack(node_id_t src, dbid_t dbid);
    rsp_flit_t ack = '0;
    ack.tgt_id = MiscId;
    ack.src_id = src;
    ack.txn_id = dbid;
    ack.opcode = RSP_COMP_ACK;
    rsp_queue.push_back(rsp_seal(ack));
  endfunction

  task automatic wait_idle(int unsigned quiet);
    int unsigned still = 0;
    int unsigned last_rsp = seen_rsp.size();
    int unsigned last_dat = seen_dat.size();
    int unsigned last_snp = seen_snp.size();
    while (still < quiet) begin
      @(negedge clk);
      dvm_rsp_scan();
      if (req_queue.size() == 0 && rsp_queue.size() == 0 && dat_queue.size() == 0
          && due_rsp.size() == 0 && last_rsp == seen_rsp.size() && last_dat == seen_dat.size()
          && last_snp == seen_snp.size())
        still++;
      else still = 0;
      last_rsp = seen_rsp.size();
      last_dat = seen_dat.size();
      last_snp = seen_snp.size();
    end
  endtask

  task automatic check_credits_home(string phase);
    check(req_credits == ReqCredits, {phase, ": every REQ credit returned"});
    check(rsp_credits == RspCredits, {phase, ": every RSP credit returned"});
    check(dat_credits == DatCredits, {phase, ": every DAT credit returned"});
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic test_apb_before_ready();
    logic [31:0] rdata;
    bit err;
    int unsigned wait_cycles;
    fork
      apb_access(1'b0, CfgRootPage, 12'h000, 32'h0, 4'h0, rdata, err, wait_cycles);
      begin
        repeat (30) @(negedge clk);
        noc_ready = 1'b1;
      end
    join
    check(wait_cycles >= 25, "APB access waits for noc_ready");
    check(!err && rdata == {28'b0, NODE_ROOT}, "root node information");
  endtask

  task automatic test_root_page();
    logic [31:0] rdata;
    bit err;
    apb_read(CfgRootPage, 12'h004, rdata, err);
    check(!err && rdata == Xps, "root child count");
    for (int i = 0; i < Xps + 2; i++) begin
      apb_read(CfgRootPage, 12'(12'h008 + 4 * i), rdata, err);
      check(!err && rdata == ((i < Xps) ? 32'(xp_page(i)) : 32'h0), $sformatf(
            "root child page %0d", i));
    end
    apb_read(CfgRootPage, 12'h104, rdata, err);
    check(!err && rdata == 32'h7, "interrupt enable reset value");
    apb_read(CfgRootPage, 12'h108, rdata, err);
    check(!err && rdata == IrqSources, "RAS source count");
    apb_read(CfgRootPage, 12'h3fc, rdata, err);
    check(!err && rdata == 32'h0, "unimplemented root register reads as zero");
  endtask

  task automatic test_ras_summary();
    logic [31:0] rdata;
    bit err;
    logic [2:0][63:0] model;
    logic [2:0] expect_irq;
    logic [2:0] enable;
    for (int round = 0; round < 6; round++) begin
      @(negedge clk);
      for (int s = 1; s < IrqSources; s++) tb_irq[s] = 3'($urandom_range(7) & $urandom_range(7));
      if (round == 0) tb_irq = '0;
      repeat (4) @(negedge clk);
      model = '0;
      for (int s = 0; s < IrqSources; s++) begin
        model[0][s] = node_mn_irq[s].fault;
        model[1][s] = node_mn_irq[s].recovery;
        model[2][s] = node_mn_irq[s].critical;
      end
      for (int kind = 0; kind < 4; kind++) begin
        for (int w = 0; w < 2; w++) begin
          logic [63:0] v = (kind == 0) ? (model[0] | model[1] | model[2]) : model[kind-1];
          apb_read(CfgRootPage, 12'(12'h140 + 16 * kind + 4 * w), rdata, err);
          check(!err && rdata == v[32*w+:32], $sformatf("group status kind %0d word %0d", kind, w));
        end
      end
      enable = (round < 3) ? 3'b111 : 3'($urandom_range(7));
      apb_write(CfgRootPage, 12'h104, {29'b0, enable}, 4'b0001, err);
      check(!err, "interrupt enable write");
      repeat (3) @(negedge clk);
      for (int k = 0; k < 3; k++) expect_irq[k] = |model[k] && enable[k];
      check({irq_critical, irq_recovery, irq_fault} == expect_irq, "interrupt outputs");
      apb_read(CfgRootPage, 12'h100, rdata, err);
      check(!err && rdata[2:0] == {|model[2], |model[1], |model[0]}, "interrupt status");
    end
    tb_irq = '0;
    apb_write(CfgRootPage, 12'h104, 32'h7, 4'b0001, err);
  endtask

  task automatic test_ring();
    logic [31:0] rdata;
    bit err;
    logic [31:0] shadow[logic [17:0]];
    logic [7:0] pages[4] = '{8'h10, 8'h13, 8'h40, 8'h42};
    foreach (pages[i]) ring_pages[pages[i]] = 1'b1;
    for (int n = 0; n < 40; n++) begin
      logic [ 7:0] page = pages[$urandom_range(3)];
      logic [ 9:0] word = 10'($urandom_range(64, 70));
      logic [17:0] key = {page, word};
      logic [ 3:0] strb = 4'($urandom_range(1, 15));
      logic [31:0] data = $urandom;
      if ($urandom_range(1)) begin
        logic [31:0] old = shadow.exists(key) ? shadow[key] : 32'h0;
        apb_write(page, {word, 2'b00}, data, strb, err);
        check(!err, "ring write");
        for (int b = 0; b < 4; b++) if (strb[b]) old[8*b+:8] = data[8*b+:8];
        shadow[key] = old;
      end else begin
        apb_read(page, {word, 2'b00}, rdata, err);
        check(!err && rdata == (shadow.exists(key) ? shadow[key] : 32'h0), $sformatf(
              "ring read page %0h word %0h", page, word));
      end
    end
    apb_read(8'h20, 12'h000, rdata, err);
    check(err && rdata == 32'h0, "absent page read gives PSLVERR");
    apb_write(8'h7f, 12'h100, 32'h1234, 4'hf, err);
    check(err, "absent page write gives PSLVERR");
    apb_read(RingErrPage, 12'h100, rdata, err);
    check(err, "device error gives PSLVERR");
    apb_read(8'h10, 12'h000, rdata, err);
    check(!err, "access after an error completes");
  endtask

  task automatic test_default_target();
    req_op_e opcodes[$];
    int unsigned rsp_mark;
    int unsigned dat_mark;
    logic [31:0] rdata;
    bit err;
    req_flit_t flit;

    // one of every opcode, reserved values included
    for (int op = 0; op < 64; op++) opcodes.push_back(req_op_e'(op));
    rsp_mark = seen_rsp.size();
    dat_mark = seen_dat.size();
    credit_rate = 100;
    foreach (opcodes[i]) begin
      if (opcodes[i] == REQ_DVM_OP) continue;
      flit = make_req(opcodes[i], ClusterIds[$urandom_range(Clusters-1)],
                      pa_t'({$urandom, $urandom}) & ~48'h3f);
      flit.exp_comp_ack = $urandom_range(1);
      send_default(flit);
    end
    flit = make_req(REQ_DVM_OP, BridgeId, 48'h1800);
    send_default(flit);
    wait_idle(40);
    check_default(rsp_mark, dat_mark);
    wait_idle(40);
    check_credits_home("default target");

    // random traffic under backpressure
    rsp_mark = seen_rsp.size();
    dat_mark = seen_dat.size();
    credit_rate = 30;
    for (int n = 0; n < 200; n++) begin
      req_op_e op;
      do op = req_op_e'($urandom_range(1, 63)); while (op == REQ_DVM_OP || op == REQ_PCRD_RETURN);
      flit = make_req(
          op,
          ($urandom_range(
              3
          ) == 0) ? BridgeId : ClusterIds[$urandom_range(
              Clusters-1
          )],
          pa_t'({
            $urandom, $urandom
          })
      );
      flit.exp_comp_ack = $urandom_range(1);
      send_default(flit);
    end
    wait_idle(60);
    check_default(rsp_mark, dat_mark);
    wait_idle(60);
    check_credits_home("default target under backpressure");
    credit_rate = 100;

    // statistics on the device page
    dev_read(12'h000, rdata, err);
    check(!err && rdata == {17'b0, MiscId, 4'b0, NODE_MISC}, "misc page node information");
    dev_read(12'h004, rdata, err);
    check(!err && rdata == 32'h0, "misc page has no children");
    dev_read(12'h100, rdata, err);
    check(!err && rdata == default_count, $sformatf("default count %0d", rdata));
    dev_read(12'h104, rdata, err);
    check(!err && rdata == last_default_addr[31:0], "last default address low");
    dev_read(12'h108, rdata, err);
    check(
        !err && rdata == {2'b0, last_default_opcode, 1'b0, last_default_src,
                            last_default_addr[47:32]},
        "last default address high");
  endtask

  task automatic test_parity_error();
    logic [31:0] rdata;
    bit err;
    int unsigned rsp_mark = seen_rsp.size();
    int unsigned dat_mark = seen_dat.size();
    dev_read(12'h080, rdata, err);
    check(!err && rdata[0] == 1'b0, "error record empty before injection");
    bad_parity_next = 1'b1;
    send_default(make_req(REQ_CLEAN_SHARED, ClusterIds[1], 48'h40));
    wait_idle(30);
    check_default(rsp_mark, dat_mark);
    dev_read(12'h080, rdata, err);
    check(!err && rdata[0] && rdata[5:4] == ERR_UNCONTAINABLE, "header parity recorded");
    check(mn_misc_irq.critical, "misc page raises critical");
    repeat (4) @(negedge clk);
    check(irq_critical, "critical interrupt output from the misc page");
    @(negedge clk);
    xp_mn_cfg = '0;
    xp_mn_cfg.valid = 1'b1;
    xp_mn_cfg.write = 1'b1;
    xp_mn_cfg.offset = 10'h020;
    xp_mn_cfg.strb = 4'b0011;
    xp_mn_cfg.wdata = 32'h0000_7001;
    @(negedge clk);
    xp_mn_cfg = '0;
    repeat (8) @(negedge clk);
    check(!irq_critical, "critical interrupt clears with the record");
  endtask

  // Runs until every operation completed, resending retried ones on grants.
  task automatic dvm_drain(int unsigned limit);
    int unsigned cycles = 0;
    bit all_done;
    do begin
      @(negedge clk);
      dvm_rsp_scan();
      all_done = 1'b1;
      foreach (ops[i]) if (!ops[i].done) all_done = 1'b0;
      cycles++;
    end while (!all_done && cycles < limit);
    check(all_done, "every DVMOp completed");
  endtask

  task automatic check_dvm_ordering();
    foreach (ops[s]) begin
      if (!ops[s].sync || !ops[s].done) continue;
      check(ops[s].comp_cycle > ops[s].last_response || ops[s].expected == '0,
            "Sync completes after its responses");
      foreach (ops[n]) begin
        if (ops[n].sync || ops[n].send_seq >= ops[s].send_seq || ops[n].expected == '0) continue;
        if (ops[s].expected == '0) continue;
        check(ops[n].last_response < ops[s].first_snoop, $sformatf(
              "Sync %0d snoops after earlier non-sync %0d has its responses", s, n));
      end
    end
    foreach (ops[i]) check(ops[i].comps == 1, "one Comp per DVMOp");
    foreach (grants_held[c, k]) begin
      check(grants_held[c][k] == 0, $sformatf("PCrdGrant of type %0d to cluster %0d never used",
                                              k, c));
      grants_held[c][k] = 0;
    end
    // Entry occupancy seen from outside: first snoop to Comp.
    foreach (ops[i]) begin
      int overlap = 0;
      if (ops[i].sync || ops[i].expected == '0) continue;
      foreach (ops[j]) begin
        if (ops[j].sync || ops[j].expected == '0) continue;
        if (ops[j].first_snoop <= ops[i].first_snoop && ops[j].comp_cycle > ops[i].first_snoop)
          overlap++;
      end
      check(overlap <= 4, "at most four non-sync operations outstanding");
    end
  endtask

  task automatic test_dvm_full();
    // Hold every snoop response: four non-syncs fill the table, the next two
    // are retried, a Sync takes its own slot and a second Sync is retried.
    hold_snoops = 1'b1;
    in_domain   = '1;
    ops.delete();
    grants_seen  = '{0, 0};
    retries_seen = '{0, 0};
    for (int i = 0; i < 6; i++) send_dvm(i % Clusters, 1'b0);
    repeat (60) @(negedge clk);
    send_dvm(1, 1'b1);
    repeat (20) @(negedge clk);
    send_dvm(2, 1'b1);
    repeat (60) @(negedge clk);
    dvm_rsp_scan();
    check(retries_seen[0] == 2, $sformatf("two non-syncs retried when full (%0d)", retries_seen[0]
          ));
    check(retries_seen[1] == 1, "second Sync retried");
    check(grants_seen[0] == 0 && grants_seen[1] == 0, "no grant while the table is full");
    begin
      int snooped_ops = 0;
      foreach (ops[i]) if (ops[i].snooped != '0) snooped_ops++;
      check(snooped_ops == 4, "four non-syncs broadcast");
      check(ops[6].snooped == '0, "Sync waits for the outstanding non-syncs");
    end
    hold_snoops = 1'b0;
    dvm_drain(5000);
    check(grants_seen[0] == 2 && grants_seen[1] == 1, "one grant per retry");
    check_dvm_ordering();
    wait_idle(40);
    check_credits_home("DVM full table");
  endtask

  task automatic test_dvm_random(int unsigned count, int unsigned sync_percent);
    ops.delete();
    for (int i = 0; i < count; i++) begin
      send_dvm($urandom_range(Clusters - 1), $urandom_range(99) < sync_percent);
      if ($urandom_range(3) == 0) repeat ($urandom_range(1, 30)) @(negedge clk);
      dvm_rsp_scan();
    end
    dvm_drain(20000);
    check_dvm_ordering();
    wait_idle(40);
    check_credits_home("DVM random");
  endtask

  task automatic test_dvm_domain();
    // Clusters outside the domain are not snooped. With no cluster in the
    // domain an operation completes without snoops.
    ops.delete();
    in_domain = 4'b1010;
    for (int i = 0; i < 6; i++) send_dvm(i % Clusters, i == 3);
    dvm_drain(5000);
    in_domain = 4'b0000;
    send_dvm(0, 1'b0);
    send_dvm(2, 1'b1);
    dvm_drain(5000);
    check_dvm_ordering();
    in_domain = '1;
    wait_idle(20);
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    rst_n = 1'b0;
    noc_ready = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    tb_irq = '0;
    in_domain = '1;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    test_apb_before_ready();
    repeat (10) @(negedge clk);
    check_credits_home("after reset");
    test_root_page();
    test_ras_summary();
    test_ring();
    test_default_target();
    test_parity_error();
    test_dvm_full();
    rsp_delay_max = 40;
    test_dvm_random(60, 20);
    credit_rate   = 40;
    rsp_delay_max = 8;
    test_dvm_random(60, 40);
    credit_rate = 100;
    test_dvm_domain();
    finish();
  end

endmodule
