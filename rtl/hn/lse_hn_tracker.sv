// Request tracker: admission, entry state, wait chains and retirement.
module lse_hn_tracker
  import lse_pkg::*;
  import lse_hn_pkg::*;
#(
    parameter node_id_t NodeId = '0,
    parameter int unsigned Entries = 64,
    parameter int unsigned Clusters = 16,
    parameter logic [15:0][6:0] ClusterIds = '0,
    parameter int unsigned Requesters = 32,
    parameter int unsigned VbEntries = lse_hn_pkg::VbEntries,
    parameter int unsigned SfSets = lse_pkg::SfSets,
    localparam int unsigned CountWidth = EntryWidth + 1
) (
    input logic clk,
    input logic rst_n,

    input logic [QosClasses-1:0][CountWidth-1:0] cfg_class_min,

    // REQ ingress
    input  logic      req_valid,
    input  req_flit_t req_flit,
    output logic      req_pop,
    output logic      req_bad_credit,

    // filter rebuild by the maintenance entry
    input  logic       maint_start,
    input  line_addr_t maint_line,
    output logic       maint_alloc,

    // passes
    output logic       [Entries-1:0] pass_req,
    output pass_kind_e [Entries-1:0] pass_kind,
    output entry_req_t [Entries-1:0] entry_req,
    output wayvec_t    [Entries-1:0] entry_sf_excl,
    output logic       [Entries-1:0] entry_vic_claimed,
    output logic       [Entries-1:0] entry_flag,
    output way_t       [Entries-1:0] entry_vic_way,
    output logic       [Entries-1:0] vpass_req,
    input  logic                     issue_valid,
    input  entry_t                   issue_entry,
    input  logic                     issue_victim,
    input  logic       [Entries-1:0] fill_done,
    input  action_t                  act,

    // victim check result, L+7
    input logic       vres_valid,
    input entry_t     vres_entry,
    input logic       vres_busy,
    input way_t       vres_way,
    input line_addr_t vres_line,
    input logic       vres_none,

    // victim check, L+6
    output logic             vchk_busy,
    input  line_addr_t       vchk_line,
    input  entry_t           vchk_entry,

    // unit events and busy flags
    input logic   [Entries-1:0] snp_done,
    input logic   [Entries-1:0] vsnp_done,
    input logic   [Entries-1:0] vsnp_dirty,
    input logic   [Entries-1:0] wrdata_done,
    input logic   [Entries-1:0] atom_ready,  // the atomic's line and operand are in
    input logic                 ack_valid,
    input entry_t               ack_entry,
    input logic   [Entries-1:0] unit_busy,

    // victim buffer
    input  logic       [VbEntries-1:0] vb_valid,
    input  line_addr_t [VbEntries-1:0] vb_line,
    input  logic       [VbEntries-1:0] vb_free,
    input  vb_t                        vb_alloc_idx,
    output logic                       vb_write_valid,
    output vb_t                        vb_write_idx,
    output logic                       vb_cancel_valid,
    output vb_t                        vb_cancel_idx,
    output vb_t        [  Entries-1:0] entry_vb,
    output logic                       vrelease_valid,
    output entry_t                     vrelease_entry,
    output line_addr_t [  Entries-1:0] victim_line,

    // entry responses towards RSP egress
    output logic      rsp_valid,
    output rsp_flit_t rsp_flit,
    input  logic      rsp_ready,

    // RetryAck and PCrdGrant
    output logic      retry_rsp_valid,
    output rsp_flit_t retry_rsp_flit,
    input  logic      retry_rsp_ready,

    // state for the checker
    output logic [Entries-1:0] entry_valid,
    output logic [QosClasses-1:0][CountWidth-1:0] class_used,
    output logic [QosClasses-1:0][CountWidth-1:0] class_granted,
    output logic [CountWidth-1:0] free_count
);

  localparam entry_t MaintEntry = entry_t'(Entries - 1);

  // ENTRY STATE
  logic       [   Entries-1:0] valid_q;
  class_t     [   Entries-1:0] class_q;
  entry_req_t [   Entries-1:0] req_q;
  logic       [   Entries-1:0] sleep_q;
  logic       [   Entries-1:0] blocked_q;
  logic       [   Entries-1:0] block_vb_q;
  logic       [   Entries-1:0] block_resv_q;
  entry_t     [   Entries-1:0] block_idx_q;
  logic       [   Entries-1:0] pass_req_q;
  pass_kind_e [   Entries-1:0] pass_kind_q;
  logic       [   Entries-1:0] in_pass_q;
  logic       [   Entries-1:0] ack_wait_q;
  logic       [   Entries-1:0] wrdata_wait_q;
  logic       [   Entries-1:0] complete_q;
  wayvec_t    [   Entries-1:0] sf_excl_q;
  logic       [   Entries-1:0] vic_claimed_q;
  way_t       [   Entries-1:0] vic_way_q;
  logic       [   Entries-1:0] vb_own_q;
  logic       [   Entries-1:0] flag_q;
  logic       [   Entries-1:0] vpass_done_q;
  logic       [   Entries-1:0] install_q;
  logic       [   Entries-1:0] vpass_req_q;
  logic       [   Entries-1:0] vpass_wait_q;
  logic       [   Entries-1:0] waiting_q;     // found its victims busy since its last claim
  logic       [   Entries-1:0] defer_q;       // waits for the reservation of block_idx_q
  vb_t        [   Entries-1:0] vb_q;
  logic       [   Entries-1:0] rsp_todo_q;
  rsp_op_e    [   Entries-1:0] rsp_op_q;
  resp_e      [   Entries-1:0] rsp_resp_q;
  resp_err_e  [   Entries-1:0] rsp_err_q;
  logic       [CountWidth-1:0] alloc_count_q;

  assign pass_req          = pass_req_q;
  assign pass_kind         = pass_kind_q;
  assign entry_req         = req_q;
  assign entry_sf_excl     = sf_excl_q;
  assign entry_vic_claimed = vic_claimed_q;
  assign entry_vic_way     = vic_way_q;
  assign entry_flag        = flag_q;
  assign vpass_req         = vpass_req_q;
  assign entry_valid       = valid_q;
  assign entry_vb          = vb_q;
  assign free_count        = CountWidth'(Entries - 1) - alloc_count_q;

  // REQUEST DECODE
  entry_req_t new_req;
  logic       new_is_pcrd;

  always_comb begin
    new_req              = '0;
    new_req.line         = req_flit.addr[PaWidth-1:LineOffsetWidth];
    new_req.opcode       = req_flit.opcode;
    new_req.src_id       = req_flit.src_id;
    new_req.txn_id       = req_flit.txn_id;
    new_req.qos          = req_flit.qos;
    new_req.exp_comp_ack = req_flit.exp_comp_ack;
    new_req.lpid         = req_flit.lpid;
    new_req.atomic_op    = req_flit.atomic_op;
    new_req.size         = req_flit.size;
    new_req.offset       = req_flit.addr[LineOffsetWidth-1:0];
    new_req.endian       = req_flit.endian;
    for (int c = 0; c < Clusters; c++) begin
      if (ClusterIds[c] == req_flit.src_id) begin
        new_req.is_cluster = 1'b1;
        new_req.cluster    = cidx_t'(c);
      end
      if (ClusterIds[c] == req_flit.stash_nid) new_req.stash_cluster = cidx_t'(c);
    end
    new_req.excl = req_flit.excl && new_req.is_cluster &&
        (req_flit.opcode == REQ_READ_SHARED || req_flit.opcode == REQ_READ_CLEAN ||
         req_flit.opcode == REQ_READ_NOT_SHARED_DIRTY || req_flit.opcode == REQ_CLEAN_UNIQUE);

    // An atomic of a size or alignment that the ALU refuses fails at once.
    unique case (req_flit.opcode)
      REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP:
      new_req.atomic_bad = req_flit.size > 3'd3 ||
          (req_flit.addr[LineOffsetWidth-1:0] & ((6'd1 << req_flit.size) - 6'd1)) != '0;
      REQ_ATOMIC_COMPARE:
      new_req.atomic_bad = req_flit.size == 3'd0 || req_flit.size > 3'd5 ||
          (req_flit.addr[LineOffsetWidth-1:0] & ((6'd1 << (req_flit.size - 3'd1)) - 6'd1)) != '0;
      default: ;
    endcase

    // A stash names another cluster of the build, or it is dropped.
    new_req.stash = 1'b0;
    for (int c = 0; c < Clusters; c++) begin
      if (req_flit.stash_nid_valid && ClusterIds[c] == req_flit.stash_nid &&
          ClusterIds[c] != req_flit.src_id)
        new_req.stash = 1'b1;
    end
  end

  assign new_is_pcrd = req_flit.opcode == REQ_PCRD_RETURN;

  // LOWEST ENTRY
  function automatic logic [Entries-1:0] lowest_entry(logic [Entries-1:0] bits);
    logic [Entries-1:0] prefix = bits;
    for (int unsigned step = 1; step < Entries; step *= 2) prefix |= prefix << step;
    return bits & ~(prefix << 1);
  endfunction

  function automatic entry_t entry_index(logic [Entries-1:0] onehot);
    entry_t index = '0;
    for (int e = 0; e < Entries; e++) if (onehot[e]) index = index | entry_t'(e);
    return index;
  endfunction

  // FREE ENTRY
  // The next free entry is chosen a cycle ahead from registered state. The
  // admission settles late, so the lowest free entry is found both with and
  // without this cycle's allocation, and the allocation only selects one.
  logic   [Entries-1:0] free_vec;
  logic   [Entries-1:0] free_vec_taken;
  logic                 free_found;
  logic                 free_found_taken;
  entry_t               free_idx;
  entry_t               free_idx_taken;
  logic                 free_found_q;
  entry_t               free_idx_q;
  logic                 alloc_fire;
  logic                 retire_fire;
  logic   [Entries-1:0] retire_hot;

  always_comb begin
    free_vec = ~valid_q;
    free_vec[MaintEntry] = 1'b0;
    free_vec = free_vec | retire_hot;
    free_vec_taken = free_vec;
    free_vec_taken[free_idx_q] = 1'b0;
  end

  assign free_found       = free_vec != '0;
  assign free_idx         = entry_index(lowest_entry(free_vec));
  assign free_found_taken = free_vec_taken != '0;
  assign free_idx_taken   = entry_index(lowest_entry(free_vec_taken));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_found_q <= 1'b0;
      free_idx_q   <= '0;
    end else begin
      free_found_q <= alloc_fire ? free_found_taken : free_found;
      free_idx_q   <= alloc_fire ? free_idx_taken : free_idx;
    end
  end

  // MAINTENANCE ENTRY
  // A rebuild takes the allocation cycle from REQ ingress, whose head waits a
  // cycle. The entry joins the CAM like a request and counts in no class.
  //
  // Admission, the allocation index and the line to compare see the rebuild
  // through maint_take, which keeps the entry's free state in a register of
  // its own. The stored request and the CAM's reservation ends load
  // maint_alloc with some 200 inputs, and its buffering sat at the head of
  // the admission and compare paths.
  logic       maint_free_q;  // valid_q[MaintEntry] is low
  logic       maint_take;
  entry_t     alloc_idx;
  entry_req_t maint_req;

  assign maint_alloc = maint_start && !valid_q[MaintEntry];
  assign maint_take  = maint_start && maint_free_q;
  assign alloc_idx   = maint_take ? MaintEntry : free_idx_q;

  always_comb begin
    maint_req        = '0;
    maint_req.line   = maint_line;
    maint_req.opcode = REQ_CLEAN_INVALID;
    maint_req.src_id = NodeId;
  end

  // ADMISSION
  logic   admit;
  logic   stall;
  class_t retire_class;

  always_comb begin
    retire_class = '0;
    for (int e = 0; e < Entries; e++) if (retire_hot[e]) retire_class = retire_class | class_q[e];
  end

  lse_hn_retry #(
      .NodeId    (NodeId),
      .Requesters(Requesters),
      .GrantLimit((Entries >= 16) ? Entries >> 3 : 1)
  ) u_retry (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_class_min (cfg_class_min),
      .trk_free_count(free_count),
      .req_valid     (req_valid && !maint_take),
      .req_flit      (req_flit),
      .req_admit     (admit),
      .req_stall     (stall),
      .req_bad_credit(req_bad_credit),
      .retire_valid  (retire_fire && !retire_hot[MaintEntry]),
      .retire_class  (retire_class),
      .rsp_valid     (retry_rsp_valid),
      .rsp_flit      (retry_rsp_flit),
      .rsp_ready     (retry_rsp_ready),
      .used_q        (class_used),
      .granted_q     (class_granted),
      .waiters       ()
  );

  // The class counts keep a free entry for every admission, and free_found_q
  // only matters after the reset.
  assign alloc_fire = req_valid && !maint_take && !new_is_pcrd && admit && free_found_q;
  assign req_pop = req_valid && !maint_take && !stall && (new_is_pcrd || !admit || free_found_q);

  // CHECK RESULT ENTRY
  // The result at L+7 is the check of L+6 one cycle on, so its entry is
  // decoded a cycle early from the checked entry.
  logic [Entries-1:0] vres_hot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) vres_hot_q <= Entries'(1);
    else for (int e = 0; e < Entries; e++) vres_hot_q[e] <= vchk_entry == entry_t'(e);
  end

  // CAM
  logic alloc_sleep;
  logic alloc_block;
  logic alloc_block_vb;
  logic alloc_block_resv;
  entry_t alloc_block_idx;
  logic wake_valid;
  entry_t wake_entry;
  logic claim_fire;
  logic release_fire;
  entry_t release_idx;
  logic [Entries-1:0] release_hot;
  vb_t release_vb;
  logic release_to_vb;
  logic [Entries-1:0] victim_valid;
  logic [Entries-1:0] reserve_end;
  logic defer_valid;
  entry_t defer_entry;

  lse_hn_cam #(
      .Entries  (Entries),
      .VbEntries(VbEntries),
      .SfSets   (SfSets)
  ) u_cam (
      .clk            (clk),
      .rst_n          (rst_n),
      .entry_valid    (valid_q),
      .entry_sleep    (sleep_q),
      .entry_blocked  (blocked_q),
      .entry_block_vb (block_vb_q),
      .entry_block_resv(block_resv_q),
      .entry_block_idx(block_idx_q),
      .alloc_valid    (alloc_fire || maint_take),
      .alloc_maint    (maint_alloc),
      .alloc_entry    (alloc_idx),
      .alloc_line     (maint_take ? maint_line : new_req.line),
      .alloc_sleep    (alloc_sleep),
      .alloc_block    (alloc_block),
      .alloc_block_vb (alloc_block_vb),
      .alloc_block_resv(alloc_block_resv),
      .alloc_block_idx(alloc_block_idx),
      .vchk_line      (vchk_line),
      .vchk_entry     (vchk_entry),
      .vchk_busy      (vchk_busy),
      .claim_valid    (claim_fire),
      .claim_entry    (vres_entry),
      .claim_line     (vres_line),
      .release_valid  (release_fire),
      .release_entry  (release_idx),
      .release_hot    (release_hot),
      .release_to_vb  (release_to_vb),
      .release_vb     (release_vb),
      .reserve_valid  (vres_valid && vres_busy && !vres_none),
      .reserve_entry  (vres_entry),
      .reserve_line   (vres_line),
      .reserve_way    (vres_way),
      .result_hot     (vres_hot_q),
      .unreserve_valid(act.valid && !act.victim_pass && !act.vchk),
      .unreserve_entry(act.entry),
      .entry_waiting  (waiting_q),
      .reserve_end    (reserve_end),
      .defer_valid    (defer_valid),
      .defer_entry    (defer_entry),
      .vb_valid       (vb_valid),
      .vb_line        (vb_line),
      .vb_free        (vb_free),
      .retire_hot     (retire_hot),
      .wake_valid     (wake_valid),
      .wake_entry     (wake_entry),
      .entry_line     (),
      .victim_valid   (victim_valid),
      .victim_line    (victim_line)
  );

  assign claim_fire = vres_valid && !vres_busy && !vres_none;

  // A check that finds no victim waits out another entry's reservation of the set.
  logic vres_wait;

  assign vres_wait = vres_valid && (vres_busy || vres_none) && defer_valid;

  // VICTIM RELEASE
  // One back-invalidation finishes per cycle at most, so the lowest is taken
  // and the others keep their done flag high until their turn. A victim that
  // returned dirty data keeps its claim until a victim pass has dropped any
  // cache copy, which memory is about to overtake.
  logic [Entries-1:0] victim_ready;
  logic [Entries-1:0] released_q;
  logic               released_to_vb_q;
  vb_t                released_vb_q;
  logic [Entries-1:0] unreserved_q;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      victim_ready[e] = vsnp_done[e] && !vpass_req_q[e] && !vpass_wait_q[e] &&
          (!vsnp_dirty[e] || vpass_done_q[e]);
    end
    release_fire = victim_ready != '0;
    release_hot  = lowest_entry(victim_ready);
    release_idx  = entry_index(release_hot);
    release_vb   = '0;
    for (int e = 0; e < Entries; e++) if (release_hot[e]) release_vb = release_vb | vb_q[e];
  end

  assign vrelease_valid  = release_fire;
  assign vrelease_entry  = release_idx;
  assign release_to_vb   = (release_hot & vb_own_q & vsnp_dirty) != '0;
  assign vb_write_valid  = release_to_vb;
  assign vb_write_idx    = release_vb;
  assign vb_cancel_valid = (release_hot & vb_own_q & ~vsnp_dirty) != '0;
  assign vb_cancel_idx   = release_vb;

  // Blocked entries follow a release one cycle later, from these registers,
  // so that the pick does not fan out to every entry in the same cycle. The
  // lookup already stops blocking new requests on a released victim.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q       <= '0;
      released_to_vb_q <= 1'b0;
      released_vb_q    <= '0;
      unreserved_q     <= '0;
    end else begin
      released_q       <= release_hot;
      released_to_vb_q <= release_to_vb;
      released_vb_q    <= release_vb;
      unreserved_q     <= reserve_end;
    end
  end

  // RETIREMENT
  logic [Entries-1:0] done;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      done[e] = valid_q[e] && !sleep_q[e] && !blocked_q[e] && !defer_q[e] && !pass_req_q[e] &&
          !in_pass_q[e] &&
          !ack_wait_q[e] && !wrdata_wait_q[e] && !rsp_todo_q[e] && !unit_busy[e] &&
          !victim_valid[e] && !vb_own_q[e] && !install_q[e] && !vpass_req_q[e] && !vpass_wait_q[e];
    end
  end

  assign retire_fire = done != '0;
  assign retire_hot  = lowest_entry(done);

  // RESPONSE EGRESS
  logic   rsp_pick_valid;
  entry_t rsp_pick;
  logic   rsp_take;

  always_comb begin
    rsp_pick_valid = 1'b0;
    rsp_pick       = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (rsp_todo_q[e]) begin
        rsp_pick_valid = 1'b1;
        rsp_pick       = entry_t'(e);
      end
    end
  end

  assign rsp_take = rsp_pick_valid && (!rsp_valid || rsp_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      rsp_flit  <= '0;
    end else if (!rsp_valid || rsp_ready) begin
      rsp_valid <= rsp_pick_valid;
      if (rsp_pick_valid) begin
        rsp_flit              <= '0;
        rsp_flit.qos          <= req_q[rsp_pick].qos;
        rsp_flit.tgt_id       <= req_q[rsp_pick].src_id;
        rsp_flit.src_id       <= NodeId;
        rsp_flit.txn_id       <= req_q[rsp_pick].txn_id;
        rsp_flit.opcode       <= rsp_op_q[rsp_pick];
        rsp_flit.resp_err     <= rsp_err_q[rsp_pick];
        rsp_flit.resp         <= rsp_resp_q[rsp_pick];
        rsp_flit.dbid         <= dbid_t'(rsp_pick);
        rsp_flit.comp_ack_req <= rsp_op_q[rsp_pick] == RSP_COMP && ack_wait_q[rsp_pick];
        rsp_flit.hdr_par      <= 1'b0;
      end
    end
  end

  // ENTRY UPDATES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q       <= '0;
      maint_free_q  <= 1'b1;
      class_q       <= '0;
      sleep_q       <= '0;
      blocked_q     <= '0;
      block_vb_q    <= '0;
      block_resv_q  <= '0;
      block_idx_q   <= '0;
      pass_req_q    <= '0;
      pass_kind_q   <= '0;
      in_pass_q     <= '0;
      ack_wait_q    <= '0;
      wrdata_wait_q <= '0;
      complete_q    <= '0;
      sf_excl_q     <= '0;
      vic_claimed_q <= '0;
      vic_way_q     <= '0;
      vb_own_q      <= '0;
      flag_q        <= '0;
      install_q     <= '0;
      vpass_req_q   <= '0;
      vpass_wait_q  <= '0;
      vpass_done_q  <= '0;
      waiting_q     <= '0;
      defer_q       <= '0;
      vb_q          <= '0;
      rsp_todo_q    <= '0;
      rsp_op_q      <= '0;
      rsp_resp_q    <= '0;
      rsp_err_q     <= '0;
      alloc_count_q <= '0;
    end else begin
      alloc_count_q <= alloc_count_q + CountWidth'(alloc_fire) -
          CountWidth'(retire_fire && !retire_hot[MaintEntry]);

      // retire and wake
      if (retire_hot[MaintEntry]) maint_free_q <= 1'b1;
      for (int e = 0; e < Entries; e++) begin
        if (retire_hot[e]) begin
          valid_q[e]       <= 1'b0;
          sf_excl_q[e]     <= '0;
          vic_claimed_q[e] <= 1'b0;
        end
      end
      if (wake_valid) begin
        sleep_q[wake_entry]     <= 1'b0;
        pass_req_q[wake_entry]  <= 1'b1;
        pass_kind_q[wake_entry] <= PASS_DECIDE;
      end

      // blocked requests follow the victim, the reservation or the victim buffer entry
      for (int e = 0; e < Entries; e++) begin
        if (valid_q[e] && blocked_q[e]) begin
          if (!block_vb_q[e] && block_resv_q[e] && unreserved_q[block_idx_q[e]]) begin
            blocked_q[e]   <= 1'b0;
            pass_req_q[e]  <= 1'b1;
            pass_kind_q[e] <= PASS_DECIDE;
          end
          if (!block_vb_q[e] && released_q[block_idx_q[e]]) begin
            if (released_to_vb_q) begin
              block_vb_q[e]  <= 1'b1;
              block_idx_q[e] <= entry_t'(released_vb_q);
            end else begin
              blocked_q[e]   <= 1'b0;
              pass_req_q[e]  <= 1'b1;
              pass_kind_q[e] <= PASS_DECIDE;
            end
          end
          if (block_vb_q[e] && vb_free[vb_t'(block_idx_q[e])]) begin
            blocked_q[e]   <= 1'b0;
            pass_req_q[e]  <= 1'b1;
            pass_kind_q[e] <= PASS_DECIDE;
          end
        end
        if (valid_q[e] && defer_q[e] &&
            (unreserved_q[block_idx_q[e]] || released_q[block_idx_q[e]])) begin
          defer_q[e]     <= 1'b0;
          pass_req_q[e]  <= 1'b1;
          pass_kind_q[e] <= PASS_DECIDE;
        end
      end

      // unit events
      for (int e = 0; e < Entries; e++) begin
        if (snp_done[e] && complete_q[e]) begin
          complete_q[e]  <= 1'b0;
          pass_req_q[e]  <= 1'b1;
          pass_kind_q[e] <= PASS_COMPLETE;
        end
        if (atom_ready[e]) begin
          pass_req_q[e]  <= 1'b1;
          pass_kind_q[e] <= PASS_ATOMIC;
        end
        if (wrdata_done[e] && wrdata_wait_q[e]) begin
          wrdata_wait_q[e] <= 1'b0;
          pass_req_q[e]    <= 1'b1;
          pass_kind_q[e]   <= PASS_WBDATA;
        end
      end
      for (int e = 0; e < Entries; e++) begin
        if (vsnp_done[e] && vsnp_dirty[e] && !vpass_req_q[e] && !vpass_wait_q[e] && !vpass_done_q[e])
          vpass_req_q[e] <= 1'b1;
        if (fill_done[e] && install_q[e]) begin
          install_q[e]   <= 1'b0;
          pass_req_q[e]  <= 1'b1;
          pass_kind_q[e] <= PASS_INSTALL;
        end
      end
      if (release_fire) begin
        vb_own_q[release_idx]     <= 1'b0;
        vpass_done_q[release_idx] <= 1'b0;
      end
      if (ack_valid) ack_wait_q[ack_entry] <= 1'b0;
      if (rsp_take) rsp_todo_q[rsp_pick] <= 1'b0;

      // passes
      if (issue_valid && issue_victim) begin
        vpass_req_q[issue_entry]  <= 1'b0;
        vpass_wait_q[issue_entry] <= 1'b1;
      end else if (issue_valid) begin
        pass_req_q[issue_entry] <= 1'b0;
        in_pass_q[issue_entry]  <= 1'b1;
      end
      if (act.valid && act.victim_pass) begin
        vpass_wait_q[act.entry] <= 1'b0;
        vpass_done_q[act.entry] <= 1'b1;
      end
      if (act.valid && !act.victim_pass && !act.vchk) waiting_q[act.entry] <= 1'b0;
      for (int e = 0; e < Entries; e++) begin
        if (vres_valid && vres_hot_q[e]) waiting_q[e] <= vres_busy || vres_none;
        if (retire_hot[e]) waiting_q[e] <= 1'b0;
      end
      if (act.valid && !act.victim_pass) begin
        if (!act.vchk) in_pass_q[act.entry] <= 1'b0;
        if (act.install) install_q[act.entry] <= 1'b1;
        if (act.replay) begin
          pass_req_q[act.entry]  <= 1'b1;
          pass_kind_q[act.entry] <= act.replay_kind;
        end
        if (act.rsp) begin
          rsp_todo_q[act.entry] <= 1'b1;
          rsp_op_q[act.entry]   <= act.rsp_op;
          rsp_resp_q[act.entry] <= act.rsp_resp;
          rsp_err_q[act.entry]  <= act.rsp_err;
        end
        if (act.wait_ack) ack_wait_q[act.entry] <= 1'b1;
        if (act.wait_wrdata) wrdata_wait_q[act.entry] <= 1'b1;
        if (act.complete) complete_q[act.entry] <= 1'b1;
        if (act.vsnoop) vic_claimed_q[act.entry] <= 1'b0;
        if (act.set_flag) flag_q[act.entry] <= 1'b1;
        if (act.vb_reserve) begin
          vb_own_q[act.entry] <= 1'b1;
          vb_q[act.entry]     <= vb_alloc_idx;
        end
      end
      for (int e = 0; e < Entries; e++) begin
        if (vres_valid && vres_hot_q[e]) begin
          in_pass_q[e]   <= 1'b0;
          pass_req_q[e]  <= !vres_wait;
          pass_kind_q[e] <= PASS_DECIDE;
          if (vres_wait) begin
            defer_q[e]     <= 1'b1;
            block_idx_q[e] <= defer_entry;
          end
          if (vres_none) begin
            sf_excl_q[e] <= '0;
          end else if (vres_busy) begin
            sf_excl_q[e][vres_way] <= 1'b1;
          end else begin
            vic_claimed_q[e] <= 1'b1;
            vic_way_q[e]     <= vres_way;
          end
        end
      end

      // allocation
      if (alloc_fire || maint_take) begin
        if (alloc_idx == MaintEntry) maint_free_q <= 1'b0;
        valid_q[alloc_idx]       <= 1'b1;
        class_q[alloc_idx]       <= class_t'(req_flit.qos[QosWidth-1-:ClassWidth]);
        sleep_q[alloc_idx]       <= alloc_sleep;
        blocked_q[alloc_idx]     <= alloc_block;
        block_vb_q[alloc_idx]    <= alloc_block_vb;
        block_resv_q[alloc_idx]  <= alloc_block_resv;
        block_idx_q[alloc_idx]   <= alloc_block_idx;
        pass_req_q[alloc_idx]    <= !alloc_sleep && !alloc_block;
        pass_kind_q[alloc_idx]   <= PASS_DECIDE;
        in_pass_q[alloc_idx]     <= 1'b0;
        ack_wait_q[alloc_idx]    <= 1'b0;
        wrdata_wait_q[alloc_idx] <= 1'b0;
        complete_q[alloc_idx]    <= 1'b0;
        sf_excl_q[alloc_idx]     <= '0;
        defer_q[alloc_idx]       <= 1'b0;
        vic_claimed_q[alloc_idx] <= 1'b0;
        vb_own_q[alloc_idx]      <= 1'b0;
        flag_q[alloc_idx]        <= 1'b0;
        install_q[alloc_idx]     <= 1'b0;
        rsp_todo_q[alloc_idx]    <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_fire || maint_take) req_q[alloc_idx] <= maint_alloc ? maint_req : new_req;
  end

endmodule
