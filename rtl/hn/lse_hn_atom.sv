// Far atomics of the home slice.
module lse_hn_atom
  import lse_pkg::*;
  import lse_hn_pkg::*;
#(
    parameter int unsigned Entries = 64,
    parameter int unsigned Operands = 8,
    localparam int unsigned IndexWidth = (Operands > 1) ? $clog2(Operands) : 1,
    localparam int unsigned CountWidth = $clog2(Operands + 1)
) (
    input logic clk,
    input logic rst_n,

    input action_t                  act,        // L+5
    input entry_req_t [Entries-1:0] entry_req,
    input logic       [Entries-1:0] data_busy,

    // operand write data, routed here from DAT ingress
    output logic    [Entries-1:0] route,
    input  logic                  wr_valid,
    input  logic                  wr_cancel,  // WriteDataCancel in place of the beat
    input  entry_t                wr_entry,
    input  logic                  wr_beat,
    input  data_t                 wr_data,
    input  poison_t               wr_poison,

    output logic               avail,  // an operand entry is free for the pass at L+4
    output logic [Entries-1:0] ready,  // line and operand are in, the ALU pass can go
    output logic [Entries-1:0] busy,

    // ALU pass requests
    input logic                                               l3_valid,
    input entry_t                                             l3_entry,
    input pass_kind_e                                         l3_kind,
    input logic       [BeatsPerLine-1:0][      DataWidth-1:0] slot_rd_data,
    input logic       [BeatsPerLine-1:0][GranulesPerBeat-1:0] slot_rd_poison,
    input logic                                               hit_room,

    // result, L+8
    output logic                          res_valid,
    output entry_t                        res_entry,
    output logic                          res_send,         // CompData with the old value
    output entry_req_t                    res_req,
    output logic       [   LineWidth-1:0] res_line,
    output logic       [LineGranules-1:0] res_line_poison,
    output logic       [   LineWidth-1:0] res_old_line,     // old value in its beat, zero elsewhere
    output logic       [LineGranules-1:0] res_old_poison,
    output resp_err_e                     res_err,          // NDERR for a cancelled operand

    // a cancelled operand, recorded once per atomic
    output err_event_t cancel_event
);

  // OPERAND ENTRIES
  logic       [   Entries-1:0]                 own_q;
  logic       [   Entries-1:0][IndexWidth-1:0] index_q;
  logic       [   Entries-1:0]                 base_q;  // the line is in the slot or on its way
  logic                                        alloc_ready;
  logic       [IndexWidth-1:0]                 alloc_index;
  logic       [  Operands-1:0]                 entry_full;
  logic       [CountWidth-1:0]                 free_count;
  logic                                        alloc;
  entry_req_t                                  alloc_req;
  data_t                                       operand;
  poison_t                                     operand_poison;
  logic                                        free;
  logic       [IndexWidth-1:0]                 free_index;
  logic       [  Operands-1:0]                 operand_used;
  logic       [  Operands-1:0]                 cancel_q;  // a beat of the operand was cancelled

  assign alloc_req = entry_req[act.entry];
  assign alloc = act.valid && act.atom_alloc && !own_q[act.entry];

  // The pass at L+5 may take the last free entry in this cycle.
  assign avail = alloc_ready && !(alloc && free_count == CountWidth'(1));

  lse_hn_atomic_buf #(
      .Entries(Operands)
  ) u_buf (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_ready(alloc_ready),
      .alloc_index(alloc_index),
      .alloc_valid(alloc),
      .alloc_beat (alloc_req.offset[LineOffsetWidth-1]),
      .wr_valid   (wr_valid),
      .wr_index   (index_q[wr_entry]),
      .wr_data_id (wr_beat),
      .wr_data    (wr_data),
      .wr_poison  (wr_poison),
      .entry_used (operand_used),
      .entry_full (entry_full),
      .rd_valid   (l3_valid && l3_kind == PASS_ATOMIC),
      .rd_index   (index_q[l3_entry]),
      .rd_data    (operand),
      .rd_poison  (operand_poison),
      .free_valid (free),
      .free_index (free_index),
      .free_count (free_count)
  );

  assign route = own_q;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      ready[e] = own_q[e] && base_q[e] && entry_full[index_q[e]] && !data_busy[e];
      busy[e]  = own_q[e];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_q   <= '0;
      index_q <= '0;
      base_q  <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) if (ready[e]) base_q[e] <= 1'b0;
      if (act.valid && act.atom_base) base_q[act.entry] <= 1'b1;
      if (alloc) begin
        own_q[act.entry]   <= 1'b1;
        index_q[act.entry] <= alloc_index;
      end
      if (res_valid) own_q[res_entry] <= 1'b0;
    end
  end

  // CANCELLED OPERANDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_q <= '0;
    end else begin
      if (alloc) cancel_q[alloc_index] <= 1'b0;
      if (wr_valid && wr_cancel) cancel_q[index_q[wr_entry]] <= 1'b1;
    end
  end

  // ALU, L+4 TO L+8
  // A Load, Swap or Compare runs only when the hit queue can take its
  // CompData, otherwise the decision replays the pass.
  logic       l4_valid_q;
  entry_t     l4_entry_q;
  logic       l4_cancel_q;
  entry_req_t l4_req;
  logic       go;
  entry_t     tag;
  logic       res_error;
  logic       res_match;
  logic       res_poisoned;
  logic       res_beat;
  data_t      res_old;
  poison_t    res_old_beat_poison;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l4_valid_q  <= 1'b0;
      l4_entry_q  <= '0;
      l4_cancel_q <= 1'b0;
    end else begin
      l4_valid_q  <= l3_valid && l3_kind == PASS_ATOMIC;
      l4_entry_q  <= l3_entry;
      l4_cancel_q <= cancel_q[index_q[l3_entry]];
    end
  end

  assign l4_req = entry_req[l4_entry_q];
  assign go = l4_valid_q && (l4_req.opcode == REQ_ATOMIC_STORE || hit_room);

  // A cancelled operand runs as an AtomicStore SET of zero, which leaves the
  // line as it was, and its old value is not returned. Both beats are in by
  // the pass at L+3, so the flag is read there.
  logic       l4_cancel;
  req_op_e    alu_opcode;
  atomic_op_e alu_atomic;
  data_t      alu_operand;
  poison_t    alu_operand_poison;

  assign l4_cancel          = l4_cancel_q;
  assign alu_opcode         = l4_cancel ? REQ_ATOMIC_STORE : l4_req.opcode;
  assign alu_atomic         = l4_cancel ? ATOMIC_SET : l4_req.atomic_op;
  assign alu_operand        = l4_cancel ? '0 : operand;
  assign alu_operand_poison = l4_cancel ? '0 : operand_poison;

  lse_hn_atomic #(
      .TagWidth(EntryWidth)
  ) u_alu (
      .clk              (clk),
      .rst_n            (rst_n),
      .op_valid         (go),
      .op_tag           (l4_entry_q),
      .op_opcode        (alu_opcode),
      .op_atomic        (alu_atomic),
      .op_size          (l4_req.size),
      .op_offset        (l4_req.offset),
      .op_endian        (l4_req.endian),
      .op_line          ({slot_rd_data[1], slot_rd_data[0]}),
      .op_line_poison   ({slot_rd_poison[1], slot_rd_poison[0]}),
      .op_operand       (alu_operand),
      .op_operand_poison(alu_operand_poison),
      .res_valid        (res_valid),
      .res_tag          (tag),
      .res_error        (res_error),
      .res_match        (res_match),
      .res_poisoned     (res_poisoned),
      .res_line         (res_line),
      .res_line_poison  (res_line_poison),
      .res_beat         (res_beat),
      .res_old          (res_old),
      .res_old_poison   (res_old_beat_poison)
  );

  // RESULT
  assign res_entry = tag;
  assign res_req   = entry_req[tag];
  assign res_send  = res_valid && res_req.opcode != REQ_ATOMIC_STORE;
  localparam logic [15:0] CancelCause = 16'd5;

  // the cancel flag travels beside the ALU, four cycles
  localparam int unsigned AluLatency = 4;

  logic [AluLatency-1:0] cancel_pipe_q;
  logic                  res_cancel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cancel_pipe_q <= '0;
    else cancel_pipe_q <= {cancel_pipe_q[AluLatency-2:0], go && l4_cancel};
  end

  assign res_cancel = res_valid && cancel_pipe_q[AluLatency-1];
  assign res_err = res_cancel ? RESP_ERR_NDERR : RESP_ERR_OK;

  always_comb begin
    res_old_line = res_beat ? {res_old, DataWidth'(0)} : {DataWidth'(0), res_old};
    res_old_poison = res_beat ? {res_old_beat_poison, GranulesPerBeat'(0)} :
        {GranulesPerBeat'(0), res_old_beat_poison};
    if (res_cancel) begin
      res_old_line   = '0;
      res_old_poison = '1;
    end
  end

  // CANCEL RECORD
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_event <= '0;
    end else begin
      cancel_event.valid      <= res_valid && res_cancel;
      cancel_event.err_class  <= ERR_UNCORRECTED;
      cancel_event.addr       <= {res_req.line, res_req.offset};
      cancel_event.addr_valid <= 1'b1;
      cancel_event.syndrome   <= CancelCause;
    end
  end
  assign free = res_valid;
  assign free_index = index_q[tag];

  // The request fields are read whole, the flags of the result only in checks.
  logic unused;
  assign unused = ^{act, operand_used, alloc_req, l4_req, res_error, res_match, res_poisoned};

endmodule
