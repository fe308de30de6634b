// Snoop engine of the home slice.
module lse_hn_snoop
  import lse_pkg::*;
  import lse_hn_pkg::*;
#(
    parameter node_id_t NodeId = '0,
    parameter int unsigned Entries = 64,
    parameter int unsigned Clusters = 16,
    parameter logic [15:0][6:0] ClusterIds = '0
) (
    input logic clk,
    input logic rst_n,

    input action_t                  act,
    input entry_req_t [Entries-1:0] entry_req,
    input line_addr_t [Entries-1:0] victim_line,

    // responses, decoded at ingress
    input logic   rsp_valid,
    input entry_t rsp_entry,
    input logic   rsp_victim,
    input cidx_t  rsp_cluster,
    input logic   rsp_fwded,
    input resp_e  rsp_resp,
    input logic   dat_valid,
    input entry_t dat_entry,
    input logic   dat_victim,
    input cidx_t  dat_cluster,
    input logic   dat_fwded,
    input resp_e  dat_resp,
    input logic   dat_beat,

    // SNP egress
    output logic      snp_valid,
    output snp_flit_t snp_flit,
    input  logic      snp_ready,

    output logic       [Entries-1:0] snp_done,
    output logic       [Entries-1:0] vsnp_done,
    output logic       [Entries-1:0] vsnp_dirty,
    input  logic                     vrelease_valid,
    input  entry_t                   vrelease_entry,
    output logic       [Entries-1:0] busy,
    output snoop_sum_t [Entries-1:0] summary,
    output logic       [Entries-1:0] unique_pending   // an invalidating snoop awaits its answer
);

  localparam cvec_t ClusterMask = cvec_t'((32'd1 << Clusters) - 32'd1);

  // STATE
  logic       [Entries-1:0]      active_q;
  cvec_t      [Entries-1:0]      todo_q;
  cvec_t      [Entries-1:0]      wait_q;
  snp_op_e    [Entries-1:0]      op_q;
  logic       [Entries-1:0]      fwd_after_q;
  cidx_t      [Entries-1:0]      fwd_owner_q;
  snoop_sum_t [Entries-1:0]      sum_q;
  logic       [Entries-1:0][1:0] beats_q;
  logic       [Entries-1:0]      vactive_q;
  cvec_t      [Entries-1:0]      vtodo_q;
  cvec_t      [Entries-1:0]      vwait_q;
  logic       [Entries-1:0]      vdirty_q;
  logic       [Entries-1:0][1:0] vbeats_q;
  logic       [Entries-1:0]      stash_q;
  snp_op_e    [Entries-1:0]      stash_op_q;

  assign summary = sum_q;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      snp_done[e] = active_q[e] && todo_q[e] == '0 && wait_q[e] == '0 && !fwd_after_q[e];
      vsnp_done[e] = vactive_q[e] && vtodo_q[e] == '0 && vwait_q[e] == '0;
      busy[e] = active_q[e] || vactive_q[e];
      unique_pending[e] = active_q[e] && wait_q[e] != '0 &&
          (op_q[e] == SNP_UNIQUE || op_q[e] == SNP_UNIQUE_FWD || op_q[e] == SNP_CLEAN_INVALID ||
           op_q[e] == SNP_MAKE_INVALID);
    end
  end
  assign vsnp_dirty = vdirty_q;

  // ISSUE
  // The arbiter picks an entry a cycle ahead, together with a copy of its
  // pending vector, and the next stage takes the lowest pending cluster.
  logic   [Entries-1:0] has_todo;
  logic   [Entries-1:0] arb_grant;
  logic                 sel_valid_q;
  entry_t               sel_entry_q;
  logic   [Entries-1:0] sel_grant_q;
  logic                 sel_victim_q;
  cvec_t                sel_vec_q;
  logic                 sel_load;
  cvec_t                pick_vec;
  entry_t               pick_entry;
  logic                 pick_victim;
  logic                 pick_again;
  logic                 sel_found;
  cvec_t                sel_lowest;
  cidx_t                sel_cluster;
  logic                 send;

  // Pending flags are registered to keep the vector reduction off the
  // arbiter path. An entry whose last snoop just left may then be picked once
  // more and is passed over when its vector is found empty.
  logic   [Entries-1:0] vhas_todo;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      has_todo  <= '0;
      vhas_todo <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        has_todo[e]  <= todo_q[e] != '0 || vtodo_q[e] != '0;
        vhas_todo[e] <= vtodo_q[e] != '0;
      end
    end
  end

  lse_arb_rr #(
      .Requesters(Entries)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (has_todo),
      .grant  (arb_grant),
      .advance(sel_load && has_todo != '0)
  );

  // The grant is one-hot, so the pick is an OR over the granted entry, which
  // keeps a priority chain out of the selection. The copy is taken from the
  // vectors as they stand before this cycle's send, so when the arbiter picks
  // the entry being sent once more, the cluster just served is dropped from
  // the copy to avoid a second snoop.
  always_comb begin
    pick_vec    = '0;
    pick_entry  = '0;
    pick_victim = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      if (arb_grant[e]) begin
        pick_vec    = pick_vec | (vhas_todo[e] ? vtodo_q[e] : todo_q[e]);
        pick_entry  = pick_entry | entry_t'(e);
        pick_victim = pick_victim | vhas_todo[e];
      end
    end
    pick_again = send && (arb_grant & sel_grant_q) != '0 && pick_victim == sel_victim_q;
    if (pick_again) pick_vec = pick_vec & ~sel_lowest;
  end

  // LOWEST PENDING CLUSTER
  assign sel_lowest = sel_vec_q & (~sel_vec_q + cvec_t'(1));
  assign sel_found  = sel_vec_q != '0;

  always_comb begin
    sel_cluster = '0;
    for (int c = 0; c < Clusters; c++) begin
      if (sel_lowest[c]) sel_cluster = sel_cluster | cidx_t'(c);
    end
  end

  // The stash target of an entry gets the stash snoop in place of the plain one.
  logic sel_stash;

  assign sel_stash = stash_q[sel_entry_q] && entry_req[sel_entry_q].stash_cluster == sel_cluster;

  assign send      = sel_valid_q && sel_found && (!snp_valid || snp_ready);
  assign sel_load  = !sel_valid_q || !sel_found || send;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_q  <= 1'b0;
      sel_entry_q  <= '0;
      sel_grant_q  <= '0;
      sel_victim_q <= 1'b0;
      sel_vec_q    <= '0;
    end else if (sel_load) begin
      sel_valid_q  <= has_todo != '0;
      sel_entry_q  <= pick_entry;
      sel_grant_q  <= arb_grant;
      sel_victim_q <= pick_victim;
      sel_vec_q    <= pick_vec & ClusterMask;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_valid <= 1'b0;
      snp_flit  <= '0;
    end else if (!snp_valid || snp_ready) begin
      snp_valid <= send;
      if (send) begin
        snp_flit <= '0;
        snp_flit.qos <= entry_req[sel_entry_q].qos;
        snp_flit.tgt_id <= ClusterIds[sel_cluster];
        snp_flit.src_id <= NodeId;
        snp_flit.txn_id <= txn_id_t'({sel_victim_q, sel_entry_q});
        snp_flit.fwd_nid <= entry_req[sel_entry_q].src_id;
        snp_flit.fwd_txn_id <= entry_req[sel_entry_q].txn_id;
        snp_flit.opcode <= sel_victim_q ? SNP_CLEAN_INVALID : sel_stash ? stash_op_q[sel_entry_q] :
            op_q[sel_entry_q];
        snp_flit.addr <= {
          sel_victim_q ? victim_line[sel_entry_q] : entry_req[sel_entry_q].line, LineOffsetWidth'(0)
        };
      end
    end
  end

  // RESPONSES
  // Snoop data is counted a cycle after it leaves the DAT queue, because the
  // queue's pop waits on the data unit's slot and comes late in the cycle.
  // The wait flag stays up meanwhile, so the entry completes a cycle later.
  logic   dat_valid_q;
  entry_t dat_entry_q;
  logic   dat_victim_q;
  cidx_t  dat_cluster_q;
  logic   dat_fwded_q;
  resp_e  dat_resp_q;
  logic   dat_beat_q;
  cvec_t  rsp_bit;
  cvec_t  dat_bit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dat_valid_q <= 1'b0;
    else dat_valid_q <= dat_valid;
  end

  always_ff @(posedge clk) begin
    if (dat_valid) begin
      dat_entry_q   <= dat_entry;
      dat_victim_q  <= dat_victim;
      dat_cluster_q <= dat_cluster;
      dat_fwded_q   <= dat_fwded;
      dat_resp_q    <= dat_resp;
      dat_beat_q    <= dat_beat;
    end
  end

  assign rsp_bit = cvec_t'(1) << rsp_cluster;
  assign dat_bit = cvec_t'(1) << dat_cluster_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= '0;
      todo_q      <= '0;
      wait_q      <= '0;
      op_q        <= '0;
      fwd_after_q <= '0;
      fwd_owner_q <= '0;
      sum_q       <= '0;
      beats_q     <= '0;
      vactive_q   <= '0;
      vtodo_q     <= '0;
      vwait_q     <= '0;
      vdirty_q    <= '0;
      vbeats_q    <= '0;
      stash_q     <= '0;
      stash_op_q  <= '0;
    end else begin
      // issue
      if (send) begin
        if (sel_victim_q) vtodo_q[sel_entry_q][sel_cluster] <= 1'b0;
        else todo_q[sel_entry_q][sel_cluster] <= 1'b0;
      end

      // SnpResp and SnpRespFwded
      if (rsp_valid && !rsp_victim) begin
        wait_q[rsp_entry] <= wait_q[rsp_entry] & ~rsp_bit;
        if (rsp_resp[1:0] == 2'b00) sum_q[rsp_entry].invalidated[rsp_cluster] <= 1'b1;
        if (rsp_resp[1:0] == 2'b11) begin
          sum_q[rsp_entry].owner_sd     <= 1'b1;
          sum_q[rsp_entry].owner_sd_idx <= rsp_cluster;
        end
        if (rsp_fwded) sum_q[rsp_entry].fwded <= 1'b1;
      end
      if (rsp_valid && rsp_victim) vwait_q[rsp_entry] <= vwait_q[rsp_entry] & ~rsp_bit;

      // snoop data, counted on its second beat
      // Each entry checks its own beat flags, so no read of the addressed
      // entry's flags fans out to every entry.
      for (int e = 0; e < Entries; e++) begin
        if (dat_valid_q && !dat_victim_q && dat_entry_q == entry_t'(e)) begin
          beats_q[e][dat_beat_q] <= 1'b1;
          if (beats_q[e][!dat_beat_q]) begin
            beats_q[e] <= '0;
            wait_q[e]  <= wait_q[e] & ~dat_bit & ~((rsp_valid && !rsp_victim && rsp_entry == dat_entry_q) ? rsp_bit : '0);
            sum_q[e].data <= 1'b1;
            if (dat_resp_q[2]) sum_q[e].data_dirty <= 1'b1;
            if (dat_resp_q[1:0] == 2'b00) sum_q[e].invalidated[dat_cluster_q] <= 1'b1;
            if (dat_resp_q[1:0] == 2'b11) begin
              sum_q[e].owner_sd     <= 1'b1;
              sum_q[e].owner_sd_idx <= dat_cluster_q;
            end
            if (dat_fwded_q) sum_q[e].fwded <= 1'b1;
          end
        end
        if (dat_valid_q && dat_victim_q && dat_entry_q == entry_t'(e)) begin
          vbeats_q[e][dat_beat_q] <= 1'b1;
          if (vbeats_q[e][!dat_beat_q]) begin
            vbeats_q[e] <= '0;
            vwait_q[e]  <= vwait_q[e] & ~dat_bit & ~((rsp_valid && rsp_victim && rsp_entry == dat_entry_q) ? rsp_bit : '0);
            if (dat_resp_q[2]) vdirty_q[e] <= 1'b1;
          end
        end
      end

      // completion and the forward that waited for the others
      for (int e = 0; e < Entries; e++) begin
        if (active_q[e] && todo_q[e] == '0 && wait_q[e] == '0 && fwd_after_q[e]) begin
          fwd_after_q[e]            <= 1'b0;
          op_q[e]                   <= SNP_UNIQUE_FWD;
          todo_q[e][fwd_owner_q[e]] <= 1'b1;
          wait_q[e][fwd_owner_q[e]] <= 1'b1;
        end
        if (snp_done[e]) active_q[e] <= 1'b0;
      end
      if (vrelease_valid) begin
        vactive_q[vrelease_entry] <= 1'b0;
        vdirty_q[vrelease_entry]  <= 1'b0;
      end

      // new snoops from the decision
      if (act.valid && act.snoop) begin
        active_q[act.entry]    <= 1'b1;
        todo_q[act.entry]      <= act.snp_vec;
        wait_q[act.entry]      <= act.snp_vec;
        op_q[act.entry]        <= act.snp_op;
        fwd_after_q[act.entry] <= act.fwd_after;
        fwd_owner_q[act.entry] <= act.fwd_owner;
        sum_q[act.entry]       <= '0;
        beats_q[act.entry]     <= '0;
        stash_q[act.entry]     <= act.stash;
        stash_op_q[act.entry]  <= act.stash_op;
      end
      if (act.valid && act.vsnoop) begin
        vactive_q[act.entry] <= 1'b1;
        vtodo_q[act.entry]   <= act.vsnp_vec;
        vwait_q[act.entry]   <= act.vsnp_vec;
        vdirty_q[act.entry]  <= 1'b0;
        vbeats_q[act.entry]  <= '0;
      end
    end
  end

endmodule
