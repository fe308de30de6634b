// CROSSPOINT SIDE OF THE DEVICE PORT
// Channels are numbered REQ 0, RSP 1, SNP 2, DAT 3.

localparam int unsigned HnChannels = 4;
localparam int unsigned HnSliceCredits = 4;

class hn_xp_model;
  virtual hn_dev_if vif;
  hn_env env;

  int unsigned depth = 4;  // buffer places per channel towards the mesh
  int unsigned stall_percent = 0;  // cycles a buffered flit is not taken
  int unsigned idle_percent = 0;  // cycles nothing is sent to the slice

  // from the slice
  req_flit_t req_buf[$];
  rsp_flit_t rsp_buf[$];
  snp_flit_t snp_buf[$];
  dat_flit_t dat_buf[$];
  int unsigned owed[HnChannels];  // credits still to grant to the slice
  int held[HnChannels];  // credits the slice holds

  // to the slice
  req_flit_t req_out[$];
  rsp_flit_t rsp_out[$];
  dat_flit_t dat_out[$];
  int unsigned credits[HnChannels];
  int unsigned max_credits[HnChannels];
  longint unsigned first_credit[HnChannels];

  // RetryAck to one requester held back, so its PCrdGrant can overtake it
  int retry_ack_hold_requester = -1;
  int unsigned retry_ack_hold = 0;
  rsp_flit_t held_rsp[$];
  longint unsigned held_due[$];

  // parity faults on the next flit towards the slice: header parity per
  // channel, and one data byte of the next write data beat
  bit [HnChannels-1:0] bad_header_next = '0;
  int bad_data_byte_next = -1;

  // observation for the latency and throughput tests
  longint unsigned last_req_sent;
  req_flit_t last_req;
  int unsigned flits_in[HnChannels];
  int unsigned flits_out[HnChannels];

  function new(hn_env env, virtual hn_dev_if vif);
    this.env = env;
    this.vif = vif;
    reset();
  endfunction

  function void reset();
    req_buf  = {};
    rsp_buf  = {};
    snp_buf  = {};
    dat_buf  = {};
    req_out  = {};
    rsp_out  = {};
    dat_out  = {};
    held_rsp = {};
    held_due = {};
    foreach (owed[c]) begin
      owed[c] = depth;
      held[c] = 0;
      credits[c] = 0;
      max_credits[c] = 0;
      first_credit[c] = 0;
      flits_in[c] = 0;
      flits_out[c] = 0;
    end
  endfunction

  function void idle_outputs();
    vif.xp_hn_req <= '0;
    vif.xp_hn_rsp <= '0;
    vif.xp_hn_snp <= '0;
    vif.xp_hn_dat <= '0;
    vif.xp_hn_req_crd <= 1'b0;
    vif.xp_hn_rsp_crd <= 1'b0;
    vif.xp_hn_snp_crd <= 1'b0;
    vif.xp_hn_dat_crd <= 1'b0;
  endfunction

  function bit idle();
    return req_buf.size() == 0 && rsp_buf.size() == 0 && snp_buf.size() == 0 &&
        dat_buf.size() == 0 && req_out.size() == 0 && rsp_out.size() == 0 && dat_out.size() == 0 &&
        held_rsp.size() == 0;
  endfunction

  // a flit arrives from the slice; it must hold a credit
  function bit arrive(int channel, string what, bit parity_ok, node_id_t src, age_t age, bit known);
    flits_out[channel]++;
    hn_report::check(held[channel] > 0, {what, ": sent without a credit"});
    hn_report::check(known, {what, ": unknown bits in the flit"});
    hn_report::check(parity_ok, {what, ": bad header parity"});
    hn_report::check(src == env.home_id, $sformatf("%s: source 0x%0h", what, src));
    hn_report::check(age == 0, {what, ": age not zero"});
    held[channel]--;
    return 1;
  endfunction

  // SAMPLE THE SLICE
  function void sample ();
    if (vif.hn_xp_req.valid) begin
      req_flit_t flit = vif.hn_xp_req.flit;
      void'(arrive(
          0,
          $sformatf(
              "slice REQ %s", flit.opcode.name()
          ),
          flit.hdr_par == req_hdr_parity(
              flit
          ),
          flit.src_id,
          flit.age,
          !$isunknown(
              flit)
      ));
      if (env.check_ids)
        hn_report::check(
            flit.txn_id < txn_id_t'(env.tracker_entries - 1) ||
                       (flit.txn_id >= 64 && flit.txn_id < 72) ||
                       (flit.txn_id == txn_id_t'(env.tracker_entries - 1) &&
                        flit.opcode == REQ_WRITE_NO_SNP_FULL),
            $sformatf("slice REQ TxnID 0x%0h is no entry, victim buffer or purge slot",
                      flit.txn_id));
      log_out(0, flit.tgt_id, int'(flit.opcode), int'(flit.txn_id), flit.addr);
      req_buf.push_back(flit);
    end
    if (vif.hn_xp_rsp.valid) begin
      rsp_flit_t flit = vif.hn_xp_rsp.flit;
      void'(arrive(
          1,
          $sformatf(
              "slice RSP %s", flit.opcode.name()
          ),
          flit.hdr_par == rsp_hdr_parity(
              flit
          ),
          flit.src_id,
          flit.age,
          !$isunknown(
              flit)
      ));
      log_out(1, flit.tgt_id, int'(flit.opcode), int'(flit.txn_id), '0);
      rsp_buf.push_back(flit);
    end
    if (vif.hn_xp_snp.valid) begin
      snp_flit_t flit = vif.hn_xp_snp.flit;
      void'(arrive(
          2,
          $sformatf(
              "slice SNP %s", flit.opcode.name()
          ),
          flit.hdr_par == snp_hdr_parity(
              flit
          ),
          flit.src_id,
          flit.age,
          !$isunknown(
              flit)
      ));
      log_out(2, flit.tgt_id, int'(flit.opcode), int'(flit.txn_id), flit.addr);
      snp_buf.push_back(flit);
    end
    if (vif.hn_xp_dat.valid) begin
      dat_flit_t flit = vif.hn_xp_dat.flit;
      void'(arrive(
          3,
          $sformatf(
              "slice DAT %s resp_err %0d", flit.opcode.name(), flit.resp_err
          ),
          flit.hdr_par == dat_hdr_parity(
              flit
          ),
          flit.src_id,
          flit.age,
          !$isunknown(
              flit)
      ));
      hn_report::check(flit.data_par == data_byte_parity(flit.data), $sformatf(
                       "slice DAT %s: bad data parity", flit.opcode.name()));
      env.slice_dat_seen(flit);
      log_out(3, flit.tgt_id, int'(flit.opcode), int'(flit.txn_id), '0);
      dat_buf.push_back(flit);
    end
    if (vif.hn_xp_req_crd) credit_in(0);
    if (vif.hn_xp_rsp_crd) credit_in(1);
    if (vif.hn_xp_snp_crd) credit_in(2);
    if (vif.hn_xp_dat_crd) credit_in(3);
  endfunction

  // the slice takes no snoops, so it grants no SNP credits
  function void credit_in(int channel);
    if (channel == 2) hn_report::fail("slice granted an SNP credit");
    if (vif.hn_ready !== 1'b1 || vif.noc_ready !== 1'b1)
      hn_report::fail($sformatf("slice granted a credit on channel %0d before it was ready", channel
                      ));
    if (first_credit[channel] == 0) first_credit[channel] = hn_report::cycle;
    credits[channel]++;
    if (credits[channel] > max_credits[channel]) max_credits[channel] = credits[channel];
    if (credits[channel] > HnSliceCredits)
      hn_report::fail($sformatf(
                      "slice granted over %0d credits on channel %0d", HnSliceCredits, channel));
  endfunction

  // every credit is back once the port is quiet
  function void check_credits_home();
    foreach (credits[c])
    if (c != 2)
      hn_report::check(credits[c] == HnSliceCredits, $sformatf(
                       "channel %0d: %0d credits held when idle, the slice grants %0d",
                       c,
                       credits[c],
                       HnSliceCredits
                       ));
  endfunction

  // a flit from the slice, as the port log sees it
  function void log_out(int channel, node_id_t tgt, int opcode, int txn_id, pa_t addr);
    env.port_event(1, channel, tgt, opcode, txn_id, addr);
  endfunction

  // DELIVER TO THE MESH SIDE
  function void deliver();
    if (req_buf.size() > 0 && !hn_rng::chance(stall_percent)) begin
      req_flit_t flit = req_buf.pop_front();
      owed[0]++;
      if (env.mem.port_index(flit.tgt_id) >= 0) env.mem.take_req(flit);
      else
        hn_report::fail(
            $sformatf("slice REQ %s to 0x%0h, not a memory port", flit.opcode.name(), flit.tgt_id));
    end
    while (held_due.size() > 0 && held_due[0] <= hn_report::cycle) begin
      rsp_flit_t flit = held_rsp.pop_front();
      void'(held_due.pop_front());
      env.requesters[env.requester_of(flit.tgt_id)].rsp_in.push_back(flit);
    end
    if (rsp_buf.size() > 0 && !hn_rng::chance(stall_percent)) begin
      rsp_flit_t flit = rsp_buf.pop_front();
      int r = env.requester_of(flit.tgt_id);
      owed[1]++;
      if (r >= 0 && r == retry_ack_hold_requester && flit.opcode == RSP_RETRY_ACK) begin
        held_rsp.push_back(flit);
        held_due.push_back(hn_report::cycle + retry_ack_hold);
      end else if (r >= 0) env.requesters[r].rsp_in.push_back(flit);
      else
        hn_report::fail($sformatf(
                        "slice RSP %s to 0x%0h, no requester", flit.opcode.name(), flit.tgt_id));
    end
    if (snp_buf.size() > 0 && !hn_rng::chance(stall_percent)) begin
      snp_flit_t flit = snp_buf.pop_front();
      int r = env.requester_of(flit.tgt_id);
      owed[2]++;
      if (r >= 0) env.requesters[r].take_snoop_later(flit);
      else
        hn_report::fail($sformatf(
                        "slice SNP %s to 0x%0h, no requester", flit.opcode.name(), flit.tgt_id));
    end
    if (dat_buf.size() > 0 && !hn_rng::chance(stall_percent)) begin
      dat_flit_t flit = dat_buf.pop_front();
      int r = env.requester_of(flit.tgt_id);
      owed[3]++;
      if (r >= 0) env.requesters[r].dat_in.push_back(flit);
      else if (env.mem.port_index(flit.tgt_id) >= 0) env.mem.take_dat(flit);
      else
        hn_report::fail($sformatf("slice DAT %s to 0x%0h, no node", flit.opcode.name(), flit.tgt_id
                        ));
    end
  endfunction

  // DRIVE THE SLICE
  function void drive();
    logic [HnChannels-1:0] pulse;
    foreach (owed[c]) begin
      pulse[c] = owed[c] > 0;
      if (pulse[c]) begin
        owed[c]--;
        held[c]++;
      end
    end
    vif.xp_hn_req_crd <= pulse[0];
    vif.xp_hn_rsp_crd <= pulse[1];
    vif.xp_hn_snp_crd <= pulse[2];
    vif.xp_hn_dat_crd <= pulse[3];

    vif.xp_hn_snp <= '0;
    if (req_out.size() > 0 && credits[0] > 0 && !hn_rng::chance(idle_percent)) begin
      req_flit_t flit = req_out.pop_front();
      credits[0]--;
      flits_in[0]++;
      last_req_sent = hn_report::cycle;
      last_req = flit;
      if (bad_header_next[0]) flit.hdr_par = ~flit.hdr_par;
      bad_header_next[0] = 1'b0;
      env.port_event(0, 0, flit.src_id, int'(flit.opcode), int'(flit.txn_id), flit.addr);
      vif.xp_hn_req <= '{valid: 1'b1, flit: flit};
    end else begin
      vif.xp_hn_req <= '0;
    end
    if (rsp_out.size() > 0 && credits[1] > 0 && !hn_rng::chance(idle_percent)) begin
      rsp_flit_t flit = rsp_out.pop_front();
      credits[1]--;
      flits_in[1]++;
      env.port_event(0, 1, flit.src_id, int'(flit.opcode), int'(flit.txn_id), '0);
      if (bad_header_next[1]) flit.hdr_par = ~flit.hdr_par;
      bad_header_next[1] = 1'b0;
      vif.xp_hn_rsp <= '{valid: 1'b1, flit: flit};
    end else begin
      vif.xp_hn_rsp <= '0;
    end
    if (dat_out.size() > 0 && credits[3] > 0 && !hn_rng::chance(idle_percent)) begin
      dat_flit_t flit = dat_out.pop_front();
      credits[3]--;
      flits_in[3]++;
      env.port_event(0, 3, flit.src_id, int'(flit.opcode), int'(flit.txn_id), '0);
      if (bad_header_next[3]) flit.hdr_par = ~flit.hdr_par;
      bad_header_next[3] = 1'b0;
      if (bad_data_byte_next >= 0 &&
          flit.opcode inside {DAT_NON_COPY_BACK_WR_DATA, DAT_COPY_BACK_WR_DATA}) begin
        flit.data_par[bad_data_byte_next] = ~flit.data_par[bad_data_byte_next];
        bad_data_byte_next = -1;
      end
      vif.xp_hn_dat <= '{valid: 1'b1, flit: flit};
    end else begin
      vif.xp_hn_dat <= '0;
    end
  endfunction
endclass
