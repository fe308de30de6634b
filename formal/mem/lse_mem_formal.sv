// Proof harness for the memory port's order of reads and writes to one line.
module lse_mem_formal
  import lse_pkg::*;
#(
    parameter int unsigned ReadSlots = 2,
    parameter int unsigned WriteRequests = 2,
    parameter int unsigned WriteBuffers = 2,
    parameter int unsigned WriteSlots = 2,
    parameter int unsigned ReqDepth = 2,
    parameter int unsigned LinkDepth = 2,
    parameter bit FreeAddress = 0,  // else every request is to line 0, watched, or line 1
    parameter bit Eager = 0,  // memory and links always ready, for the covers
    parameter bit DeepCovers = 0  // add the covers of requests that leave after waiting
) (
    input logic       clk,
    input logic       noc_ready,
    input line_addr_t watched_line,

    // home side
    input logic      req_wanted,
    input req_flit_t req_flit,
    input logic      dat_wanted,
    input dat_flit_t dat_flit,
    input logic      rsp_grant_wanted,
    input logic      dat_grant_wanted,

    // memory side
    input logic    awready,
    input logic    wready,
    input logic    arready,
    input logic    b_wanted,
    input axi_b_t  b_free,
    input logic    r_wanted,
    input axi_r_t  r_free
);
  localparam int unsigned CountWidth = 4;
  localparam int unsigned CreditWidth = 4;
  localparam int unsigned TagBit = TxnIdWidth - 1;
  localparam int unsigned BeatCountWidth = 5;
  localparam int unsigned RequestIndexWidth = $clog2(WriteRequests);
  localparam int unsigned SlotIndexWidth = $clog2(WriteSlots);
  localparam int unsigned ReadIndexWidth = $clog2(ReadSlots);

  logic rst_n;
  logic start_q = 1'b1;

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  // The watched line and the rising of noc_ready are fixed for the run.
  line_addr_t watched_line_q;
  line_addr_t watched;
  logic       noc_ready_q;

  assign watched = FreeAddress ? watched_line : '0;

  always_ff @(posedge clk) begin
    watched_line_q <= watched_line;
    noc_ready_q <= rst_n && noc_ready;
  end

  always_comb begin
    if (!start_q) begin
      assume (watched_line == watched_line_q);
      assume (!noc_ready_q || noc_ready);
    end
    if (Eager) begin
      assume (noc_ready && awready && wready && arready && b_wanted && r_wanted);
      assume (rsp_grant_wanted && dat_grant_wanted);
    end
  end

  // PORT
  req_chan_t xp_mp_req;
  dat_chan_t xp_mp_dat;
  rsp_chan_t mp_xp_rsp;
  dat_chan_t mp_xp_dat;
  logic      mp_xp_req_crd;
  logic      mp_xp_dat_crd;
  logic      xp_mp_rsp_crd;
  logic      xp_mp_dat_crd;
  axi_ax_t   aw;
  logic      awvalid;
  axi_w_t    w;
  logic      wvalid;
  logic      bready;
  axi_ax_t   ar;
  logic      arvalid;
  logic      rready;
  axi_b_t    b;
  logic      bvalid;
  axi_r_t    r;
  logic      rvalid;

  /* verilator lint_off UNUSEDSIGNAL */
  req_chan_t unused_req;
  snp_chan_t unused_snp;
  logic      unused_rsp_crd;
  logic      unused_snp_crd;
  cfg_rsp_t  unused_cfg;
  ras_irq_t  unused_irq;
  /* verilator lint_on UNUSEDSIGNAL */

  lse_mem_port #(
      .NodeId(make_node_id(1, 0, 1)),
      .ReadSlots(ReadSlots),
      .WriteRequests(WriteRequests),
      .WriteBuffers(WriteBuffers),
      .WriteSlots(WriteSlots),
      .ReqDepth(ReqDepth)
  ) u_port (
      .clk(clk),
      .rst_n(rst_n),
      .noc_ready(noc_ready),
      .mp_xp_req(unused_req),
      .xp_mp_req_crd(1'b0),
      .xp_mp_req(xp_mp_req),
      .mp_xp_req_crd(mp_xp_req_crd),
      .mp_xp_rsp(mp_xp_rsp),
      .xp_mp_rsp_crd(xp_mp_rsp_crd),
      .xp_mp_rsp('0),
      .mp_xp_rsp_crd(unused_rsp_crd),
      .mp_xp_snp(unused_snp),
      .xp_mp_snp_crd(1'b0),
      .xp_mp_snp('0),
      .mp_xp_snp_crd(unused_snp_crd),
      .mp_xp_dat(mp_xp_dat),
      .xp_mp_dat_crd(xp_mp_dat_crd),
      .xp_mp_dat(xp_mp_dat),
      .mp_xp_dat_crd(mp_xp_dat_crd),
      .xp_mp_cfg('0),
      .mp_xp_cfg(unused_cfg),
      .mp_misc_irq(unused_irq),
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

  // WATCHED LINE BOOKKEEPING
  // Requests to the watched line are told apart by the top TxnID bit, which
  // the port only echoes. Their QoS, which the port only copies, carries the
  // number of watched writes that arrived before them.
  logic req_sent;
  logic req_read;
  logic req_write;
  logic req_watched;
  logic aw_taken;
  logic ar_taken;
  logic w_taken;
  logic b_taken;
  logic r_taken;
  logic aw_watched;
  logic ar_watched;
  logic b_watched;

  logic [CountWidth-1:0] writes_arrived_q;
  logic [CountWidth-1:0] writes_issued_q;
  logic [CountWidth-1:0] writes_done_q;
  logic [BeatCountWidth-1:0] read_beats_owed_q;

  // Fields the port ignores stay zero, which keeps the proof small.
  req_flit_t req_out;
  line_addr_t req_line;

  assign req_line = FreeAddress ? req_flit.addr[PaWidth-1:LineOffsetWidth] :
      LineAddrWidth'(req_flit.addr[LineOffsetWidth]);

  always_comb begin
    req_out = '0;
    req_out.qos = req_flit.qos;
    req_out.tgt_id = make_node_id(1, 0, 1);
    req_out.src_id = FreeAddress ? req_flit.src_id : make_node_id(0, 0, 1);
    req_out.txn_id = FreeAddress ? req_flit.txn_id : {req_watched, 7'd0, req_flit.txn_id[1:0]};
    req_out.opcode = req_flit.opcode;
    req_out.addr = {req_line, LineOffsetWidth'(0)};
    req_out.size = 3'd6;
    req_out.hdr_par = req_hdr_parity(req_out);
  end

  assign req_read = req_out.opcode == REQ_READ_NO_SNP;
  assign req_write = req_out.opcode == REQ_WRITE_NO_SNP_FULL ||
      req_out.opcode == REQ_WRITE_NO_SNP_PTL;
  assign req_watched = req_line == watched;
  assign aw_taken = awvalid && awready;
  assign ar_taken = arvalid && arready;
  assign w_taken = wvalid && wready;
  assign b_taken = bvalid && bready;
  assign r_taken = rvalid && rready;
  assign aw_watched = aw.addr[PaWidth-1:LineOffsetWidth] == watched;
  assign ar_watched = ar.addr[PaWidth-1:LineOffsetWidth] == watched;

  // HOME: REQ SENDER
  logic [CreditWidth-1:0] req_credits_q;

  assign req_sent = req_wanted && req_credits_q != '0;
  assign xp_mp_req.valid = req_sent;
  assign xp_mp_req.flit = req_out;

  always_ff @(posedge clk) begin
    if (!rst_n) req_credits_q <= '0;
    else req_credits_q <= req_credits_q + CreditWidth'(mp_xp_req_crd) - CreditWidth'(req_sent);
  end

  always_comb begin
    if (rst_n && req_sent) begin
      assume (req_read || req_write);
      assume (req_out.txn_id[TagBit] == req_watched);
      if (req_watched) begin
        assume (req_out.qos == writes_arrived_q);
        // the home sends no write of a line while its read of it is out
        if (req_write) assume (read_beats_owed_q == '0);
        assume (writes_arrived_q != '1);
      end
    end
  end

  // HOME: WRITE DATA SENDER
  // Each CompDBIDResp owes two beats for its DBID, sent once each.
  logic [WriteRequests-1:0][BeatsPerLine-1:0] beats_owed_q;
  logic [CreditWidth-1:0] dat_credits_q;
  logic dat_sent;
  logic rsp_dbid;
  logic dat_opcode_ok;

  assign dat_sent = dat_wanted && dat_credits_q != '0;
  // Data is never looked at, so it stays zero with good parity.
  always_comb begin
    xp_mp_dat.valid = dat_sent;
    xp_mp_dat.flit = '0;
    xp_mp_dat.flit.tgt_id = make_node_id(1, 0, 1);
    xp_mp_dat.flit.src_id = make_node_id(0, 0, 1);
    xp_mp_dat.flit.txn_id = dat_flit.txn_id;
    xp_mp_dat.flit.opcode = dat_flit.opcode;
    xp_mp_dat.flit.data_id = dat_flit.data_id;
    xp_mp_dat.flit.byte_en = '1;
    xp_mp_dat.flit.hdr_par = dat_hdr_parity(xp_mp_dat.flit);
  end
  assign rsp_dbid = mp_xp_rsp.valid && mp_xp_rsp.flit.opcode == RSP_COMP_DBID_RESP;
  assign dat_opcode_ok = dat_flit.opcode == DAT_NON_COPY_BACK_WR_DATA ||
      dat_flit.opcode == DAT_NCB_WR_DATA_COMP_ACK || dat_flit.opcode == DAT_WRITE_DATA_CANCEL;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dat_credits_q <= '0;
      beats_owed_q <= '0;
    end else begin
      dat_credits_q <= dat_credits_q + CreditWidth'(mp_xp_dat_crd) - CreditWidth'(dat_sent);
      for (int unsigned i = 0; i < WriteRequests; i++) begin
        for (int unsigned beat = 0; beat < BeatsPerLine; beat++) begin
          if (dat_sent && 32'(dat_flit.txn_id) == i && 32'(dat_flit.data_id) == beat) begin
            beats_owed_q[i][beat] <= 1'b0;
          end
        end
        if (rsp_dbid && 32'(mp_xp_rsp.flit.dbid) == i) beats_owed_q[i] <= '1;
      end
    end
  end

  always_comb begin
    if (rst_n && dat_sent) begin
      assume (dat_opcode_ok);
      assume (32'(dat_flit.txn_id) < WriteRequests);
      assume (beats_owed_q[dat_flit.txn_id[RequestIndexWidth-1:0]][dat_flit.data_id]);
    end
  end

  // HOME: RECEIVERS OF RSP AND DAT
  // Each owes its depth after reset and grants a place back once a flit has
  // arrived in it.
  logic [CreditWidth-1:0] rsp_owed_q;
  logic [CreditWidth-1:0] dat_owed_q;
  logic [CreditWidth-1:0] rsp_held_q;
  logic [CreditWidth-1:0] dat_held_q;

  assign xp_mp_rsp_crd = rsp_grant_wanted && rsp_owed_q != '0;
  assign xp_mp_dat_crd = dat_grant_wanted && dat_owed_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_owed_q <= CreditWidth'(LinkDepth);
      dat_owed_q <= CreditWidth'(LinkDepth);
      rsp_held_q <= '0;
      dat_held_q <= '0;
    end else begin
      rsp_owed_q <= rsp_owed_q - CreditWidth'(xp_mp_rsp_crd) + CreditWidth'(mp_xp_rsp.valid);
      dat_owed_q <= dat_owed_q - CreditWidth'(xp_mp_dat_crd) + CreditWidth'(mp_xp_dat.valid);
      rsp_held_q <= rsp_held_q + CreditWidth'(xp_mp_rsp_crd) - CreditWidth'(mp_xp_rsp.valid);
      dat_held_q <= dat_held_q + CreditWidth'(xp_mp_dat_crd) - CreditWidth'(mp_xp_dat.valid);
    end
  end

  // MEMORY
  // AW and AR are taken at will. W beats follow AW order, and a write gets
  // its B only after its AW and its last W beat. R beats of one read come in
  // order, the second with RLAST.
  localparam int unsigned SeqWidth = 3;

  logic [WriteSlots-1:0] aw_open_q;
  logic [WriteSlots-1:0] aw_watched_q;
  logic [WriteSlots-1:0] w_done_q;
  logic [WriteSlots-1:0][SeqWidth-1:0] aw_seq_q;
  logic [SeqWidth-1:0] aw_count_q;
  logic [SeqWidth-1:0] wlast_count_q;
  logic [ReadSlots-1:0] ar_open_q;
  logic [ReadSlots-1:0] ar_watched_q;
  logic [ReadSlots-1:0] r_second_q;
  logic b_id_ok;
  logic r_id_ok;
  logic wlast_taken;
  logic [SeqWidth-1:0] w_lead;
  logic w_ahead;

  assign wlast_taken = w_taken && w.last;
  // W beats may run ahead of their AW, by a few writes at most
  assign w_lead = wlast_count_q - aw_count_q;
  assign w_ahead = w_lead != '0 && !w_lead[SeqWidth-1];
  assign b_id_ok = 32'(b_free.id) < WriteSlots &&
      aw_open_q[b_free.id[SlotIndexWidth-1:0]] && w_done_q[b_free.id[SlotIndexWidth-1:0]];
  assign r_id_ok = 32'(r_free.id) < ReadSlots && ar_open_q[r_free.id[ReadIndexWidth-1:0]];
  assign bvalid = rst_n && b_wanted && b_id_ok;
  assign b = b_free;
  assign rvalid = rst_n && r_wanted && r_id_ok;
  assign r.id = r_free.id;
  assign r.data = '0;
  assign r.resp = r_free.resp;
  assign r.user = '0;
  assign r.last = r_id_ok && r_second_q[r_free.id[ReadIndexWidth-1:0]];
  assign b_watched = b_id_ok && aw_watched_q[b_free.id[SlotIndexWidth-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open_q <= '0;
      aw_watched_q <= '0;
      w_done_q <= '0;
      aw_seq_q <= '0;
      aw_count_q <= '0;
      wlast_count_q <= '0;
      ar_open_q <= '0;
      ar_watched_q <= '0;
      r_second_q <= '0;
    end else begin
      aw_count_q <= aw_count_q + SeqWidth'(aw_taken);
      wlast_count_q <= wlast_count_q + SeqWidth'(wlast_taken);
      for (int unsigned id = 0; id < WriteSlots; id++) begin
        if (b_taken && 32'(b.id) == id) begin
          aw_open_q[id] <= 1'b0;
          w_done_q[id] <= 1'b0;
        end
        if (aw_taken && 32'(aw.id) == id) begin
          aw_open_q[id] <= 1'b1;
          aw_watched_q[id] <= aw_watched;
          aw_seq_q[id] <= aw_count_q;
          // its last beat may have come first, or come now
          w_done_q[id] <= w_ahead || (wlast_taken && wlast_count_q == aw_count_q);
        end
        if (wlast_taken && aw_open_q[id] && aw_seq_q[id] == wlast_count_q) w_done_q[id] <= 1'b1;
      end
      for (int unsigned id = 0; id < ReadSlots; id++) begin
        if (r_taken && 32'(r.id) == id) begin
          r_second_q[id] <= !r.last;
          if (r.last) ar_open_q[id] <= 1'b0;
        end
        if (ar_taken && 32'(ar.id) == id) begin
          ar_open_q[id] <= 1'b1;
          ar_watched_q[id] <= ar_watched;
          r_second_q[id] <= 1'b0;
        end
      end
    end
  end

  // REFERENCE COUNTS OF THE WATCHED LINE
  logic dat_watched_beat;

  assign dat_watched_beat = mp_xp_dat.valid && mp_xp_dat.flit.opcode == DAT_COMP_DATA &&
      mp_xp_dat.flit.txn_id[TagBit];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_arrived_q <= '0;
      writes_issued_q <= '0;
      writes_done_q <= '0;
      read_beats_owed_q <= '0;
    end else begin
      if (req_sent && req_watched && req_write) writes_arrived_q <= writes_arrived_q + 1'b1;
      if (aw_taken && aw_watched) writes_issued_q <= writes_issued_q + 1'b1;
      if (b_taken && b_watched) writes_done_q <= writes_done_q + 1'b1;
      read_beats_owed_q <= read_beats_owed_q
          + ((req_sent && req_watched && req_read) ? BeatCountWidth'(2) : '0)
          - BeatCountWidth'(dat_watched_beat);
    end
  end

  // COVER STATE
  logic read_met_write_q;
  logic [CountWidth-1:0] met_qos_q;
  logic two_writes_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_met_write_q <= 1'b0;
      met_qos_q <= '0;
      two_writes_seen_q <= 1'b0;
    end else begin
      if (req_sent && req_watched && req_read && writes_arrived_q != writes_done_q) begin
        read_met_write_q <= 1'b1;
        met_qos_q <= writes_arrived_q;
      end
      if (writes_arrived_q - writes_done_q >= CountWidth'(2)) two_writes_seen_q <= 1'b1;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      // write after write: one write of the line on AXI, in arrival order
      a_one_write_on_axi : assert (writes_issued_q - writes_done_q <= CountWidth'(1));
      if (aw_taken && aw_watched) begin
        a_write_after_write : assert (writes_issued_q == writes_done_q);
        a_write_order : assert (aw.qos == writes_issued_q);
      end
      // read after write: every write that arrived before the read has its B
      if (ar_taken && ar_watched) a_read_after_write : assert (writes_done_q >= ar.qos);

      // the harness's own counts stay consistent
      a_issued_after_arrival : assert (writes_issued_q <= writes_arrived_q);
      a_ids_in_range : assert (!aw_taken || 32'(aw.id) < WriteSlots);
      a_ar_ids_in_range : assert (!ar_taken || 32'(ar.id) < ReadSlots);
      a_aw_id_free : assert (!aw_taken || 32'(aw.id) >= WriteSlots || !aw_open_q[aw.id[SlotIndexWidth-1:0]]);
      a_ar_id_free : assert (!ar_taken || 32'(ar.id) >= ReadSlots || !ar_open_q[ar.id[ReadIndexWidth-1:0]]);
      a_dbid_free : assert (!rsp_dbid || (32'(mp_xp_rsp.flit.dbid) < WriteRequests &&
                                          beats_owed_q[mp_xp_rsp.flit.dbid[RequestIndexWidth-1:0]] == '0));
      a_rsp_credit : assert (!mp_xp_rsp.valid || rsp_held_q != '0);
      a_dat_credit : assert (!mp_xp_dat.valid || dat_held_q != '0);
    end
  end

  // The harness constrains the home, so these show that the ordering cases
  // happen within the proof depth. The second write and a read behind a write
  // leave only some 20 cycles after reset, deeper than the bounded check in CI.
  always_comb begin
    if (rst_n) begin
      c_two_writes : cover (two_writes_seen_q);
      c_read_meets_write : cover (req_sent && req_watched && req_read &&
                                  writes_arrived_q != writes_done_q);
      if (DeepCovers) begin
        c_second_write_issued : cover (aw_taken && aw_watched && writes_issued_q == CountWidth'(1));
        c_read_behind_write : cover (ar_taken && ar_watched && read_met_write_q &&
                                     ar.qos == met_qos_q && met_qos_q != '0);
      end
    end
  end

endmodule
