module tb #(
    parameter bit LargeBuild = 1'b0
);

  import lse_pkg::*;

  // BUILD OF THE PORT UNDER TEST
  // Cluster 0 of the small build, or with LargeBuild set of the large one.
  localparam node_id_t NodeId = 7'h00;
  localparam node_id_t MiscId = 7'h04;
  localparam int Slices = LargeBuild ? 8 : 2;
  localparam logic [7:0][6:0] SliceIds = LargeBuild ? 56'hf4ea912d4aa102 : 56'h00000000001502;
  localparam node_id_t IoHomeId = LargeBuild ? 7'h7c : 7'h2c;
  localparam node_id_t Slice0 = SliceIds[0];
  localparam node_id_t Slice1 = SliceIds[1];
  localparam node_id_t OtherCluster = 7'h10;
  localparam int ReqEntries = 64;
  localparam int SnpEntries = 32;
  localparam int UpDepth = 8;  // credits the port grants per cluster channel
  localparam int XpDepth = 4;  // credits the model crosspoint grants per channel
  localparam int ClusterDepth = 6;  // credits the model cluster grants per channel
  localparam int XpSnpBuffer = 4;
  localparam int WatchdogCycles = 400000;

  // CHECKS
  int cycle = 0;
  int passed = 0;
  int failed = 0;
  string test_name = "";

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL [%s] %s (cycle %0d)", test_name, what, cycle);
    end
  endtask

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic noc_ready = 1'b0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    #(WatchdogCycles * 10);
    $display("FAIL watchdog expired in [%s]", test_name);
    failed++;
    $display("%0d passed, %0d failed", passed, failed);
    $fatal(1, "watchdog");
  end

  // DUT SIGNALS
  req_chan_t cp_xp_req;
  logic xp_cp_req_crd = 1'b0;
  req_chan_t xp_cp_req = '0;
  logic cp_xp_req_crd;
  rsp_chan_t cp_xp_rsp;
  logic xp_cp_rsp_crd = 1'b0;
  rsp_chan_t xp_cp_rsp = '0;
  logic cp_xp_rsp_crd;
  snp_chan_t cp_xp_snp;
  logic xp_cp_snp_crd = 1'b0;
  snp_chan_t xp_cp_snp = '0;
  logic cp_xp_snp_crd;
  dat_chan_t cp_xp_dat;
  logic xp_cp_dat_crd = 1'b0;
  dat_chan_t xp_cp_dat = '0;
  logic cp_xp_dat_crd;
  cfg_req_t xp_cp_cfg = '0;
  cfg_rsp_t cp_xp_cfg;
  ras_irq_t cp_misc_irq;

  logic cl_cp_rst_n = 1'b0;
  req_chan_t cl_cp_req = '0;
  rsp_chan_t cl_cp_rsp = '0;
  dat_chan_t cl_cp_dat = '0;
  logic cp_cl_req_crd;
  logic cp_cl_rsp_crd;
  logic cp_cl_dat_crd;
  rsp_chan_t cp_cl_rsp;
  dat_chan_t cp_cl_dat;
  snp_chan_t cp_cl_snp;
  logic cl_cp_rsp_crd = 1'b0;
  logic cl_cp_dat_crd = 1'b0;
  logic cl_cp_snp_crd = 1'b0;
  logic cl_cp_up_active_req = 1'b0;
  logic cp_cl_up_active_ack;
  logic cp_cl_down_active_req;
  logic cl_cp_down_active_ack = 1'b0;
  logic cl_cp_syscoreq = 1'b0;
  logic cp_cl_syscoack;
  logic cp_hn_isolate;
  logic hn_cp_purge_busy = 1'b0;
  logic cp_mn_in_domain;

  lse_cluster_port #(
      .NodeId      (NodeId),
      .ClusterIndex(0),
      .Slices      (Slices),
      .SliceIds    (SliceIds),
      .MiscId      (MiscId),
      .IoHomeId    (IoHomeId),
      .ReqEntries  (ReqEntries),
      .SnpEntries  (SnpEntries)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .noc_ready            (noc_ready),
      .cp_xp_req            (cp_xp_req),
      .xp_cp_req_crd        (xp_cp_req_crd),
      .xp_cp_req            (xp_cp_req),
      .cp_xp_req_crd        (cp_xp_req_crd),
      .cp_xp_rsp            (cp_xp_rsp),
      .xp_cp_rsp_crd        (xp_cp_rsp_crd),
      .xp_cp_rsp            (xp_cp_rsp),
      .cp_xp_rsp_crd        (cp_xp_rsp_crd),
      .cp_xp_snp            (cp_xp_snp),
      .xp_cp_snp_crd        (xp_cp_snp_crd),
      .xp_cp_snp            (xp_cp_snp),
      .cp_xp_snp_crd        (cp_xp_snp_crd),
      .cp_xp_dat            (cp_xp_dat),
      .xp_cp_dat_crd        (xp_cp_dat_crd),
      .xp_cp_dat            (xp_cp_dat),
      .cp_xp_dat_crd        (cp_xp_dat_crd),
      .xp_cp_cfg            (xp_cp_cfg),
      .cp_xp_cfg            (cp_xp_cfg),
      .cp_misc_irq          (cp_misc_irq),
      .cl_cp_rst_n          (cl_cp_rst_n),
      .cl_cp_req            (cl_cp_req),
      .cl_cp_rsp            (cl_cp_rsp),
      .cl_cp_dat            (cl_cp_dat),
      .cp_cl_req_crd        (cp_cl_req_crd),
      .cp_cl_rsp_crd        (cp_cl_rsp_crd),
      .cp_cl_dat_crd        (cp_cl_dat_crd),
      .cp_cl_rsp            (cp_cl_rsp),
      .cp_cl_dat            (cp_cl_dat),
      .cp_cl_snp            (cp_cl_snp),
      .cl_cp_rsp_crd        (cl_cp_rsp_crd),
      .cl_cp_dat_crd        (cl_cp_dat_crd),
      .cl_cp_snp_crd        (cl_cp_snp_crd),
      .cl_cp_up_active_req  (cl_cp_up_active_req),
      .cp_cl_up_active_ack  (cp_cl_up_active_ack),
      .cp_cl_down_active_req(cp_cl_down_active_req),
      .cl_cp_down_active_ack(cl_cp_down_active_ack),
      .cl_cp_syscoreq       (cl_cp_syscoreq),
      .cp_cl_syscoack       (cp_cl_syscoack),
      .cp_hn_isolate        (cp_hn_isolate),
      .hn_cp_purge_busy     (hn_cp_purge_busy),
      .cp_mn_in_domain      (cp_mn_in_domain)
  );

  // FLIT HELPERS
  function automatic req_flit_t seal_req(req_flit_t flit);
    flit.hdr_par = req_hdr_parity(flit);
    return flit;
  endfunction

  function automatic rsp_flit_t seal_rsp(rsp_flit_t flit);
    flit.hdr_par = rsp_hdr_parity(flit);
    return flit;
  endfunction

  function automatic snp_flit_t seal_snp(snp_flit_t flit);
    flit.hdr_par = snp_hdr_parity(flit);
    return flit;
  endfunction

  function automatic dat_flit_t seal_dat(dat_flit_t flit);
    flit.data_par = data_byte_parity(flit.data);
    flit.hdr_par  = dat_hdr_parity(flit);
    return flit;
  endfunction

  function automatic data_t random_data();
    data_t value;
    for (int w = 0; w < DataWidth / 32; w++) value[32*w+:32] = $urandom;
    return value;
  endfunction

  function automatic bit is_read(req_op_e op);
    return op inside {REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_ONCE, REQ_READ_NO_SNP,
                      REQ_READ_UNIQUE, REQ_READ_NOT_SHARED_DIRTY};
  endfunction

  function automatic bit is_write(req_op_e op);
    return op inside {REQ_WRITE_EVICT_FULL, REQ_WRITE_CLEAN_FULL, REQ_WRITE_BACK_PTL,
                      REQ_WRITE_BACK_FULL, REQ_WRITE_UNIQUE_PTL, REQ_WRITE_UNIQUE_FULL,
                      REQ_WRITE_NO_SNP_PTL, REQ_WRITE_NO_SNP_FULL};
  endfunction

  function automatic bit is_copyback(req_op_e op);
    return op inside {REQ_WRITE_EVICT_FULL, REQ_WRITE_CLEAN_FULL, REQ_WRITE_BACK_PTL,
                      REQ_WRITE_BACK_FULL};
  endfunction

  // REFERENCE ADDRESS MAP
  // Kept by the testbench from what it programs, per the address map rules.
  bit ref_region_valid[16];
  longint unsigned ref_region_base[16];
  int ref_region_size[16];
  node_id_t ref_region_target[16];
  bit ref_hash_valid;
  int ref_hash_slices;
  longint unsigned ref_hash_mask;  // over PA[47:6]
  node_id_t ref_hash_target[8];

  task automatic ref_map_reset();
    for (int r = 0; r < 16; r++) ref_region_valid[r] = 0;
    ref_hash_valid  = 1;
    ref_hash_slices = Slices;
    ref_hash_mask   = (64'd1 << 42) - 1;
    for (int t = 0; t < 8; t++) ref_hash_target[t] = t < Slices ? SliceIds[t] : Slice0;
  endtask

  function automatic node_id_t ref_target(pa_t addr, bit dvm);
    longint unsigned line;
    int bits;
    int index;
    if (dvm) return MiscId;
    for (int r = 0; r < 16; r++) begin
      if (ref_region_valid[r] &&
          ((64'(addr) >> ref_region_size[r]) == (ref_region_base[r] >> ref_region_size[r])))
        return ref_region_target[r];
    end
    if (!ref_hash_valid) return MiscId;
    line = (64'(addr) >> 6) & ref_hash_mask;
    bits = (ref_hash_slices == 8) ? 3 : (ref_hash_slices == 4) ? 2 : (ref_hash_slices == 2) ? 1 : 0;
    index = 0;
    for (int i = 0; i < 42; i++) if (line[i]) index ^= (1 << (i % bits));
    return ref_hash_target[index];
  endfunction

  // CONFIGURATION ACCESS
  task automatic cfg_access(bit write, int byte_offset, logic [31:0] wdata,
                            output logic [31:0] rdata);
    int waited;
    @(negedge clk);
    xp_cp_cfg.valid  = 1'b1;
    xp_cp_cfg.write  = write;
    xp_cp_cfg.offset = 10'(byte_offset >> 2);
    xp_cp_cfg.strb   = 4'hf;
    xp_cp_cfg.wdata  = wdata;
    @(negedge clk);
    xp_cp_cfg = '0;
    waited = 0;
    while (!cp_xp_cfg.valid && waited < 50) begin
      @(posedge clk);
      #1;
      waited++;
    end
    if (waited >= 50) check(0, $sformatf("configuration access 0x%03x answered", byte_offset));
    rdata = cp_xp_cfg.rdata;
    @(negedge clk);
  endtask

  task automatic cfg_write(int byte_offset, logic [31:0] wdata);
    logic [31:0] unused;
    cfg_access(1'b1, byte_offset, wdata, unused);
  endtask

  task automatic cfg_read(int byte_offset, output logic [31:0] rdata);
    cfg_access(1'b0, byte_offset, '0, rdata);
  endtask

  // PORT LATENCY, first flit each way
  int first_cl_req_cycle;
  int first_xp_req_cycle;
  int first_xp_dat_cycle;
  int first_cl_dat_cycle;

  always @(posedge clk) begin
    if (cl_cp_req.valid && cl_cp_req.flit.opcode != REQ_LCRD_RETURN && first_cl_req_cycle < 0)
      first_cl_req_cycle = cycle;
    if (cp_xp_req.valid && first_xp_req_cycle < 0) first_xp_req_cycle = cycle;
    if (xp_cp_dat.valid && first_xp_dat_cycle < 0) first_xp_dat_cycle = cycle;
    if (cp_cl_dat.valid && first_cl_dat_cycle < 0) first_cl_dat_cycle = cycle;
  end

  // MODEL CLUSTER: LINK AND CREDITS
  int cl_req_credits;
  int cl_rsp_credits;
  int cl_dat_credits;
  int cl_req_granted_total;
  int cl_given_rsp;  // credits the port holds from the cluster
  int cl_given_dat;
  int cl_given_snp;
  int cl_lcrd_seen;
  bit cl_grant_enable;
  bit cl_auto_ack;
  req_flit_t cl_req_tx[$];
  rsp_flit_t cl_rsp_tx[$];
  dat_flit_t cl_dat_tx[$];
  rsp_flit_t cl_rsp_rx[$];
  dat_flit_t cl_dat_rx[$];
  snp_flit_t cl_snp_rx[$];
  int cl_flit_without_credit;
  int cl_snoops_seen;
  int cl_bad_parity_rx;

  // drive the cluster side between clock edges
  always @(negedge clk) begin
    bit up_run;
    bit up_deactivate;
    cl_cp_req = '0;
    cl_cp_rsp = '0;
    cl_cp_dat = '0;
    cl_cp_rsp_crd = 1'b0;
    cl_cp_dat_crd = 1'b0;
    cl_cp_snp_crd = 1'b0;
    if (cl_cp_rst_n) begin
      up_run = cl_cp_up_active_req && cp_cl_up_active_ack;
      up_deactivate = !cl_cp_up_active_req && cp_cl_up_active_ack;
      if (up_deactivate) begin
        if (cl_req_credits > 0) begin
          cl_cp_req.valid = 1'b1;
          cl_cp_req.flit  = seal_req('0);
          cl_req_credits--;
        end
        if (cl_rsp_credits > 0) begin
          cl_cp_rsp.valid = 1'b1;
          cl_cp_rsp.flit  = seal_rsp('0);
          cl_rsp_credits--;
        end
        if (cl_dat_credits > 0) begin
          cl_cp_dat.valid = 1'b1;
          cl_cp_dat.flit  = seal_dat('0);
          cl_dat_credits--;
        end
      end else if (up_run) begin
        if (cl_req_credits > 0 && cl_req_tx.size() > 0) begin
          cl_cp_req.valid = 1'b1;
          cl_cp_req.flit  = cl_req_tx.pop_front();
          cl_req_credits--;
        end
        if (cl_rsp_credits > 0 && cl_rsp_tx.size() > 0) begin
          cl_cp_rsp.valid = 1'b1;
          cl_cp_rsp.flit  = cl_rsp_tx.pop_front();
          cl_rsp_credits--;
        end
        if (cl_dat_credits > 0 && cl_dat_tx.size() > 0) begin
          cl_cp_dat.valid = 1'b1;
          cl_cp_dat.flit  = cl_dat_tx.pop_front();
          cl_dat_credits--;
        end
      end
      if (cp_cl_down_active_req && cl_grant_enable) begin
        if (cl_given_rsp < ClusterDepth && $urandom_range(3) != 0) begin
          cl_cp_rsp_crd = 1'b1;
          cl_given_rsp++;
        end
        if (cl_given_dat < ClusterDepth && $urandom_range(3) != 0) begin
          cl_cp_dat_crd = 1'b1;
          cl_given_dat++;
        end
        if (cl_given_snp < ClusterDepth && $urandom_range(3) != 0) begin
          cl_cp_snp_crd = 1'b1;
          cl_given_snp++;
        end
      end
      if (cl_auto_ack) begin
        if (cp_cl_down_active_req && !cl_cp_down_active_ack && cl_given_rsp > 0) begin
          cl_cp_down_active_ack = 1'b1;
        end else if (!cp_cl_down_active_req && cl_cp_down_active_ack &&
                     cl_given_rsp == 0 && cl_given_dat == 0 && cl_given_snp == 0) begin
          cl_cp_down_active_ack = 1'b0;
        end
      end
    end else begin
      cl_req_credits = 0;
      cl_rsp_credits = 0;
      cl_dat_credits = 0;
      cl_given_rsp = 0;
      cl_given_dat = 0;
      cl_given_snp = 0;
      cl_cp_down_active_ack = 1'b0;
      cl_cp_up_active_req = 1'b0;
      cl_cp_syscoreq = 1'b0;
    end
  end

  // credits the port holds when it starts its down deactivation
  int   cl_lcrd_expected;
  int   cl_lcrd_base;
  logic cl_down_req_seen;

  always @(negedge clk) begin
    if (cl_down_req_seen && !cp_cl_down_active_req && cl_cp_down_active_ack) begin
      cl_lcrd_expected = cl_given_rsp + cl_given_dat + cl_given_snp;
      cl_lcrd_base = cl_lcrd_seen;
    end
    cl_down_req_seen = cp_cl_down_active_req;
  end

  // cluster side receive
  always @(posedge clk) begin
    if (cp_cl_req_crd) begin
      cl_req_credits++;
      cl_req_granted_total++;
    end
    if (cp_cl_rsp_crd) cl_rsp_credits++;
    if (cp_cl_dat_crd) cl_dat_credits++;
    if (cp_cl_rsp.valid) begin
      if (cl_given_rsp == 0) cl_flit_without_credit++;
      cl_given_rsp--;
      if (cp_cl_rsp.flit.hdr_par != rsp_hdr_parity(cp_cl_rsp.flit)) cl_bad_parity_rx++;
      if (cp_cl_rsp.flit.opcode == RSP_LCRD_RETURN) cl_lcrd_seen++;
      else cl_rsp_rx.push_back(cp_cl_rsp.flit);
    end
    if (cp_cl_dat.valid) begin
      if (cl_given_dat == 0) cl_flit_without_credit++;
      cl_given_dat--;
      if (cp_cl_dat.flit.hdr_par != dat_hdr_parity(cp_cl_dat.flit)) cl_bad_parity_rx++;
      if (cp_cl_dat.flit.opcode == DAT_LCRD_RETURN) cl_lcrd_seen++;
      else cl_dat_rx.push_back(cp_cl_dat.flit);
    end
    if (cp_cl_snp.valid) begin
      if (cl_given_snp == 0) cl_flit_without_credit++;
      cl_given_snp--;
      if (cp_cl_snp.flit.hdr_par != snp_hdr_parity(cp_cl_snp.flit)) cl_bad_parity_rx++;
      if (cp_cl_snp.flit.opcode == SNP_LCRD_RETURN) cl_lcrd_seen++;
      else begin
        cl_snp_rx.push_back(cp_cl_snp.flit);
        cl_snoops_seen++;
      end
    end
  end

  // MODEL CLUSTER: PROTOCOL AGENT
  // Outstanding requests by cluster TxnID, as the cluster sees them.
  typedef struct {
    req_op_e opcode;
    int      beats;
    bit      comp;
    bit      dbid;
    bit      acked;
  } cl_txn_t;

  cl_txn_t cl_open[int];
  int cl_next_txn;
  int cl_completed;
  int cl_wrong_txn;
  bit cl_auto_respond;  // answer completions and snoops
  bit cl_snoop_silent;
  bit cl_forward_one_beat;  // on Fwd snoops, forward beat 0 only and then go silent
  int cl_snoop_data_beats;  // snoops answered with this many beats of SnpRespData
  bit cl_cancel_writes;  // non-copy-back writes send WriteDataCancel

  function automatic req_flit_t make_request(req_op_e opcode, pa_t addr, int txn);
    req_flit_t flit;
    flit = '0;
    flit.qos = 4'(($urandom_range(3)) << 2);
    flit.tgt_id = 7'h7e;  // the port replaces it
    flit.src_id = 7'h7e;
    flit.txn_id = txn_id_t'(txn);
    flit.opcode = opcode;
    flit.addr = addr;
    flit.size = 3'd6;
    flit.allow_retry = 1'b1;
    flit.snp_attr = 1'b1;
    flit.exp_comp_ack = is_read(opcode) || opcode inside {REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE};
    return seal_req(flit);
  endfunction

  task automatic cluster_request(req_op_e opcode, pa_t addr);
    int txn;
    txn = cl_next_txn;
    cl_next_txn = (cl_next_txn + 7) % 1024;
    cl_open[txn] = '{opcode, 0, 0, 0, 0};
    cl_req_tx.push_back(make_request(opcode, addr, txn));
  endtask

  function automatic bit cl_txn_done(cl_txn_t t);
    if (is_read(t.opcode)) return t.beats == 2 && t.acked;
    if (is_write(t.opcode)) return t.comp && t.dbid;
    return t.comp && (t.acked || !(t.opcode inside {REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE}));
  endfunction

  task automatic cl_send_ack(int dbid, node_id_t home);
    rsp_flit_t ack;
    ack = '0;
    ack.tgt_id = home;
    ack.src_id = NodeId;
    ack.txn_id = txn_id_t'(dbid);
    ack.opcode = RSP_COMP_ACK;
    cl_rsp_tx.push_back(seal_rsp(ack));
  endtask

  task automatic cl_send_write_data(int dbid, req_op_e opcode);
    dat_flit_t beat;
    for (int b = 0; b < 2; b++) begin
      beat = '0;
      beat.tgt_id = 7'h7e;
      beat.src_id = NodeId;
      beat.txn_id = txn_id_t'(dbid);
      beat.opcode = is_copyback(opcode) ? DAT_COPY_BACK_WR_DATA :
          cl_cancel_writes ? DAT_WRITE_DATA_CANCEL : DAT_NON_COPY_BACK_WR_DATA;
      beat.resp = is_copyback(opcode) ? RESP_UD_PD : RESP_I;
      beat.data_id = 1'(b);
      beat.byte_en = '1;
      beat.data = random_data();
      cl_dat_tx.push_back(seal_dat(beat));
    end
  endtask

  task automatic cl_answer_snoop(snp_flit_t snoop);
    rsp_flit_t response;
    dat_flit_t beat;
    bit forward;
    forward = snoop.opcode inside {SNP_SHARED_FWD, SNP_CLEAN_FWD, SNP_ONCE_FWD,
                                   SNP_NOT_SHARED_DIRTY_FWD, SNP_UNIQUE_FWD};
    if (forward) begin
      for (int b = 0; b < (cl_forward_one_beat ? 1 : 2); b++) begin
        beat = '0;
        beat.tgt_id = snoop.fwd_nid;
        beat.src_id = NodeId;
        beat.txn_id = snoop.fwd_txn_id;
        beat.home_nid = snoop.src_id;
        beat.opcode = DAT_COMP_DATA;
        beat.resp = RESP_SC;
        beat.dbid = dbid_t'(snoop.txn_id);
        beat.data_id = 1'(b);
        beat.comp_ack_req = 1'b1;
        beat.byte_en = '1;
        beat.data = random_data();
        cl_dat_tx.push_back(seal_dat(beat));
      end
      if (cl_forward_one_beat) return;
    end
    if (cl_snoop_data_beats > 0) begin
      for (int b = 0; b < cl_snoop_data_beats; b++) begin
        beat = '0;
        beat.tgt_id = snoop.src_id;
        beat.src_id = NodeId;
        beat.txn_id = snoop.txn_id;
        beat.opcode = forward ? DAT_SNP_RESP_DATA_FWDED : DAT_SNP_RESP_DATA;
        beat.resp = RESP_I_PD;
        beat.fwd_state = forward ? RESP_SC : RESP_I;
        beat.data_id = 1'(b);
        beat.byte_en = '1;
        beat.data = random_data();
        cl_dat_tx.push_back(seal_dat(beat));
      end
      return;
    end
    response = '0;
    response.tgt_id = snoop.src_id;
    response.src_id = NodeId;
    response.txn_id = snoop.txn_id;
    response.opcode = forward ? RSP_SNP_RESP_FWDED : RSP_SNP_RESP;
    response.resp = RESP_I;
    response.fwd_state = forward ? RESP_SC : RESP_I;
    cl_rsp_tx.push_back(seal_rsp(response));
  endtask

  always @(posedge clk) begin
    #1;
    while (cl_rsp_rx.size() > 0 && cl_auto_respond) begin
      rsp_flit_t flit;
      int t;
      flit = cl_rsp_rx.pop_front();
      t = int'(flit.txn_id);
      if (flit.opcode == RSP_PCRD_GRANT) continue;
      if (!cl_open.exists(t)) begin
        cl_wrong_txn++;
        $display("cluster got %s for unknown txn %0d", flit.opcode.name(), t);
        continue;
      end
      if (flit.opcode inside {RSP_COMP, RSP_COMP_DBID_RESP}) cl_open[t].comp = 1;
      if (flit.opcode inside {RSP_DBID_RESP, RSP_COMP_DBID_RESP}) begin
        cl_open[t].dbid = 1;
        cl_send_write_data(int'(flit.dbid), cl_open[t].opcode);
      end
      if (flit.comp_ack_req && flit.opcode == RSP_COMP) begin
        cl_send_ack(int'(flit.dbid), flit.src_id);
        cl_open[t].acked = 1;
      end
      if (cl_txn_done(cl_open[t])) begin
        cl_open.delete(t);
        cl_completed++;
      end
    end
    while (cl_dat_rx.size() > 0 && cl_auto_respond) begin
      dat_flit_t flit;
      int t;
      flit = cl_dat_rx.pop_front();
      t = int'(flit.txn_id);
      if (!cl_open.exists(t)) begin
        cl_wrong_txn++;
        $display("cluster got data for unknown txn %0d", t);
        continue;
      end
      cl_open[t].beats++;
      if (cl_open[t].beats == 2 && flit.comp_ack_req) begin
        cl_send_ack(int'(flit.dbid), flit.home_nid);
        cl_open[t].acked = 1;
      end
      if (cl_txn_done(cl_open[t])) begin
        cl_open.delete(t);
        cl_completed++;
      end
    end
    while (cl_snp_rx.size() > 0 && cl_auto_respond && !cl_snoop_silent) begin
      cl_answer_snoop(cl_snp_rx.pop_front());
    end
  end

  // MODEL CROSSPOINT: CREDITS AND CAPTURE
  int xp_req_given;
  int xp_rsp_given;
  int xp_dat_given;
  int xp_rsp_credits;  // credits the port gave the crosspoint
  int xp_dat_credits;
  int xp_snp_credits;
  int xp_snp_granted_total;
  bit xp_grant_enable;
  int xp_flit_without_credit;
  req_flit_t xp_req_rx[$];
  rsp_flit_t xp_rsp_rx[$];
  dat_flit_t xp_dat_rx[$];
  rsp_flit_t xp_rsp_tx[$];
  dat_flit_t xp_dat_tx[$];
  snp_flit_t xp_snp_tx[$];

  always @(negedge clk) begin
    xp_cp_req_crd = 1'b0;
    xp_cp_rsp_crd = 1'b0;
    xp_cp_dat_crd = 1'b0;
    xp_cp_rsp = '0;
    xp_cp_dat = '0;
    xp_cp_snp = '0;
    if (rst_n && xp_grant_enable) begin
      if (xp_req_given < XpDepth && $urandom_range(4) != 0) begin
        xp_cp_req_crd = 1'b1;
        xp_req_given++;
      end
      if (xp_rsp_given < XpDepth && $urandom_range(4) != 0) begin
        xp_cp_rsp_crd = 1'b1;
        xp_rsp_given++;
      end
      if (xp_dat_given < XpDepth && $urandom_range(4) != 0) begin
        xp_cp_dat_crd = 1'b1;
        xp_dat_given++;
      end
    end
    if (rst_n) begin
      if (xp_rsp_credits > 0 && xp_rsp_tx.size() > 0) begin
        xp_cp_rsp.valid = 1'b1;
        xp_cp_rsp.flit  = xp_rsp_tx.pop_front();
        xp_rsp_credits--;
      end
      if (xp_dat_credits > 0 && xp_dat_tx.size() > 0) begin
        xp_cp_dat.valid = 1'b1;
        xp_cp_dat.flit  = xp_dat_tx.pop_front();
        xp_dat_credits--;
      end
      if (xp_snp_credits > 0 && xp_snp_tx.size() > 0) begin
        xp_cp_snp.valid = 1'b1;
        xp_cp_snp.flit  = xp_snp_tx.pop_front();
        xp_snp_credits--;
      end
    end
  end

  always @(posedge clk) begin
    if (cp_xp_rsp_crd) xp_rsp_credits++;
    if (cp_xp_dat_crd) xp_dat_credits++;
    if (cp_xp_snp_crd) begin
      xp_snp_credits++;
      xp_snp_granted_total++;
    end
    if (cp_xp_req.valid) begin
      if (xp_req_given == 0) xp_flit_without_credit++;
      xp_req_given--;
      xp_req_rx.push_back(cp_xp_req.flit);
    end
    if (cp_xp_rsp.valid) begin
      if (xp_rsp_given == 0) xp_flit_without_credit++;
      xp_rsp_given--;
      xp_rsp_rx.push_back(cp_xp_rsp.flit);
    end
    if (cp_xp_dat.valid) begin
      if (xp_dat_given == 0) xp_flit_without_credit++;
      xp_dat_given--;
      xp_dat_rx.push_back(cp_xp_dat.flit);
    end
  end

  // MODEL HOMES
  // Requests seen at the crosspoint are checked against the cluster's requests
  // in order and answered as a home would.
  typedef struct {
    int       fabric_txn;
    node_id_t home;
    req_op_e  opcode;
    bit       ack_expected;
    int       data_expected;
  } home_txn_t;

  home_txn_t home_by_dbid[int];
  req_flit_t home_last_request;
  req_flit_t cl_req_expected[$];
  int home_next_dbid;
  bit home_auto;
  int home_requests;
  int home_bad_request;
  int home_bad_response;
  int home_acks;
  int home_write_beats;
  int home_snoop_answers;
  int home_cancel_beats;

  function automatic bit same_request(req_flit_t sent, req_flit_t seen);
    req_flit_t a;
    req_flit_t b;
    a = sent;
    b = seen;
    a.hdr_par = 0;
    b.hdr_par = 0;
    a.tgt_id = 0;
    b.tgt_id = 0;
    a.src_id = 0;
    b.src_id = 0;
    a.txn_id = 0;
    b.txn_id = 0;
    a.age = 0;
    b.age = 0;
    return a == b;
  endfunction

  task automatic home_answer(req_flit_t request);
    rsp_flit_t response;
    dat_flit_t beat;
    int dbid;
    dbid = home_next_dbid;
    home_next_dbid = (home_next_dbid + 13) % 1024;
    home_by_dbid[dbid] = '{
        int'(request.txn_id),
        request.tgt_id,
        request.opcode,
        request.exp_comp_ack,
        0
    };
    if (is_read(request.opcode)) begin
      for (int b = 0; b < 2; b++) begin
        beat = '0;
        beat.tgt_id = NodeId;
        beat.src_id = request.tgt_id;
        beat.txn_id = request.txn_id;
        beat.home_nid = request.tgt_id;
        beat.opcode = DAT_COMP_DATA;
        beat.resp = RESP_SC;
        beat.dbid = dbid_t'(dbid);
        beat.data_id = 1'(b);
        beat.comp_ack_req = request.exp_comp_ack;
        beat.byte_en = '1;
        beat.data = random_data();
        xp_dat_tx.push_back(seal_dat(beat));
      end
    end else begin
      response = '0;
      response.tgt_id = NodeId;
      response.src_id = request.tgt_id;
      response.txn_id = request.txn_id;
      response.dbid = dbid_t'(dbid);
      if (is_write(request.opcode)) begin
        response.opcode = RSP_COMP_DBID_RESP;
        home_by_dbid[dbid].data_expected = 2;
        home_by_dbid[dbid].ack_expected = 0;
      end else begin
        response.opcode = RSP_COMP;
        response.comp_ack_req = request.exp_comp_ack;
      end
      xp_rsp_tx.push_back(seal_rsp(response));
    end
    if (!home_by_dbid[dbid].ack_expected && home_by_dbid[dbid].data_expected == 0) begin
      home_by_dbid.delete(dbid);
    end
  endtask

  // snoops outstanding at the model homes, by home txn
  typedef struct {
    node_id_t home;
    bit       forward;
    int       fwd_beats;
    bit       answered;
    bit       isolated_answer;
    bit       forwarded_answer;
    int       data_beats;
    int       poisoned_beats;
  } home_snoop_t;

  home_snoop_t home_snoops[int];
  int next_snoop_txn;

  task automatic home_snoop(snp_op_e opcode, pa_t addr);
    snp_flit_t snoop;
    snoop = '0;
    snoop.tgt_id = NodeId;
    snoop.src_id = Slice1;
    snoop.txn_id = txn_id_t'(next_snoop_txn);
    snoop.fwd_nid = OtherCluster;
    snoop.fwd_txn_id = txn_id_t'(100 + next_snoop_txn % 64);
    snoop.opcode = opcode;
    snoop.addr = addr;
    home_snoops[next_snoop_txn] = '{Slice1, opcode >= SNP_SHARED_FWD, 0, 0, 0, 0, 0, 0};
    next_snoop_txn = (next_snoop_txn + 3) % 1024;
    xp_snp_tx.push_back(seal_snp(snoop));
  endtask

  function automatic bit home_takes_snoop_data(dat_flit_t flit);
    int key;
    key = int'(flit.txn_id);
    if (!(flit.opcode inside {DAT_SNP_RESP_DATA, DAT_SNP_RESP_DATA_FWDED})) return 0;
    if (!home_snoops.exists(key) || home_snoops[key].answered) return 0;
    if (flit.data_par != data_byte_parity(flit.data)) return 0;
    return flit.tgt_id == home_snoops[key].home && flit.src_id == NodeId;
  endfunction

  function automatic bit home_takes_write_data(dat_flit_t flit);
    int key;
    dat_op_e expected;
    key = int'(flit.txn_id);
    if (!home_by_dbid.exists(key) || home_by_dbid[key].data_expected == 0) return 0;
    expected = is_copyback(home_by_dbid[key].opcode) ? DAT_COPY_BACK_WR_DATA :
        DAT_NON_COPY_BACK_WR_DATA;
    if (flit.opcode != expected &&
        !(flit.opcode == DAT_WRITE_DATA_CANCEL && expected == DAT_NON_COPY_BACK_WR_DATA))
      return 0;
    if (flit.data_par != data_byte_parity(flit.data)) return 0;
    return flit.tgt_id == home_by_dbid[key].home && flit.src_id == NodeId;
  endfunction

  // fabric-side observations
  rsp_flit_t xp_other_rsp[$];
  dat_flit_t xp_other_dat[$];
  req_flit_t xp_pcrd_returns[$];
  int xp_bad_parity_rx;

  always @(posedge clk) begin
    #2;
    while (xp_req_rx.size() > 0) begin
      req_flit_t seen;
      req_flit_t sent;
      seen = xp_req_rx.pop_front();
      if (seen.opcode == REQ_PCRD_RETURN && seen.txn_id == 0 && seen.src_id == NodeId &&
          cl_req_expected.size() == 0) begin
        xp_pcrd_returns.push_back(seen);
        continue;
      end
      if (cl_req_expected.size() == 0) begin
        home_bad_request++;
        $display("request at crosspoint with none expected: %p", seen);
        continue;
      end
      sent = cl_req_expected.pop_front();
      if (!same_request(
              sent, seen
          ) || seen.src_id != NodeId || seen.tgt_id != ref_target(
              sent.addr, sent.opcode == REQ_DVM_OP
          ) || (seen.hdr_par != req_hdr_parity(
              seen
          )) != (sent.hdr_par != req_hdr_parity(
              sent
          )) || (seen.opcode != REQ_PCRD_RETURN && int'(seen.txn_id) >= ReqEntries)) begin
        home_bad_request++;
        $display("request mismatch: sent %p seen %p expected target %h", sent, seen, ref_target(
                 sent.addr, sent.opcode == REQ_DVM_OP));
      end
      if (seen.opcode == REQ_PCRD_RETURN) begin
        xp_pcrd_returns.push_back(seen);
        continue;
      end
      home_requests++;
      home_last_request = seen;
      if (home_auto) home_answer(seen);
    end
    while (xp_rsp_rx.size() > 0) begin
      rsp_flit_t flit;
      int key;
      bit known_ack;
      bit known_snoop;
      flit = xp_rsp_rx.pop_front();
      if (flit.hdr_par != rsp_hdr_parity(flit)) xp_bad_parity_rx++;
      key = int'(flit.txn_id);
      known_ack = flit.opcode == RSP_COMP_ACK && home_by_dbid.exists(key);
      known_snoop = flit.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED} &&
          home_snoops.exists(key);
      if (known_ack)
        known_ack = home_by_dbid[key].ack_expected &&
          flit.tgt_id == home_by_dbid[key].home && flit.src_id == NodeId;
      if (known_snoop)
        known_snoop = !home_snoops[key].answered && flit.tgt_id == home_snoops[key].home;
      if (known_ack) begin
        home_by_dbid[key].ack_expected = 0;
        home_acks++;
        if (home_by_dbid[key].data_expected == 0) home_by_dbid.delete(key);
      end else if (known_snoop) begin
        home_snoops[key].answered = 1;
        home_snoops[key].isolated_answer = flit.isolated;
        home_snoops[key].forwarded_answer = flit.opcode == RSP_SNP_RESP_FWDED;
        home_snoop_answers++;
      end else begin
        xp_other_rsp.push_back(flit);
      end
    end
    while (xp_dat_rx.size() > 0) begin
      dat_flit_t flit;
      int key;
      flit = xp_dat_rx.pop_front();
      if (flit.hdr_par != dat_hdr_parity(flit)) xp_bad_parity_rx++;
      key = int'(flit.txn_id);
      if (home_takes_snoop_data(flit)) begin
        home_snoops[key].data_beats++;
        if (flit.opcode == DAT_SNP_RESP_DATA_FWDED) home_snoops[key].forwarded_answer = 1;
        if (flit.poison == '1) home_snoops[key].poisoned_beats++;
        if (home_snoops[key].data_beats == 2) begin
          home_snoops[key].answered = 1;
          home_snoop_answers++;
        end
      end else if (home_takes_write_data(flit)) begin
        home_by_dbid[key].data_expected--;
        home_write_beats++;
        if (flit.opcode == DAT_WRITE_DATA_CANCEL) home_cancel_beats++;
        if (home_by_dbid[key].data_expected == 0 && !home_by_dbid[key].ack_expected)
          home_by_dbid.delete(key);
        if (flit.poison != '0) xp_other_dat.push_back(flit);
      end else begin
        xp_other_dat.push_back(flit);
      end
    end
  end

  // TEST SEQUENCING
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // wait for a condition with a bound; a miss is a failure
  `define WAIT_FOR(COND, LIMIT, WHAT) \
    begin \
      int waited__; \
      waited__ = 0; \
      while (!(COND) && waited__ < (LIMIT)) begin \
        @(posedge clk); \
        #3; \
        waited__++; \
      end \
      check((COND), WHAT); \
    end

  task automatic reset_all(bit open_link);
    @(negedge clk);
    rst_n = 1'b0;
    noc_ready = 1'b0;
    cl_cp_rst_n = 1'b0;
    hn_cp_purge_busy = 1'b0;
    cl_grant_enable = 1;
    cl_auto_ack = 1;
    cl_auto_respond = 1;
    cl_snoop_silent = 0;
    cl_forward_one_beat = 0;
    cl_snoop_data_beats = 0;
    xp_grant_enable = 1;
    home_auto = 1;
    cl_req_tx.delete();
    cl_rsp_tx.delete();
    cl_dat_tx.delete();
    cl_rsp_rx.delete();
    cl_dat_rx.delete();
    cl_snp_rx.delete();
    cl_open.delete();
    cl_req_expected.delete();
    xp_rsp_tx.delete();
    xp_dat_tx.delete();
    xp_snp_tx.delete();
    xp_other_rsp.delete();
    xp_other_dat.delete();
    xp_pcrd_returns.delete();
    home_by_dbid.delete();
    home_snoops.delete();
    next_snoop_txn = 0;
    home_next_dbid = 0;
    cl_next_txn = 0;
    cl_req_credits = 0;
    cl_rsp_credits = 0;
    cl_dat_credits = 0;
    cl_req_granted_total = 0;
    cl_given_rsp = 0;
    cl_given_dat = 0;
    cl_given_snp = 0;
    cl_lcrd_seen = 0;
    xp_req_given = 0;
    xp_rsp_given = 0;
    xp_dat_given = 0;
    xp_rsp_credits = 0;
    xp_dat_credits = 0;
    xp_snp_credits = 0;
    xp_snp_granted_total = 0;
    cl_completed = 0;
    home_requests = 0;
    home_acks = 0;
    home_write_beats = 0;
    home_snoop_answers = 0;
    home_cancel_beats = 0;
    cl_cancel_writes = 0;
    cl_wrong_txn = 0;
    home_bad_request = 0;
    home_bad_response = 0;
    cl_flit_without_credit = 0;
    cl_snoops_seen = 0;
    xp_flit_without_credit = 0;
    cl_bad_parity_rx = 0;
    xp_bad_parity_rx = 0;
    ref_map_reset();
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(20);
    @(negedge clk);
    noc_ready   = 1'b1;
    cl_cp_rst_n = 1'b1;
    if (open_link) begin
      cl_cp_up_active_req = 1'b1;
      `WAIT_FOR(cp_cl_up_active_ack && cl_cp_down_active_ack, 200, "links reach run")
    end
  endtask

  // requests go through the expected list as they are queued
  task automatic send_request(req_op_e opcode, pa_t addr);
    cluster_request(opcode, addr);
    cl_req_expected.push_back(cl_req_tx[$]);
  endtask

  task automatic enter_domain();
    @(negedge clk);
    cl_cp_syscoreq = 1'b1;
    `WAIT_FOR(cp_cl_syscoack, 50, "SYSCOACK follows SYSCOREQ")
  endtask

  task automatic common_end_checks();
    check(cl_flit_without_credit == 0, "no flit to the cluster without a credit");
    check(xp_flit_without_credit == 0, "no flit to the crosspoint without a credit");
    check(home_bad_request == 0, "requests reach the crosspoint as sent, mapped and renamed");
    check(cl_wrong_txn == 0, "responses reach the cluster with its own TxnID");
  endtask

  pa_t random_line;

  // TEST: START-UP AND FIRST TRANSFER
  task automatic test_startup();
    int credits_before;
    test_name = "startup";
    reset_all(0);
    // hold noc_ready low with the cluster already asking
    @(negedge clk);
    noc_ready = 1'b0;
    cl_cp_up_active_req = 1'b1;
    wait_cycles(30);
    check(!cp_cl_up_active_ack && !cp_cl_down_active_req, "no activation before noc_ready");
    check(cl_req_credits == 0 && cl_rsp_credits == 0 && cl_dat_credits == 0,
          "no credits before noc_ready");
    @(negedge clk);
    noc_ready = 1'b1;
    `WAIT_FOR(cp_cl_up_active_ack, 10, "up link acknowledged after noc_ready")
    wait_cycles(20);
    check(cl_req_credits == UpDepth && cl_rsp_credits == UpDepth && cl_dat_credits == UpDepth,
          $sformatf("initial credits %0d %0d %0d", cl_req_credits, cl_rsp_credits, cl_dat_credits));
    `WAIT_FOR(cl_cp_down_active_ack, 50, "down link reaches run")
    first_cl_req_cycle = -1;
    first_xp_req_cycle = -1;
    first_xp_dat_cycle = -1;
    first_cl_dat_cycle = -1;
    send_request(REQ_READ_SHARED, 48'h0000_1234_5640);
    `WAIT_FOR(cl_completed == 1 && home_acks == 1, 200, "first read completes with CompAck")
    $display("port latency: request %0d cycles, data %0d cycles",
             first_xp_req_cycle - first_cl_req_cycle, first_cl_dat_cycle - first_xp_dat_cycle);
    check(first_xp_req_cycle - first_cl_req_cycle == 2, "request crosses the port in two cycles");
    check(first_cl_dat_cycle - first_xp_dat_cycle == 2, "data crosses the port in two cycles");
    credits_before = cl_req_granted_total;
    wait_cycles(10);
    check(cl_req_credits == UpDepth, "REQ credit returned after the first request");
    common_end_checks();
  endtask

  // TEST: RANDOM TRAFFIC WITH BACKPRESSURE
  task automatic test_traffic();
    logic [31:0] value;
    req_op_e ops[] = '{
        REQ_READ_SHARED,
        REQ_READ_UNIQUE,
        REQ_READ_ONCE,
        REQ_READ_NO_SNP,
        REQ_WRITE_BACK_FULL,
        REQ_WRITE_UNIQUE_FULL,
        REQ_WRITE_NO_SNP_PTL,
        REQ_CLEAN_UNIQUE,
        REQ_MAKE_INVALID,
        REQ_EVICT,
        REQ_DVM_OP,
        REQ_WRITE_EVICT_FULL
    };
    test_name = "traffic";
    reset_all(1);
    for (int i = 0; i < 600; i++) begin
      random_line = {$urandom, $urandom} & 48'hffff_ffff_ffc0;
      send_request(ops[$urandom_range(ops.size()-1)], random_line);
      if ($urandom_range(7) == 0) begin
        @(negedge clk);
        xp_grant_enable = $urandom_range(1);
        cl_grant_enable = $urandom_range(3) != 0;
      end
      if (i % 40 == 0) wait_cycles($urandom_range(30));
    end
    xp_grant_enable = 1;
    cl_grant_enable = 1;
    `WAIT_FOR(cl_completed == 600, 40000, $sformatf("600 requests complete (%0d)", cl_completed))
    wait_cycles(50);
    check(home_requests == 600, "every request reached a home once");
    check(home_by_dbid.size() == 0, "every CompAck and write beat reached its home");
    check(xp_other_rsp.size() == 0 && xp_other_dat.size() == 0, "no stray flits at the homes");
    check(xp_bad_parity_rx == 0 && cl_bad_parity_rx == 0, "no header parity damage");
    cfg_read(12'h308, value);
    check(value[6:0] == 0 && value[13:8] == 0, "occupancy reads zero after traffic");
    common_end_checks();
  endtask

  // TEST: ADDRESS MAP PROGRAMMING
  task automatic test_address_map();
    logic [31:0] value;
    test_name = "address_map";
    reset_all(1);
    cfg_read(12'h200, value);
    check(value == 32'h8001_0030, $sformatf("hash control reset value %08x", value));
    cfg_read(12'h220, value);
    check(value == 32'(Slice0), "hash target 0 reset value");
    cfg_read(12'h224, value);
    check(value == 32'(Slice1), "hash target 1 reset value");
    cfg_read(12'h20c, value);
    check(value == 32'hffff_ffff, "hash mask reset value");
    // region 3: 16 MiB at 0x8_1000_0000 to an I/O node; region 5 overlaps it
    cfg_write(12'h130, 32'h1000_0000);
    cfg_write(12'h134, 32'h0000_0008);
    cfg_write(12'h138, 32'h8000_0000 | (32'h5c << 16) | 32'd24);
    cfg_write(12'h150, 32'h1000_0000);
    cfg_write(12'h154, 32'h0000_0008);
    cfg_write(12'h158, 32'h8000_0000 | (32'h22 << 16) | 32'd30);
    ref_region_valid[3]  = 1;
    ref_region_base[3]   = 64'h8_1000_0000;
    ref_region_size[3]   = 24;
    ref_region_target[3] = 7'h5c;
    ref_region_valid[5]  = 1;
    ref_region_base[5]   = 64'h8_1000_0000;
    ref_region_size[5]   = 30;
    ref_region_target[5] = 7'h22;
    cfg_read(12'h138, value);
    check(value == (32'h8000_0000 | (32'h5c << 16) | 32'd24), "region control reads back");
    // hash over bit 7 only, four targets
    cfg_write(12'h20c, 32'h0000_0002);
    cfg_write(12'h210, 32'h0);
    cfg_write(12'h200, 32'h8002_0030);
    cfg_write(12'h228, 32'h12);
    cfg_write(12'h22c, 32'h3a);
    ref_hash_mask = 64'h2;
    ref_hash_slices = 4;
    ref_hash_target[2] = 7'h12;
    ref_hash_target[3] = 7'h3a;
    send_request(REQ_READ_ONCE, 48'h8_1000_0040);
    send_request(REQ_READ_ONCE, 48'h8_10ff_ffc0);
    send_request(REQ_READ_ONCE, 48'h8_1100_0000);
    send_request(REQ_READ_ONCE, 48'h8_4000_0000);
    send_request(REQ_READ_ONCE, 48'h0_0000_0080);
    send_request(REQ_READ_ONCE, 48'h0_0000_00c0);
    send_request(REQ_DVM_OP, 48'h8_1000_0000);
    for (int i = 0; i < 40; i++)
      send_request(REQ_READ_ONCE, {$urandom, $urandom} & 48'hffff_ffff_ffc0);
    `WAIT_FOR(cl_completed == 47, 5000, "mapped requests complete")
    // eight slices over PA[17:6]
    cfg_write(12'h20c, 32'h0000_0fff);
    cfg_write(12'h200, 32'h8003_0030);
    for (int t = 0; t < 8; t++) begin
      cfg_write(12'h220 + 4 * t, 32'h02 + 32'(t * 8));
      ref_hash_target[t] = node_id_t'(7'h02 + 7'(t * 8));
    end
    ref_hash_mask   = 64'hfff;
    ref_hash_slices = 8;
    for (int i = 0; i < 16; i++)
      send_request(REQ_READ_ONCE, {$urandom, $urandom} & 48'h0000_0003_ffc0);
    `WAIT_FOR(cl_completed == 63, 3000, "eight-slice requests complete")
    begin
      logic [31:0] value_hi;
      cfg_write(12'h208, 32'h0000_1234);
      cfg_read(12'h208, value_hi);
      check(value_hi == 32'h1234, "hash base high reads back");
      cfg_write(12'h208, 32'h0);
    end
    // hash group off: everything unmapped goes to the misc node
    cfg_write(12'h200, 32'h0002_0030);
    ref_hash_valid = 0;
    send_request(REQ_READ_ONCE, 48'h0_0000_0080);
    send_request(REQ_READ_ONCE, 48'h8_1000_0080);
    `WAIT_FOR(cl_completed == 65, 2000, "default target requests complete")
    common_end_checks();
  endtask

  // TEST: 64-REQUEST CAP
  task automatic test_request_cap();
    logic [31:0] value;
    test_name = "request_cap";
    reset_all(1);
    home_auto = 0;
    for (int i = 0; i < 70; i++) send_request(REQ_READ_SHARED, 48'h10_0000 + 48'(i * 64));
    wait_cycles(400);
    check(home_requests == ReqEntries, $sformatf("exactly 64 requests leave (%0d)", home_requests));
    check(cl_req_credits == 0, "cluster holds no REQ credit at the cap");
    check(cl_req_tx.size() == 6, "six requests wait at the cluster");
    cfg_read(12'h308, value);
    check(value[6:0] == 7'd64, $sformatf("occupancy shows 64 requests (%0d)", value[6:0]));
    // complete one request, and exactly one more leaves
    begin
      req_flit_t fake;
      fake = '0;
      fake.txn_id = 10'd5;
      fake.tgt_id = ref_target(48'h10_0000 + 48'(5 * 64), 0);
      fake.opcode = REQ_READ_SHARED;
      fake.exp_comp_ack = 1'b1;
      home_answer(fake);
    end
    wait_cycles(300);
    check(home_requests == ReqEntries + 1, $sformatf(
          "one more request after a completion (%0d)", home_requests));
    check(cl_req_tx.size() == 5, "five requests still wait");
    common_end_checks();
  endtask

  // TEST: SNOOP TABLE FULL
  task automatic test_snoop_full();
    logic [31:0] value;
    test_name = "snoop_full";
    reset_all(1);
    enter_domain();
    cl_snoop_silent = 1;
    for (int i = 0; i < 40; i++) home_snoop(SNP_SHARED, 48'h2000 + 48'(i * 64));
    wait_cycles(300);
    check(cl_snp_rx.size() == SnpEntries, $sformatf(
          "32 snoops reach the cluster (%0d)", cl_snp_rx.size()));
    check(xp_snp_granted_total == SnpEntries, $sformatf(
          "SNP credits stop at 32 (%0d)", xp_snp_granted_total));
    check(xp_snp_tx.size() == 8, "eight snoops wait at the crosspoint");
    cfg_read(12'h308, value);
    check(value[13:8] == 6'd32, "occupancy shows 32 snoops");
    // one answer frees one entry
    cl_answer_snoop(cl_snp_rx.pop_front());
    wait_cycles(60);
    check(cl_snp_rx.size() == SnpEntries, "one more snoop after one answer");
    check(xp_snp_tx.size() == 7, "seven snoops wait");
    cl_snoop_silent = 0;
    `WAIT_FOR(home_snoop_answers == 40, 2000, "every snoop answered")
    common_end_checks();
  endtask

  // TEST: DOMAIN EXIT WITH SNOOPS IN FLIGHT
  task automatic test_domain_exit();
    int answered_by_cluster;
    test_name = "domain_exit";
    reset_all(1);
    check(!cp_mn_in_domain && !cp_cl_syscoack, "cluster starts out of the domain");
    home_snoop(SNP_SHARED, 48'h3000);
    `WAIT_FOR(home_snoop_answers == 1, 200, "snoop out of the domain answered by proxy")
    check(cl_snp_rx.size() == 0, "no snoop forwarded out of the domain");
    check(home_snoops[0].answered && !home_snoops[0].isolated_answer,
          "proxy answer is SnpResp without the isolated flag");
    enter_domain();
    check(cp_mn_in_domain, "in-domain indication follows entry");
    cl_snoop_silent = 1;
    for (int i = 0; i < 4; i++) home_snoop(SNP_UNIQUE, 48'h4000 + 48'(i * 64));
    `WAIT_FOR(cl_snp_rx.size() == 4, 200, "four snoops forwarded in the domain")
    @(negedge clk);
    cl_cp_syscoreq = 1'b0;
    wait_cycles(20);
    check(cp_cl_syscoack, "SYSCOACK held while snoops are outstanding");
    check(!cp_mn_in_domain, "DVM indication drops at the start of the exit");
    home_snoop(SNP_SHARED, 48'h5000);
    `WAIT_FOR(home_snoop_answers == 2, 200, "snoop during the exit answered by proxy")
    check(cl_snp_rx.size() == 4, "snoop during the exit not forwarded");
    wait_cycles(100);
    check(cp_cl_syscoack, "SYSCOACK still held");
    while (cl_snp_rx.size() > 0) cl_answer_snoop(cl_snp_rx.pop_front());
    `WAIT_FOR(home_snoop_answers == 6, 200, "the cluster's answers reach the home")
    `WAIT_FOR(!cp_cl_syscoack, 50, "SYSCOACK falls once nothing is outstanding")
    home_snoop(SNP_ONCE_FWD, 48'h6000);
    `WAIT_FOR(home_snoop_answers == 7, 200, "snoop after the exit answered by proxy")
    check(!cp_hn_isolate, "an orderly exit does not isolate");
    common_end_checks();
  endtask

  // TEST: LINE-MOVING REQUESTS OUT OF THE DOMAIN
  task automatic expect_domain_record(req_op_e opcode, pa_t addr);
    logic [31:0] status;
    logic [31:0] address;
    logic [31:0] syndrome;
    cfg_read(12'h080, status);
    cfg_read(12'h084, address);
    cfg_read(12'h08c, syndrome);
    check(status[0] && status[2] && status[5:4] == 2'(ERR_UNCONTAINABLE), $sformatf(
          "%s out of the domain: uncontainable record with address, status %08x", opcode.name(),
          status));
    check(address == addr[31:0], $sformatf("%s out of the domain: address %08x, expected %08x",
                                           opcode.name(), address, addr[31:0]));
    check(syndrome[23:16] == 8'd3 && syndrome[15:0] == 16'(opcode), $sformatf(
          "%s out of the domain: syndrome %08x, expected source 3 and the opcode", opcode.name(),
          syndrome));
    cfg_write(12'h080, 32'h1);
  endtask

  task automatic expect_no_record(string what);
    logic [31:0] status;
    cfg_read(12'h080, status);
    check(!status[0], $sformatf("%s: no error record, status %08x", what, status));
  endtask

  task automatic test_domain_rule();
    pa_t line;
    test_name = "domain_rule";
    reset_all(1);

    // requests allowed out of the domain
    send_request(REQ_READ_ONCE, 48'h12_0000);
    send_request(REQ_WRITE_NO_SNP_FULL, 48'h12_0040);
    send_request(REQ_CLEAN_INVALID, 48'h12_0080);
    send_request(REQ_WRITE_UNIQUE_FULL, 48'h12_00c0);
    `WAIT_FOR(cl_completed == 4, 400, "allowed requests complete out of the domain")
    expect_no_record("allowed requests out of the domain");
    check(!cp_misc_irq.critical, "no critical interrupt for allowed requests");

    // A ReadUnique out of the domain is served, and the snoop that takes the
    // line from the cluster is answered by the port, so a store to the copy
    // would be lost.
    line = 48'h12_3440;
    send_request(REQ_READ_UNIQUE, line);
    `WAIT_FOR(cl_completed == 5, 300, "ReadUnique out of the domain served")
    home_snoop(SNP_UNIQUE, line);
    `WAIT_FOR(home_snoop_answers == 1, 200, "snoop of the line answered")
    check(cl_snp_rx.size() == 0 && cl_snoops_seen == 0, "snoop not forwarded out of the domain");
    check(home_snoops[0].answered && !home_snoops[0].isolated_answer &&
          home_snoops[0].data_beats == 0, "the port answers SnpResp_I for the cluster");
    check(cp_misc_irq.critical, "critical interrupt raised");
    check(!cp_hn_isolate, "the broken rule does not isolate");
    expect_domain_record(REQ_READ_UNIQUE, line);

    // every other line-moving request
    begin
      req_op_e ops[] = '{
          REQ_READ_SHARED,
          REQ_READ_CLEAN,
          REQ_READ_NOT_SHARED_DIRTY,
          REQ_CLEAN_UNIQUE,
          REQ_MAKE_UNIQUE,
          REQ_EVICT,
          REQ_WRITE_BACK_FULL,
          REQ_WRITE_BACK_PTL,
          REQ_WRITE_CLEAN_FULL,
          REQ_WRITE_EVICT_FULL
      };
      foreach (ops[i]) begin
        line = 48'h13_0000 + 48'(i * 64);
        send_request(ops[i], line);
        `WAIT_FOR(cl_completed == 6 + i, 300, $sformatf("%s out of the domain served",
                                                         ops[i].name()))
        expect_domain_record(ops[i], line);
      end
    end

    // in the domain nothing is recorded
    enter_domain();
    send_request(REQ_READ_UNIQUE, 48'h14_0000);
    send_request(REQ_WRITE_BACK_FULL, 48'h14_0040);
    send_request(REQ_EVICT, 48'h14_0080);
    `WAIT_FOR(cl_completed == 18, 400, "requests in the domain complete")
    expect_no_record("line-moving requests in the domain");

    // after an orderly exit a CopyBack is recorded again
    @(negedge clk);
    cl_cp_syscoreq = 1'b0;
    `WAIT_FOR(!cp_cl_syscoack, 100, "SYSCOACK falls after the exit")
    line = 48'h15_0000;
    send_request(REQ_WRITE_BACK_FULL, line);
    `WAIT_FOR(cl_completed == 19 && home_by_dbid.size() == 0, 300,
              "CopyBack after the exit served")
    expect_domain_record(REQ_WRITE_BACK_FULL, line);
    common_end_checks();
  endtask

  // TEST: LINK DEACTIVATION AND REACTIVATION IN MID-TRAFFIC
  task automatic test_link_cycle();
    test_name = "link_cycle";
    reset_all(1);
    for (int i = 0; i < 40; i++)
      send_request(i % 3 == 0 ? REQ_WRITE_BACK_FULL : REQ_READ_CLEAN, 48'h7_0000 + 48'(i * 64));
    wait_cycles(12);
    // stop sending new requests; the rest stay queued at the cluster
    @(negedge clk);
    cl_cp_up_active_req = 1'b0;
    wait_cycles(2);
    check(cp_cl_up_active_ack, "ack held while credits are out");
    `WAIT_FOR(!cp_cl_up_active_ack, 100, "up link stops once every credit is back")
    check(cl_req_credits == 0 && cl_rsp_credits == 0 && cl_dat_credits == 0,
          "cluster handed every credit back");
    // responses still flow, but CompAcks and write data need the up link again
    wait_cycles(200);
    check(cp_cl_down_active_req, "down link stays up while requests are open");
    @(negedge clk);
    cl_cp_up_active_req = 1'b1;
    `WAIT_FOR(cp_cl_up_active_ack, 20, "up link reactivated")
    wait_cycles(15);
    check(cl_req_credits + (40 - cl_req_tx.size()) >= 0, "credits granted afresh");
    `WAIT_FOR(cl_completed == 40, 5000, "all 40 requests complete after reactivation")
    `WAIT_FOR(cl_rsp_tx.size() == 0 && cl_dat_tx.size() == 0, 100, "cluster sent its last flits")
    // full stop: up first, then the port stops the down link
    @(negedge clk);
    cl_cp_up_active_req = 1'b0;
    `WAIT_FOR(!cp_cl_up_active_ack, 100, "up link stops")
    `WAIT_FOR(!cp_cl_down_active_req, 100, "port deactivates the down link when idle")
    `WAIT_FOR(!cl_cp_down_active_ack, 200, "down link reaches stop")
    check(cl_given_rsp == 0 && cl_given_dat == 0 && cl_given_snp == 0,
          "port returned every cluster credit as LCrdReturn");
    check(
        cl_lcrd_expected > 0 && cl_lcrd_seen - cl_lcrd_base == cl_lcrd_expected, $sformatf(
        "one LCrdReturn per credit held (%0d of %0d)", cl_lcrd_seen - cl_lcrd_base, cl_lcrd_expected
        ));
    check(!cp_hn_isolate, "orderly deactivation does not isolate");
    // reactivate both ways and run a transfer
    @(negedge clk);
    cl_cp_up_active_req = 1'b1;
    `WAIT_FOR(cp_cl_up_active_ack && cl_cp_down_active_ack, 100, "links reopen")
    wait_cycles(20);
    check(cl_req_credits == UpDepth, "REQ credits granted afresh");
    send_request(REQ_READ_SHARED, 48'h9_0000);
    `WAIT_FOR(cl_completed == 41, 300, "transfer after reopening")
    common_end_checks();
  endtask

  // TEST: PARTNER RESET WITH ITEMS OWED
  task automatic test_partner_reset();
    logic [31:0] value;
    int acks_before;
    test_name = "partner_reset";
    reset_all(1);
    enter_domain();
    cl_auto_respond = 0;
    send_request(REQ_READ_UNIQUE, 48'ha_0000);
    send_request(REQ_WRITE_BACK_FULL, 48'ha_0040);
    send_request(REQ_WRITE_NO_SNP_FULL, 48'ha_0080);
    home_snoop(SNP_CLEAN_INVALID, 48'hb_0000);
    `WAIT_FOR(cl_dat_rx.size() == 2 && cl_rsp_rx.size() == 2 && cl_snp_rx.size() == 1, 300,
              "responses and snoop delivered")
    // a read answered later than the reset
    home_auto = 0;
    send_request(REQ_READ_SHARED, 48'ha_00c0);
    `WAIT_FOR(home_requests == 4, 200, "late read reached its home")
    @(negedge clk);
    cl_cp_rst_n = 1'b0;
    `WAIT_FOR(cp_hn_isolate, 4, "cluster reset isolates at once")
    check(!cp_cl_up_active_ack && !cp_cl_down_active_req && !cp_cl_syscoack,
          "link and domain drop with the reset");
    check(!cp_mn_in_domain, "isolated cluster leaves the DVM domain");
    `WAIT_FOR(home_snoop_answers == 1, 200, "owed snoop answered by proxy")
    check(home_snoops[0].isolated_answer, "proxy snoop answer carries the isolated flag");
    `WAIT_FOR(home_acks == 1 && home_write_beats == 4, 300, "owed CompAck and write data sent")
    check(xp_other_dat.size() == 4, "proxy write data recorded");
    foreach (xp_other_dat[i]) check(xp_other_dat[i].poison == '1, "proxy write data poisoned");
    // the link must not reopen while the old read is open, or its CompData
    // could complete a new read that reuses the TxnID
    cfg_read(12'h304, value);
    check(value[5] && !value[7], $sformatf("clear not allowed with a read in flight %08x", value));
    cfg_write(12'h304, 32'h8000_0000);
    check(cp_hn_isolate, "clear ignored with a read in flight");
    // the late read completes at the home; the port absorbs it and owes a CompAck
    acks_before = home_acks;
    begin
      req_flit_t late;
      late = '0;
      late.txn_id = 10'(3);
      late.tgt_id = ref_target(48'ha_00c0, 0);
      late.opcode = REQ_READ_SHARED;
      late.exp_comp_ack = 1'b1;
      home_answer(late);
    end
    `WAIT_FOR(home_acks == acks_before + 1, 200, "absorbed CompData answered with CompAck")
    check(cl_dat_rx.size() == 2, "nothing delivered to the isolated cluster");
    // snoops and grants arriving now
    home_snoop(SNP_SHARED, 48'hc_0000);
    `WAIT_FOR(home_snoop_answers == 2, 200, "new snoop answered by proxy")
    begin
      rsp_flit_t grant;
      grant = '0;
      grant.tgt_id = NodeId;
      grant.src_id = Slice0;
      grant.opcode = RSP_PCRD_GRANT;
      grant.pcrd_type = 2'd2;
      xp_rsp_tx.push_back(seal_rsp(grant));
    end
    `WAIT_FOR(xp_pcrd_returns.size() == 1, 200, "late grant returned at once")
    if (xp_pcrd_returns.size() == 1) begin
      check(xp_pcrd_returns[0].tgt_id == Slice0 && xp_pcrd_returns[0].pcrd_type == 2'd2,
            "grant returned to its home and class");
    end
    cfg_read(12'h080, value);
    check(value[0] && value[5:4] == 2'(ERR_UNCORRECTED), $sformatf("error record %08x", value));
    check(cp_misc_irq.recovery, "recovery interrupt raised");
    // clearing waits for the purge
    @(negedge clk);
    hn_cp_purge_busy = 1'b1;
    cl_cp_rst_n = 1'b1;
    cfg_read(12'h304, value);
    check(value[0] && value[3] && !value[7], $sformatf("clear not yet allowed %08x", value));
    cfg_write(12'h304, 32'h8000_0000);
    check(cp_hn_isolate, "clear ignored while the purge runs");
    @(negedge clk);
    hn_cp_purge_busy = 1'b0;
    cfg_read(12'h304, value);
    check(value[7], $sformatf("clear allowed once the purge ends %08x", value));
    cfg_write(12'h304, 32'h8000_0000);
    check(!cp_hn_isolate, "isolation cleared");
    @(negedge clk);
    cl_auto_respond = 1;
    cl_rsp_rx.delete();
    cl_dat_rx.delete();
    cl_snp_rx.delete();
    cl_open.delete();
    home_auto = 1;
    cl_cp_up_active_req = 1'b1;
    `WAIT_FOR(cp_cl_up_active_ack && cl_cp_down_active_ack, 200, "link reopens after the clear")
    send_request(REQ_READ_SHARED, 48'hd_0000);
    `WAIT_FOR(cl_completed == 1, 300, "transfer after the clear")
    enter_domain();
    common_end_checks();
  endtask

  // TEST: SNOOP TIMEOUT, ISOLATION AND PROXY ANSWERS
  task automatic test_timeout();
    logic [31:0] value;
    int snoop_cycle;
    int isolate_cycle;
    test_name = "timeout";
    reset_all(1);
    cfg_read(12'h300, value);
    check(value == 32'd4096, "timeout reset value is 4,096 cycles");
    cfg_write(12'h300, 32'd300);
    enter_domain();
    // a grant the cluster never uses
    begin
      rsp_flit_t grant;
      grant = '0;
      grant.tgt_id = NodeId;
      grant.src_id = Slice0;
      grant.opcode = RSP_PCRD_GRANT;
      grant.pcrd_type = 2'd1;
      xp_rsp_tx.push_back(seal_rsp(grant));
    end
    wait_cycles(100);
    cl_forward_one_beat = 1;
    home_snoop(SNP_UNIQUE_FWD, 48'he_0000);
    `WAIT_FOR(cl_snoops_seen == 1, 50, "Fwd snoop delivered")
    wait_cycles(2);
    snoop_cycle = cycle;
    cl_auto_respond = 0;
    send_request(REQ_WRITE_UNIQUE_FULL, 48'he_1000);
    `WAIT_FOR(cl_rsp_rx.size() == 1, 300, "write's CompDBIDResp delivered")
    `WAIT_FOR(cp_hn_isolate, 600, "silent cluster isolated")
    isolate_cycle = cycle;
    $display("grant owed from about cycle %0d, isolated at %0d", snoop_cycle - 100, isolate_cycle);
    check(isolate_cycle - (snoop_cycle - 100) <= 300 + 64, $sformatf(
          "isolation within timeout plus 64 (%0d)", isolate_cycle - snoop_cycle + 100));
    `WAIT_FOR(home_snoop_answers == 1, 300, "Fwd snoop answered by proxy")
    check(home_snoops[0].isolated_answer && home_snoops[0].forwarded_answer,
          "proxy says data was forwarded, with the isolated flag");
    `WAIT_FOR(xp_pcrd_returns.size() == 1, 300, "unused grant returned")
    `WAIT_FOR(home_write_beats == 2, 300, "owed write data sent poisoned")
    // forwarded beat 0 from the cluster, beat 1 poisoned from the proxy
    begin
      int beat0;
      int beat1;
      beat0 = 0;
      beat1 = 0;
      foreach (xp_other_dat[i]) begin
        if (xp_other_dat[i].opcode == DAT_COMP_DATA && xp_other_dat[i].tgt_id == OtherCluster &&
            xp_other_dat[i].home_nid == Slice1 && xp_other_dat[i].dbid == 10'd0) begin
          if (xp_other_dat[i].data_id == 0 && xp_other_dat[i].poison == '0) beat0++;
          if (xp_other_dat[i].data_id == 1 && xp_other_dat[i].poison == '1) beat1++;
        end
      end
      check(beat0 == 1, "cluster's forwarded beat reached the requester");
      check(beat1 == 1, "missing forwarded beat sent poisoned to the requester");
    end
    cfg_read(12'h304, value);
    check(value[1] && !value[2], "cause shows a timeout");
    common_end_checks();
  endtask

  // TEST: PARITY AT INGRESS
  task automatic test_parity();
    logic [31:0] value;
    req_flit_t request;
    test_name = "parity";
    reset_all(1);
    cluster_request(REQ_READ_ONCE, 48'hf_0000);
    request = cl_req_tx.pop_back();
    request.hdr_par = !request.hdr_par;
    cl_req_tx.push_back(request);
    cl_req_expected.push_back(request);
    `WAIT_FOR(home_requests == 1, 200, "bad-header request forwarded")
    cfg_read(12'h080, value);
    check(value[0] && value[5:4] == 2'(ERR_UNCONTAINABLE), $sformatf(
          "uncontainable record %08x", value));
    check(cp_misc_irq.critical, "critical interrupt raised");
    `WAIT_FOR(cl_completed == 1, 300, "request with bad header still completes")
    // a write whose beat 1 has a bad byte in granule 2
    home_auto = 1;
    send_request(REQ_WRITE_NO_SNP_FULL, 48'hf_1000);
    begin
      int waited;
      waited = 0;
      while (cl_dat_tx.size() == 0 && waited < 200) begin
        @(posedge clk);
        #3;
        waited++;
      end
    end
    if (cl_dat_tx.size() == 2) begin
      dat_flit_t beat;
      beat = cl_dat_tx.pop_back();
      beat.data[8*20] = !beat.data[8*20];
      cl_dat_tx.push_back(beat);
    end
    `WAIT_FOR(home_write_beats == 2, 300, "write data delivered")
    check(xp_other_dat.size() == 1 && xp_other_dat[0].poison == 4'b0100,
          "bad byte poisons its granule only");
    check(xp_bad_parity_rx == 0, "poisoned beat leaves with good header parity");
    cfg_read(12'h080, value);
    check(value[12] && value[14], $sformatf("deferred and uncontainable both held %08x", value));
    check(!cp_hn_isolate, "parity errors do not isolate");
  endtask


  // TEST: RETRY, GRANTS AND THEIR COUNTS
  task automatic test_retry();
    logic [31:0] value;
    rsp_flit_t flit;
    req_flit_t resend;
    req_flit_t give_back;
    int fabric_txn;
    test_name = "retry";
    reset_all(1);
    home_auto = 0;
    cl_auto_respond = 0;
    send_request(REQ_READ_SHARED, 48'h11_0000);
    `WAIT_FOR(home_requests == 1, 100, "request reached its home")
    fabric_txn = 0;
    flit = '0;
    flit.tgt_id = NodeId;
    flit.src_id = ref_target(48'h11_0000, 0);
    flit.txn_id = txn_id_t'(fabric_txn);
    flit.opcode = RSP_RETRY_ACK;
    flit.pcrd_type = 2'd1;
    xp_rsp_tx.push_back(seal_rsp(flit));
    `WAIT_FOR(cl_rsp_rx.size() == 1, 100, "RetryAck delivered")
    if (cl_rsp_rx.size() == 1) begin
      check(cl_rsp_rx[0].opcode == RSP_RETRY_ACK && cl_rsp_rx[0].txn_id == 10'd0,
            "RetryAck carries the cluster's TxnID");
    end
    wait_cycles(5);
    cfg_read(12'h308, value);
    check(value[6:0] == 0 && value[31:24] == 1, $sformatf(
          "entry freed, one grant awaited %08x", value));
    flit.opcode = RSP_PCRD_GRANT;
    flit.txn_id = '0;
    xp_rsp_tx.push_back(seal_rsp(flit));
    `WAIT_FOR(cl_rsp_rx.size() == 2, 100, "PCrdGrant delivered")
    wait_cycles(5);
    cfg_read(12'h308, value);
    check(value[22:16] == 1 && value[31:24] == 0, $sformatf("one unused grant counted %08x", value
          ));
    // resend with the grant
    resend = make_request(REQ_READ_SHARED, 48'h11_0000, 0);
    resend.allow_retry = 1'b0;
    resend.pcrd_type = 2'd1;
    resend = seal_req(resend);
    cl_req_tx.push_back(resend);
    cl_req_expected.push_back(resend);
    `WAIT_FOR(home_requests == 2, 100, "resent request reached its home")
    wait_cycles(5);
    cfg_read(12'h308, value);
    check(value[22:16] == 0 && value[6:0] == 1, $sformatf("grant used by the resend %08x", value));
    // a second grant handed back by the cluster
    flit.opcode = RSP_PCRD_GRANT;
    flit.pcrd_type = 2'd3;
    xp_rsp_tx.push_back(seal_rsp(flit));
    `WAIT_FOR(cl_rsp_rx.size() == 3, 100, "second PCrdGrant delivered")
    give_back = '0;
    give_back.tgt_id = flit.src_id;
    give_back.src_id = NodeId;
    give_back.opcode = REQ_PCRD_RETURN;
    give_back.pcrd_type = 2'd3;
    give_back = seal_req(give_back);
    cl_req_tx.push_back(give_back);
    `WAIT_FOR(xp_pcrd_returns.size() == 1, 100, "PCrdReturn reaches the home")
    if (xp_pcrd_returns.size() == 1) begin
      check(xp_pcrd_returns[0].tgt_id == flit.src_id && xp_pcrd_returns[0].src_id == NodeId,
            "PCrdReturn keeps its target");
    end
    wait_cycles(5);
    cfg_read(12'h308, value);
    check(value[22:16] == 0, "returned grant no longer counted");
    check(!cp_hn_isolate, "no isolation");
  endtask

  // TEST: DIRECT CACHE TRANSFER FROM THIS CLUSTER
  task automatic test_forward();
    int found;
    test_name = "forward";
    reset_all(1);
    enter_domain();
    home_snoop(SNP_SHARED_FWD, 48'h12_0000);
    `WAIT_FOR(home_snoop_answers == 1, 200, "Fwd snoop answered")
    check(home_snoops[0].forwarded_answer && !home_snoops[0].isolated_answer,
          "SnpRespFwded reaches the home");
    wait_cycles(10);
    found = 0;
    foreach (xp_other_dat[i]) begin
      if (xp_other_dat[i].opcode == DAT_COMP_DATA && xp_other_dat[i].tgt_id == OtherCluster &&
          xp_other_dat[i].txn_id == 10'd100 && xp_other_dat[i].dbid == 10'd0 &&
          xp_other_dat[i].home_nid == Slice1 && xp_other_dat[i].src_id == NodeId &&
          xp_other_dat[i].poison == '0)
        found++;
    end
    check(found == 2, $sformatf("both forwarded beats reach the requester (%0d)", found));
    // forwarded with dirty data back to the home
    cl_snoop_data_beats = 2;
    home_snoop(SNP_NOT_SHARED_DIRTY_FWD, 48'h12_0040);
    `WAIT_FOR(home_snoop_answers == 2, 200, "SnpRespDataFwded reaches the home")
    check(
        home_snoops[3].forwarded_answer && home_snoops[3].data_beats == 2 &&
          home_snoops[3].poisoned_beats == 0,
        "two clean SnpRespDataFwded beats");
    wait_cycles(10);
    found = 0;
    foreach (xp_other_dat[i]) begin
      if (xp_other_dat[i].opcode == DAT_COMP_DATA && xp_other_dat[i].dbid == 10'd3) found++;
    end
    check(found == 2, "its two CompData beats reach the requester");
    // writes cancelled by the cluster
    cl_cancel_writes = 1;
    for (int i = 0; i < 3; i++) send_request(REQ_WRITE_UNIQUE_PTL, 48'h12_1000 + 48'(i * 64));
    `WAIT_FOR(cl_completed == 3 && home_cancel_beats == 6, 300,
              "WriteDataCancel beats reach the home")
    wait_cycles(5);
    begin
      logic [31:0] value;
      cfg_read(12'h308, value);
      check(value[13:8] == 0, "snoop entry freed after response and both beats");
    end
  endtask

  // TEST: SNOOP RESPONSES WITH DATA, WHOLE AND CUT SHORT
  task automatic test_snoop_data();
    test_name = "snoop_data";
    reset_all(1);
    enter_domain();
    cl_snoop_data_beats = 2;
    for (int i = 0; i < 6; i++) home_snoop(SNP_UNIQUE, 48'h15_0000 + 48'(i * 64));
    `WAIT_FOR(home_snoop_answers == 6, 300, "six SnpRespData answers reach the home")
    foreach (home_snoops[k]) begin
      check(home_snoops[k].data_beats == 2 && home_snoops[k].poisoned_beats == 0,
            "two clean data beats per snoop");
    end
    wait_cycles(5);
    begin
      logic [31:0] value;
      cfg_read(12'h308, value);
      check(value[13:8] == 0, "snoop entries freed after both beats");
    end
    // one beat, then the cluster falls silent and times out
    cfg_write(12'h300, 32'd150);
    cl_snoop_data_beats = 1;
    home_snoop(SNP_CLEAN_INVALID, 48'h16_0000);
    `WAIT_FOR(cp_hn_isolate, 400, "cluster isolated after half an answer")
    `WAIT_FOR(home_snoop_answers == 7, 200, "missing beat sent by proxy")
    check(home_snoops[18].data_beats == 2 && home_snoops[18].poisoned_beats == 1,
          "proxy beat poisoned, the cluster's beat clean");
    common_end_checks();
  endtask

  // TEST: TIMEOUTS OF A SNOOP AND OF A COMPACK
  task automatic test_timeout_bounds();
    int owed_cycle;
    int isolate_cycle;
    test_name = "timeout_bounds";
    for (int variant = 0; variant < 2; variant++) begin
      reset_all(1);
      cfg_write(12'h300, 32'd200);
      enter_domain();
      if (variant == 0) begin
        cl_snoop_silent = 1;
        home_snoop(SNP_UNIQUE_FWD, 48'h13_0000);
        `WAIT_FOR(cl_snoops_seen == 1, 100, "snoop delivered")
      end else begin
        cl_auto_respond = 0;
        send_request(REQ_READ_UNIQUE, 48'h13_0040);
        `WAIT_FOR(cl_dat_rx.size() == 2, 200, "both CompData beats delivered")
      end
      owed_cycle = cycle;
      `WAIT_FOR(cp_hn_isolate, 400, "silent cluster isolated")
      isolate_cycle = cycle;
      $display("timeout variant %0d: isolated %0d cycles after the item became owed (timeout 200)",
               variant, isolate_cycle - owed_cycle);
      check(isolate_cycle - owed_cycle >= 199 && isolate_cycle - owed_cycle <= 200 + 64, $sformatf(
            "variant %0d isolated %0d cycles after the item became owed",
            variant,
            isolate_cycle - owed_cycle
            ));
      if (variant == 0) begin
        `WAIT_FOR(home_snoop_answers == 1, 100, "proxy answers the snoop")
        check(home_snoops[0].isolated_answer && !home_snoops[0].forwarded_answer,
              "nothing forwarded, so a plain SnpResp_I");
      end else begin
        `WAIT_FOR(home_acks == 1, 100, "proxy sends the owed CompAck")
      end
    end
  endtask

  // TEST: UNORDERED DEACTIVATION AND A STALLED DOWN LINK
  task automatic test_link_faults();
    logic [31:0] value;
    test_name = "link_faults";
    // up link dropped while in the domain
    reset_all(1);
    enter_domain();
    @(negedge clk);
    cl_cp_up_active_req = 1'b0;
    `WAIT_FOR(cp_hn_isolate, 5, "leaving the up link in the domain isolates")
    cfg_read(12'h304, value);
    check(value[2] && !value[1] && !value[3], $sformatf("cause is a link drop %08x", value));
    cfg_write(12'h304, 32'h8000_0000);
    check(cp_hn_isolate, "clear refused before a cluster reset");
    @(negedge clk);
    cl_cp_rst_n = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    cl_cp_rst_n = 1'b1;
    cfg_read(12'h304, value);
    check(value[3] && value[7], $sformatf("reset seen, clear allowed %08x", value));
    cfg_write(12'h304, 32'h8000_0000);
    check(!cp_hn_isolate, "clear accepted after the reset");
    // down acknowledge dropped in run, out of the domain
    reset_all(1);
    @(negedge clk);
    cl_auto_ack = 0;
    cl_cp_down_active_ack = 1'b0;
    `WAIT_FOR(cp_hn_isolate, 5, "dropping the down acknowledge in run isolates")
    // a cluster that stops granting credits
    reset_all(1);
    cfg_write(12'h300, 32'd300);
    @(negedge clk);
    cl_grant_enable = 0;
    for (int i = 0; i < 12; i++) send_request(REQ_MAKE_INVALID, 48'h14_0000 + 48'(i * 64));
    `WAIT_FOR(cp_hn_isolate, 1000, "stalled deliveries isolate the cluster")
    wait_cycles(200);
    cfg_read(12'h308, value);
    check(value[6:0] == 0, $sformatf("absorbed completions free their entries %08x", value));
  endtask


  // TEST: COMPLETIONS THAT DECIDE THE COMPACK
  // The home sends a completion itself, or the owner forwards one. A forwarded
  // CompData carries the owner's guess of comp_ack_req, so only the request's
  // ExpCompAck can tell whether a CompAck is owed.
  function automatic dat_flit_t completion_beat(req_flit_t request, node_id_t source, int beat,
                                                resp_e resp, bit ack_request);
    dat_flit_t flit;
    flit = '0;
    flit.tgt_id = NodeId;
    flit.src_id = source;
    flit.txn_id = request.txn_id;
    flit.home_nid = request.tgt_id;
    flit.opcode = DAT_COMP_DATA;
    flit.resp = resp;
    flit.dbid = dbid_t'(9);
    flit.data_id = 1'(beat);
    flit.comp_ack_req = ack_request;
    flit.byte_en = '1;
    flit.data = random_data();
    return seal_dat(flit);
  endfunction

  task automatic send_request_ack(req_op_e opcode, pa_t addr, bit exp_comp_ack);
    cluster_request(opcode, addr);
    cl_req_tx[$].exp_comp_ack = exp_comp_ack;
    cl_req_tx[$] = seal_req(cl_req_tx[$]);
    cl_req_expected.push_back(cl_req_tx[$]);
  endtask

  task automatic test_completion_forms();
    logic [31:0] value;
    req_flit_t request;
    int acks;
    test_name = "completion_forms";
    reset_all(1);
    cfg_write(12'h300, 32'd200);
    home_auto = 0;
    cl_auto_respond = 0;

    // ReadOnce without ExpCompAck, forwarded by an owner that asks for one
    send_request_ack(REQ_READ_ONCE, 48'h18_0000, 1'b0);
    `WAIT_FOR(home_requests == 1, 100, "ReadOnce reaches the crosspoint")
    request = home_last_request;
    for (int b = 0; b < 2; b++)
      xp_dat_tx.push_back(completion_beat(request, OtherCluster, b, RESP_I, 1'b1));
    `WAIT_FOR(cl_dat_rx.size() == 2, 100, "forwarded ReadOnce data delivered")
    foreach (cl_dat_rx[i])
      check(!cl_dat_rx[i].comp_ack_req, "no CompAck asked of a ReadOnce without ExpCompAck");
    cl_dat_rx.delete();
    wait_cycles(300);
    check(!cp_hn_isolate, "no CompAck timeout after a forwarded ReadOnce");
    cfg_read(12'h308, value);
    check(value[6:0] == 0, $sformatf("forwarded ReadOnce frees its entry %08x", value));

    // ReadOnce with ExpCompAck, forwarded by an owner that does not ask
    send_request_ack(REQ_READ_ONCE, 48'h18_0040, 1'b1);
    `WAIT_FOR(home_requests == 2, 100, "second ReadOnce reaches the crosspoint")
    request = home_last_request;
    for (int b = 0; b < 2; b++)
      xp_dat_tx.push_back(completion_beat(request, OtherCluster, b, RESP_I, 1'b0));
    `WAIT_FOR(cl_dat_rx.size() == 2, 100, "second forwarded ReadOnce delivered")
    check(cl_dat_rx[0].comp_ack_req && cl_dat_rx[1].comp_ack_req,
          "CompAck asked of a ReadOnce with ExpCompAck");
    cl_send_ack(int'(cl_dat_rx[1].dbid), cl_dat_rx[1].home_nid);
    cl_dat_rx.delete();

    // CleanUnique after the copy was lost, completed by CompData_UC from the home
    send_request_ack(REQ_CLEAN_UNIQUE, 48'h18_0080, 1'b1);
    `WAIT_FOR(home_requests == 3, 100, "CleanUnique reaches the crosspoint")
    request = home_last_request;
    for (int b = 0; b < 2; b++)
      xp_dat_tx.push_back(completion_beat(request, request.tgt_id, b, RESP_UC, 1'b1));
    `WAIT_FOR(cl_dat_rx.size() == 2, 100, "CleanUnique CompData delivered")
    check(cl_dat_rx[1].comp_ack_req, "CompAck asked of the CleanUnique");
    cl_send_ack(int'(cl_dat_rx[1].dbid), cl_dat_rx[1].home_nid);
    cl_dat_rx.delete();
    wait_cycles(20);
    acks = 0;
    foreach (xp_other_rsp[i])
      if (xp_other_rsp[i].opcode == RSP_COMP_ACK && xp_other_rsp[i].txn_id == 10'd9) acks++;
    check(acks == 2, $sformatf("two CompAcks reach the home with the DBID (%0d)", acks));
    wait_cycles(300);
    check(!cp_hn_isolate, "no timeout after the CompAcks");
    cfg_read(12'h308, value);
    check(value[6:0] == 0, $sformatf("every entry freed %08x", value));
    cl_rsp_rx.delete();
    common_end_checks();
  endtask

  // TEST: DVMOP COMPLETIONS
  // The misc node completes a DVMOp with one Comp, so its entry must be free
  // after the Comp, or after the CompAck when one was asked for.
  task automatic test_dvm();
    logic [31:0] value;
    int freed;
    test_name = "dvm";
    reset_all(1);
    freed = 0;
    for (int i = 0; i < ReqEntries + 6; i++) begin
      send_request_ack(REQ_DVM_OP, 48'h40 * 48'(i), 1'b0);
      `WAIT_FOR(cl_completed == i + 1, 200, $sformatf("DVMOp %0d completes", i))
      cfg_read(12'h308, value);
      if (value[6:0] == 0) freed++;
    end
    check(freed == ReqEntries + 6, $sformatf(
          "each DVMOp frees its entry on its Comp (%0d of %0d)", freed, ReqEntries + 6));
    for (int i = 0; i < 4; i++) begin
      send_request_ack(REQ_DVM_OP, 48'h1_0000 + 48'h40 * 48'(i), 1'b1);
    end
    `WAIT_FOR(cl_completed == ReqEntries + 10 && home_acks == 4, 400,
              "DVMOps with ExpCompAck complete and their CompAcks reach the misc node")
    wait_cycles(10);
    cfg_read(12'h308, value);
    check(value[6:0] == 0, $sformatf("DVMOps with ExpCompAck free their entries %08x", value));
    send_request(REQ_READ_ONCE, 48'h2_0000);
    `WAIT_FOR(cl_completed == ReqEntries + 11, 200, "a ReadOnce after the DVMOps completes")
    `WAIT_FOR(home_by_dbid.size() == 0, 100, "every CompAck reached its home")
    check(home_write_beats == 0 && xp_other_dat.size() == 0, "no write data sent for a DVMOp");
    common_end_checks();
  endtask

  // TEST: READRECEIPT OF AN ORDERED READNOSNP TO THE I/O HOME
  task automatic expect_occupancy(int requests, string what);
    logic [31:0] value;
    cfg_read(12'h308, value);
    check(value[6:0] == 7'(requests), $sformatf("%s (%0d in flight)", what, value[6:0]));
  endtask

  task automatic send_receipt(req_flit_t request);
    rsp_flit_t flit;
    flit = '0;
    flit.tgt_id = NodeId;
    flit.src_id = request.tgt_id;
    flit.txn_id = request.txn_id;
    flit.opcode = RSP_READ_RECEIPT;
    xp_rsp_tx.push_back(seal_rsp(flit));
  endtask

  task automatic send_ordered_read(pa_t addr, order_e order);
    cluster_request(REQ_READ_NO_SNP, addr);
    cl_req_tx[$].order = order;
    cl_req_tx[$].exp_comp_ack = 1'b0;
    cl_req_tx[$] = seal_req(cl_req_tx[$]);
    cl_req_expected.push_back(cl_req_tx[$]);
  endtask

  task automatic test_read_receipt();
    req_flit_t request;
    int cluster_txn;
    test_name = "read_receipt";
    reset_all(1);
    home_auto = 0;
    cl_auto_respond = 0;
    cl_next_txn = 341;
    // region 0: 1 MiB at 0x40_0000_0000 to the I/O home
    cfg_write(12'h100, 32'h0);
    cfg_write(12'h104, 32'h0000_0040);
    cfg_write(12'h108, 32'h8000_0000 | (32'(IoHomeId) << 16) | 32'd20);
    ref_region_valid[0] = 1;
    ref_region_base[0] = 64'h40_0000_0000;
    ref_region_size[0] = 20;
    ref_region_target[0] = IoHomeId;

    // ReadReceipt after both CompData beats
    cluster_txn = cl_next_txn;
    send_ordered_read(48'h40_0000_0040, ORDER_REQUEST);
    `WAIT_FOR(home_requests == 1, 100, "ordered ReadNoSnp reaches the I/O home")
    request = home_last_request;
    check(request.tgt_id == IoHomeId, "ordered ReadNoSnp mapped to the I/O home");
    for (int b = 0; b < 2; b++)
      xp_dat_tx.push_back(completion_beat(request, IoHomeId, b, RESP_UC, 1'b0));
    `WAIT_FOR(cl_dat_rx.size() == 2, 100, "CompData delivered ahead of the ReadReceipt")
    wait_cycles(5);
    expect_occupancy(1, "entry held for the ReadReceipt after the CompData");
    send_receipt(request);
    `WAIT_FOR(cl_rsp_rx.size() == 1, 100, "late ReadReceipt delivered")
    if (cl_rsp_rx.size() == 1) begin
      check(cl_rsp_rx[0].opcode == RSP_READ_RECEIPT && int'(cl_rsp_rx[0].txn_id) == cluster_txn,
            $sformatf(
            "late ReadReceipt carries the cluster's TxnID (%0d, expected %0d)",
            cl_rsp_rx[0].txn_id,
            cluster_txn
            ));
    end
    wait_cycles(5);
    expect_occupancy(0, "entry freed by the ReadReceipt");
    cl_rsp_rx.delete();
    cl_dat_rx.delete();

    // ReadReceipt ahead of the CompData
    cluster_txn = cl_next_txn;
    send_ordered_read(48'h40_0000_0080, ORDER_ENDPOINT);
    `WAIT_FOR(home_requests == 2, 100, "second ordered ReadNoSnp reaches the I/O home")
    request = home_last_request;
    send_receipt(request);
    `WAIT_FOR(cl_rsp_rx.size() == 1, 100, "early ReadReceipt delivered")
    if (cl_rsp_rx.size() == 1) begin
      check(int'(cl_rsp_rx[0].txn_id) == cluster_txn,
            "early ReadReceipt carries the cluster's TxnID");
    end
    wait_cycles(5);
    expect_occupancy(1, "entry held for the CompData after the ReadReceipt");
    for (int b = 0; b < 2; b++)
      xp_dat_tx.push_back(completion_beat(request, IoHomeId, b, RESP_UC, 1'b0));
    `WAIT_FOR(cl_dat_rx.size() == 2, 100, "CompData after the ReadReceipt delivered")
    wait_cycles(5);
    expect_occupancy(0, "entry freed by the CompData");
    cl_rsp_rx.delete();
    cl_dat_rx.delete();

    // no ReadReceipt is owed by an unordered read or by a slice
    begin
      req_flit_t to_io;
      req_flit_t to_slice;
      send_ordered_read(48'h40_0000_00c0, ORDER_NONE);
      `WAIT_FOR(home_requests == 3, 100, "unordered ReadNoSnp reaches the I/O home")
      to_io = home_last_request;
      send_ordered_read(48'h1_0000, ORDER_REQUEST);
      `WAIT_FOR(home_requests == 4, 100, "ordered ReadNoSnp reaches a slice")
      to_slice = home_last_request;
      check(to_slice.tgt_id == ref_target(48'h1_0000, 0), "ordered read to a slice mapped");
      for (int b = 0; b < 2; b++) begin
        xp_dat_tx.push_back(completion_beat(to_io, IoHomeId, b, RESP_UC, 1'b0));
        xp_dat_tx.push_back(completion_beat(to_slice, to_slice.tgt_id, b, RESP_UC, 1'b0));
      end
    end
    `WAIT_FOR(cl_dat_rx.size() == 4, 100, "unordered and slice reads completed")
    wait_cycles(5);
    expect_occupancy(0, "no ReadReceipt awaited from an unordered read or a slice");
    check(!cp_hn_isolate, "no isolation");
    common_end_checks();
  endtask

  // TEST: GRANTS OF EVERY HOME AND CLASS
  // The cluster keeps a grant of every pair that a home of the build can
  // send. None is handed back, and a resend or a PCrdReturn uses each. A grant
  // of a pair no home sends goes back at once and never reaches the cluster.
  localparam int GrantPairs = Slices * 4 + 3;

  function automatic node_id_t grant_pair_home(int pair);
    if (pair < Slices * 4) return SliceIds[pair/4];
    if (pair < Slices * 4 + 2) return MiscId;
    return IoHomeId;
  endfunction

  function automatic pcrd_type_t grant_pair_class(int pair);
    if (pair < Slices * 4) return 2'(pair % 4);
    if (pair < Slices * 4 + 2) return 2'(pair - Slices * 4);
    return 2'd0;
  endfunction

  task automatic send_grant(node_id_t home, pcrd_type_t grant_class);
    rsp_flit_t flit;
    flit = '0;
    flit.tgt_id = NodeId;
    flit.src_id = home;
    flit.opcode = RSP_PCRD_GRANT;
    flit.pcrd_type = grant_class;
    xp_rsp_tx.push_back(seal_rsp(flit));
  endtask

  // an address of the hashed group that maps to the given slice
  function automatic pa_t slice_address(node_id_t slice, int salt);
    pa_t addr;
    for (int i = 0; i < 4096; i++) begin
      addr = 48'h3_0000 + 48'((salt * 4096 + i) * 64);
      if (ref_target(addr, 0) == slice) return addr;
    end
    return '0;
  endfunction

  task automatic test_grant_pairs();
    logic [31:0] value;
    int grants;
    int uses;
    int counted[int];
    int returned[int];
    bit pair_match;
    test_name = "grant_pairs";
    reset_all(1);
    home_auto = 0;
    cl_auto_respond = 0;
    cfg_write(12'h300, 32'd0);
    cfg_write(12'h100, 32'h0);
    cfg_write(12'h104, 32'h0000_0040);
    cfg_write(12'h108, 32'h8000_0000 | (32'(IoHomeId) << 16) | 32'd20);
    ref_region_valid[0] = 1;
    ref_region_base[0] = 64'h40_0000_0000;
    ref_region_size[0] = 20;
    ref_region_target[0] = IoHomeId;

    // one grant of every pair, two of every fourth
    grants = 0;
    for (int p = 0; p < GrantPairs; p++) begin
      repeat ((p % 4 == 0) ? 2 : 1) begin
        send_grant(grant_pair_home(p), grant_pair_class(p));
        grants++;
      end
    end
    `WAIT_FOR(cl_rsp_rx.size() == grants, 400,
              $sformatf("every grant of the %0d pairs delivered (%0d of %0d)", GrantPairs,
                        cl_rsp_rx.size(), grants))
    wait_cycles(10);
    check(xp_pcrd_returns.size() == 0, $sformatf(
          "no grant of a home's pair handed back (%0d returned)", xp_pcrd_returns.size()));
    cfg_read(12'h308, value);
    check(value[22:16] == 7'(grants), $sformatf(
          "%0d unused grants counted (%0d)", grants, value[22:16]));

    // pairs that no home sends
    send_grant(OtherCluster, 2'd0);
    send_grant(MiscId, 2'd2);
    send_grant(IoHomeId, 2'd3);
    `WAIT_FOR(xp_pcrd_returns.size() == 3, 200, "grants of other pairs returned at once")
    wait_cycles(10);
    check(cl_rsp_rx.size() == grants, "grants of other pairs never reach the cluster");
    if (xp_pcrd_returns.size() == 3) begin
      check(
          xp_pcrd_returns[0].tgt_id == OtherCluster && xp_pcrd_returns[0].pcrd_type == 2'd0 &&
            xp_pcrd_returns[1].tgt_id == MiscId && xp_pcrd_returns[1].pcrd_type == 2'd2 &&
            xp_pcrd_returns[2].tgt_id == IoHomeId && xp_pcrd_returns[2].pcrd_type == 2'd3,
          "each returned to its sender and class");
    end
    xp_pcrd_returns.delete();
    cfg_read(12'h308, value);
    check(value[22:16] == 7'(grants), "grants of other pairs not counted");

    // The cluster hands back the Sync grant and resends with every other one,
    // so each use is mapped to its home by the address map.
    for (int p = 0; p < GrantPairs; p++) begin
      if (grant_pair_home(p) == MiscId && grant_pair_class(p) == 2'd1) begin
        req_flit_t give_back;
        give_back = '0;
        give_back.tgt_id = MiscId;
        give_back.src_id = NodeId;
        give_back.opcode = REQ_PCRD_RETURN;
        give_back.pcrd_type = 2'd1;
        cl_req_tx.push_back(seal_req(give_back));
      end
    end
    `WAIT_FOR(xp_pcrd_returns.size() == 1, 100, "the cluster's PCrdReturn leaves the port")
    uses = 0;
    for (int p = 0; p < GrantPairs; p++) begin
      if (grant_pair_home(p) == MiscId && grant_pair_class(p) == 2'd1) continue;
      repeat ((p % 4 == 0) ? 2 : 1) begin
        req_op_e opcode;
        pa_t addr;
        if (grant_pair_home(p) == MiscId) begin
          opcode = REQ_DVM_OP;
          addr   = 48'h40 * 48'(uses);
        end else if (grant_pair_home(p) == IoHomeId) begin
          opcode = REQ_READ_NO_SNP;
          addr   = 48'h40_0000_0000 + 48'h40 * 48'(uses);
        end else begin
          opcode = REQ_READ_ONCE;
          addr   = slice_address(grant_pair_home(p), uses);
        end
        cluster_request(opcode, addr);
        cl_req_tx[$].allow_retry = 1'b0;
        cl_req_tx[$].pcrd_type = grant_pair_class(p);
        cl_req_tx[$].qos = {grant_pair_class(p), 2'b00};
        cl_req_tx[$] = seal_req(cl_req_tx[$]);
        cl_req_expected.push_back(cl_req_tx[$]);
        uses++;
      end
    end
    `WAIT_FOR(cl_req_tx.size() == 0 && cl_req_expected.size() == 0, 600,
              $sformatf("%0d resends leave the port", uses))
    wait_cycles(10);
    cfg_read(12'h308, value);
    check(value[22:16] == 0, $sformatf("every grant used (%0d left)", value[22:16]));
    check(!cp_hn_isolate, "no isolation with the grants held");
    common_end_checks();

    // held again, then handed back by the isolation proxy
    counted.delete();
    returned.delete();
    xp_pcrd_returns.delete();
    cl_rsp_rx.delete();
    grants = 0;
    for (int p = 0; p < GrantPairs; p++) begin
      int key;
      key = int'({grant_pair_home(p), grant_pair_class(p)});
      counted[key] = 0;
      repeat ((p % 4 == 1) ? 3 : 1) begin
        send_grant(grant_pair_home(p), grant_pair_class(p));
        counted[key]++;
        grants++;
      end
    end
    `WAIT_FOR(cl_rsp_rx.size() == grants, 400, "second round of grants delivered")
    @(negedge clk);
    cl_cp_rst_n = 1'b0;
    `WAIT_FOR(xp_pcrd_returns.size() == grants, 400,
              $sformatf("isolation returns every held grant (%0d of %0d)", xp_pcrd_returns.size(),
                        grants))
    wait_cycles(20);
    check(xp_pcrd_returns.size() == grants, "no grant returned twice");
    foreach (xp_pcrd_returns[i]) begin
      int key;
      key = int'({xp_pcrd_returns[i].tgt_id, xp_pcrd_returns[i].pcrd_type});
      if (!returned.exists(key)) returned[key] = 0;
      returned[key]++;
    end
    pair_match = counted.size() == returned.size();
    foreach (counted[k]) if (!returned.exists(k) || returned[k] != counted[k]) pair_match = 0;
    check(pair_match, "each grant returned to its home and class");
    cfg_read(12'h308, value);
    check(value[22:16] == 0, "no grant left after the proxy returns");
  endtask

  // TEST: DIRECT CACHE TRANSFER CUT BY A SILENT OWNER
  // The owner stops after one forwarded beat or none. As requester, the port
  // waits for the rest, which comes poisoned from the owner's port or from the
  // home only after the owner's own timeout. As owner, it is isolated and
  // answers for what it did not send.
  function automatic dat_flit_t all_poisoned(dat_flit_t flit);
    flit.poison = '1;
    return seal_dat(flit);
  endfunction

  task automatic test_dct_cut();
    logic [31:0] value;
    req_flit_t request;
    int txn;
    int forwarded;
    int delivered_cycle;
    int isolate_cycle;
    int waited;
    int acks;
    int beats;
    poison_t first_poison;
    string answer;
    test_name = "dct_cut";

    // REQUESTER SIDE
    // variant 0: one beat forwarded, 1: none, 2: one beat and no CompAck after the rest
    for (int variant = 0; variant < 3; variant++) begin
      forwarded = variant == 1 ? 0 : 1;
      reset_all(1);
      cfg_write(12'h300, 32'd200);
      enter_domain();
      home_auto = 0;
      cl_auto_respond = 0;
      txn = cl_next_txn;
      send_request(variant == 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED,
                   48'h19_0000 + 48'(variant * 64));
      `WAIT_FOR(home_requests == 1, 100, "read reaches the crosspoint")
      request = home_last_request;
      if (forwarded == 1) begin
        xp_dat_tx.push_back(completion_beat(request, OtherCluster, 0, RESP_SC, 1'b1));
        `WAIT_FOR(cl_dat_rx.size() == 1, 100, "forwarded beat delivered")
      end

      // the owner's port needs its own timeout and more
      wait_cycles(3 * 200);
      check(!cp_hn_isolate, $sformatf(
            "variant %0d: requester not isolated while the rest of its CompData is owed", variant));
      cfg_read(12'h308, value);
      check(value[6:0] == 1, $sformatf("variant %0d: read still in flight %08x", variant, value));

      for (int b = forwarded; b < 2; b++) begin
        node_id_t source;
        source = forwarded == 1 ? OtherCluster : request.tgt_id;
        xp_dat_tx.push_back(all_poisoned(completion_beat(request, source, b, RESP_SC, 1'b1)));
      end
      `WAIT_FOR(cl_dat_rx.size() == 2, 100, "rest of the CompData delivered")
      delivered_cycle = cycle;
      if (cl_dat_rx.size() == 2) begin
        beats = 0;
        foreach (cl_dat_rx[i]) begin
          if (cl_dat_rx[i].txn_id == txn_id_t'(txn) && cl_dat_rx[i].comp_ack_req) beats++;
        end
        check(beats == 2, "both beats carry the cluster's TxnID and ask for a CompAck");
        first_poison = forwarded == 1 ? poison_t'(0) : poison_t'('1);
        check(cl_dat_rx[0].poison == first_poison && cl_dat_rx[1].poison == '1, $sformatf(
              "variant %0d: poison %h %h", variant, cl_dat_rx[0].poison, cl_dat_rx[1].poison));
      end

      if (variant != 2) begin
        cl_send_ack(int'(cl_dat_rx[1].dbid), cl_dat_rx[1].home_nid);
        wait_cycles(20);
        acks = 0;
        foreach (xp_other_rsp[i]) begin
          if (xp_other_rsp[i].opcode == RSP_COMP_ACK && xp_other_rsp[i].txn_id == 10'd9 &&
              xp_other_rsp[i].tgt_id == request.tgt_id && !xp_other_rsp[i].isolated)
            acks++;
        end
        check(acks == 1, $sformatf("variant %0d: CompAck reaches the home (%0d)", variant, acks));
        wait_cycles(300);
        check(!cp_hn_isolate, $sformatf("variant %0d: no isolation after the CompAck", variant));
        cfg_read(12'h308, value);
        check(value[6:0] == 0, $sformatf("variant %0d: entry freed %08x", variant, value));
      end else begin
        // the CompAck is timed from the last beat
        `WAIT_FOR(cp_hn_isolate, 400, "cluster isolated for its own CompAck")
        isolate_cycle = cycle;
        $display("dct_cut: isolated %0d cycles after the last beat (timeout 200)",
                 isolate_cycle - delivered_cycle);
        waited = isolate_cycle - delivered_cycle;
        check(waited >= 199 && waited <= 200 + 64, $sformatf(
              "isolated %0d cycles after the last beat", waited));
        cfg_read(12'h08c, value);
        check(value[23:16] == 8'd2 && value[15:0] == 16'h0002, $sformatf(
              "request timeout in the syndrome %08x", value));
        `WAIT_FOR(xp_other_rsp.size() == 1, 100, "proxy CompAck sent")
        if (xp_other_rsp.size() == 1) begin
          check(
              xp_other_rsp[0].opcode == RSP_COMP_ACK && xp_other_rsp[0].txn_id == 10'd9 &&
                xp_other_rsp[0].tgt_id == request.tgt_id && xp_other_rsp[0].isolated,
              "proxy CompAck to the home with the isolated flag");
        end
      end
      common_end_checks();
    end

    // OWNER SIDE
    // variant 0: one beat forwarded, 1: none
    for (int variant = 0; variant < 2; variant++) begin
      reset_all(1);
      cfg_write(12'h300, 32'd200);
      enter_domain();
      if (variant == 0) cl_forward_one_beat = 1;
      else cl_snoop_silent = 1;
      home_snoop(SNP_SHARED_FWD, 48'h1a_0000 + 48'(variant * 64));
      `WAIT_FOR(cl_snoops_seen == 1, 100, "Fwd snoop delivered")
      `WAIT_FOR(cp_hn_isolate, 400, "silent owner isolated")
      `WAIT_FOR(home_snoop_answers == 1, 200, "snoop answered by proxy")
      check(home_snoops[0].isolated_answer, "proxy answer carries the isolated flag");
      answer = home_snoops[0].forwarded_answer ? "SnpRespFwded" : "SnpResp_I";
      check(home_snoops[0].forwarded_answer == (variant == 0), $sformatf(
            "variant %0d: %s", variant, answer));
      wait_cycles(20);
      beats = 0;
      foreach (xp_other_dat[i]) begin
        if (xp_other_dat[i].opcode != DAT_COMP_DATA) continue;
        beats++;
        check(
            xp_other_dat[i].tgt_id == OtherCluster && xp_other_dat[i].txn_id == 10'd100 &&
              xp_other_dat[i].dbid == 10'd0 && xp_other_dat[i].home_nid == Slice1,
            "forwarded beat addressed to the requester");
        check(xp_other_dat[i].poison == (xp_other_dat[i].data_id ? poison_t'('1) : poison_t'(0)),
              $sformatf("beat %0d poison %h", xp_other_dat[i].data_id, xp_other_dat[i].poison));
      end
      check(beats == (variant == 0 ? 2 : 0), $sformatf(
            "variant %0d: %0d CompData beats reach the requester", variant, beats));
      cfg_read(12'h08c, value);
      check(value[23:16] == 8'd2 && value[15:0] == 16'h0004, $sformatf(
            "snoop timeout in the syndrome %08x", value));
      common_end_checks();
    end
  endtask

  // RUN
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (LargeBuild) begin
      test_startup();
      test_traffic();
      test_retry();
      test_dvm();
      test_read_receipt();
      test_grant_pairs();
    end else begin
      test_startup();
      test_traffic();
      test_address_map();
      test_request_cap();
      test_snoop_full();
      test_domain_exit();
      test_domain_rule();
      test_link_cycle();
      test_partner_reset();
      test_timeout();
      test_retry();
      test_forward();
      test_snoop_data();
      test_timeout_bounds();
      test_link_faults();
      test_parity();
      test_completion_forms();
      test_dct_cut();
      test_dvm();
      test_read_receipt();
      test_grant_pairs();
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "cluster port tests failed");
    $finish;
  end

endmodule

