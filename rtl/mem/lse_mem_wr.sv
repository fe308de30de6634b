// Write side of the memory port.
module lse_mem_wr
  import lse_pkg::*;
#(
    parameter node_id_t NodeId = '0,
    parameter int unsigned WriteRequests = 48,
    parameter int unsigned WriteBuffers = 16,
    parameter int unsigned WriteSlots = 32,
    localparam int unsigned RequestIndexWidth = $clog2(WriteRequests),
    localparam int unsigned BufferIndexWidth = $clog2(WriteBuffers),
    localparam int unsigned SlotIndexWidth = $clog2(WriteSlots),
    localparam int unsigned WaitIndexWidth =
        (RequestIndexWidth > SlotIndexWidth) ? RequestIndexWidth : SlotIndexWidth
) (
    input logic clk,
    input logic rst_n,
    input logic noc_ready,

    // hazard lookup for the request in the decode register
    input line_addr_t dec_wr_line,
    output logic wr_dec_wait_valid,
    output logic wr_dec_wait_slot,  // waits on an AXI write, not a request
    output logic [WaitIndexWidth-1:0] wr_dec_wait_index,

    // write request allocation
    input  logic     dec_wr_alloc,
    input  node_id_t dec_wr_home,
    input  txn_id_t  dec_wr_txn_id,
    input  qos_t     dec_wr_qos,
    input  logic     dec_wr_partial,
    output logic     wr_dec_ready,

    // write data from the home
    input  logic     dat_wr_valid,
    input  dbid_t    dat_wr_dbid,
    input  logic     dat_wr_beat,
    input  logic     dat_wr_cancel,
    input  data_t    dat_wr_data,
    input  byte_en_t dat_wr_byte_en,
    input  poison_t  dat_wr_poison,
    output logic     wr_dat_unknown,

    // hazard events for every waiter
    output logic                         wr_haz_rename_valid,
    output logic [RequestIndexWidth-1:0] wr_haz_rename_from,
    output logic [   SlotIndexWidth-1:0] wr_haz_rename_to,
    output logic                         wr_haz_release_valid,
    output logic [   SlotIndexWidth-1:0] wr_haz_release_index,

    // completion to the home
    input  logic      xp_mp_rsp_crd,
    output rsp_chan_t mp_xp_rsp,

    // AXI write channels
    output axi_ax_t mp_mem_aw,
    output logic    mp_mem_awvalid,
    input  logic    mem_mp_awready,
    output axi_w_t  mp_mem_w,
    output logic    mp_mem_wvalid,
    input  logic    mem_mp_wready,
    input  axi_b_t  mem_mp_b,
    input  logic    mem_mp_bvalid,
    output logic    mp_mem_bready,

    // errors and occupancy
    output logic                             wr_err_valid,
    output line_addr_t                       wr_err_line,
    output logic       [RequestIndexWidth:0] wr_requests_used,
    output logic       [   SlotIndexWidth:0] wr_slots_used
);

  // WRITE REQUEST TABLE
  logic [WriteRequests-1:0] req_valid_q;
  logic [WriteRequests-1:0] req_tail_q;  // youngest write to its line
  logic [WriteRequests-1:0] req_wait_q;
  logic [WriteRequests-1:0] req_wait_slot_q;
  logic [WriteRequests-1:0][WaitIndexWidth-1:0] req_wait_index_q;
  logic [WriteRequests-1:0] req_buffered_q;
  logic [WriteRequests-1:0][1:0] req_beats_q;
  logic [WriteRequests-1:0][BufferIndexWidth-1:0] req_buffer_q;
  line_addr_t [WriteRequests-1:0] req_line_q;
  node_id_t [WriteRequests-1:0] req_home_q;
  txn_id_t [WriteRequests-1:0] req_txn_id_q;
  qos_t [WriteRequests-1:0] req_qos_q;
  logic [WriteRequests-1:0] req_partial_q;

  // AXI WRITE SLOTS
  logic [WriteSlots-1:0] slot_valid_q;
  logic [WriteSlots-1:0] slot_tail_q;
  line_addr_t [WriteSlots-1:0] slot_line_q;

  // STAGING BUFFERS
  logic [WriteBuffers-1:0] buffer_busy_q;

  // FREE CANDIDATES
  // Each candidate is found a cycle ahead from the registered busy vector, with
  // the entry taken in this cycle masked out, to keep the priority encoder off
  // the allocation path.
  logic req_cand_valid_q;
  logic [RequestIndexWidth-1:0] req_cand_q;
  logic slot_cand_valid_q;
  logic [SlotIndexWidth-1:0] slot_cand_q;
  logic buffer_cand_valid_q;
  logic [BufferIndexWidth-1:0] buffer_cand_q;

  logic [WriteRequests-1:0] req_free_next;
  logic [WriteSlots-1:0] slot_free_next;
  logic [WriteBuffers-1:0] buffer_free_next;
  logic req_cand_valid_d;
  logic [RequestIndexWidth-1:0] req_cand_d;
  logic slot_cand_valid_d;
  logic [SlotIndexWidth-1:0] slot_cand_d;
  logic buffer_cand_valid_d;
  logic [BufferIndexWidth-1:0] buffer_cand_d;

  logic buffer_alloc;
  logic aw_issue;
  logic [RequestIndexWidth-1:0] buffer_sel_index;
  logic [RequestIndexWidth-1:0] aw_sel_index;

  always_comb begin
    req_free_next = ~req_valid_q;
    if (dec_wr_alloc) req_free_next[req_cand_q] = 1'b0;
    slot_free_next = ~slot_valid_q;
    if (aw_issue) slot_free_next[slot_cand_q] = 1'b0;
    buffer_free_next = ~buffer_busy_q;
    if (buffer_alloc) buffer_free_next[buffer_cand_q] = 1'b0;
  end

  always_comb begin
    req_cand_valid_d = 1'b0;
    req_cand_d = '0;
    for (int i = WriteRequests - 1; i >= 0; i--) begin
      if (req_free_next[i]) begin
        req_cand_valid_d = 1'b1;
        req_cand_d = RequestIndexWidth'(i);
      end
    end
    slot_cand_valid_d = 1'b0;
    slot_cand_d = '0;
    for (int i = WriteSlots - 1; i >= 0; i--) begin
      if (slot_free_next[i]) begin
        slot_cand_valid_d = 1'b1;
        slot_cand_d = SlotIndexWidth'(i);
      end
    end
    buffer_cand_valid_d = 1'b0;
    buffer_cand_d = '0;
    for (int i = WriteBuffers - 1; i >= 0; i--) begin
      if (buffer_free_next[i]) begin
        buffer_cand_valid_d = 1'b1;
        buffer_cand_d = BufferIndexWidth'(i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_cand_valid_q <= 1'b0;
      req_cand_q <= '0;
      slot_cand_valid_q <= 1'b0;
      slot_cand_q <= '0;
      buffer_cand_valid_q <= 1'b0;
      buffer_cand_q <= '0;
    end else begin
      req_cand_valid_q <= req_cand_valid_d;
      req_cand_q <= req_cand_d;
      slot_cand_valid_q <= slot_cand_valid_d;
      slot_cand_q <= slot_cand_d;
      buffer_cand_valid_q <= buffer_cand_valid_d;
      buffer_cand_q <= buffer_cand_d;
    end
  end

  assign wr_dec_ready = req_cand_valid_q;

  // B INPUT REGISTER
  logic b_valid_q;
  axi_b_t b_q;
  logic [SlotIndexWidth-1:0] b_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= mem_mp_bvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (mem_mp_bvalid) b_q <= mem_mp_b;
  end

  assign b_index = b_q.id[SlotIndexWidth-1:0];

  // Every B has a slot to land in, so BREADY stays high from the cycle after
  // noc_ready. A B taken earlier would free a slot that was never used.
  logic bready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= noc_ready;
    end
  end

  assign mp_mem_bready = bready_q;

  // HAZARD EVENTS
  assign wr_haz_rename_valid = aw_issue;
  assign wr_haz_rename_from = aw_sel_index;
  assign wr_haz_rename_to = slot_cand_q;
  assign wr_haz_release_valid = b_valid_q;
  assign wr_haz_release_index = b_index;

  // HAZARD LOOKUP
  logic [WriteRequests-1:0] req_match;
  logic [WriteSlots-1:0] slot_match;
  logic req_match_any;
  logic slot_match_any;
  logic [RequestIndexWidth-1:0] req_match_index;
  logic [SlotIndexWidth-1:0] slot_match_index;

  always_comb begin
    for (int i = 0; i < WriteRequests; i++) begin
      req_match[i] = req_valid_q[i] && req_tail_q[i] && (req_line_q[i] == dec_wr_line);
    end
    for (int i = 0; i < WriteSlots; i++) begin
      slot_match[i] = slot_valid_q[i] && slot_tail_q[i] && (slot_line_q[i] == dec_wr_line);
    end
  end

  always_comb begin
    req_match_index = '0;
    for (int i = 0; i < WriteRequests; i++) begin
      if (req_match[i]) req_match_index |= RequestIndexWidth'(i);
    end
    slot_match_index = '0;
    for (int i = 0; i < WriteSlots; i++) begin
      if (slot_match[i]) slot_match_index |= SlotIndexWidth'(i);
    end
  end

  assign req_match_any  = |req_match;
  assign slot_match_any = |slot_match;

  // A tail that moves to AXI or completes in this very cycle is followed here,
  // because the waiter is written at the same edge as the event.
  always_comb begin
    wr_dec_wait_valid = 1'b0;
    wr_dec_wait_slot  = 1'b0;
    wr_dec_wait_index = '0;
    if (req_match_any) begin
      wr_dec_wait_valid = 1'b1;
      if (aw_issue && (aw_sel_index == req_match_index)) begin
        wr_dec_wait_slot  = 1'b1;
        wr_dec_wait_index = WaitIndexWidth'(slot_cand_q);
      end else begin
        wr_dec_wait_index = WaitIndexWidth'(req_match_index);
      end
    end else if (slot_match_any && !(b_valid_q && (b_index == slot_match_index))) begin
      wr_dec_wait_valid = 1'b1;
      wr_dec_wait_slot  = 1'b1;
      wr_dec_wait_index = WaitIndexWidth'(slot_match_index);
    end
  end

  // BUFFER ALLOCATION
  logic [WriteRequests-1:0] buffer_req;
  logic [WriteRequests-1:0] buffer_grant;
  logic rsp_fifo_ready;

  // A write queued behind another write request gets no buffer until that one
  // has gone to AXI. Otherwise a chain on one line could hold every buffer while
  // its oldest member waits for one.
  assign buffer_req = req_valid_q & ~req_buffered_q & (~req_wait_q | req_wait_slot_q);

  lse_arb_rr #(
      .Requesters(WriteRequests)
  ) u_buffer_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(buffer_req),
      .grant(buffer_grant),
      .advance(buffer_alloc)
  );

  always_comb begin
    buffer_sel_index = '0;
    for (int i = 0; i < WriteRequests; i++) begin
      if (buffer_grant[i]) buffer_sel_index |= RequestIndexWidth'(i);
    end
  end

  assign buffer_alloc = (|buffer_req) && buffer_cand_valid_q && rsp_fifo_ready;

  // AW ISSUE
  logic [WriteRequests-1:0] aw_req;
  logic [WriteRequests-1:0] aw_grant;
  logic aw_space;
  logic wq_ready;
  logic awvalid_q;
  axi_ax_t aw_q;

  always_comb begin
    for (int i = 0; i < WriteRequests; i++) begin
      aw_req[i] = req_valid_q[i] && req_buffered_q[i] && (req_beats_q[i] == 2'b11) &&
          !req_wait_q[i];
    end
  end

  lse_arb_rr #(
      .Requesters(WriteRequests)
  ) u_aw_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(aw_req),
      .grant(aw_grant),
      .advance(aw_issue)
  );

  always_comb begin
    aw_sel_index = '0;
    for (int i = 0; i < WriteRequests; i++) begin
      if (aw_grant[i]) aw_sel_index |= RequestIndexWidth'(i);
    end
  end

  // TABLE READS
  // The table has 48 entries behind 6-bit indices. Every read is guarded in
  // place, so an index past the end gives zero in simulation and in the
  // netlist alike. Synthesis recognizes only the compare written at the read.
  line_addr_t aw_line;
  qos_t aw_qos;
  logic aw_tail;
  logic aw_match;
  logic [BufferIndexWidth-1:0] aw_buffer;
  node_id_t buffer_sel_home;
  txn_id_t buffer_sel_txn_id;
  qos_t buffer_sel_qos;

  assign aw_line = (32'(aw_sel_index) < WriteRequests) ? req_line_q[aw_sel_index] : '0;
  assign aw_qos = (32'(aw_sel_index) < WriteRequests) ? req_qos_q[aw_sel_index] : '0;
  assign aw_tail = (32'(aw_sel_index) < WriteRequests) ? req_tail_q[aw_sel_index] : 1'b0;
  assign aw_match = (32'(aw_sel_index) < WriteRequests) ? req_match[aw_sel_index] : 1'b0;
  assign aw_buffer = (32'(aw_sel_index) < WriteRequests) ? req_buffer_q[aw_sel_index] : '0;
  assign buffer_sel_home =
      (32'(buffer_sel_index) < WriteRequests) ? req_home_q[buffer_sel_index] : '0;
  assign buffer_sel_txn_id =
      (32'(buffer_sel_index) < WriteRequests) ? req_txn_id_q[buffer_sel_index] : '0;
  assign buffer_sel_qos =
      (32'(buffer_sel_index) < WriteRequests) ? req_qos_q[buffer_sel_index] : '0;

  assign aw_space = !awvalid_q || mem_mp_awready;
  assign aw_issue = (|aw_req) && slot_cand_valid_q && aw_space && wq_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
    end else if (aw_space) begin
      awvalid_q <= aw_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_issue) begin
      aw_q.id <= AxiIdWidth'(slot_cand_q);
      aw_q.addr <= {aw_line, LineOffsetWidth'(0)};
      aw_q.len <= 8'd1;
      aw_q.size <= 3'd5;
      aw_q.burst <= AxiBurstIncr;
      aw_q.lock <= 1'b0;
      aw_q.cache <= 4'b0011;
      aw_q.prot <= 3'b000;
      aw_q.qos <= aw_qos;
    end
  end

  assign mp_mem_aw = aw_q;
  assign mp_mem_awvalid = awvalid_q;

  // REQUEST TABLE UPDATE
  logic [RequestIndexWidth-1:0] dat_index;
  logic dat_known;
  logic dat_entry_valid;
  logic dat_entry_buffered;
  logic [1:0] dat_entry_beats;
  logic dat_entry_partial;
  logic [BufferIndexWidth-1:0] dat_entry_buffer;

  assign dat_index = dat_wr_dbid[RequestIndexWidth-1:0];
  assign dat_entry_valid = (32'(dat_index) < WriteRequests) ? req_valid_q[dat_index] : 1'b0;
  assign dat_entry_buffered = (32'(dat_index) < WriteRequests) ? req_buffered_q[dat_index] : 1'b0;
  assign dat_entry_beats = (32'(dat_index) < WriteRequests) ? req_beats_q[dat_index] : '0;
  assign dat_entry_partial = (32'(dat_index) < WriteRequests) ? req_partial_q[dat_index] : 1'b0;
  assign dat_entry_buffer = (32'(dat_index) < WriteRequests) ? req_buffer_q[dat_index] : '0;
  assign dat_known = dat_wr_valid && (dat_wr_dbid < DbidWidth'(WriteRequests)) &&
      dat_entry_valid && dat_entry_buffered && !dat_entry_beats[dat_wr_beat];
  assign wr_dat_unknown = dat_wr_valid && !dat_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= '0;
      req_tail_q <= '0;
      req_wait_q <= '0;
      req_wait_slot_q <= '0;
      req_buffered_q <= '0;
      req_beats_q <= '0;
    end else begin
      for (int i = 0; i < WriteRequests; i++) begin
        if (req_wait_q[i] && !req_wait_slot_q[i] && aw_issue &&
            (req_wait_index_q[i] == WaitIndexWidth'(aw_sel_index))) begin
          req_wait_slot_q[i] <= 1'b1;
        end
        if (req_wait_q[i] && req_wait_slot_q[i] && b_valid_q &&
            (req_wait_index_q[i] == WaitIndexWidth'(b_index))) begin
          req_wait_q[i] <= 1'b0;
        end
        if (dec_wr_alloc && req_match[i]) req_tail_q[i] <= 1'b0;
      end
      if (buffer_alloc) req_buffered_q[buffer_sel_index] <= 1'b1;
      if (dat_known) req_beats_q[dat_index][dat_wr_beat] <= 1'b1;
      if (aw_issue) req_valid_q[aw_sel_index] <= 1'b0;
      if (dec_wr_alloc) begin
        req_valid_q[req_cand_q] <= 1'b1;
        req_tail_q[req_cand_q] <= 1'b1;
        req_wait_q[req_cand_q] <= wr_dec_wait_valid;
        req_wait_slot_q[req_cand_q] <= wr_dec_wait_slot;
        req_buffered_q[req_cand_q] <= 1'b0;
        req_beats_q[req_cand_q] <= 2'b00;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < WriteRequests; i++) begin
      if (req_wait_q[i] && !req_wait_slot_q[i] && aw_issue &&
          (req_wait_index_q[i] == WaitIndexWidth'(aw_sel_index))) begin
        req_wait_index_q[i] <= WaitIndexWidth'(slot_cand_q);
      end
    end
    if (buffer_alloc) req_buffer_q[buffer_sel_index] <= buffer_cand_q;
    if (dec_wr_alloc) begin
      req_wait_index_q[req_cand_q] <= wr_dec_wait_index;
      req_line_q[req_cand_q] <= dec_wr_line;
      req_home_q[req_cand_q] <= dec_wr_home;
      req_txn_id_q[req_cand_q] <= dec_wr_txn_id;
      req_qos_q[req_cand_q] <= dec_wr_qos;
      req_partial_q[req_cand_q] <= dec_wr_partial;
    end
  end

  // AXI SLOT TABLE UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_tail_q  <= '0;
    end else begin
      for (int i = 0; i < WriteSlots; i++) begin
        if (dec_wr_alloc && slot_match[i]) slot_tail_q[i] <= 1'b0;
      end
      if (b_valid_q) slot_valid_q[b_index] <= 1'b0;
      if (aw_issue) begin
        slot_valid_q[slot_cand_q] <= 1'b1;
        slot_tail_q[slot_cand_q]  <= aw_tail && !(dec_wr_alloc && aw_match);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_issue) slot_line_q[slot_cand_q] <= aw_line;
  end

  // WRITE DATA
  logic w_last_done;
  logic [BufferIndexWidth-1:0] w_done_buffer;

  lse_mem_wr_data #(
      .WriteBuffers(WriteBuffers)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .dat_known(dat_known),
      .dat_entry_buffer(dat_entry_buffer),
      .dat_entry_partial(dat_entry_partial),
      .dat_wr_beat(dat_wr_beat),
      .dat_wr_cancel(dat_wr_cancel),
      .dat_wr_data(dat_wr_data),
      .dat_wr_byte_en(dat_wr_byte_en),
      .dat_wr_poison(dat_wr_poison),
      .aw_issue(aw_issue),
      .aw_buffer(aw_buffer),
      .wq_ready(wq_ready),
      .mp_mem_w(mp_mem_w),
      .mp_mem_wvalid(mp_mem_wvalid),
      .mem_mp_wready(mem_mp_wready),
      .w_last_done(w_last_done),
      .w_done_buffer(w_done_buffer)
  );

  // BUFFER STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_busy_q <= '0;
    end else begin
      if (w_last_done) buffer_busy_q[w_done_buffer] <= 1'b0;
      if (buffer_alloc) buffer_busy_q[buffer_cand_q] <= 1'b1;
    end
  end

  // COMPLETION TO THE HOME
  lse_mem_wr_rsp #(
      .NodeId(NodeId),
      .WriteRequests(WriteRequests),
      .WriteBuffers(WriteBuffers)
  ) u_rsp (
      .clk(clk),
      .rst_n(rst_n),
      .buffer_alloc(buffer_alloc),
      .buffer_sel_home(buffer_sel_home),
      .buffer_sel_txn_id(buffer_sel_txn_id),
      .buffer_sel_qos(buffer_sel_qos),
      .buffer_sel_index(buffer_sel_index),
      .rsp_fifo_ready(rsp_fifo_ready),
      .xp_mp_rsp_crd(xp_mp_rsp_crd),
      .mp_xp_rsp(mp_xp_rsp)
  );

  // ERRORS
  assign wr_err_valid = b_valid_q && b_q.resp[1];
  assign wr_err_line  = slot_line_q[b_index];

  // OCCUPANCY
  logic [RequestIndexWidth:0] requests_used_q;
  logic [SlotIndexWidth:0] slots_used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requests_used_q <= '0;
      slots_used_q <= '0;
    end else begin
      if (dec_wr_alloc != aw_issue) begin
        requests_used_q <= dec_wr_alloc ? requests_used_q + 1'b1 : requests_used_q - 1'b1;
      end
      if (aw_issue != b_valid_q) begin
        slots_used_q <= aw_issue ? slots_used_q + 1'b1 : slots_used_q - 1'b1;
      end
    end
  end

  assign wr_requests_used = requests_used_q;
  assign wr_slots_used = slots_used_q;

  // AXI ID bits above the slot index
  logic unused_b_id;
  assign unused_b_id = ^b_q.id;

endmodule
