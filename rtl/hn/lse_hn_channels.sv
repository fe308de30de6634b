// Flit ingress, decode and egress of the home slice.
module lse_hn_channels
  import lse_pkg::*;
  import lse_hn_pkg::*;
#(
    parameter int unsigned             Entries    = lse_pkg::TrackerEntries,
    parameter int unsigned             Clusters   = 16,
    parameter logic        [15:0][6:0] ClusterIds = '0,
    parameter int unsigned             InDepth    = 4
) (
    input  logic                             clk,
    input  logic                             rst_n,
    output lse_pkg::req_chan_t               hn_xp_req,
    input  logic                             xp_hn_req_crd,
    input  lse_pkg::req_chan_t               xp_hn_req,
    output logic                             hn_xp_req_crd,
    output lse_pkg::rsp_chan_t               hn_xp_rsp,
    input  logic                             xp_hn_rsp_crd,
    input  lse_pkg::rsp_chan_t               xp_hn_rsp,
    output logic                             hn_xp_rsp_crd,
    output lse_pkg::snp_chan_t               hn_xp_snp,
    input  logic                             xp_hn_snp_crd,
    input  lse_pkg::snp_chan_t               xp_hn_snp,
    output logic                             hn_xp_snp_crd,
    output lse_pkg::dat_chan_t               hn_xp_dat,
    input  logic                             xp_hn_dat_crd,
    input  lse_pkg::dat_chan_t               xp_hn_dat,
    output logic                             hn_xp_dat_crd,
    input  logic                             credit_enable,
    output rsp_chan_t                        rsp_in_q,
    output logic                             req_q_valid,
    output req_flit_t                        req_q_flit,
    input  logic                             req_pop,
    output dat_chan_t                        dat_head,
    output logic                             dat_pop,
    output logic                             req_hdr_bad,
    output logic                             rsp_hdr_bad,
    output logic                             dat_hdr_bad,
    output logic                             snp_in_bad,
    output byte_en_t                         dat_byte_bad,
    output poison_t                          dat_par_poison,
    output logic                             rsp_snoop,
    output logic                             rsp_ack,
    output logic                             rsp_mem_comp,
    output logic                             rsp_unknown,
    output cidx_t                            rsp_cluster,
    output entry_t                           rsp_entry,
    output logic                             dat_fill_head,
    output logic                             dat_snoop_head,
    output logic                             dat_wrdata_head,
    output logic                             dat_snoop,
    output logic                             dat_unknown,
    output logic                             dat_victim,
    output entry_t                           dat_entry,
    output cidx_t                            dat_cluster,
    output slot_t                            dat_slot,
    input  vb_t                [Entries-1:0] entry_vb,
    output resp_e                            dat_resp,
    input  logic               [Entries-1:0] atom_route,
    output logic                             atom_wr_head,
    input  logic                             data_in_ready,
    input  logic                             hit_valid,
    input  dat_flit_t                        hit_flit,
    output logic                             hit_ready,
    input  logic                             trk_rsp_valid,
    input  rsp_flit_t                        trk_rsp_flit,
    output logic                             trk_rsp_ready,
    input  logic                             retry_valid,
    input  rsp_flit_t                        retry_flit,
    output logic                             retry_ready,
    input  logic                             snp_out_valid,
    input  snp_flit_t                        snp_out_flit,
    output logic                             snp_out_ready,
    input  logic                             dat_out_valid,
    input  dat_flit_t                        dat_out_flit,
    output logic                             dat_out_ready,
    input  logic                             req_out_valid,
    input  req_flit_t                        req_out_flit,
    output logic                             req_out_ready
);

  // INGRESS REGISTERS
  // The storage of the REQ and DAT queues is their ingress register. A DAT
  // register ahead of the queue would stretch the credit loop to five cycles,
  // and four credits would then carry only four beats in five cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_in_q <= '0;
    end else begin
      rsp_in_q <= xp_hn_rsp;
    end
  end

  // PARITY
  // A flit with a bad header is recorded and used as received. A bad data
  // byte poisons its granule.

  assign req_hdr_bad = req_q_valid && req_pop && req_hdr_parity(req_q_flit) != req_q_flit.hdr_par;
  assign rsp_hdr_bad = rsp_in_q.valid && rsp_hdr_parity(rsp_in_q.flit) != rsp_in_q.flit.hdr_par;
  assign dat_hdr_bad = dat_pop && dat_hdr_parity(dat_head.flit) != dat_head.flit.hdr_par;
  assign dat_byte_bad = dat_head.valid ? (data_byte_parity(
      dat_head.flit.data
  ) ^ dat_head.flit.data_par) : '0;

  always_comb begin
    for (int g = 0; g < GranulesPerBeat; g++) dat_par_poison[g] = |dat_byte_bad[8*g+:8];
  end

  // REQ QUEUE
  // The queue heads of REQ and DAT are registers, because a read mux there
  // started the slowest paths into the tracker, the snoop engine, the data
  // unit and the error record.
  lse_hn_in_queue #(
      .Width($bits(req_flit_t)),
      .Depth(InDepth)
  ) u_req_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(xp_hn_req.valid),
      .wr_data (xp_hn_req.flit),
      .rd_valid(req_q_valid),
      .rd_data (req_q_flit),
      .rd_ready(req_pop)
  );

  lse_credit_grant #(
      .Depth(InDepth)
  ) u_req_grant (
      .clk         (clk),
      .rst_n       (rst_n),
      .grant_enable(credit_enable),
      .slot_freed  (req_q_valid && req_pop),
      .crd_pulse   (hn_xp_req_crd)
  );

  // Responses are taken the cycle after they arrive, so a credit goes back at
  // once.
  lse_credit_grant #(
      .Depth(InDepth)
  ) u_rsp_grant (
      .clk         (clk),
      .rst_n       (rst_n),
      .grant_enable(credit_enable),
      .slot_freed  (rsp_in_q.valid),
      .crd_pulse   (hn_xp_rsp_crd)
  );

  // DAT QUEUE
  // A partial write beat is merged into its slot by a read-modify-write and a
  // cache line copy takes the slot write ports, so DAT may wait here and its
  // credit goes back when the beat leaves the queue.
  lse_hn_in_queue #(
      .Width($bits(dat_flit_t)),
      .Depth(InDepth)
  ) u_dat_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(xp_hn_dat.valid),
      .wr_data (xp_hn_dat.flit),
      .rd_valid(dat_head.valid),
      .rd_data (dat_head.flit),
      .rd_ready(dat_pop)
  );

  lse_credit_grant #(
      .Depth(InDepth)
  ) u_dat_grant (
      .clk         (clk),
      .rst_n       (rst_n),
      .grant_enable(credit_enable),
      .slot_freed  (dat_pop),
      .crd_pulse   (hn_xp_dat_crd)
  );

  // the slice takes no snoops
  assign hn_xp_snp_crd = 1'b0;
  assign snp_in_bad    = xp_hn_snp.valid;

  // RSP DECODE
  logic rsp_from_cluster;

  assign rsp_entry = entry_t'(rsp_in_q.flit.txn_id);

  always_comb begin
    rsp_cluster      = '0;
    rsp_from_cluster = 1'b0;
    for (int c = 0; c < Clusters; c++) begin
      if (ClusterIds[c] == rsp_in_q.flit.src_id) begin
        rsp_cluster      = cidx_t'(c);
        rsp_from_cluster = 1'b1;
      end
    end
    rsp_snoop    = 1'b0;
    rsp_ack      = 1'b0;
    rsp_mem_comp = 1'b0;
    rsp_unknown  = 1'b0;
    if (rsp_in_q.valid) begin
      unique case (rsp_in_q.flit.opcode)
        RSP_SNP_RESP, RSP_SNP_RESP_FWDED: rsp_snoop = rsp_from_cluster;
        RSP_COMP_ACK: rsp_ack = 1'b1;
        RSP_COMP_DBID_RESP: rsp_mem_comp = 1'b1;
        default: rsp_unknown = 1'b1;
      endcase
    end
  end

  // DAT DECODE
  logic dat_unknown_head;
  logic dat_slot_ready;

  assign dat_entry  = entry_t'(dat_head.flit.txn_id);
  assign dat_victim = dat_head.flit.txn_id[EntryWidth];

  always_comb begin
    dat_cluster = '0;
    for (int c = 0; c < Clusters; c++) begin
      if (ClusterIds[c] == dat_head.flit.src_id) dat_cluster = cidx_t'(c);
    end
    dat_fill_head    = 1'b0;
    dat_snoop_head   = 1'b0;
    dat_wrdata_head  = 1'b0;
    dat_unknown_head = 1'b0;
    dat_resp         = dat_head.flit.resp;
    if (dat_head.valid) begin
      unique case (dat_head.flit.opcode)
        DAT_COMP_DATA: dat_fill_head = 1'b1;
        DAT_SNP_RESP_DATA, DAT_SNP_RESP_DATA_PTL, DAT_SNP_RESP_DATA_FWDED: dat_snoop_head = 1'b1;
        DAT_COPY_BACK_WR_DATA, DAT_NON_COPY_BACK_WR_DATA, DAT_NCB_WR_DATA_COMP_ACK:
        dat_wrdata_head = 1'b1;
        DAT_WRITE_DATA_CANCEL: begin
          dat_wrdata_head = 1'b1;
          dat_resp        = RESP_I;
        end
        default: dat_unknown_head = 1'b1;
      endcase
    end
    dat_slot = (dat_snoop_head && dat_victim) ? slot_t'(Entries) + slot_t'(entry_vb[dat_entry]) :
        slot_t'(dat_entry);
  end

  // An atomic's operand goes to its operand entry, which always takes it.

  assign atom_wr_head = dat_wrdata_head && atom_route[dat_entry];
  assign dat_slot_ready = atom_wr_head || data_in_ready;

  assign dat_pop = dat_head.valid && (dat_unknown_head || dat_slot_ready);
  assign dat_snoop = dat_snoop_head && dat_pop;
  assign dat_unknown = dat_unknown_head && dat_pop;

  // RSP EGRESS
  // RetryAck and PCrdGrant wait in their own queue, so that REQ ingress never
  // waits on entry responses.
  logic      retry_q_valid;
  rsp_flit_t retry_q_flit;
  logic      retry_q_pop;
  logic      rsp_turn_q;
  logic      rsp_crd;
  logic      rsp_take_retry;
  logic      rsp_take_trk;

  lse_fifo #(
      .Width($bits(rsp_flit_t)),
      .Depth(4)
  ) u_retry_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(retry_valid),
      .wr_data (retry_flit),
      .wr_ready(retry_ready),
      .rd_valid(retry_q_valid),
      .rd_data (retry_q_flit),
      .rd_ready(retry_q_pop),
      .count   ()
  );

  lse_credit_counter #(
      .MaxCredits(16)
  ) u_rsp_crd (
      .clk          (clk),
      .rst_n        (rst_n),
      .crd_grant    (xp_hn_rsp_crd),
      .crd_spend    (rsp_take_retry || rsp_take_trk),
      .crd_available(rsp_crd),
      .crd_count    ()
  );

  assign rsp_take_retry = rsp_crd && retry_q_valid && (rsp_turn_q || !trk_rsp_valid);
  assign rsp_take_trk   = rsp_crd && trk_rsp_valid && !rsp_take_retry;
  assign retry_q_pop    = rsp_take_retry;
  assign trk_rsp_ready  = rsp_take_trk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hn_xp_rsp  <= '0;
      rsp_turn_q <= 1'b0;
    end else begin
      hn_xp_rsp.valid <= rsp_take_retry || rsp_take_trk;
      if (rsp_take_retry || rsp_take_trk) begin
        hn_xp_rsp.flit         <= rsp_take_retry ? retry_q_flit : trk_rsp_flit;
        hn_xp_rsp.flit.age     <= '0;
        hn_xp_rsp.flit.hdr_par <= rsp_hdr_parity(rsp_take_retry ? retry_q_flit : trk_rsp_flit);
        rsp_turn_q             <= !rsp_take_retry;
      end
    end
  end

  // SNP EGRESS
  logic snp_crd;

  lse_credit_counter #(
      .MaxCredits(16)
  ) u_snp_crd (
      .clk          (clk),
      .rst_n        (rst_n),
      .crd_grant    (xp_hn_snp_crd),
      .crd_spend    (snp_out_valid && snp_crd),
      .crd_available(snp_crd),
      .crd_count    ()
  );

  assign snp_out_ready = snp_crd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hn_xp_snp <= '0;
    end else begin
      hn_xp_snp.valid <= snp_out_valid && snp_crd;
      if (snp_out_valid && snp_crd) begin
        hn_xp_snp.flit         <= snp_out_flit;
        hn_xp_snp.flit.age     <= '0;
        hn_xp_snp.flit.hdr_par <= snp_hdr_parity(snp_out_flit);
      end
    end
  end

  // DAT EGRESS
  logic      dat_crd;
  logic      dat_take_hit;
  logic      dat_take_slot;
  dat_flit_t dat_pick;

  lse_credit_counter #(
      .MaxCredits(16)
  ) u_dat_crd (
      .clk          (clk),
      .rst_n        (rst_n),
      .crd_grant    (xp_hn_dat_crd),
      .crd_spend    (dat_take_hit || dat_take_slot),
      .crd_available(dat_crd),
      .crd_count    ()
  );

  // Hit data goes first. Beats of different lines may interleave.

  assign dat_take_hit  = dat_crd && hit_valid;
  assign dat_take_slot = dat_crd && !hit_valid && dat_out_valid;
  assign hit_ready     = dat_take_hit;
  assign dat_out_ready = dat_take_slot;
  assign dat_pick      = dat_take_hit ? hit_flit : dat_out_flit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hn_xp_dat <= '0;
    end else begin
      hn_xp_dat.valid <= dat_take_hit || dat_take_slot;
      if (dat_take_hit || dat_take_slot) begin
        hn_xp_dat.flit          <= dat_pick;
        hn_xp_dat.flit.age      <= '0;
        hn_xp_dat.flit.data_par <= data_byte_parity(dat_pick.data);
        hn_xp_dat.flit.hdr_par  <= dat_hdr_parity(dat_pick);
      end
    end
  end

  // REQ EGRESS
  logic req_crd;

  lse_credit_counter #(
      .MaxCredits(16)
  ) u_req_crd (
      .clk          (clk),
      .rst_n        (rst_n),
      .crd_grant    (xp_hn_req_crd),
      .crd_spend    (req_out_valid && req_crd),
      .crd_available(req_crd),
      .crd_count    ()
  );

  assign req_out_ready = req_crd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hn_xp_req <= '0;
    end else begin
      hn_xp_req.valid <= req_out_valid && req_crd;
      if (req_out_valid && req_crd) begin
        hn_xp_req.flit         <= req_out_flit;
        hn_xp_req.flit.age     <= '0;
        hn_xp_req.flit.hdr_par <= req_hdr_parity(req_out_flit);
      end
    end
  end

  logic unused;
  assign unused = ^{xp_hn_snp};

endmodule
