// Data slots of the tracker entries and the victim buffer.
module lse_hn_data
  import lse_pkg::*;
  import lse_hn_pkg::*;
#(
    parameter node_id_t NodeId = '0,
    parameter int unsigned Entries = 64,
    parameter int unsigned VbEntries = lse_hn_pkg::VbEntries,
    localparam int unsigned Slots = Entries + VbEntries,
    localparam int unsigned OutDepth = 8
) (
    input logic clk,
    input logic rst_n,

    input action_t                  act,
    input entry_req_t [Entries-1:0] entry_req,

    // DAT ingress writes, decoded in the slice
    input  logic     in_valid,
    output logic     in_ready,
    input  slot_t    in_slot,
    input  logic     in_beat,
    input  data_t    in_data,
    input  byte_en_t in_byte_en,
    input  poison_t  in_poison,
    input  logic     in_err,
    input  logic     in_fill,     // CompData from memory
    input  logic     in_wrdata,   // write data from the requester
    input  resp_e    in_resp,

    output logic  [Entries-1:0] fill_done,
    output logic  [Entries-1:0] wrdata_done,
    output resp_e [Entries-1:0] wb_state,

    // write data towards memory, started by the memory requests
    input logic     mem_data_start,
    input slot_t    mem_data_slot,
    input node_id_t mem_data_target,
    input dbid_t    mem_data_dbid,

    output logic [Slots-1:0] busy,

    // cache line copied into an entry slot at L+7
    input logic                                          copy_valid,
    input slot_t                                         copy_slot,
    input logic  [BeatsPerLine-1:0][      DataWidth-1:0] copy_data,
    input logic  [BeatsPerLine-1:0][GranulesPerBeat-1:0] copy_poison,

    // line read by the pipeline for a cache install, data the next cycle
    input  logic                                          slot_rd_valid,
    input  slot_t                                         slot_rd_slot,
    output logic  [BeatsPerLine-1:0][      DataWidth-1:0] slot_rd_data,
    output logic  [BeatsPerLine-1:0][GranulesPerBeat-1:0] slot_rd_poison,

    // DAT egress
    output logic      dat_valid,
    output dat_flit_t dat_flit,
    input  logic      dat_ready
);

  localparam int unsigned WordWidth = DataWidth + GranulesPerBeat + 1;
  localparam int unsigned AddrWidth = $clog2(Slots);

  logic                                 job_active_q;
  slot_t                                job_slot_q;
  logic                                 job_mem_data_q;
  logic                                 job_beat_q;

  // SLOT RAMS, ONE PER BEAT
  // The pipeline reads both beats of a slot at once and takes the read ports
  // from the sender in that cycle. A merge read goes before the sender too.
  logic                                 ram_rd_en;
  logic  [AddrWidth-1:0]                ram_rd_addr;
  logic  [          1:0][WordWidth-1:0] ram_rd_data;
  logic  [WordWidth-1:0]                ram_rd_word;
  logic                                 rd_beat_q;
  logic                                 in_take;
  logic                                 merge_rd;
  logic  [WordWidth-1:0]                in_word;

  for (genvar b = 0; b < 2; b++) begin : g_ram
    lse_ram_1r1w #(
        .Words(Slots),
        .Width(WordWidth)
    ) u_ram (
        .clk(clk),
        .wr_en(copy_valid || (in_take && in_beat == 1'(b))),
        .wr_addr(copy_valid ? AddrWidth'(copy_slot) : AddrWidth'(in_slot)),
        .wr_data(copy_valid ? {1'b0, copy_poison[b], copy_data[b]} : in_word),
        .rd_en  (slot_rd_valid || (merge_rd && in_beat == 1'(b)) ||
                 (ram_rd_en && job_beat_q == 1'(b))),
        .rd_addr(slot_rd_valid ? AddrWidth'(slot_rd_slot) :
                 merge_rd ? AddrWidth'(in_slot) : ram_rd_addr),
        .rd_data(ram_rd_data[b])
    );
    assign slot_rd_data[b]   = ram_rd_data[b][DataWidth-1:0];
    assign slot_rd_poison[b] = ram_rd_data[b][DataWidth+:GranulesPerBeat];
  end

  // PARTIAL WRITE MERGE
  // Write data with some byte enables clear is merged over the line already
  // in the slot: read, register, then write. The head of the DAT queue waits
  // meanwhile, and also while a cache line copy into its slot is on the way.
  typedef enum logic [1:0] {
    MERGE_IDLE,
    MERGE_READ,
    MERGE_WRITE
  } merge_state_e;

  merge_state_e                 merge_state_q;
  logic         [WordWidth-1:0] merge_old_q;
  logic         [    Slots-1:0] copy_pending_q;
  logic                         in_partial;
  logic                         in_hold;
  logic         [WordWidth-1:0] merge_word;

  assign in_partial = in_wrdata && in_byte_en != '1;
  assign in_hold = copy_valid || (32'(in_slot) < Slots && copy_pending_q[in_slot]);
  assign merge_rd   = in_valid && in_partial && !in_hold && !slot_rd_valid &&
      merge_state_q == MERGE_IDLE;
  assign in_ready = !in_hold && (!in_partial || merge_state_q == MERGE_WRITE);
  assign in_take = in_valid && in_ready;

  always_comb begin
    merge_word = merge_old_q;
    for (int i = 0; i < DataWidth / 8; i++) begin
      if (in_byte_en[i]) merge_word[8*i+:8] = in_data[8*i+:8];
    end
    for (int g = 0; g < GranulesPerBeat; g++) begin
      if (in_byte_en[8*g+:8] == '1) merge_word[DataWidth+g] = in_poison[g];
      else if (in_byte_en[8*g+:8] != '0)
        merge_word[DataWidth+g] = in_poison[g] || merge_old_q[DataWidth+g];
    end
    merge_word[WordWidth-1] = in_err || merge_old_q[WordWidth-1];
  end

  assign in_word = in_partial ? merge_word : {in_err, in_poison, in_data};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_state_q <= MERGE_IDLE;
    end else begin
      unique case (merge_state_q)
        MERGE_IDLE:  if (merge_rd) merge_state_q <= MERGE_READ;
        MERGE_READ:  merge_state_q <= MERGE_WRITE;
        MERGE_WRITE: if (in_take) merge_state_q <= MERGE_IDLE;
        default:     merge_state_q <= MERGE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (merge_state_q == MERGE_READ) merge_old_q <= ram_rd_data[in_beat];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_pending_q <= '0;
    end else begin
      if (copy_valid) copy_pending_q[copy_slot] <= 1'b0;
      if (act.valid && act.copy) copy_pending_q[slot_t'(act.entry)] <= 1'b1;
    end
  end

  assign ram_rd_word = ram_rd_data[rd_beat_q];

  // ENTRY STATE
  logic      [Entries-1:0]      fill_wait_q;
  logic      [Entries-1:0][1:0] fill_beats_q;
  logic      [Entries-1:0][1:0] wr_beats_q;
  resp_e     [Entries-1:0]      wb_state_q;
  logic      [Entries-1:0]      comp_data_pending_q;
  logic      [  Slots-1:0]      comp_data_todo_q;
  resp_e     [Entries-1:0]      comp_data_resp_q;
  resp_err_e [Entries-1:0]      comp_data_err_q;
  logic      [Entries-1:0]      comp_data_ack_q;
  logic      [Entries-1:0]      comp_data_zero_q;
  logic      [  Slots-1:0]      mem_data_todo_q;
  node_id_t  [  Slots-1:0]      mem_data_target_q;
  dbid_t     [  Slots-1:0]      mem_data_dbid_q;
  logic                         fill_copy_q;  // a fill completed a pending copy
  entry_t                       fill_copy_entry_q;

  assign wb_state = wb_state_q;

  entry_t in_entry;
  logic   in_last;
  assign in_entry = entry_t'(in_slot);
  assign in_last  = (in_fill ? fill_beats_q[in_entry] : wr_beats_q[in_entry]) == (2'b10 >> in_beat);

  // The tracker's pass requests hang on these vectors, so each bit is built
  // from its own entry's count and copy flag instead of the head's selected
  // ones. Fills and write data only ever target entry slots.
  logic in_take_open;  // in_take but for the copy flag of the slot

  assign in_take_open = in_valid && !copy_valid && (!in_partial || merge_state_q == MERGE_WRITE);

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      logic entry_take;
      entry_take     = in_take_open && in_slot == slot_t'(e) && !copy_pending_q[e];
      fill_done[e]   = entry_take && in_fill && fill_beats_q[e] == (2'b10 >> in_beat);
      wrdata_done[e] = entry_take && in_wrdata && wr_beats_q[e] == (2'b10 >> in_beat);
    end
  end

  // SENDER
  // A job reads beat 0, then beat 1. It starts only while the output queue has
  // room for every beat already read, so a read never waits on the queue.
  logic  [             Slots-1:0] comp_data_req;
  logic  [             Slots-1:0] mem_data_req;
  logic                           pick_valid;
  slot_t                          pick_slot;
  logic                           pick_mem_data;
  logic  [$clog2(OutDepth+1)-1:0] out_count;
  logic  [                   1:0] reads_in_flight;
  logic                           room;

  assign comp_data_req = comp_data_todo_q &
      ~((job_active_q && !job_mem_data_q) ? Slots'(1) << job_slot_q : '0);
  assign mem_data_req = mem_data_todo_q & ~copy_pending_q &
      ~((job_active_q && job_mem_data_q) ? Slots'(1) << job_slot_q : '0);

  always_comb begin
    pick_valid    = 1'b0;
    pick_slot     = '0;
    pick_mem_data = 1'b0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (mem_data_req[s]) begin
        pick_valid    = 1'b1;
        pick_slot     = slot_t'(s);
        pick_mem_data = 1'b1;
      end
    end
    for (int s = Slots - 1; s >= 0; s--) begin
      if (comp_data_req[s]) begin
        pick_valid    = 1'b1;
        pick_slot     = slot_t'(s);
        pick_mem_data = 1'b0;
      end
    end
  end

  logic job_read;

  assign room        = 32'(out_count) + 32'(reads_in_flight) + 2 <= OutDepth;
  assign job_read    = job_active_q && !slot_rd_valid && !merge_rd;
  assign ram_rd_en   = job_read;
  assign ram_rd_addr = AddrWidth'(job_slot_q);

  // read pipeline: RAM, then a register
  typedef struct packed {
    logic  valid;
    slot_t slot;
    logic  mem_data;
    logic  beat;
  } rd_tag_t;

  rd_tag_t                   rd1_q;
  rd_tag_t                   rd2_q;
  logic      [WordWidth-1:0] rd2_data_q;
  dat_flit_t                 out_flit;

  assign reads_in_flight = 2'(rd1_q.valid) + 2'(rd2_q.valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active_q   <= 1'b0;
      job_slot_q     <= '0;
      job_mem_data_q <= 1'b0;
      job_beat_q     <= 1'b0;
      rd1_q          <= '0;
      rd2_q          <= '0;
    end else begin
      rd1_q.valid    <= job_read;
      rd1_q.slot     <= job_slot_q;
      rd1_q.mem_data <= job_mem_data_q;
      rd1_q.beat     <= job_beat_q;
      rd2_q          <= rd1_q;
      if (job_active_q && (slot_rd_valid || merge_rd)) begin
        job_beat_q <= job_beat_q;
      end else if (job_active_q && !job_beat_q) begin
        job_beat_q <= 1'b1;
      end else if (job_active_q) begin
        job_active_q <= 1'b0;
        job_beat_q   <= 1'b0;
      end else if (pick_valid && room) begin
        job_active_q   <= 1'b1;
        job_slot_q     <= pick_slot;
        job_mem_data_q <= pick_mem_data;
        job_beat_q     <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_beat_q <= 1'b0;
    else rd_beat_q <= job_beat_q;
  end

  always_ff @(posedge clk) begin
    rd2_data_q <= ram_rd_word;
  end

  // FLIT BUILD
  entry_t rd_entry;
  assign rd_entry = entry_t'(rd2_q.slot);

  always_comb begin
    out_flit          = '0;
    out_flit.src_id   = NodeId;
    out_flit.home_nid = NodeId;
    out_flit.data_id  = rd2_q.beat;
    out_flit.byte_en  = '1;
    out_flit.poison   = rd2_data_q[DataWidth+:GranulesPerBeat];
    out_flit.data     = rd2_data_q[DataWidth-1:0];
    if (rd2_q.mem_data) begin
      if (32'(rd2_q.slot) < Slots) begin
        out_flit.tgt_id = mem_data_target_q[rd2_q.slot];
        out_flit.txn_id = txn_id_t'(mem_data_dbid_q[rd2_q.slot]);
      end
      out_flit.opcode = DAT_NON_COPY_BACK_WR_DATA;
    end else begin
      out_flit.qos      = entry_req[rd_entry].qos;
      out_flit.tgt_id   = entry_req[rd_entry].src_id;
      out_flit.txn_id   = entry_req[rd_entry].txn_id;
      out_flit.opcode   = DAT_COMP_DATA;
      out_flit.resp     = comp_data_resp_q[rd_entry];
      out_flit.resp_err = comp_data_err_q[rd_entry];
      if (rd2_data_q[WordWidth-1] && !comp_data_zero_q[rd_entry]) out_flit.resp_err = RESP_ERR_DERR;
      out_flit.dbid         = dbid_t'(rd_entry);
      out_flit.comp_ack_req = comp_data_ack_q[rd_entry];
      // error data is zero and poisoned
      if (comp_data_zero_q[rd_entry]) begin
        out_flit.data   = '0;
        out_flit.poison = '1;
      end
    end
  end

  logic out_ready;

  lse_fifo #(
      .Width($bits(dat_flit_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(rd2_q.valid),
      .wr_data (out_flit),
      .wr_ready(out_ready),
      .rd_valid(dat_valid),
      .rd_data (dat_flit),
      .rd_ready(dat_ready),
      .count   (out_count)
  );

  // STATE UPDATES
  logic job_last;
  assign job_last = job_read && job_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_wait_q         <= '0;
      fill_beats_q        <= '0;
      wr_beats_q          <= '0;
      wb_state_q          <= '0;
      comp_data_pending_q <= '0;
      comp_data_todo_q    <= '0;
      fill_copy_q         <= 1'b0;
      fill_copy_entry_q   <= '0;
      comp_data_resp_q    <= '0;
      comp_data_err_q     <= '0;
      comp_data_ack_q     <= '0;
      comp_data_zero_q    <= '0;
      mem_data_todo_q     <= '0;
      mem_data_target_q   <= '0;
      mem_data_dbid_q     <= '0;
    end else begin
      if (job_last && !job_mem_data_q) comp_data_todo_q[job_slot_q] <= 1'b0;
      if (job_last && job_mem_data_q) mem_data_todo_q[job_slot_q] <= 1'b0;

      // The copy that waited for a fill starts a cycle after the last beat,
      // from registers, to keep the decode of the DAT head off the copy
      // vectors. The pending flag keeps the entry busy meanwhile.
      fill_copy_q       <= in_take && in_fill && in_last && comp_data_pending_q[in_entry];
      fill_copy_entry_q <= in_entry;
      if (fill_copy_q) begin
        comp_data_pending_q[fill_copy_entry_q]       <= 1'b0;
        comp_data_todo_q[slot_t'(fill_copy_entry_q)] <= 1'b1;
      end

      if (in_take && in_fill) begin
        fill_beats_q[in_entry][in_beat] <= 1'b1;
        if (in_last) begin
          fill_beats_q[in_entry] <= '0;
          fill_wait_q[in_entry]  <= 1'b0;
        end
      end
      if (in_take && in_wrdata) begin
        wr_beats_q[in_entry][in_beat] <= 1'b1;
        wb_state_q[in_entry]          <= in_resp;
        if (in_last) wr_beats_q[in_entry] <= '0;
      end

      if (mem_data_start) begin
        mem_data_todo_q[mem_data_slot]   <= 1'b1;
        mem_data_target_q[mem_data_slot] <= mem_data_target;
        mem_data_dbid_q[mem_data_slot]   <= mem_data_dbid;
      end

      if (act.valid && act.fill) fill_wait_q[act.entry] <= 1'b1;
      if (act.valid && act.send) begin
        comp_data_resp_q[act.entry] <= act.send_resp;
        comp_data_err_q[act.entry]  <= act.send_err;
        comp_data_ack_q[act.entry]  <= act.send_ack_req;
        comp_data_zero_q[act.entry] <= act.send_zero;
        if (act.send_now) comp_data_todo_q[slot_t'(act.entry)] <= 1'b1;
        else comp_data_pending_q[act.entry] <= 1'b1;
      end
    end
  end

  always_comb begin
    busy = comp_data_todo_q | mem_data_todo_q | copy_pending_q;
    for (int e = 0; e < Entries; e++) begin
      if (fill_wait_q[e] || comp_data_pending_q[e] || wr_beats_q[e] != '0) busy[e] = 1'b1;
    end
  end

  logic unused;
  assign unused = out_ready;

endmodule
