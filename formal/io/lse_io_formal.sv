// Proof harness for the I/O bridge's same-ID write order and one request per line.
module lse_io_formal
  import lse_pkg::*;
#(
    parameter int unsigned ActivePorts = 2,
    parameter int unsigned LinkDepth = 4,
    parameter bit FreeAddress = 0,  // else every burst stays in lines 0 to 3 and line 0 is watched
    parameter bit Eager = 0,  // links and masters always ready, for the covers
    parameter bit DeepCovers = 0  // add the covers of requests sent after waiting
) (
    input logic       clk,
    input logic       noc_ready,
    input line_addr_t watched_line,
    input logic [7:0] watched_id,

    // I/O masters
    input logic    [2:0] aw_wanted,
    input axi_ax_t [2:0] aw_free,
    input logic    [2:0] w_wanted,
    input axi_w_t  [2:0] w_free,
    input logic    [2:0] ar_wanted,
    input axi_ax_t [2:0] ar_free,
    input logic    [2:0] bready,
    input logic    [2:0] rready,

    // crosspoint and homes
    input logic             req_grant_wanted,
    input logic             dat_grant_wanted,
    input logic             rsp_wanted,
    input logic       [5:0] rsp_pick,
    input rsp_op_e          rsp_opcode,
    input pcrd_type_t       rsp_class,
    input resp_err_e        rsp_err,
    input logic             dat_wanted,
    input logic       [5:0] dat_pick,
    input logic             dat_beat,
    input resp_err_e        dat_err,
    input poison_t          dat_poison,
    input data_t            dat_data
);
  localparam int unsigned Ports = 3;
  localparam int unsigned Txns = 64;
  localparam int unsigned TagWidth = 3;
  localparam int unsigned Tags = 2 ** TagWidth;
  localparam int unsigned CreditWidth = 4;
  localparam int unsigned BeatsWidth = 10;
  localparam node_id_t BridgeId = make_node_id(1, 0, 2);
  localparam node_id_t MiscId = make_node_id(0, 0, 2);
  localparam node_id_t IoHomeId = make_node_id(1, 1, 2);
  localparam logic [7:0][6:0] SliceIds = {
    7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd0, make_node_id(1, 1, 1), make_node_id(0, 0, 1)
  };

  logic rst_n;
  logic start_q = 1'b1;

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  // The watched line and ID and the rising of noc_ready are fixed for the run.
  line_addr_t watched_line_q;
  line_addr_t watched;
  logic [7:0] watched_id_q;
  logic noc_ready_q;

  assign watched = FreeAddress ? watched_line : '0;

  always_ff @(posedge clk) begin
    watched_line_q <= watched_line;
    watched_id_q <= watched_id;
    noc_ready_q <= rst_n && noc_ready;
  end

  always_comb begin
    if (!start_q) begin
      assume (watched_line == watched_line_q);
      assume (watched_id == watched_id_q);
      assume (!noc_ready_q || noc_ready);
    end
    if (Eager) begin
      assume (noc_ready && bready == '1 && rready == '1);
      assume (req_grant_wanted && dat_grant_wanted);
    end
  end

  // BRIDGE
  req_chan_t ib_xp_req;
  rsp_chan_t xp_ib_rsp;
  dat_chan_t ib_xp_dat;
  dat_chan_t xp_ib_dat;
  logic xp_ib_req_crd;
  logic ib_xp_rsp_crd;
  logic xp_ib_dat_crd;
  logic ib_xp_dat_crd;
  axi_ax_t [2:0] aw;
  logic [2:0] awvalid;
  logic [2:0] awready;
  axi_w_t [2:0] w;
  logic [2:0] wvalid;
  logic [2:0] wready;
  axi_b_t [2:0] b;
  logic [2:0] bvalid;
  axi_ax_t [2:0] ar;
  logic [2:0] arvalid;
  logic [2:0] arready;
  axi_r_t [2:0] r;
  logic [2:0] rvalid;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_req_crd;
  rsp_chan_t unused_rsp;
  snp_chan_t unused_snp;
  logic unused_snp_crd;
  cfg_rsp_t unused_cfg;
  ras_irq_t unused_irq;
  /* verilator lint_on UNUSEDSIGNAL */

  lse_io_bridge #(
      .NodeId(BridgeId),
      .Slices(2),
      .SliceIds(SliceIds),
      .MiscId(MiscId),
      .IoHomeId(IoHomeId)
  ) u_bridge (
      .clk(clk),
      .rst_n(rst_n),
      .noc_ready(noc_ready),
      .ib_xp_req(ib_xp_req),
      .xp_ib_req_crd(xp_ib_req_crd),
      .xp_ib_req('0),
      .ib_xp_req_crd(unused_req_crd),
      .ib_xp_rsp(unused_rsp),
      .xp_ib_rsp_crd(1'b0),
      .xp_ib_rsp(xp_ib_rsp),
      .ib_xp_rsp_crd(ib_xp_rsp_crd),
      .ib_xp_snp(unused_snp),
      .xp_ib_snp_crd(1'b0),
      .xp_ib_snp('0),
      .ib_xp_snp_crd(unused_snp_crd),
      .ib_xp_dat(ib_xp_dat),
      .xp_ib_dat_crd(xp_ib_dat_crd),
      .xp_ib_dat(xp_ib_dat),
      .ib_xp_dat_crd(ib_xp_dat_crd),
      .xp_ib_cfg('0),
      .ib_xp_cfg(unused_cfg),
      .ib_misc_irq(unused_irq),
      .io_ib_aw(aw),
      .io_ib_awvalid(awvalid),
      .ib_io_awready(awready),
      .io_ib_w(w),
      .io_ib_wvalid(wvalid),
      .ib_io_wready(wready),
      .ib_io_b(b),
      .ib_io_bvalid(bvalid),
      .io_ib_bready(bready),
      .io_ib_ar(ar),
      .io_ib_arvalid(arvalid),
      .ib_io_arready(arready),
      .ib_io_r(r),
      .ib_io_rvalid(rvalid),
      .io_ib_rready(rready)
  );

  // I/O MASTERS
  // A valid stays up with its payload until taken, and W beats follow
  // accepted AW beats only. Ports from ActivePorts on stay idle.
  logic [2:0] aw_hold_q;
  logic [2:0] ar_hold_q;
  logic [2:0] w_hold_q;
  axi_ax_t [2:0] aw_q;
  axi_ax_t [2:0] ar_q;
  axi_w_t [2:0] w_q;
  logic [2:0][BeatsWidth-1:0] w_owed_q;
  logic [2:0] aw_taken;
  logic [2:0] w_taken;

  for (genvar p = 0; p < Ports; p++) begin : g_master
    assign aw[p] = aw_free[p];
    assign ar[p] = ar_free[p];

    // data is never looked at
    always_comb begin
      w[p] = w_free[p];
      w[p].data = '0;
      w[p].user = '0;
    end
    assign awvalid[p] = rst_n && aw_wanted[p] && p < ActivePorts;
    assign arvalid[p] = rst_n && ar_wanted[p] && p < ActivePorts;
    assign wvalid[p] = rst_n && w_wanted[p] && w_owed_q[p] != '0;
    assign aw_taken[p] = awvalid[p] && awready[p];
    assign w_taken[p] = wvalid[p] && wready[p];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        aw_hold_q[p] <= 1'b0;
        ar_hold_q[p] <= 1'b0;
        w_hold_q[p] <= 1'b0;
        w_owed_q[p] <= '0;
      end else begin
        aw_hold_q[p] <= awvalid[p] && !awready[p];
        ar_hold_q[p] <= arvalid[p] && !arready[p];
        w_hold_q[p] <= wvalid[p] && !wready[p];
        w_owed_q[p] <= w_owed_q[p] + (aw_taken[p] ? BeatsWidth'(aw[p].len) + 1'b1 : '0)
            - BeatsWidth'(w_taken[p]);
      end
      aw_q[p] <= aw[p];
      ar_q[p] <= ar[p];
      w_q[p] <= w[p];
    end

    always_comb begin
      if (rst_n) begin
        if (aw_hold_q[p]) assume (awvalid[p] && aw[p] == aw_q[p]);
        if (ar_hold_q[p]) assume (arvalid[p] && ar[p] == ar_q[p]);
        if (w_hold_q[p]) assume (wvalid[p] && w[p] == w_q[p]);
        assume (w_owed_q[p] <= BeatsWidth'(256));
        // reads never carry the mark of watched writes
        assume (!ar[p].qos[3]);
        if (!FreeAddress) begin
          assume (aw[p].addr[PaWidth-1:8] == '0);
          assume (ar[p].addr[PaWidth-1:8] == '0);
        end
      end
    end
  end

  // WATCHED BURSTS
  // Write bursts of port 0 with the watched ID are numbered in AW order, and
  // the number rides in QoS, which the bridge copies into every request of
  // the burst. They are INCR bursts of one or two whole lines, so the harness
  // knows how many requests each one makes.
  logic aw_watched;
  logic [TagWidth-1:0] aw_tag_q;
  logic [Tags-1:0] tag_used_q;
  logic [Tags-1:0][1:0] tag_lines_q;
  logic [Tags-1:0][1:0] tag_done_q;

  assign aw_watched = aw[0].id == watched_id;

  always_comb begin
    if (rst_n) begin
      for (int unsigned p = 1; p < Ports; p++) assume (!aw[p].qos[3]);
      if (awvalid[0]) begin
        assume (aw[0].qos[3] == aw_watched);
        if (aw_watched) begin
          assume (aw[0].qos[TagWidth-1:0] == aw_tag_q);
          assume (aw_tag_q != '1);
          assume (aw[0].burst == 2'b01);
          assume (aw[0].size == 3'd5);
          assume (aw[0].addr[LineOffsetWidth-1:0] == '0);
          assume (aw[0].len == 8'd1 || aw[0].len == 8'd3);
          assume (!aw[0].lock);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_tag_q <= '0;
      tag_used_q <= '0;
      tag_lines_q <= '0;
    end else if (aw_taken[0] && aw_watched) begin
      aw_tag_q <= aw_tag_q + 1'b1;
      tag_used_q[aw_tag_q] <= 1'b1;
      tag_lines_q[aw_tag_q] <= (aw[0].len == 8'd3) ? 2'd2 : 2'd1;
    end
  end

  // CROSSPOINT LINKS
  // The crosspoint grants REQ and DAT credits for its own places and frees a
  // place once a flit has arrived in it. The homes send RSP and DAT only on
  // credits the bridge granted.
  logic [CreditWidth-1:0] req_owed_q;
  logic [CreditWidth-1:0] req_held_q;
  logic [CreditWidth-1:0] dat_owed_q;
  logic [CreditWidth-1:0] dat_held_q;
  logic [CreditWidth-1:0] rsp_credits_q;
  logic [CreditWidth-1:0] dat_credits_q;
  logic rsp_sent;
  logic dat_sent;

  assign xp_ib_req_crd = req_grant_wanted && req_owed_q != '0;
  assign xp_ib_dat_crd = dat_grant_wanted && dat_owed_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_owed_q <= CreditWidth'(LinkDepth);
      dat_owed_q <= CreditWidth'(LinkDepth);
      req_held_q <= '0;
      dat_held_q <= '0;
      rsp_credits_q <= '0;
      dat_credits_q <= '0;
    end else begin
      req_owed_q <= req_owed_q - CreditWidth'(xp_ib_req_crd) + CreditWidth'(ib_xp_req.valid);
      dat_owed_q <= dat_owed_q - CreditWidth'(xp_ib_dat_crd) + CreditWidth'(ib_xp_dat.valid);
      req_held_q <= req_held_q + CreditWidth'(xp_ib_req_crd) - CreditWidth'(ib_xp_req.valid);
      dat_held_q <= dat_held_q + CreditWidth'(xp_ib_dat_crd) - CreditWidth'(ib_xp_dat.valid);
      rsp_credits_q <= rsp_credits_q + CreditWidth'(ib_xp_rsp_crd) - CreditWidth'(rsp_sent);
      dat_credits_q <= dat_credits_q + CreditWidth'(ib_xp_dat_crd) - CreditWidth'(dat_sent);
    end
  end

  // HOMES
  // One record per TxnID of the bridge, from the first REQ flit until the
  // request is complete and owes nothing more.
  typedef struct packed {
    logic valid;
    logic complete;            // complete by the bridge's rules, line released
    logic write;
    logic no_snp;              // ReadNoSnp, owes a ReadReceipt
    logic watched;             // the watched line
    logic [3:0] qos;
    node_id_t home;
    logic at_home;             // sent and not retried
    logic retry_allowed;       // the flit at the home may still be retried
    logic retried;
    logic granted;
    pcrd_type_t pcrd_class;
    logic accepted;            // answered with something other than RetryAck
    logic comp;
    logic dbid;
    logic receipt;
    logic [1:0] beats;         // CompData beats in, or write data beats out
  } home_txn_t;

  home_txn_t [Txns-1:0] txn_q;
  home_txn_t rsp_txn;
  home_txn_t dat_txn;
  home_txn_t req_txn;
  home_txn_t out_txn;
  logic [5:0] req_index;
  logic [5:0] out_index;
  logic req_first;
  logic req_write;
  logic out_data;
  logic rsp_legal;
  logic dat_legal;
  rsp_flit_t rsp_flit;
  dat_flit_t dat_flit;

  assign req_index = ib_xp_req.flit.txn_id[5:0];
  assign req_txn = txn_q[req_index];
  assign req_first = ib_xp_req.valid && ib_xp_req.flit.allow_retry;
  assign req_write = ib_xp_req.flit.opcode == REQ_WRITE_UNIQUE_FULL ||
      ib_xp_req.flit.opcode == REQ_WRITE_UNIQUE_PTL ||
      ib_xp_req.flit.opcode == REQ_WRITE_NO_SNP_FULL ||
      ib_xp_req.flit.opcode == REQ_WRITE_NO_SNP_PTL;
  assign out_data = ib_xp_dat.valid;
  assign out_index = ib_xp_dat.flit.txn_id[5:0];
  assign out_txn = txn_q[out_index];
  assign rsp_txn = txn_q[rsp_pick];
  assign dat_txn = txn_q[dat_pick];

  // what a home may answer now
  always_comb begin
    rsp_legal = 1'b0;
    if (rsp_txn.valid) begin
      case (rsp_opcode)
        RSP_RETRY_ACK: rsp_legal = rsp_txn.at_home && rsp_txn.retry_allowed && !rsp_txn.accepted;
        RSP_PCRD_GRANT: rsp_legal = rsp_txn.retried && !rsp_txn.granted;
        RSP_READ_RECEIPT: rsp_legal = rsp_txn.at_home && rsp_txn.no_snp && !rsp_txn.receipt;
        RSP_DBID_RESP: rsp_legal = rsp_txn.at_home && rsp_txn.write && !rsp_txn.dbid;
        RSP_COMP: rsp_legal = rsp_txn.at_home && rsp_txn.write && !rsp_txn.comp;
        RSP_COMP_DBID_RESP:
        rsp_legal = rsp_txn.at_home && rsp_txn.write && !rsp_txn.dbid && !rsp_txn.comp;
        default: rsp_legal = 1'b0;
      endcase
    end
    dat_legal = dat_txn.valid && dat_txn.at_home && !dat_txn.write && !dat_txn.beats[dat_beat];
  end

  assign rsp_sent = rst_n && rsp_wanted && rsp_credits_q != '0 && rsp_legal;
  assign dat_sent = rst_n && dat_wanted && dat_credits_q != '0 && dat_legal;

  always_comb begin
    rsp_flit = '0;
    rsp_flit.qos = rsp_txn.qos;
    rsp_flit.tgt_id = BridgeId;
    rsp_flit.src_id = rsp_txn.home;
    rsp_flit.txn_id = TxnIdWidth'(rsp_pick);
    rsp_flit.opcode = rsp_opcode;
    rsp_flit.resp_err = (rsp_opcode == RSP_COMP || rsp_opcode == RSP_COMP_DBID_RESP) ?
        rsp_err : RESP_ERR_OK;
    rsp_flit.dbid = DbidWidth'(rsp_pick);
    rsp_flit.pcrd_type = (rsp_opcode == RSP_PCRD_GRANT) ? rsp_txn.pcrd_class : rsp_class;
    rsp_flit.hdr_par = rsp_hdr_parity(rsp_flit);

    dat_flit = '0;
    dat_flit.qos = dat_txn.qos;
    dat_flit.tgt_id = BridgeId;
    dat_flit.src_id = dat_txn.home;
    dat_flit.txn_id = TxnIdWidth'(dat_pick);
    dat_flit.home_nid = dat_txn.home;
    dat_flit.opcode = DAT_COMP_DATA;
    dat_flit.resp_err = dat_err;
    dat_flit.data_id = dat_beat;
    dat_flit.byte_en = '1;
    dat_flit.poison = FreeAddress ? dat_poison : '0;
    dat_flit.data = FreeAddress ? dat_data : '0;
    dat_flit.data_par = FreeAddress ? data_byte_parity(dat_data) : '0;
    dat_flit.hdr_par = dat_hdr_parity(dat_flit);
  end

  assign xp_ib_rsp.valid = rsp_sent;
  assign xp_ib_rsp.flit = rsp_flit;
  assign xp_ib_dat.valid = dat_sent;
  assign xp_ib_dat.flit = dat_flit;

  // RECORD UPDATES
  home_txn_t [Txns-1:0] txn_next;
  logic [Txns-1:0] txn_completes;
  logic [Tags-1:0][1:0] tag_completes;

  always_comb begin
    home_txn_t next;
    txn_completes = '0;
    for (int unsigned t = 0; t < Txns; t++) begin
      next = txn_q[t];
      if (rsp_sent && 32'(rsp_pick) == t) begin
        case (rsp_opcode)
          RSP_RETRY_ACK: begin
            next.at_home = 1'b0;
            next.retried = 1'b1;
            next.granted = 1'b0;
            next.pcrd_class = rsp_class;
          end
          RSP_PCRD_GRANT: next.granted = 1'b1;
          RSP_READ_RECEIPT: begin
            next.receipt = 1'b1;
            next.accepted = 1'b1;
          end
          RSP_DBID_RESP: begin
            next.dbid = 1'b1;
            next.accepted = 1'b1;
          end
          RSP_COMP: begin
            next.comp = 1'b1;
            next.accepted = 1'b1;
          end
          default: begin
            next.dbid = 1'b1;
            next.comp = 1'b1;
            next.accepted = 1'b1;
          end
        endcase
      end
      if (dat_sent && 32'(dat_pick) == t) begin
        next.beats[dat_beat] = 1'b1;
        next.accepted = 1'b1;
      end
      if (out_data && 32'(out_index) == t) next.beats[ib_xp_dat.flit.data_id] = 1'b1;
      if (ib_xp_req.valid && !ib_xp_req.flit.allow_retry && 32'(req_index) == t) begin
        next.at_home = 1'b1;
        next.retried = 1'b0;
        next.granted = 1'b0;
        next.retry_allowed = 1'b0;
      end

      if (next.valid && !next.complete && next.beats == 2'b11 && (!next.write || next.comp)) begin
        next.complete = 1'b1;
        txn_completes[t] = 1'b1;
      end
      if (next.complete && (!next.no_snp || next.receipt)) next = '0;

      if (req_first && 32'(req_index) == t) begin
        next = '0;
        next.valid = 1'b1;
        next.write = req_write;
        next.no_snp = ib_xp_req.flit.opcode == REQ_READ_NO_SNP;
        next.watched = ib_xp_req.flit.addr[PaWidth-1:LineOffsetWidth] == watched;
        next.qos = ib_xp_req.flit.qos;
        next.home = ib_xp_req.flit.tgt_id;
        next.at_home = 1'b1;
        next.retry_allowed = 1'b1;
      end
      txn_next[t] = next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) txn_q <= '0;
    else txn_q <= txn_next;
  end

  // completions of watched write requests, per burst number
  always_comb begin
    tag_completes = '0;
    for (int unsigned t = 0; t < Txns; t++) begin
      if (txn_completes[t] && txn_q[t].write && txn_q[t].qos[3]) begin
        tag_completes[txn_q[t].qos[TagWidth-1:0]] += 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_done_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < Tags; tag++) tag_done_q[tag] <= tag_done_q[tag] + tag_completes[tag];
    end
  end

  // LINE AND ORDER STATE
  logic watched_held;
  logic [Tags-1:0] earlier_open;
  logic [TagWidth-1:0] req_tag;

  assign req_tag = ib_xp_req.flit.qos[TagWidth-1:0];

  always_comb begin
    watched_held = 1'b0;
    for (int unsigned t = 0; t < Txns; t++) begin
      if (txn_q[t].valid && !txn_q[t].complete && txn_q[t].watched) watched_held = 1'b1;
    end
    for (int unsigned tag = 0; tag < Tags; tag++) begin
      earlier_open[tag] = tag < 32'(req_tag) && tag_done_q[tag] != tag_lines_q[tag];
    end
  end

  // COVER STATE
  logic [1:0] watched_sends_q;
  logic watched_retried_q;
  logic overlap_seen_q;
  logic [1:0] line_bursts_q;
  logic [2:0] line_accepts;

  // bursts that start in the watched line, on any port and channel
  always_comb begin
    line_accepts = '0;
    for (int unsigned p = 0; p < Ports; p++) begin
      if (aw_taken[p] && aw[p].addr[PaWidth-1:LineOffsetWidth] == watched) line_accepts += 3'd1;
      if (arvalid[p] && arready[p] && ar[p].addr[PaWidth-1:LineOffsetWidth] == watched) begin
        line_accepts += 3'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) line_bursts_q <= '0;
    else if (line_bursts_q + line_accepts > 3'd3) line_bursts_q <= '1;
    else line_bursts_q <= line_bursts_q + 2'(line_accepts);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watched_sends_q <= '0;
      watched_retried_q <= 1'b0;
      overlap_seen_q <= 1'b0;
    end else begin
      if (req_first && ib_xp_req.flit.addr[PaWidth-1:LineOffsetWidth] == watched &&
          watched_sends_q != '1) begin
        watched_sends_q <= watched_sends_q + 1'b1;
      end
      if (rsp_sent && rsp_opcode == RSP_RETRY_ACK && rsp_txn.watched) watched_retried_q <= 1'b1;
      if (tag_used_q[1] && tag_done_q[0] != tag_lines_q[0]) overlap_seen_q <= 1'b1;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      // one request per line: a first REQ flit to a line finds no request of it in flight
      if (req_first && ib_xp_req.flit.addr[PaWidth-1:LineOffsetWidth] == watched) begin
        a_one_per_line : assert (!watched_held);
      end

      // same-ID writes: a request of a watched burst goes out only once every
      // request of each earlier watched burst is complete
      if (req_first && req_write && ib_xp_req.flit.qos[3]) begin
        a_same_id_order : assert (earlier_open == '0);
        a_burst_known : assert (tag_used_q[req_tag]);
      end

      // the bridge's side of the message rules the homes rely on
      if (req_first) a_txn_free : assert (!req_txn.valid);
      if (ib_xp_req.valid && !ib_xp_req.flit.allow_retry) begin
        a_resend_granted : assert (req_txn.valid && req_txn.retried && req_txn.granted);
      end
      if (out_data) begin
        a_data_owed : assert (out_txn.valid && out_txn.write && out_txn.dbid &&
                              !out_txn.beats[ib_xp_dat.flit.data_id]);
      end
      a_req_credit : assert (!ib_xp_req.valid || req_held_q != '0);
      a_dat_credit : assert (!ib_xp_dat.valid || dat_held_q != '0);
    end
  end

  // The harness constrains the masters and homes, so these show that the
  // cases happen within the proof depth: two bursts of the watched ID in the
  // bridge while the first one's request leaves, and a request leaving for a
  // line that two bursts want. Requests that leave after waiting come some 20
  // cycles after reset, deeper than the bounded check in CI.
  always_comb begin
    if (rst_n) begin
      c_two_bursts : cover (overlap_seen_q && req_first && req_write && ib_xp_req.flit.qos[3]);
      c_line_met : cover (req_first && ib_xp_req.flit.addr[PaWidth-1:LineOffsetWidth] == watched &&
                          line_bursts_q >= 2'd2);
      if (DeepCovers) begin
        c_second_burst_sent : cover (req_first && req_write && ib_xp_req.flit.qos[3] &&
                                     req_tag == TagWidth'(1));
        c_line_again : cover (watched_sends_q == 2'd2);
        c_line_retried : cover (watched_retried_q && ib_xp_req.valid &&
                                !ib_xp_req.flit.allow_retry && req_txn.watched);
      end
    end
  end

endmodule
