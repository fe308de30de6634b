// Point of serialization: line and victim CAM with per-line wait chains.
module lse_hn_cam
  import lse_pkg::*;
  import lse_hn_pkg::*;
#(
    parameter int unsigned Entries   = 64,
    parameter int unsigned VbEntries = lse_hn_pkg::VbEntries,
    parameter int unsigned SfSets    = lse_pkg::SfSets,
    localparam int unsigned SetWidth = $clog2(SfSets),
    localparam int unsigned TurnWidth = (SetWidth < 4) ? SetWidth : 4
) (
    input logic clk,
    input logic rst_n,

    input logic   [Entries-1:0] entry_valid,
    input logic   [Entries-1:0] entry_sleep,
    input logic   [Entries-1:0] entry_blocked,
    input logic   [Entries-1:0] entry_block_vb,
    input logic   [Entries-1:0] entry_block_resv,
    input entry_t [Entries-1:0] entry_block_idx,

    // allocation compare
    input  logic       alloc_valid,
    input  logic       alloc_maint,     // the maintenance entry allocates
    input  entry_t     alloc_entry,
    input  line_addr_t alloc_line,
    output logic       alloc_sleep,       // behind the tail of its line
    output logic       alloc_block,       // on a victim or a victim buffer entry
    output logic       alloc_block_vb,
    output logic       alloc_block_resv,  // on a reservation, not a claim
    output entry_t     alloc_block_idx,

    // victim check from the pipeline
    input  line_addr_t vchk_line,
    input  entry_t     vchk_entry,
    output logic       vchk_busy,

    // claim and release of an entry's victim line
    input logic                     claim_valid,
    input entry_t                   claim_entry,
    input line_addr_t               claim_line,
    input logic                     release_valid,
    input entry_t                   release_entry,
    input logic       [Entries-1:0] release_hot,    // release_entry, one-hot
    input logic                     release_to_vb,  // the victim's data went to this entry
    input vb_t                      release_vb,

    // reservation of a victim line found busy
    input  logic                     reserve_valid,
    input  entry_t                   reserve_entry,
    input  line_addr_t               reserve_line,
    input  way_t                     reserve_way,
    input  logic       [Entries-1:0] result_hot,       // entry of the claim or reservation, one-hot
    input  logic                     unreserve_valid,  // a decision that checks no victim
    input  entry_t                   unreserve_entry,
    input  logic       [Entries-1:0] entry_waiting,    // victims found busy since its last claim
    output logic       [Entries-1:0] reserve_end,      // ended without a claim of its line
    output logic                     defer_valid,      // checking entry waits for defer_entry
    output entry_t                   defer_entry,

    // victim buffer lines
    input logic       [VbEntries-1:0] vb_valid,
    input line_addr_t [VbEntries-1:0] vb_line,
    input logic       [VbEntries-1:0] vb_free,

    // retirement and the wake of the next request on the line
    input  logic   [Entries-1:0] retire_hot,
    output logic                 wake_valid,
    output entry_t               wake_entry,

    output line_addr_t [Entries-1:0] entry_line,
    output logic       [Entries-1:0] victim_valid,
    output line_addr_t [Entries-1:0] victim_line
);

  // STORAGE
  line_addr_t [Entries-1:0] line_q;
  logic       [Entries-1:0] tail_q;
  logic       [Entries-1:0] next_valid_q;
  entry_t     [Entries-1:0] next_q;
  logic       [Entries-1:0] victim_valid_q;
  logic       [Entries-1:0] reserve_q;
  way_t       [Entries-1:0] reserve_way_q;
  line_addr_t [Entries-1:0] victim_line_q;  // claimed or reserved line
  logic                     taken_q;

  assign entry_line   = line_q;
  assign victim_valid = victim_valid_q;
  assign victim_line  = victim_line_q;

  // RESERVATION END
  // A reservation ends when its entry claims another line, decides without a
  // victim check or retires. When the entry finds another line in the
  // reserved way, which the line left without a claim, the reservation ends
  // for the requests blocked on it and moves to the new line. Requests
  // blocked on it then take their turn. The maintenance entry takes only a
  // rebuild-pending line, which is never a victim, so its allocation ends a
  // reservation of that line instead of waiting on it.
  //
  // The checked line and way are compared with the entry's reserved ones at
  // L+6 and registered, because selecting them at L+7 led the longest paths of
  // the cycle. They cannot change in between, since only a result of the same
  // entry writes them and the issue hazard keeps two passes of one set six
  // cycles apart.
  logic               check_line_moved_q;  // the checked line is not the reserved one
  way_t               check_way_q;         // the checked entry's reserved way
  logic               result_reserved;
  logic               result_moved;
  logic               reserve_moved;
  logic [Entries-1:0] reserve_left;        // ended by its own entry

  assign result_reserved = (reserve_q & result_hot) != '0;
  assign result_moved = check_line_moved_q && check_way_q == reserve_way;
  assign reserve_moved = reserve_valid && result_reserved && result_moved;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      reserve_left[e] = reserve_q[e] &&
          ((unreserve_valid && unreserve_entry == entry_t'(e)) || retire_hot[e] ||
           (result_hot[e] && claim_valid && check_line_moved_q) ||
           (result_hot[e] && reserve_valid && result_moved));
      reserve_end[e] = reserve_left[e] ||
          (reserve_q[e] && alloc_valid && alloc_maint && alloc_line == victim_line_q[e]);
    end
  end

  // ALLOCATION COMPARE
  // The results are used only with an allocation, so they leave out
  // alloc_valid, which settles late behind the admission. The reservation hit
  // therefore takes the maintenance entry's end of a reservation from
  // alloc_maint rather than from reserve_end.
  logic   [Entries-1:0] tail_hit;
  logic   [Entries-1:0] victim_hit;
  logic   [Entries-1:0] reserve_hit;
  logic   [VbEntries-1:0] vb_hit;
  logic   tail_any;
  logic   claim_hit;
  logic   victim_any;
  entry_t victim_idx;
  logic   reserve_any;
  entry_t reserve_idx;
  logic   vb_any;
  vb_t    vb_idx;

  always_comb begin
    tail_any    = 1'b0;
    victim_any  = 1'b0;
    victim_idx  = '0;
    reserve_any = 1'b0;
    reserve_idx = '0;
    vb_any      = 1'b0;
    vb_idx      = '0;
    for (int e = 0; e < Entries; e++) begin
      tail_hit[e]    = entry_valid[e] && tail_q[e] && line_q[e] == alloc_line;
      victim_hit[e]  = victim_valid_q[e] && victim_line_q[e] == alloc_line;
      reserve_hit[e] = reserve_q[e] && !reserve_left[e] && victim_line_q[e] == alloc_line;
      if (tail_hit[e]) tail_any = 1'b1;
      if (victim_hit[e] && !(release_valid && release_entry == entry_t'(e) && !release_to_vb)) begin
        victim_any = 1'b1;
        victim_idx |= entry_t'(e);
      end
      if (reserve_hit[e] && !alloc_maint) begin
        reserve_any = 1'b1;
        reserve_idx |= entry_t'(e);
      end
    end
    // A victim check still in the pipeline does not block, because the
    // allocation makes that check find the line busy and the claim never comes.
    claim_hit = claim_valid && claim_line == alloc_line;
    if (claim_hit) begin
      victim_any = 1'b1;
      victim_idx = claim_entry;
    end
    for (int v = 0; v < VbEntries; v++) begin
      vb_hit[v] = vb_valid[v] && vb_line[v] == alloc_line && !vb_free[v];
      if (vb_hit[v]) begin
        vb_any = 1'b1;
        vb_idx |= vb_t'(v);
      end
    end
  end

  // A victim released into the victim buffer in this cycle hands its waiters on.
  // A line has one tail and one holder at most, so the one-hot vectors are
  // matched without encoding them.
  logic victim_renamed;
  assign victim_renamed = release_to_vb &&
      (claim_hit ? (release_hot & result_hot) != '0 : (release_hot & victim_hit) != '0);

  assign alloc_sleep = tail_any && (retire_hot & tail_hit) == '0;
  // A claim made in this cycle comes before the reservation it replaces.
  assign alloc_block = !alloc_sleep && (vb_any || victim_any || reserve_any);
  assign alloc_block_vb = vb_any || victim_renamed;
  assign alloc_block_resv = !vb_any && !victim_any && reserve_any;
  assign alloc_block_idx = vb_any ? entry_t'(vb_idx) : victim_renamed ? entry_t'(release_vb) :
      victim_any ? victim_idx : reserve_idx;

  // VICTIM CHECK
  // Requests blocked on the checking entry's own reservation, and those
  // asleep behind any request, have made no pass yet. Counting them would keep
  // the reserving entry from its claim for good. Every other request of the
  // line counts, because one blocked elsewhere starts a cycle after its
  // release, and a line reserved by another entry is that entry's to claim.
  logic [Entries-1:0] waits_on_checker;
  logic               vchk_taken;
  logic [Entries-1:0] vchk_held;
  logic               alloc_on_checker;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      waits_on_checker[e] = entry_sleep[e] || (entry_blocked[e] && !entry_block_vb[e] &&
          entry_block_resv[e] && entry_block_idx[e] == vchk_entry && reserve_q[vchk_entry]);
    end
    // A line has one reservation at most, so the checker's own hit stands for
    // a block on its reservation, and the block index, which settles last, is
    // left out.
    alloc_on_checker = alloc_sleep ||
        (!vb_any && !victim_any && !alloc_maint && reserve_hit[vchk_entry]);
  end

  always_comb begin
    vchk_busy  = 1'b0;
    vchk_taken = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      if (entry_valid[e] && !waits_on_checker[e] && line_q[e] == vchk_line) vchk_busy = 1'b1;
      if (victim_valid_q[e] && victim_line_q[e] == vchk_line) vchk_busy = 1'b1;
      if (reserve_q[e] && entry_t'(e) != vchk_entry && victim_line_q[e] == vchk_line)
        vchk_busy = 1'b1;
      if ((victim_valid_q[e] || reserve_q[e]) && victim_line_q[e] == vchk_line) vchk_taken = 1'b1;
      vchk_held[e] = reserve_q[e] && entry_t'(e) != vchk_entry &&
          victim_line_q[e][SetWidth-1:0] == vchk_line[SetWidth-1:0];
    end
    for (int v = 0; v < VbEntries; v++) begin
      if (vb_valid[v] && vb_line[v] == vchk_line) vchk_busy = 1'b1;
    end
    if (alloc_valid && alloc_line == vchk_line && !alloc_on_checker) vchk_busy = 1'b1;
  end

  // RESERVATION TURN
  // Entries of one filter set that wait for a victim take reservations in
  // turn, from the entry after the last one to reserve in a set with the same
  // low four bits. Left to the first check that finds a line busy, one entry
  // lost every race for 20,000 cycles in the reduced slices, and so it did
  // with one turn for all sets. The turn is found at L+6 and registered.
  logic   [         Entries-1:0] turn_set;
  logic   [         Entries-1:0] turn_after;
  logic   [         Entries-1:0] turn_below;  // entries below the checker
  logic                          turn_pick;
  entry_t [(1 << TurnWidth)-1:0] last_reserve_q;
  entry_t                        turn_last;
  logic                          turn_q;

  function automatic logic [Entries-1:0] lowest_bit(logic [Entries-1:0] bits);
    logic [Entries-1:0] prefix = bits;
    for (int unsigned step = 1; step < Entries; step *= 2) prefix |= prefix << step;
    return bits & ~(prefix << 1);
  endfunction

  assign turn_last = last_reserve_q[vchk_line[TurnWidth-1:0]];

  // The checker has the turn when it is the lowest entry after the last one to
  // reserve, or the lowest of the set when no entry comes after it. Entries
  // below the checker are masked rather than the lowest entry found and then
  // selected, which led the paths into turn_q.
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      turn_set[e] = ((entry_waiting[e] && !reserve_q[e]) || entry_t'(e) == vchk_entry) &&
          line_q[e][SetWidth-1:0] == vchk_line[SetWidth-1:0];
      turn_after[e] = turn_set[e] && entry_t'(e) > turn_last;
      turn_below[e] = entry_t'(e) < vchk_entry;
    end
    if (turn_after != '0) turn_pick = turn_after[vchk_entry] && (turn_after & turn_below) == '0;
    else turn_pick = turn_set[vchk_entry] && (turn_set & turn_below) == '0;
  end

  // An entry whose victim is busy reserves the line in its turn, so that new
  // requests to it wait while the ones already there finish, and its next
  // check of the line succeeds. It keeps its reservation when the way changes
  // lines and takes the new line out of turn, because the line that left was
  // its turn. A line already claimed or reserved is not reserved again, and
  // a turn does not take a way that another entry holds.
  logic [Entries-1:0] held_q;  // reservations of other entries in the checked set
  logic               reserve_take;
  logic               way_held;

  always_comb begin
    way_held = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      if (held_q[e] && reserve_q[e] && reserve_way_q[e] == reserve_way) way_held = 1'b1;
    end
  end

  assign reserve_take = reserve_valid && !taken_q &&
      (reserve_moved || (turn_q && !result_reserved && !way_held));

  // DEFERRAL
  // An entry that waits for a victim in a set where another entry holds a
  // reservation stops replaying until that reservation ends or its victim is
  // released. Left to replay, the waiting entries of a set took the ways the
  // holder's lines freed, and one request waited over 20,000 cycles in the
  // reduced slices.
  logic [Entries-1:0] held_live;
  logic [Entries-1:0] held_first;

  assign held_live  = held_q & reserve_q;
  assign held_first = lowest_bit(held_live);

  always_comb begin
    defer_entry = '0;
    for (int e = 0; e < Entries; e++) if (held_first[e]) defer_entry = defer_entry | entry_t'(e);
  end

  assign defer_valid = held_live != '0 && !result_reserved && !reserve_take;

  // WAKE
  always_comb begin
    wake_valid = (retire_hot & next_valid_q) != '0;
    wake_entry = '0;
    for (int e = 0; e < Entries; e++) if (retire_hot[e]) wake_entry = wake_entry | next_q[e];
  end

  // UPDATES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q         <= '0;
      next_valid_q   <= '0;
      next_q         <= '0;
      victim_valid_q <= '0;
      reserve_q      <= '0;
      taken_q        <= 1'b0;
      held_q         <= '0;
      turn_q         <= 1'b0;
      last_reserve_q <= '0;
    end else begin
      taken_q <= vchk_taken;
      turn_q  <= turn_pick;
      held_q  <= vchk_held;
      if (reserve_take && !reserve_moved)
        last_reserve_q[reserve_line[TurnWidth-1:0]] <= reserve_entry;
      tail_q       <= tail_q & ~retire_hot;
      next_valid_q <= next_valid_q & ~retire_hot;
      if (alloc_valid) begin
        tail_q[alloc_entry]       <= 1'b1;
        next_valid_q[alloc_entry] <= 1'b0;
        for (int e = 0; e < Entries; e++) begin
          if (alloc_sleep && tail_hit[e]) begin
            tail_q[e]       <= 1'b0;
            next_valid_q[e] <= 1'b1;
            next_q[e]       <= alloc_entry;
          end
        end
      end
      if (release_valid) victim_valid_q[release_entry] <= 1'b0;
      if (claim_valid) victim_valid_q[claim_entry] <= 1'b1;
      reserve_q <= reserve_q & ~reserve_end;
      if (claim_valid) reserve_q[claim_entry] <= 1'b0;
      if (reserve_take) reserve_q[reserve_entry] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    check_line_moved_q <= victim_line_q[vchk_entry] != vchk_line;
    check_way_q        <= reserve_way_q[vchk_entry];
    if (alloc_valid) line_q[alloc_entry] <= alloc_line;
    if (claim_valid) victim_line_q[claim_entry] <= claim_line;
    if (reserve_take) begin
      victim_line_q[reserve_entry] <= reserve_line;
      reserve_way_q[reserve_entry] <= reserve_way;
    end
  end

endmodule
