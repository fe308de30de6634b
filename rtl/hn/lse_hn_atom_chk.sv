// Bound checker of the slice's atomics and way partitions.
module lse_hn_atom_chk
  import lse_pkg::*;
  import lse_hn_pkg::*;
#(
    parameter int unsigned Entries = 64,
    parameter int unsigned Operands = 8,
    localparam int unsigned IndexWidth = $clog2(Operands)
) (
    input logic clk,
    input logic rst_n,

    input logic [Entries-1:0] entry_valid,

    input logic   [ Entries-1:0]                 own,
    input logic   [ Entries-1:0][IndexWidth-1:0] index,
    input logic   [Operands-1:0]                 full,
    input logic                                  wr_valid,
    input entry_t                                wr_entry,

    input logic       l3_valid,
    input entry_t     l3_entry,
    input pass_kind_e l3_kind,

    input logic res_valid,
    input logic res_send,
    input logic copy_l7,    // a line copy of the pass at L+7
    input logic hit_l7,     // hit data of the pass at L+7
    input logic room_l8,    // queue place reserved for the atomic at L+8

    input logic    vic_req_l4,  // an install asks for a cache victim
    input wayvec_t allowed_l4,  // ways of the requester's partition
    input way_t    vic_way_l5
);

  // OPERAND ENTRIES
  logic shared_index;

  always_comb begin
    shared_index = 1'b0;
    for (int a = 0; a < Entries; a++) begin
      for (int b = a + 1; b < Entries; b++) begin
        if (own[a] && own[b] && index[a] == index[b]) shared_index = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !shared_index)
  else $error("two entries hold one operand entry");

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    assert property (@(posedge clk) disable iff (!rst_n) own[e] |-> entry_valid[e])
    else $error("entry %0d holds an operand entry while it is free", e);
  end

  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> own[wr_entry])
  else $error("operand data for entry %0d, which holds no operand entry", wr_entry);

  // ALU PASS
  assert property (@(posedge clk) disable iff (!rst_n)
      (l3_valid && l3_kind == PASS_ATOMIC) |-> (own[l3_entry] && full[index[l3_entry]]))
  else $error("atomic pass of entry %0d before its operand is in", l3_entry);

  // SHARED PORTS
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> !copy_l7)
  else $error("atomic result and a line copy meet on the slot write port");

  assert property (@(posedge clk) disable iff (!rst_n) res_send |-> (!hit_l7 && room_l8))
  else $error("atomic CompData without its place in the hit queue");

  // PARTITIONS
  // A victim way always lies in the requester's partition, because an install
  // with no allowed way is skipped.
  wayvec_t allowed_q;
  logic    vic_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allowed_q <= '0;
      vic_req_q <= 1'b0;
    end else begin
      allowed_q <= allowed_l4;
      vic_req_q <= vic_req_l4;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) vic_req_q |-> allowed_q[vic_way_l5])
  else $error("cache victim way %0d outside the partition's ways %04h", vic_way_l5, allowed_q);

endmodule
