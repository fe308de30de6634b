// Hit data queue and line copies of the slice pipeline.
module lse_hn_pipe_out
  import lse_pkg::*;
  import lse_hn_pkg::*;
#(
    parameter int unsigned Entries = 64
) (
    input logic     clk,
    input logic     rst_n,
    input node_id_t node_id,

    // pass at L+4 and its decision
    input logic       l4_valid,
    input entry_t     l4_entry,
    input entry_req_t l4_req,
    input logic       hit_send,
    input resp_e      send_resp,
    input resp_err_e  send_err,
    input logic       send_ack_req,
    input logic       copy,
    input logic       copy_all_poison,
    input logic       evict_q,          // the copy at L+5 is a dirty cache victim
    input vb_t        vb_alloc_idx,
    input logic       copy_to_vb,       // the copy goes to this victim buffer slot
    input vb_t        copy_vb_idx,

    // data array result, L+7
    input logic [   LineWidth-1:0] data_res_line,
    input logic [LineGranules-1:0] data_res_poison,

    // atomic result, L+8, in a cycle that has no pass at L+7
    input logic                          atom_send_d,       // an atomic at L+4 will send CompData
    input logic                          atom_valid,
    input entry_t                        atom_entry,
    input logic                          atom_send,
    input entry_req_t                    atom_req,
    input logic       [   LineWidth-1:0] atom_line,
    input logic       [LineGranules-1:0] atom_line_poison,
    input logic       [   LineWidth-1:0] atom_old_line,
    input logic       [LineGranules-1:0] atom_old_poison,
    input resp_err_e                     atom_err,

    output logic      hit_room,
    output logic      hit_valid,
    output dat_flit_t hit_flit,
    input  logic      hit_ready,

    output logic                                          copy_valid,
    output slot_t                                         copy_slot,
    output logic  [BeatsPerLine-1:0][      DataWidth-1:0] copy_data,
    output logic  [BeatsPerLine-1:0][GranulesPerBeat-1:0] copy_poison
);

  // HIT QUEUE
  typedef struct packed {
    logic       valid;
    entry_t     entry;
    entry_req_t req;
    resp_e      resp;
    resp_err_e  err;
    logic       ack_req;
  } hit_t;

  localparam int unsigned HitDepth = 4;

  hit_t [                   7:5] hit_q;
  logic                          hit_fifo_ready;
  logic [$clog2(HitDepth+1)-1:0] hit_count;
  hit_t                          hit_head;
  logic                          hit_head_valid;
  logic                          hit_beat_q;

  logic [                   8:5] atom_q;  // atomics on their way to the hit queue

  assign hit_room = 32'(hit_count) + 32'(hit_q[5].valid) + 32'(hit_q[6].valid) + 32'(hit_q[7].valid) +
      32'(atom_q[5]) + 32'(atom_q[6]) + 32'(atom_q[7]) + 32'(atom_q[8]) < HitDepth;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) atom_q <= '0;
    else atom_q <= {atom_q[7:5], atom_send_d};
  end

  hit_t hit_in;
  logic hit_in_valid;

  always_comb begin
    hit_in       = hit_q[7];
    hit_in_valid = hit_q[7].valid;
    if (atom_valid && atom_send) begin
      hit_in         = '0;
      hit_in.valid   = 1'b1;
      hit_in.entry   = atom_entry;
      hit_in.req     = atom_req;
      hit_in.resp    = RESP_I;
      hit_in.err     = atom_err;
      hit_in.ack_req = 1'b0;
      hit_in_valid   = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q <= '0;
    end else begin
      hit_q[5].valid   <= l4_valid && hit_send;
      hit_q[5].entry   <= l4_entry;
      hit_q[5].req     <= l4_req;
      hit_q[5].resp    <= send_resp;
      hit_q[5].err     <= send_err;
      hit_q[5].ack_req <= send_ack_req;
      hit_q[6]         <= hit_q[5];
      hit_q[7]         <= hit_q[6];
    end
  end

  localparam int unsigned HitWidth = $bits(hit_t) + LineWidth + LineGranules;

  logic [    HitWidth-1:0]                      hit_in_data;
  logic [BeatsPerLine-1:0][      DataWidth-1:0] hit_head_line;
  logic [BeatsPerLine-1:0][GranulesPerBeat-1:0] hit_head_poison;

  assign hit_in_data = atom_valid && atom_send ? {hit_in, atom_old_line, atom_old_poison} :
      {hit_in, data_res_line, data_res_poison};

  lse_fifo #(
      .Width(HitWidth),
      .Depth(HitDepth)
  ) u_hit_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(hit_in_valid),
      .wr_data (hit_in_data),
      .wr_ready(hit_fifo_ready),
      .rd_valid(hit_head_valid),
      .rd_data ({hit_head, hit_head_line, hit_head_poison}),
      .rd_ready(hit_head_valid && hit_ready && hit_beat_q),
      .count   (hit_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hit_beat_q <= 1'b0;
    else if (hit_head_valid && hit_ready) hit_beat_q <= !hit_beat_q;
  end

  always_comb begin
    hit_valid             = hit_head_valid;
    hit_flit              = '0;
    hit_flit.qos          = hit_head.req.qos;
    hit_flit.tgt_id       = hit_head.req.src_id;
    hit_flit.src_id       = node_id;
    hit_flit.txn_id       = hit_head.req.txn_id;
    hit_flit.home_nid     = node_id;
    hit_flit.opcode       = DAT_COMP_DATA;
    hit_flit.resp         = hit_head.resp;
    hit_flit.resp_err     = hit_head.err;
    hit_flit.dbid         = dbid_t'(hit_head.entry);
    hit_flit.data_id      = hit_beat_q;
    hit_flit.comp_ack_req = hit_head.ack_req;
    hit_flit.byte_en      = '1;
    hit_flit.poison       = hit_head_poison[hit_beat_q];
    hit_flit.data         = hit_head_line[hit_beat_q];
  end

  // LINE COPY
  // The cache line of a partial write or a clean request goes into the
  // entry's slot, where write data is merged over it or memory reads it. A
  // dirty cache victim goes into the victim buffer slot allocated at L+5, and
  // a poison write takes an all-poison line.
  logic  [7:5] copy_q;
  logic  [7:5] copy_poison_q;
  slot_t [7:5] copy_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_q        <= '0;
      copy_poison_q <= '0;
      copy_slot_q   <= '0;
    end else begin
      copy_q[5] <= l4_valid && copy;
      copy_poison_q[5] <= copy_all_poison;
      copy_slot_q[5] <= copy_to_vb ? slot_t'(Entries) + slot_t'(copy_vb_idx) : slot_t'(l4_entry);
      copy_q[7:6] <= copy_q[6:5];
      copy_poison_q[7:6] <= copy_poison_q[6:5];
      copy_slot_q[6] <= evict_q ? slot_t'(Entries) + slot_t'(vb_alloc_idx) : copy_slot_q[5];
      copy_slot_q[7] <= copy_slot_q[6];
    end
  end

  // The atomic's new line takes the copy port, which the bubble behind the
  // atomic pass leaves free.
  always_comb begin
    copy_valid     = copy_q[7];
    copy_slot      = copy_slot_q[7];
    copy_data[0]   = copy_poison_q[7] ? '0 : data_res_line[DataWidth-1:0];
    copy_data[1]   = copy_poison_q[7] ? '0 : data_res_line[DataWidth+:DataWidth];
    copy_poison[0] = copy_poison_q[7] ? '1 : data_res_poison[3:0];
    copy_poison[1] = copy_poison_q[7] ? '1 : data_res_poison[7:4];
    if (atom_valid) begin
      copy_valid     = 1'b1;
      copy_slot      = slot_t'(atom_entry);
      copy_data[0]   = atom_line[DataWidth-1:0];
      copy_data[1]   = atom_line[DataWidth+:DataWidth];
      copy_poison[0] = atom_line_poison[3:0];
      copy_poison[1] = atom_line_poison[7:4];
    end
  end

endmodule
