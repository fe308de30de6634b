// Abstract memory port for the system proofs: whole-line reads and writes answered within a bound.
module lse_sys_memory #(
    parameter lse_pkg::node_id_t NodeId = '0,
    parameter int unsigned Slots = 2,
    parameter int unsigned AnswerBound = 4,
    localparam int unsigned SlotWidth = (Slots > 1) ? $clog2(Slots) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [Slots-1:0] choose_answer,

    input  lse_pkg::req_chan_t xp_mem_req,
    output logic               mem_xp_req_crd,
    input  lse_pkg::dat_chan_t xp_mem_dat,
    output logic               mem_xp_dat_crd,
    output lse_pkg::rsp_chan_t mem_xp_rsp,
    input  logic               xp_mem_rsp_crd,
    output lse_pkg::dat_chan_t mem_xp_dat,
    input  logic               xp_mem_dat_crd,

    output logic protocol_error
);
  import lse_pkg::*;

  localparam int unsigned CreditWidth = 3;
  localparam int unsigned WaitWidth = $clog2(AnswerBound + 1);
  localparam int unsigned DatDepth = 2;

  // SLOTS
  // A request holds a slot from its arrival until its answer is sent in full
  // (a read) or both data beats have arrived (a write).
  logic     [      Slots-1:0]                valid_q;
  logic     [      Slots-1:0]                write_q;
  logic     [      Slots-1:0]                answered_q;  // CompDBIDResp sent
  logic     [      Slots-1:0][          1:0] beats_q;  // CompData sent or write data taken
  node_id_t [      Slots-1:0]                source_q;
  txn_id_t  [      Slots-1:0]                txn_q;
  qos_t     [      Slots-1:0]                qos_q;
  logic     [      Slots-1:0][WaitWidth-1:0] wait_q;

  // REQUEST CREDITS, one per free slot
  logic     [CreditWidth-1:0]                req_owed_q;
  logic     [  SlotWidth-1:0]                free_slot;
  logic                                      slot_freed;

  assign mem_xp_req_crd = req_owed_q != '0;

  always_comb begin
    free_slot = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (!valid_q[s]) free_slot = SlotWidth'(s);
    end
  end

  // DATA CREDITS, returned the cycle after each beat
  logic [CreditWidth-1:0] dat_owed_q;

  assign mem_xp_dat_crd = dat_owed_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_owed_q <= CreditWidth'(DatDepth);
    end else begin
      dat_owed_q <= dat_owed_q + CreditWidth'(xp_mem_dat.valid) - CreditWidth'(mem_xp_dat_crd);
    end
  end

  // SEND CREDITS
  logic [CreditWidth-1:0] rsp_credits_q;
  logic [CreditWidth-1:0] dat_credits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_credits_q <= '0;
      dat_credits_q <= '0;
    end else begin
      rsp_credits_q <= rsp_credits_q + CreditWidth'(xp_mem_rsp_crd) - CreditWidth'(mem_xp_rsp.valid);
      dat_credits_q <= dat_credits_q + CreditWidth'(xp_mem_dat_crd) - CreditWidth'(mem_xp_dat.valid);
    end
  end

  // ANSWERS
  // A slot may answer from the cycle after its request arrived and must once
  // it has waited the bound. Reads send beat 0, then beat 1.
  logic [    Slots-1:0] read_ready;
  logic [    Slots-1:0] write_ready;
  logic                 read_send;
  logic                 write_send;
  logic [SlotWidth-1:0] read_slot;
  logic [SlotWidth-1:0] write_slot;

  for (genvar s = 0; s < Slots; s++) begin : g_ready
    logic due;
    assign due = choose_answer[s] || 32'(wait_q[s]) >= AnswerBound;
    assign read_ready[s] = valid_q[s] && !write_q[s] && (due || beats_q[s][0]);
    assign write_ready[s] = valid_q[s] && write_q[s] && !answered_q[s] && due;
  end

  always_comb begin
    read_slot  = '0;
    write_slot = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (read_ready[s]) read_slot = SlotWidth'(s);
      if (write_ready[s]) write_slot = SlotWidth'(s);
    end
    read_send  = read_ready != '0 && dat_credits_q != '0;
    write_send = write_ready != '0 && rsp_credits_q != '0;
  end

  always_comb begin
    dat_flit_t flit;
    flit = '0;
    flit.tgt_id = source_q[read_slot];
    flit.src_id = NodeId;
    flit.txn_id = txn_q[read_slot];
    flit.qos = qos_q[read_slot];
    flit.home_nid = NodeId;
    flit.opcode = DAT_COMP_DATA;
    flit.resp = RESP_UC;
    flit.data_id = beats_q[read_slot][0];
    flit.byte_en = '1;
    flit.hdr_par = dat_hdr_parity(flit);
    mem_xp_dat.valid = read_send;
    mem_xp_dat.flit = flit;
  end

  always_comb begin
    rsp_flit_t flit;
    flit = '0;
    flit.tgt_id = source_q[write_slot];
    flit.src_id = NodeId;
    flit.txn_id = txn_q[write_slot];
    flit.qos = qos_q[write_slot];
    flit.opcode = RSP_COMP_DBID_RESP;
    flit.resp = RESP_I;
    flit.dbid = dbid_t'(write_slot);
    flit.hdr_par = rsp_hdr_parity(flit);
    mem_xp_rsp.valid = write_send;
    mem_xp_rsp.flit = flit;
  end

  // SLOT UPDATES
  req_flit_t req_in;
  dat_flit_t dat_in;
  logic      req_read;
  logic      req_write;
  logic      dat_match;
  logic      error_d;

  assign req_in = xp_mem_req.flit;
  assign dat_in = xp_mem_dat.flit;
  assign req_read = req_in.opcode == REQ_READ_NO_SNP;
  assign req_write = req_in.opcode inside {REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL};
  assign dat_match = 32'(dat_in.txn_id) < Slots && valid_q[SlotWidth'(dat_in.txn_id)]
      && write_q[SlotWidth'(dat_in.txn_id)] && answered_q[SlotWidth'(dat_in.txn_id)]
      && !beats_q[SlotWidth'(dat_in.txn_id)][dat_in.data_id];
  assign slot_freed = (read_send && beats_q[read_slot][0])
      || (xp_mem_dat.valid && dat_match && beats_q[SlotWidth'(dat_in.txn_id)][!dat_in.data_id]);

  always_comb begin
    error_d = 1'b0;
    if (xp_mem_req.valid) error_d = !(req_read || req_write) || valid_q == '1;
    if (xp_mem_dat.valid) error_d |= !dat_match;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      write_q <= '0;
      answered_q <= '0;
      beats_q <= '0;
      source_q <= '0;
      txn_q <= '0;
      qos_q <= '0;
      wait_q <= '0;
      req_owed_q <= CreditWidth'(Slots);
      protocol_error <= 1'b0;
    end else begin
      protocol_error <= protocol_error || error_d;
      req_owed_q <= req_owed_q + CreditWidth'(slot_freed) - CreditWidth'(mem_xp_req_crd);

      for (int s = 0; s < Slots; s++) begin
        if (valid_q[s] && 32'(wait_q[s]) < AnswerBound) wait_q[s] <= wait_q[s] + 1'b1;
      end

      if (read_send) begin
        beats_q[read_slot][beats_q[read_slot][0]] <= 1'b1;
        if (beats_q[read_slot][0]) valid_q[read_slot] <= 1'b0;
      end

      if (write_send) answered_q[write_slot] <= 1'b1;

      if (xp_mem_dat.valid && dat_match) begin
        beats_q[SlotWidth'(dat_in.txn_id)][dat_in.data_id] <= 1'b1;
        if (beats_q[SlotWidth'(dat_in.txn_id)][!dat_in.data_id])
          valid_q[SlotWidth'(dat_in.txn_id)] <= 1'b0;
      end

      if (xp_mem_req.valid && (req_read || req_write) && valid_q != '1) begin
        valid_q[free_slot] <= 1'b1;
        write_q[free_slot] <= req_write;
        answered_q[free_slot] <= 1'b0;
        beats_q[free_slot] <= '0;
        source_q[free_slot] <= req_in.src_id;
        txn_q[free_slot] <= req_in.txn_id;
        qos_q[free_slot] <= req_in.qos;
        wait_q[free_slot] <= '0;
      end
    end
  end

endmodule
