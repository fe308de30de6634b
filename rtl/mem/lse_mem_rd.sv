// Read side of the memory port.
module lse_mem_rd
  import lse_pkg::*;
#(
    parameter node_id_t NodeId = '0,
    parameter int unsigned ReadSlots = 64,
    parameter int unsigned RequestIndexWidth = 6,
    parameter int unsigned SlotIndexWidth = 5,
    parameter int unsigned WaitIndexWidth = 6,
    localparam int unsigned ReadIndexWidth = $clog2(ReadSlots)
) (
    input logic clk,
    input logic rst_n,
    input logic noc_ready,

    // read slot allocation
    input  logic                            dec_rd_alloc,
    input  line_addr_t                      dec_rd_line,
    input  node_id_t                        dec_rd_home,
    input  txn_id_t                         dec_rd_txn_id,
    input  qos_t                            dec_rd_qos,
    input  logic                            dec_rd_wait_valid,
    input  logic                            dec_rd_wait_slot,
    input  logic       [WaitIndexWidth-1:0] dec_rd_wait_index,
    output logic                            rd_dec_ready,

    // hazard events from the write side
    input logic                         wr_haz_rename_valid,
    input logic [RequestIndexWidth-1:0] wr_haz_rename_from,
    input logic [   SlotIndexWidth-1:0] wr_haz_rename_to,
    input logic                         wr_haz_release_valid,
    input logic [   SlotIndexWidth-1:0] wr_haz_release_index,

    // AXI read channels
    output axi_ax_t mp_mem_ar,
    output logic    mp_mem_arvalid,
    input  logic    mem_mp_arready,
    input  axi_r_t  mem_mp_r,
    input  logic    mem_mp_rvalid,
    output logic    mp_mem_rready,

    // read data to the home
    input  logic      xp_mp_dat_crd,
    output dat_chan_t mp_xp_dat,

    // errors and occupancy
    output logic                          rd_err_valid,
    output line_addr_t                    rd_err_line,
    output logic       [ReadIndexWidth:0] rd_slots_used,
    output logic       [ReadIndexWidth:0] rd_axi_used
);

  localparam int unsigned BeatWidth = 1 + GranulesPerBeat + DataWidth;
  localparam int unsigned BeatIndexWidth = ReadIndexWidth + 1;
  // Beats between the beat queue and the DAT register. Three cover the RAM read
  // and the output register at one beat per cycle.
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);

  typedef struct packed {
    logic    err;
    poison_t poison;
    data_t   data;
  } beat_t;

  // READ SLOT TABLE
  logic [ReadSlots-1:0] slot_valid_q;
  logic [ReadSlots-1:0] slot_issued_q;
  logic [ReadSlots-1:0] slot_wait_q;
  logic [ReadSlots-1:0] slot_wait_slot_q;
  logic [ReadSlots-1:0][WaitIndexWidth-1:0] slot_wait_index_q;
  logic [ReadSlots-1:0][1:0] slot_sent_q;
  line_addr_t [ReadSlots-1:0] slot_line_q;
  node_id_t [ReadSlots-1:0] slot_home_q;
  txn_id_t [ReadSlots-1:0] slot_txn_id_q;
  qos_t [ReadSlots-1:0] slot_qos_q;

  // FREE CANDIDATE
  logic cand_valid_q;
  logic [ReadIndexWidth-1:0] cand_q;
  logic [ReadSlots-1:0] free_next;
  logic cand_valid_d;
  logic [ReadIndexWidth-1:0] cand_d;

  always_comb begin
    free_next = ~slot_valid_q;
    if (dec_rd_alloc) free_next[cand_q] = 1'b0;
    cand_valid_d = 1'b0;
    cand_d = '0;
    for (int i = ReadSlots - 1; i >= 0; i--) begin
      if (free_next[i]) begin
        cand_valid_d = 1'b1;
        cand_d = ReadIndexWidth'(i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= 1'b0;
      cand_q <= '0;
    end else begin
      cand_valid_q <= cand_valid_d;
      cand_q <= cand_d;
    end
  end

  assign rd_dec_ready = cand_valid_q;

  // AR ISSUE
  logic [ReadSlots-1:0] ar_req;
  logic [ReadSlots-1:0] ar_grant;
  logic [ReadIndexWidth-1:0] ar_sel_index;
  logic ar_space;
  logic ar_issue;
  logic arvalid_q;
  axi_ax_t ar_q;

  assign ar_req = slot_valid_q & ~slot_issued_q & ~slot_wait_q;

  lse_arb_rr #(
      .Requesters(ReadSlots)
  ) u_ar_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(ar_req),
      .grant(ar_grant),
      .advance(ar_issue)
  );

  // The grant is one-hot, so the line and QoS are an OR of the granted slot's,
  // which keeps the index encode out of the address path.
  line_addr_t ar_sel_line;
  qos_t       ar_sel_qos;

  always_comb begin
    ar_sel_index = '0;
    ar_sel_line  = '0;
    ar_sel_qos   = '0;
    for (int i = 0; i < ReadSlots; i++) begin
      if (ar_grant[i]) begin
        ar_sel_index |= ReadIndexWidth'(i);
        ar_sel_line  |= slot_line_q[i];
        ar_sel_qos   |= slot_qos_q[i];
      end
    end
  end

  assign ar_space = !arvalid_q || mem_mp_arready;
  assign ar_issue = (|ar_req) && ar_space;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arvalid_q <= 1'b0;
    end else if (ar_space) begin
      arvalid_q <= ar_issue;
    end
  end

  // The beat is loaded whenever the channel has room, so the enable does not
  // wait on the arbiter. With no request the beat is not valid.
  always_ff @(posedge clk) begin
    if (ar_space) begin
      ar_q.id <= AxiIdWidth'(ar_sel_index);
      ar_q.addr <= {ar_sel_line, LineOffsetWidth'(0)};
      ar_q.len <= 8'd1;
      ar_q.size <= 3'd5;
      ar_q.burst <= AxiBurstIncr;
      ar_q.lock <= 1'b0;
      ar_q.cache <= 4'b0011;
      ar_q.prot <= 3'b000;
      ar_q.qos <= ar_sel_qos;
    end
  end

  assign mp_mem_ar = ar_q;
  assign mp_mem_arvalid = arvalid_q;

  // R INPUT REGISTER
  // Every beat has its place in the slot's buffer, so RREADY stays high. It
  // rises only after noc_ready, because a beat taken earlier has no slot and
  // would go out as CompData to an unknown home.
  logic rready_q;
  logic r_valid_q;
  axi_r_t r_q;
  logic [ReadIndexWidth-1:0] r_index;
  logic r_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q  <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      rready_q  <= noc_ready;
      r_valid_q <= mem_mp_rvalid && rready_q;
    end
  end

  always_ff @(posedge clk) begin
    if (mem_mp_rvalid) r_q <= mem_mp_r;
  end

  assign mp_mem_rready = rready_q;
  assign r_index = r_q.id[ReadIndexWidth-1:0];
  assign r_err = r_q.resp[1];

  // READ DATA RAM
  // The second beat of a burst is the one with RLAST, whatever the interleaving.
  beat_t r_beat;
  logic [BeatIndexWidth-1:0] ram_wr_addr;
  logic ram_rd_en;
  logic [BeatIndexWidth-1:0] ram_rd_addr;
  beat_t ram_rd_data;

  assign r_beat.err = r_err;
  assign r_beat.poison = r_q.user | {GranulesPerBeat{r_err}};
  assign r_beat.data = r_q.data;
  assign ram_wr_addr = {r_index, r_q.last};

  lse_ram_1r1w #(
      .Words(2 * ReadSlots),
      .Width(BeatWidth)
  ) u_data_ram (
      .clk(clk),
      .wr_en(r_valid_q),
      .wr_addr(ram_wr_addr),
      .wr_data(r_beat),
      .rd_en(ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // BEATS READY TO SEND
  logic beat_queue_ready;
  logic beat_valid;
  logic [BeatIndexWidth-1:0] beat_head;
  logic beat_send;
  logic [BeatIndexWidth:0] beat_count;

  // Two entries per slot, so the queue never refuses.
  lse_fifo #(
      .Width(BeatIndexWidth),
      .Depth(2 * ReadSlots)
  ) u_beat_queue (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(r_valid_q),
      .wr_data(ram_wr_addr),
      .wr_ready(beat_queue_ready),
      .rd_valid(beat_valid),
      .rd_data(beat_head),
      .rd_ready(beat_send),
      .count(beat_count)
  );

  // READ PIPELINE
  // A beat leaves the beat queue only while the output queue has a place for
  // it, counting the beat in the RAM read. The DAT credit is spent when the DAT
  // register loads, so the credit loop is the four cycles an XP input covers.
  typedef struct packed {
    logic     beat;
    node_id_t home;
    txn_id_t  txn_id;
    qos_t     qos;
    beat_t    data;
  } out_beat_t;

  logic [ReadIndexWidth-1:0] send_index;
  logic send_beat;
  logic send_last;
  logic [OutCountWidth-1:0] out_held_q;
  logic out_room;
  logic s1_valid_q;
  logic s1_beat_q;
  node_id_t s1_home_q;
  txn_id_t s1_txn_id_q;
  qos_t s1_qos_q;

  assign out_room = (out_held_q != OutCountWidth'(OutDepth));
  assign beat_send = beat_valid && out_room;
  assign {send_index, send_beat} = beat_head;
  assign send_last = slot_sent_q[send_index][!send_beat];
  assign ram_rd_en = beat_send;
  assign ram_rd_addr = beat_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= beat_send;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_send) begin
      s1_beat_q <= send_beat;
      s1_home_q <= slot_home_q[send_index];
      s1_txn_id_q <= slot_txn_id_q[send_index];
      s1_qos_q <= slot_qos_q[send_index];
    end
  end

  // OUTPUT QUEUE
  // Its entries are the RAM output register. A beat that finds the queue empty
  // goes from the RAM output straight into the DAT register.
  out_beat_t out_push;
  out_beat_t out_head;
  out_beat_t out_queue_head;
  logic out_queue_ready;
  logic out_queue_valid;
  logic out_valid;
  logic out_bypass;
  logic dat_load;
  logic dat_credit;
  logic [OutCountWidth-1:0] out_count;

  assign out_push.beat = s1_beat_q;
  assign out_push.home = s1_home_q;
  assign out_push.txn_id = s1_txn_id_q;
  assign out_push.qos = s1_qos_q;
  assign out_push.data = ram_rd_data;

  lse_fifo #(
      .Width($bits(out_beat_t)),
      .Depth(OutDepth)
  ) u_out_queue (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(s1_valid_q && !out_bypass),
      .wr_data(out_push),
      .wr_ready(out_queue_ready),
      .rd_valid(out_queue_valid),
      .rd_data(out_queue_head),
      .rd_ready(dat_load),
      .count(out_count)
  );

  assign out_valid  = out_queue_valid || s1_valid_q;
  assign out_head   = out_queue_valid ? out_queue_head : out_push;
  assign out_bypass = s1_valid_q && !out_queue_valid && dat_credit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_held_q <= '0;
    end else if (beat_send != dat_load) begin
      out_held_q <= beat_send ? out_held_q + 1'b1 : out_held_q - 1'b1;
    end
  end

  // DAT EGRESS
  logic [CreditCountWidth-1:0] dat_credit_count;
  dat_flit_t dat_flit;
  logic dat_valid_q;
  dat_flit_t dat_flit_q;

  lse_credit_counter #(
      .MaxCredits(16)
  ) u_dat_credits (
      .clk(clk),
      .rst_n(rst_n),
      .crd_grant(xp_mp_dat_crd),
      .crd_spend(dat_load),
      .crd_available(dat_credit),
      .crd_count(dat_credit_count)
  );

  assign dat_load = out_valid && dat_credit;

  always_comb begin
    dat_flit = '0;
    dat_flit.qos = out_head.qos;
    dat_flit.tgt_id = out_head.home;
    dat_flit.src_id = NodeId;
    dat_flit.txn_id = out_head.txn_id;
    dat_flit.home_nid = NodeId;
    dat_flit.opcode = DAT_COMP_DATA;
    dat_flit.resp_err = out_head.data.err ? RESP_ERR_DERR : RESP_ERR_OK;
    dat_flit.resp = RESP_UC;
    dat_flit.fwd_state = RESP_I;
    dat_flit.data_id = out_head.beat;
    dat_flit.byte_en = '1;
    dat_flit.poison = out_head.data.poison;
    dat_flit.data = out_head.data.data;
    dat_flit.data_par = data_byte_parity(out_head.data.data);
    dat_flit.hdr_par = dat_hdr_parity(dat_flit);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_valid_q <= 1'b0;
    end else begin
      dat_valid_q <= dat_load;
    end
  end

  always_ff @(posedge clk) begin
    if (dat_load) dat_flit_q <= dat_flit;
  end

  assign mp_xp_dat.valid = dat_valid_q;
  assign mp_xp_dat.flit  = dat_flit_q;

  // SLOT TABLE UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_issued_q <= '0;
      slot_wait_q <= '0;
      slot_wait_slot_q <= '0;
      slot_sent_q <= '0;
    end else begin
      for (int i = 0; i < ReadSlots; i++) begin
        if (slot_wait_q[i] && !slot_wait_slot_q[i] && wr_haz_rename_valid &&
            (slot_wait_index_q[i] == WaitIndexWidth'(wr_haz_rename_from))) begin
          slot_wait_slot_q[i] <= 1'b1;
        end
        if (slot_wait_q[i] && slot_wait_slot_q[i] && wr_haz_release_valid &&
            (slot_wait_index_q[i] == WaitIndexWidth'(wr_haz_release_index))) begin
          slot_wait_q[i] <= 1'b0;
        end
      end
      if (ar_issue) slot_issued_q[ar_sel_index] <= 1'b1;
      if (beat_send) begin
        if (send_last) begin
          slot_valid_q[send_index]  <= 1'b0;
          slot_issued_q[send_index] <= 1'b0;
          slot_sent_q[send_index]   <= 2'b00;
        end else begin
          slot_sent_q[send_index][send_beat] <= 1'b1;
        end
      end
      if (dec_rd_alloc) begin
        slot_valid_q[cand_q] <= 1'b1;
        slot_issued_q[cand_q] <= 1'b0;
        slot_wait_q[cand_q] <= dec_rd_wait_valid;
        slot_wait_slot_q[cand_q] <= dec_rd_wait_slot;
        slot_sent_q[cand_q] <= 2'b00;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < ReadSlots; i++) begin
      if (slot_wait_q[i] && !slot_wait_slot_q[i] && wr_haz_rename_valid &&
          (slot_wait_index_q[i] == WaitIndexWidth'(wr_haz_rename_from))) begin
        slot_wait_index_q[i] <= WaitIndexWidth'(wr_haz_rename_to);
      end
    end
    if (dec_rd_alloc) begin
      slot_wait_index_q[cand_q] <= dec_rd_wait_index;
      slot_line_q[cand_q] <= dec_rd_line;
      slot_home_q[cand_q] <= dec_rd_home;
      slot_txn_id_q[cand_q] <= dec_rd_txn_id;
      slot_qos_q[cand_q] <= dec_rd_qos;
    end
  end

  // ERRORS
  assign rd_err_valid = r_valid_q && r_err;
  assign rd_err_line  = slot_line_q[r_index];

  // OCCUPANCY
  logic [ReadIndexWidth:0] slots_used_q;
  logic [ReadIndexWidth:0] axi_used_q;
  logic slot_freed;
  logic r_done;

  assign slot_freed = beat_send && send_last;
  assign r_done = r_valid_q && r_q.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_used_q <= '0;
      axi_used_q   <= '0;
    end else begin
      if (dec_rd_alloc != slot_freed) begin
        slots_used_q <= dec_rd_alloc ? slots_used_q + 1'b1 : slots_used_q - 1'b1;
      end
      if (ar_issue != r_done) begin
        axi_used_q <= ar_issue ? axi_used_q + 1'b1 : axi_used_q - 1'b1;
      end
    end
  end

  assign rd_slots_used = slots_used_q;
  assign rd_axi_used   = axi_used_q;

  // The upper ID bits are always zero and the counts feed only the checkers.
  logic unused_bits;
  assign unused_bits = ^{
          r_q.id,
          r_q.resp[0],
          beat_queue_ready,
          beat_count,
          out_queue_ready,
          out_count,
          dat_credit_count
      };

endmodule
