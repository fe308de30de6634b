// Bound checker of the home slice.
module lse_hn_chk
  import lse_pkg::*;
  import lse_hn_pkg::*;
#(
    parameter int unsigned Entries = 64,
    parameter node_id_t NodeId = '0,
    parameter int unsigned InDepth = 4,
    parameter int unsigned VbEntries = lse_hn_pkg::VbEntries,
    localparam int unsigned CountWidth = EntryWidth + 1,
    localparam int unsigned TailCountWidth = $clog2(InDepth)
) (
    input logic clk,
    input logic rst_n,
    input logic noc_ready,
    input logic hn_ready,

    input logic       [  Entries-1:0] entry_valid,
    input logic       [  Entries-1:0] entry_sleep,
    input logic       [  Entries-1:0] entry_blocked,
    input logic       [  Entries-1:0] entry_block_vb,
    input logic       [  Entries-1:0] entry_block_resv,
    input entry_t     [  Entries-1:0] entry_block_idx,
    input line_addr_t [  Entries-1:0] entry_line,
    input logic       [  Entries-1:0] victim_valid,
    input line_addr_t [  Entries-1:0] victim_line,
    input logic       [  Entries-1:0] unique_pending,
    input logic       [VbEntries-1:0] vb_valid,
    input line_addr_t [VbEntries-1:0] vb_line,
    input logic                       vb_alloc,
    input vb_t                        vb_alloc_idx,

    input logic [QosClasses-1:0][CountWidth-1:0] class_used,
    input logic [QosClasses-1:0][CountWidth-1:0] class_granted,
    input logic [CountWidth-1:0]                 free_count,

    input logic       vres_valid,
    input entry_t     vres_entry,
    input logic       vres_busy,
    input logic       vres_none,
    input line_addr_t vres_line,

    input logic                      req_tail_push,
    input logic [TailCountWidth-1:0] req_tail_count,
    input logic                      dat_tail_push,
    input logic [TailCountWidth-1:0] dat_tail_count,

    input logic    vic_pass,
    input logic    vic_install,  // the decision installs into a victim way
    input logic    vic_dirty_ok,
    input wayvec_t vic_dirty,
    input way_t    vic_way_now,
    input logic    vic_read,
    input way_t    vic_read_way,

    input rsp_chan_t hn_xp_rsp,
    input dat_chan_t hn_xp_dat,
    input logic      hn_xp_req_crd,
    input logic      hn_xp_rsp_crd,
    input logic      hn_xp_dat_crd
);

  // ONE TRANSACTION PER LINE
  logic dup_active;

  always_comb begin
    dup_active = 1'b0;
    for (int a = 0; a < Entries; a++) begin
      for (int b = a + 1; b < Entries; b++) begin
        if (entry_valid[a] && entry_valid[b] && !entry_sleep[a] && !entry_sleep[b] &&
            !entry_blocked[a] && !entry_blocked[b] && entry_line[a] == entry_line[b])
          dup_active = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !dup_active)
  else $error("two active transactions on one line");

  // VICTIM BUFFER ROOM
  assert property (@(posedge clk) disable iff (!rst_n) vb_alloc |-> !vb_valid[vb_alloc_idx])
  else $error("victim buffer entry %0d allocated while in use", vb_alloc_idx);

  // TRACKER COUNTS
  logic [CountWidth+1:0] used_total;
  logic [CountWidth+1:0] granted_total;
  logic [CountWidth+1:0] valid_total;

  always_comb begin
    used_total    = '0;
    granted_total = '0;
    valid_total   = '0;
    for (int c = 0; c < QosClasses; c++) begin
      used_total += (CountWidth + 2)'(class_used[c]);
      granted_total += (CountWidth + 2)'(class_granted[c]);
    end
    // the maintenance entry counts in no class
    for (int e = 0; e < Entries - 1; e++) valid_total += (CountWidth + 2)'(entry_valid[e]);
  end

  assert property (@(posedge clk) disable iff (!rst_n) used_total == valid_total)
  else $error("class counts %0d do not match %0d valid entries", used_total, valid_total);

  assert property (@(posedge clk) disable iff (!rst_n)
      valid_total + (CountWidth + 2)'(free_count) == (CountWidth + 2)'(Entries - 1))
  else $error("free count does not match the valid entries");

  assert property (@(posedge clk) disable iff (!rst_n) granted_total <= (CountWidth + 2)'(free_count))
  else $error("%0d grants outstanding with %0d free entries", granted_total, free_count);

  // UNIQUE GRANTS
  logic   uniq_dat;
  logic   uniq_rsp;
  entry_t uniq_dat_entry;
  entry_t uniq_rsp_entry;

  assign uniq_dat = hn_xp_dat.valid && hn_xp_dat.flit.opcode == DAT_COMP_DATA &&
      hn_xp_dat.flit.src_id == NodeId && hn_xp_dat.flit.resp inside {RESP_UC, RESP_UC_PD};
  assign uniq_rsp = hn_xp_rsp.valid && hn_xp_rsp.flit.opcode == RSP_COMP &&
      hn_xp_rsp.flit.resp == RESP_UC;
  assign uniq_dat_entry = entry_t'(hn_xp_dat.flit.dbid);
  assign uniq_rsp_entry = entry_t'(hn_xp_rsp.flit.dbid);

  assert property (@(posedge clk) disable iff (!rst_n) uniq_dat |-> !unique_pending[uniq_dat_entry])
  else $error("unique CompData while an invalidating snoop is outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) uniq_rsp |-> !unique_pending[uniq_rsp_entry])
  else $error("unique Comp while an invalidating snoop is outstanding");

  // VICTIMS
  // A claim finds no request of its line but those asleep and those blocked
  // on the claiming entry's reservation, and while it is held no request of
  // the line is active.
  logic victim_busy;
  logic victim_active;

  always_comb begin
    victim_busy = 1'b0;
    for (int e = 0; e < Entries; e++)
    if (entry_valid[e] && entry_line[e] == vres_line && !entry_sleep[e] &&
        !(entry_blocked[e] && !entry_block_vb[e] && entry_block_resv[e] &&
          entry_block_idx[e] == vres_entry))
      victim_busy = 1'b1;
    for (int v = 0; v < VbEntries; v++)
    if (vb_valid[v] && vb_line[v] == vres_line) victim_busy = 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (vres_valid && !vres_busy && !vres_none) |-> !victim_busy)
  else $error("victim claimed while its line is busy");

  always_comb begin
    victim_active = 1'b0;
    for (int c = 0; c < Entries; c++) begin
      for (int e = 0; e < Entries; e++) begin
        if (victim_valid[c] && entry_valid[e] && !entry_sleep[e] && !entry_blocked[e] &&
            entry_line[e] == victim_line[c])
          victim_active = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !victim_active)
  else $error("request active on a claimed victim line");

  // The data array reads a dirty victim before the decision, from the choice
  // made a cycle earlier, which must be the way the install then evicts.
  logic vic_evict;

  assign vic_evict = vic_pass && vic_install && vic_dirty_ok && vic_dirty[vic_way_now];

  assert property (@(posedge clk) disable iff (!rst_n)
      vic_evict |-> vic_read && vic_read_way == vic_way_now)
  else $error("dirty victim way %0d evicted, way %0d read", vic_way_now, vic_read_way);

  // INGRESS QUEUES
  // Credits cover the head and the places behind it, so a flit that the head
  // does not take always finds room. The queue does not read its ready.
  assert property (@(posedge clk) disable iff (!rst_n)
      req_tail_push |-> req_tail_count < TailCountWidth'(InDepth - 1))
  else $error("REQ flit arrived with every queue place taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      dat_tail_push |-> dat_tail_count < TailCountWidth'(InDepth - 1))
  else $error("DAT flit arrived with every queue place taken");

  // READY AND CREDITS
  assert property (@(posedge clk) disable iff (!rst_n) hn_ready |=> hn_ready)
  else $error("hn_ready fell");

  assert property (@(posedge clk) disable iff (!rst_n)
      (hn_xp_req_crd || hn_xp_rsp_crd || hn_xp_dat_crd) |-> (hn_ready && noc_ready))
  else $error("credit granted before the slice is ready");

endmodule
