// Abstract cluster for the system proofs: two lines, free choices, link rules kept.
module lse_sys_cluster #(
    parameter lse_pkg::node_id_t NodeId = '0,
    parameter lse_pkg::node_id_t HomeId = '0,
    parameter lse_pkg::pa_t Line0 = '0,
    parameter lse_pkg::pa_t Line1 = '0,
    localparam int unsigned Lines = 2
) (
    input logic clk,
    input logic rst_n,

    // free choices
    input logic             choose_request,
    input logic             choose_line,
    input logic [      2:0] choose_op,
    input logic [Lines-1:0] choose_store,

    // link towards the mesh
    output lse_pkg::req_chan_t cl_xp_req,
    input  logic               xp_cl_req_crd,
    output lse_pkg::rsp_chan_t cl_xp_rsp,
    input  logic               xp_cl_rsp_crd,
    output lse_pkg::dat_chan_t cl_xp_dat,
    input  logic               xp_cl_dat_crd,
    input  lse_pkg::rsp_chan_t xp_cl_rsp,
    output logic               cl_xp_rsp_crd,
    input  lse_pkg::dat_chan_t xp_cl_dat,
    output logic               cl_xp_dat_crd,
    input  lse_pkg::snp_chan_t xp_cl_snp,
    output logic               cl_xp_snp_crd,

    // observed by the harness
    output logic [Lines-1:0][2:0] line_state,
    output logic [Lines-1:0]      line_busy,
    output logic [Lines-1:0]      line_waits_grant,
    output logic [Lines-1:0]      line_resent,
    output logic [Lines-1:0]      request_sent,
    output logic [Lines-1:0]      request_answered,
    output logic [Lines-1:0]      request_completed,
    output logic                  grant_received,
    output logic                  snoop_meets_writeback,
    output logic                  protocol_error
);
  import lse_pkg::*;

  // LINE STATES
  localparam logic [2:0] StateI = 3'd0;
  localparam logic [2:0] StateUC = 3'd1;
  localparam logic [2:0] StateUD = 3'd2;
  localparam logic [2:0] StateSC = 3'd3;
  localparam logic [2:0] StateSD = 3'd4;

  // REQUESTS
  localparam logic [2:0] OpReadShared = 3'd0;
  localparam logic [2:0] OpReadUnique = 3'd1;
  localparam logic [2:0] OpCleanUnique = 3'd2;
  localparam logic [2:0] OpWriteBack = 3'd3;
  localparam logic [2:0] OpWriteEvict = 3'd4;
  localparam logic [2:0] OpEvict = 3'd5;

  localparam int unsigned CreditWidth = 3;
  localparam int unsigned RxDepth = 4;

  function automatic pa_t line_addr(logic line);
    return line ? Line1 : Line0;
  endfunction

  function automatic logic is_valid(logic [2:0] state);
    return state != StateI;
  endfunction

  function automatic logic is_dirty(logic [2:0] state);
    return state == StateUD || state == StateSD;
  endfunction

  function automatic logic op_legal(logic [2:0] op, logic [2:0] state);
    unique case (op)
      OpReadShared: return state == StateI;
      OpReadUnique: return state == StateI || state == StateSC;
      OpCleanUnique: return state == StateSC || state == StateSD;
      OpWriteBack: return state == StateUD || state == StateSD;
      OpWriteEvict: return state == StateUC;
      OpEvict: return state == StateUC || state == StateSC;
      default: return 1'b0;
    endcase
  endfunction

  function automatic req_op_e op_code(logic [2:0] op);
    unique case (op)
      OpReadShared: return REQ_READ_SHARED;
      OpReadUnique: return REQ_READ_UNIQUE;
      OpCleanUnique: return REQ_CLEAN_UNIQUE;
      OpWriteBack: return REQ_WRITE_BACK_FULL;
      OpWriteEvict: return REQ_WRITE_EVICT_FULL;
      default: return REQ_EVICT;
    endcase
  endfunction

  function automatic logic [2:0] granted_state(resp_e resp);
    unique case (resp)
      RESP_UC: return StateUC;
      RESP_UC_PD: return StateUD;
      RESP_SC, RESP_SC_PD: return StateSC;
      RESP_SD, RESP_SD_PD: return StateSD;
      default: return StateI;
    endcase
  endfunction

  function automatic resp_e state_resp(logic [2:0] state);
    unique case (state)
      StateUC: return RESP_UC;
      StateUD: return RESP_UD_PD;
      StateSC: return RESP_SC;
      StateSD: return RESP_SD_PD;
      default: return RESP_I;
    endcase
  endfunction

  function automatic logic line_of(pa_t addr);
    return addr[LineOffsetWidth+:LineAddrWidth] == Line1[LineOffsetWidth+:LineAddrWidth];
  endfunction

  // SEND CREDITS
  logic [CreditWidth-1:0] req_credits_q;
  logic [CreditWidth-1:0] rsp_credits_q;
  logic [CreditWidth-1:0] dat_credits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_credits_q <= '0;
      rsp_credits_q <= '0;
      dat_credits_q <= '0;
    end else begin
      req_credits_q <= req_credits_q + CreditWidth'(xp_cl_req_crd) - CreditWidth'(cl_xp_req.valid);
      rsp_credits_q <= rsp_credits_q + CreditWidth'(xp_cl_rsp_crd) - CreditWidth'(cl_xp_rsp.valid);
      dat_credits_q <= dat_credits_q + CreditWidth'(xp_cl_dat_crd) - CreditWidth'(cl_xp_dat.valid);
    end
  end

  // RECEIVE CREDITS
  // RSP and DAT are taken as they arrive, so each arrival frees its place at
  // once. The one snoop place frees when the snoop is answered in full.
  logic [CreditWidth-1:0] rsp_owed_q;
  logic [CreditWidth-1:0] dat_owed_q;
  logic                   snp_owed_q;
  logic                   snoop_done;

  assign cl_xp_rsp_crd = rsp_owed_q != '0;
  assign cl_xp_dat_crd = dat_owed_q != '0;
  assign cl_xp_snp_crd = snp_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_owed_q <= CreditWidth'(RxDepth);
      dat_owed_q <= CreditWidth'(RxDepth);
      snp_owed_q <= 1'b1;
    end else begin
      rsp_owed_q <= rsp_owed_q + CreditWidth'(xp_cl_rsp.valid) - CreditWidth'(cl_xp_rsp_crd);
      dat_owed_q <= dat_owed_q + CreditWidth'(xp_cl_dat.valid) - CreditWidth'(cl_xp_dat_crd);
      snp_owed_q <= snoop_done;
    end
  end

  // LINE RECORDS
  logic     [Lines-1:0][2:0] state_q;
  logic     [Lines-1:0]      busy_q;
  logic     [Lines-1:0][2:0] op_q;
  logic     [Lines-1:0]      waits_grant_q;
  logic     [Lines-1:0]      resent_q;
  logic     [Lines-1:0][1:0] beats_q;
  logic     [Lines-1:0]      ack_owed_q;
  node_id_t [Lines-1:0]      ack_target_q;
  dbid_t    [Lines-1:0]      ack_dbid_q;
  logic     [Lines-1:0]      copyback_owed_q;
  dbid_t    [Lines-1:0]      copyback_dbid_q;
  logic     [      1:0]      grants_q;

  // SNOOP RECORD
  logic                      snoop_valid_q;
  logic                      snoop_line_q;
  txn_id_t                   snoop_txn_q;
  node_id_t                  snoop_fwd_nid_q;
  txn_id_t                   snoop_fwd_txn_q;
  logic                      snoop_fwd_q;  // CompData to the requester owed
  logic                      snoop_data_q;  // SnpRespData to the home owed
  logic                      snoop_rsp_q;  // SnpResp or SnpRespFwded owed
  logic                      snoop_fwded_q;
  resp_e                     snoop_resp_q;
  resp_e                     snoop_fwd_resp_q;

  // REQUEST SENDER
  // A retried request goes again, without AllowRetry, once a grant is held.
  // Otherwise the chosen request goes when it is legal for the line's state.
  logic                      resend;
  logic                      resend_line;
  logic                      req_send;
  logic                      req_line;
  logic     [      2:0]      req_op;

  always_comb begin
    resend = 1'b0;
    resend_line = 1'b0;
    for (int l = Lines - 1; l >= 0; l--) begin
      if (waits_grant_q[l] && grants_q != '0) begin
        resend = 1'b1;
        resend_line = 1'(l);
      end
    end
    req_line = resend ? resend_line : choose_line;
    req_op = resend ? op_q[req_line] : choose_op;
    req_send = req_credits_q != '0 && (resend || (choose_request && !busy_q[choose_line]
        && op_legal(choose_op, state_q[choose_line]) &&
        !(snoop_valid_q && snoop_line_q == choose_line)));
  end

  always_comb begin
    req_flit_t flit;
    flit = '0;
    flit.tgt_id = HomeId;
    flit.src_id = NodeId;
    flit.txn_id = txn_id_t'(req_line);
    flit.opcode = op_code(req_op);
    flit.addr = line_addr(req_line);
    flit.size = 3'd6;
    flit.allow_retry = !resend;
    flit.mem_attr = '{allocate: 1'b1, cacheable: 1'b1, device: 1'b0, early_wr_ack: 1'b0};
    flit.snp_attr = 1'b1;
    flit.exp_comp_ack = req_op inside {OpReadShared, OpReadUnique, OpCleanUnique};
    flit.hdr_par = req_hdr_parity(flit);
    cl_xp_req.valid = req_send;
    cl_xp_req.flit = flit;
  end

  // RSP SENDER
  // The snoop answer goes first, then the CompAcks.
  logic rsp_snoop;
  logic rsp_ack;
  logic rsp_ack_line;

  always_comb begin
    rsp_ack = 1'b0;
    rsp_ack_line = 1'b0;
    for (int l = Lines - 1; l >= 0; l--) begin
      if (ack_owed_q[l]) begin
        rsp_ack = 1'b1;
        rsp_ack_line = 1'(l);
      end
    end
    rsp_snoop = snoop_valid_q && snoop_rsp_q && !snoop_fwd_q && !snoop_data_q;
  end

  always_comb begin
    rsp_flit_t flit;
    flit = '0;
    flit.src_id = NodeId;
    if (rsp_snoop) begin
      flit.tgt_id = HomeId;
      flit.txn_id = snoop_txn_q;
      flit.opcode = snoop_fwded_q ? RSP_SNP_RESP_FWDED : RSP_SNP_RESP;
      flit.resp = snoop_resp_q;
      flit.fwd_state = snoop_fwd_resp_q;
    end else begin
      flit.tgt_id = ack_target_q[rsp_ack_line];
      flit.txn_id = txn_id_t'(ack_dbid_q[rsp_ack_line]);
      flit.opcode = RSP_COMP_ACK;
    end
    flit.hdr_par = rsp_hdr_parity(flit);
    cl_xp_rsp.valid = rsp_credits_q != '0 && (rsp_snoop || rsp_ack);
    cl_xp_rsp.flit = flit;
  end

  // DAT SENDER
  // Two beats per message, beat 0 first, and a message once started is
  // finished before the next. Snoop data goes before copybacks.
  logic  dat_lock_q;  // beat 0 sent
  logic  dat_lock_snoop_q;
  logic  dat_lock_line_q;
  resp_e dat_lock_resp_q;
  logic  dat_snoop;
  logic  dat_copyback;
  logic  dat_copyback_line;
  logic  dat_pending;

  always_comb begin
    dat_copyback = 1'b0;
    dat_copyback_line = 1'b0;
    for (int l = Lines - 1; l >= 0; l--) begin
      if (copyback_owed_q[l]) begin
        dat_copyback = 1'b1;
        dat_copyback_line = 1'(l);
      end
    end
    if (dat_lock_q) begin
      dat_snoop = dat_lock_snoop_q;
      dat_copyback = !dat_lock_snoop_q;
      dat_copyback_line = dat_lock_line_q;
    end else begin
      dat_snoop = snoop_valid_q && (snoop_fwd_q || snoop_data_q);
    end
    dat_pending = dat_snoop || dat_copyback;
  end

  always_comb begin
    dat_flit_t flit;
    flit = '0;
    flit.src_id = NodeId;
    flit.home_nid = HomeId;
    flit.data_id = dat_lock_q;
    flit.byte_en = '1;
    if (dat_snoop && snoop_fwd_q) begin
      flit.tgt_id = snoop_fwd_nid_q;
      flit.txn_id = snoop_fwd_txn_q;
      flit.opcode = DAT_COMP_DATA;
      flit.resp = snoop_fwd_resp_q;
      flit.dbid = dbid_t'(snoop_txn_q);
      flit.comp_ack_req = 1'b1;
    end else if (dat_snoop) begin
      flit.tgt_id = HomeId;
      flit.txn_id = snoop_txn_q;
      flit.opcode = DAT_SNP_RESP_DATA;
      flit.resp   = snoop_resp_q;
    end else begin
      flit.tgt_id = HomeId;
      flit.txn_id = txn_id_t'(copyback_dbid_q[dat_copyback_line]);
      flit.opcode = DAT_COPY_BACK_WR_DATA;
      flit.resp   = dat_lock_q ? dat_lock_resp_q : state_resp(state_q[dat_copyback_line]);
    end
    flit.hdr_par = dat_hdr_parity(flit);
    cl_xp_dat.valid = dat_credits_q != '0 && dat_pending;
    cl_xp_dat.flit = flit;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_lock_q <= 1'b0;
      dat_lock_snoop_q <= 1'b0;
      dat_lock_line_q <= 1'b0;
      dat_lock_resp_q <= RESP_I;
    end else if (cl_xp_dat.valid) begin
      dat_lock_q <= !dat_lock_q;
      dat_lock_snoop_q <= dat_snoop;
      dat_lock_line_q <= dat_copyback_line;
      dat_lock_resp_q <= cl_xp_dat.flit.resp;
    end
  end

  // SNOOP ANSWER
  // The answer is decided from the state when the snoop arrives. A line with
  // a writeback outstanding goes to I and returns dirty data without
  // forwarding. A forwarding snoop sends CompData to the requester before the
  // SnpRespFwded.
  snp_flit_t       snoop_in;
  logic            snoop_in_line;
  logic      [2:0] snoop_in_state;
  logic            snoop_in_wb;
  logic            snoop_in_fwd;
  logic            snoop_in_invalidates;
  logic            snoop_in_keeps;

  assign snoop_in = xp_cl_snp.flit;
  assign snoop_in_line = line_of(snoop_in.addr);
  assign snoop_in_state = state_q[snoop_in_line];
  assign snoop_in_wb = busy_q[snoop_in_line]
      && op_q[snoop_in_line] inside {OpWriteBack, OpWriteEvict};
  assign snoop_in_fwd = snoop_in.opcode inside {SNP_SHARED_FWD, SNP_CLEAN_FWD, SNP_ONCE_FWD,
      SNP_NOT_SHARED_DIRTY_FWD, SNP_UNIQUE_FWD};
  assign snoop_in_invalidates = snoop_in.opcode inside {SNP_UNIQUE, SNP_UNIQUE_FWD,
      SNP_CLEAN_INVALID, SNP_MAKE_INVALID, SNP_UNIQUE_STASH, SNP_MAKE_INVALID_STASH};
  assign snoop_in_keeps = snoop_in.opcode inside {SNP_ONCE, SNP_ONCE_FWD, SNP_STASH_UNIQUE,
      SNP_STASH_SHARED};

  logic  [2:0] snoop_next_state;
  resp_e       snoop_answer;
  resp_e       snoop_fwd_answer;
  logic        snoop_with_data;
  logic        snoop_forwards;

  always_comb begin
    snoop_next_state = snoop_in_state;
    snoop_answer = RESP_I;
    snoop_fwd_answer = RESP_I;
    snoop_with_data = 1'b0;
    snoop_forwards = 1'b0;
    if (!is_valid(snoop_in_state)) begin
      snoop_next_state = StateI;
    end else if (snoop_in_wb || (snoop_in_invalidates && !snoop_in_fwd)) begin
      snoop_next_state = StateI;
      snoop_with_data = is_dirty(snoop_in_state);
      snoop_answer = is_dirty(snoop_in_state) ? RESP_I_PD : RESP_I;
    end else if (snoop_in.opcode == SNP_UNIQUE_FWD) begin
      snoop_next_state = StateI;
      snoop_forwards   = 1'b1;
      snoop_fwd_answer = is_dirty(snoop_in_state) ? RESP_UD_PD : RESP_UC;
    end else if (snoop_in_fwd) begin
      snoop_next_state = is_dirty(snoop_in_state) ? StateSD : StateSC;
      snoop_forwards = 1'b1;
      snoop_answer = is_dirty(snoop_in_state) ? RESP_SD : RESP_SC;
      snoop_fwd_answer = (snoop_in.opcode == SNP_ONCE_FWD) ? RESP_I : RESP_SC;
      if (snoop_in.opcode == SNP_ONCE_FWD) snoop_next_state = snoop_in_state;
    end else if (snoop_in.opcode == SNP_CLEAN_SHARED) begin
      snoop_next_state = (snoop_in_state == StateUD) ? StateUC :
          (snoop_in_state == StateSD) ? StateSC : snoop_in_state;
      snoop_with_data = is_dirty(snoop_in_state);
      snoop_answer = resp_e'({
        is_dirty(snoop_in_state), state_resp(snoop_next_state) == RESP_UC ? 2'b10 : 2'b01
      });
    end else if (!snoop_in_keeps) begin
      snoop_next_state = is_dirty(snoop_in_state) ? StateSD : StateSC;
      snoop_answer = is_dirty(snoop_in_state) ? RESP_SD : RESP_SC;
    end else begin
      snoop_answer = resp_e'(state_resp(snoop_in_state) & 3'b011);
    end
  end

  assign snoop_done = snoop_valid_q && !snoop_fwd_q && !snoop_data_q
      && (!snoop_rsp_q || (cl_xp_rsp.valid && rsp_snoop));

  // RECEIVED MESSAGES
  rsp_flit_t rsp_in;
  dat_flit_t dat_in;
  logic      rsp_in_line;
  logic      dat_in_line;

  assign rsp_in = xp_cl_rsp.flit;
  assign dat_in = xp_cl_dat.flit;
  assign rsp_in_line = rsp_in.txn_id[0];
  assign dat_in_line = dat_in.txn_id[0];

  // LINE UPDATES
  logic error_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
      busy_q <= '0;
      op_q <= '0;
      waits_grant_q <= '0;
      resent_q <= '0;
      beats_q <= '0;
      ack_owed_q <= '0;
      ack_target_q <= '0;
      ack_dbid_q <= '0;
      copyback_owed_q <= '0;
      copyback_dbid_q <= '0;
      grants_q <= '0;
      snoop_valid_q <= 1'b0;
      snoop_line_q <= 1'b0;
      snoop_txn_q <= '0;
      snoop_fwd_nid_q <= '0;
      snoop_fwd_txn_q <= '0;
      snoop_fwd_q <= 1'b0;
      snoop_data_q <= 1'b0;
      snoop_rsp_q <= 1'b0;
      snoop_fwded_q <= 1'b0;
      snoop_resp_q <= RESP_I;
      snoop_fwd_resp_q <= RESP_I;
      protocol_error <= 1'b0;
    end else begin
      protocol_error <= protocol_error || error_d;

      // silent store
      for (int l = 0; l < Lines; l++) begin
        if (choose_store[l] && !busy_q[l] && state_q[l] == StateUC
            && !(snoop_valid_q && snoop_line_q == 1'(l)))
          state_q[l] <= StateUD;
      end

      // request sent
      if (req_send) begin
        busy_q[req_line] <= 1'b1;
        op_q[req_line] <= req_op;
        beats_q[req_line] <= '0;
        if (resend) begin
          waits_grant_q[req_line] <= 1'b0;
          resent_q[req_line] <= 1'b1;
        end else begin
          resent_q[req_line] <= 1'b0;
        end
        if (req_op == OpEvict) state_q[req_line] <= StateI;
      end

      // grants, counted in the cycle they arrive and spent by a resend
      grants_q <= grants_q + 2'(xp_cl_rsp.valid && rsp_in.opcode == RSP_PCRD_GRANT && grants_q != '1)
          - 2'(req_send && resend);

      // completions on RSP
      if (xp_cl_rsp.valid) begin
        unique case (rsp_in.opcode)
          RSP_RETRY_ACK: waits_grant_q[rsp_in_line] <= 1'b1;
          RSP_COMP: begin
            if (op_q[rsp_in_line] == OpCleanUnique) begin
              state_q[rsp_in_line] <= (state_q[rsp_in_line] == StateSD) ? StateUD : StateUC;
              ack_owed_q[rsp_in_line] <= 1'b1;
              ack_target_q[rsp_in_line] <= rsp_in.src_id;
              ack_dbid_q[rsp_in_line] <= rsp_in.dbid;
            end else begin
              busy_q[rsp_in_line] <= 1'b0;
            end
          end
          RSP_COMP_DBID_RESP: begin
            copyback_owed_q[rsp_in_line] <= 1'b1;
            copyback_dbid_q[rsp_in_line] <= rsp_in.dbid;
          end
          default: ;
        endcase
      end

      // CompData, two beats in either order
      if (xp_cl_dat.valid && dat_in.opcode == DAT_COMP_DATA) begin
        beats_q[dat_in_line][dat_in.data_id] <= 1'b1;
        if (beats_q[dat_in_line][!dat_in.data_id]) begin
          state_q[dat_in_line] <= granted_state(dat_in.resp);
          ack_owed_q[dat_in_line] <= 1'b1;
          ack_target_q[dat_in_line] <= dat_in.home_nid;
          ack_dbid_q[dat_in_line] <= dat_in.dbid;
        end
      end

      // CompAck sent, which ends a read
      if (cl_xp_rsp.valid && !rsp_snoop) begin
        ack_owed_q[rsp_ack_line] <= 1'b0;
        busy_q[rsp_ack_line] <= 1'b0;
      end

      // copyback: the line is given up with its first beat
      if (cl_xp_dat.valid && !dat_snoop) begin
        if (!dat_lock_q) state_q[dat_copyback_line] <= StateI;
        if (dat_lock_q) begin
          copyback_owed_q[dat_copyback_line] <= 1'b0;
          busy_q[dat_copyback_line] <= 1'b0;
        end
      end

      // snoop taken
      if (xp_cl_snp.valid) begin
        snoop_valid_q <= 1'b1;
        snoop_line_q <= snoop_in_line;
        snoop_txn_q <= snoop_in.txn_id;
        snoop_fwd_nid_q <= snoop_in.fwd_nid;
        snoop_fwd_txn_q <= snoop_in.fwd_txn_id;
        snoop_fwd_q <= snoop_forwards;
        snoop_data_q <= snoop_with_data;
        snoop_rsp_q <= !snoop_with_data;
        snoop_fwded_q <= snoop_forwards;
        snoop_resp_q <= snoop_answer;
        snoop_fwd_resp_q <= snoop_fwd_answer;
        state_q[snoop_in_line] <= snoop_next_state;
      end

      // snoop answered
      if (cl_xp_dat.valid && dat_snoop && dat_lock_q) begin
        snoop_fwd_q  <= 1'b0;
        snoop_data_q <= 1'b0;
      end
      if (snoop_done) snoop_valid_q <= 1'b0;
    end
  end

  // PROTOCOL CHECKS
  // A message that the home rules do not allow in the cluster's state.
  always_comb begin
    error_d = 1'b0;
    if (xp_cl_rsp.valid) begin
      unique case (rsp_in.opcode)
        RSP_RETRY_ACK: error_d = !busy_q[rsp_in_line] || waits_grant_q[rsp_in_line];
        RSP_COMP:
        error_d = !busy_q[rsp_in_line] || !(op_q[rsp_in_line] inside {OpEvict, OpCleanUnique})
            || waits_grant_q[rsp_in_line]
            || (op_q[rsp_in_line] == OpCleanUnique && !is_valid(state_q[rsp_in_line]));
        RSP_COMP_DBID_RESP:
        error_d = !busy_q[rsp_in_line] || !(op_q[rsp_in_line] inside {OpWriteBack, OpWriteEvict})
            || copyback_owed_q[rsp_in_line] || waits_grant_q[rsp_in_line];
        RSP_PCRD_GRANT: error_d = 1'b0;
        default: error_d = 1'b1;
      endcase
    end
    if (xp_cl_dat.valid) begin
      error_d |= dat_in.opcode != DAT_COMP_DATA || !busy_q[dat_in_line]
          || !(op_q[dat_in_line] inside {OpReadShared, OpReadUnique, OpCleanUnique})
          || waits_grant_q[dat_in_line] || beats_q[dat_in_line][dat_in.data_id]
          || ack_owed_q[dat_in_line];
    end
    if (xp_cl_snp.valid) error_d |= snoop_valid_q;
  end

  // OBSERVED STATE
  assign line_state = state_q;
  assign line_busy = busy_q;
  assign line_waits_grant = waits_grant_q;
  assign line_resent = resent_q;
  assign grant_received = xp_cl_rsp.valid && rsp_in.opcode == RSP_PCRD_GRANT;
  assign snoop_meets_writeback = xp_cl_snp.valid && snoop_in_wb && is_valid(snoop_in_state);

  for (genvar l = 0; l < Lines; l++) begin : g_events
    assign request_sent[l] = req_send && req_line == 1'(l);
    assign request_answered[l] = (xp_cl_rsp.valid && rsp_in_line == 1'(l)
        && rsp_in.opcode inside {RSP_RETRY_ACK, RSP_COMP, RSP_COMP_DBID_RESP})
        || (xp_cl_dat.valid && dat_in.opcode == DAT_COMP_DATA && dat_in_line == 1'(l)
            && beats_q[l][!dat_in.data_id]);
    assign request_completed[l] = request_answered[l]
        && !(xp_cl_rsp.valid && rsp_in.opcode == RSP_RETRY_ACK);
  end

endmodule
