// Pass arbiter, walker turn, issue hazard and stage registers.
module lse_hn_pipe_issue
  import lse_pkg::*;
  import lse_hn_pkg::*;
  import lse_hn_pipe_pkg::*;
#(
    parameter int unsigned Entries = 64,
    parameter int unsigned ScSets = 1024,
    parameter int unsigned SfSets = 2048,
    localparam int unsigned ScSetWidth = $clog2(ScSets),
    localparam int unsigned SfSetWidth = $clog2(SfSets),
    localparam int unsigned HazardWidth = (ScSetWidth < SfSetWidth) ? ScSetWidth : SfSetWidth
) (
    input logic clk,
    input logic rst_n,

    // entries
    input logic       [Entries-1:0] pass_req,
    input logic       [Entries-1:0] vpass_req,
    input line_addr_t [Entries-1:0] victim_line,
    input pass_kind_e [Entries-1:0] pass_kind,
    input entry_req_t [Entries-1:0] entry_req,
    input wayvec_t    [Entries-1:0] entry_sf_excl,
    input logic       [Entries-1:0] entry_vic_claimed,
    input way_t       [Entries-1:0] entry_vic_way,
    input logic       [Entries-1:0] entry_flag,
    input snoop_sum_t [Entries-1:0] entry_snoop,
    input resp_e      [Entries-1:0] entry_wb_state,
    input logic       [Entries-1:0] vpoison,
    input vb_t        [Entries-1:0] entry_vb,
    input logic       [Entries-1:0] entry_hold,

    // walker
    input  walk_req_t  walk_req,
    input  line_addr_t walk_hold_line,
    input  logic       walk_hold,
    output logic       walk_take,
    output logic       walk_held,
    output line_addr_t walk_held_line,
    output logic       walk_issued,

    // array state
    input logic             sweep_done,
    input logic       [3:0] sf_bank_busy,
    input logic       [3:0] tag_bank_busy,
    input logic             dwb_pending,
    input logic       [7:5] dread_valid_q,
    input line_addr_t [7:5] dread_line_q,
    input logic             wb_bank_next,   // a bank is written back in the next lookup cycle
    input logic       [1:0] wb_bank,

    output logic              issue_valid,
    output logic              issue_walk,
    output entry_t            issue_entry,
    output logic              issue_victim,
    output pass_t             issue_q,
    output pass_t  [Stages:1] stage_q
);

  // PASS ARBITER
  // Requests of entries come first in the vector, victim passes after them.
  localparam int unsigned Requesters = 2 * Entries;

  logic  [Requesters-1:0] arb_req;
  logic  [Requesters-1:0] arb_grant;
  logic  [Requesters-1:0] issue_grant_q;  // the requester held in issue_q, one-hot
  pass_t                  pick;
  logic                   walk_urgent_q;
  logic                   walk_block;
  logic                   hazard;
  logic                   issue_hold;
  logic  [Requesters-1:0] dropped_q;  // dropped by the hazard since they last issued

  // A pass whose bank is written back in its lookup cycle is left out of this
  // round, which would otherwise cost a held pass on about one write in four.
  // The pass in issue_q is left out by its registered grant, not by a decode
  // of its entry number.
  always_comb begin
    arb_req = {vpass_req, pass_req} & ~issue_grant_q;
    for (int e = 0; e < Entries; e++) begin
      if (wb_bank_next && entry_req[e].line[1:0] == wb_bank) arb_req[e] = 1'b0;
      if (entry_hold[e]) arb_req[e] = 1'b0;
      if (wb_bank_next && victim_line[e][1:0] == wb_bank) arb_req[Entries+e] = 1'b0;
    end
  end

  // An urgent walker pass blocks the pick after the arbiter and keeps its
  // pointer, so the walker state does not lead the arbiter's request vector.
  assign walk_block = walk_urgent_q && walk_req.valid;

  lse_arb_rr #(
      .Requesters(Requesters)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (arb_req),
      .grant  (arb_grant),
      .advance(arb_req != '0 && !walk_block && !issue_hold)
  );

  // PASS PICK
  // The grant is one-hot, so the pick is an OR of the granted pass. The OR is
  // written as a balanced tree, because a loop that ORs one requester at a
  // time was built as a chain through every requester.
  pass_t [Requesters-1:0] candidate;
  pass_t [Requesters-1:0] granted;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      candidate[e]                  = '0;
      candidate[e].valid            = 1'b1;
      candidate[e].entry            = entry_t'(e);
      candidate[e].kind             = pass_kind[e];
      candidate[e].req              = entry_req[e];
      candidate[e].sf_excl          = entry_sf_excl[e];
      candidate[e].vic_claimed      = entry_vic_claimed[e];
      candidate[e].vic_way          = entry_vic_way[e];
      candidate[e].flag             = entry_flag[e];
      candidate[e].snoop            = entry_snoop[e];
      candidate[e].wb_state         = entry_wb_state[e];
      candidate[Entries+e]          = '0;
      candidate[Entries+e].valid    = 1'b1;
      candidate[Entries+e].entry    = entry_t'(e);
      candidate[Entries+e].victim   = 1'b1;
      candidate[Entries+e].kind     = PASS_VICTIM;
      candidate[Entries+e].req      = entry_req[e];
      candidate[Entries+e].req.line = victim_line[e];
      candidate[Entries+e].flag     = vpoison[e];
      candidate[Entries+e].vb       = entry_vb[e];
    end
  end

  always_comb begin
    for (int r = 0; r < Requesters; r++) granted[r] = arb_grant[r] ? candidate[r] : '0;
    for (int width = Requesters; width > 1; width = (width + 1) / 2) begin
      for (int r = 0; r < width / 2; r++) granted[r] = pass_t'(granted[2*r] | granted[2*r+1]);
      if (width % 2 == 1) granted[width/2] = granted[width-1];
    end
    pick = granted[0];
  end

  // The walker takes a cycle with no entry request. A purge also takes one
  // cycle in 16 while it waits, so it ends under load as well, and the
  // scrubber never does.
  logic [3:0] walk_wait_q;
  logic       walk_turn;

  assign walk_turn = walk_wait_q == '1 && walk_req.kind != PASS_SCRUB;
  assign walk_take = walk_req.valid &&
      ((arb_req == '0 && !issue_hold) || walk_turn || walk_urgent_q) &&
      !(wb_bank_next && walk_req.line[1:0] == wb_bank);

  // A purge or poison pass held at L takes the following slots until it
  // issues, because passes of a busy set that shares its hazard bits would
  // otherwise hold it at every turn.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_urgent_q <= 1'b0;
    else if (walk_issued || !walk_req.valid) walk_urgent_q <= 1'b0;
    else if (walk_held) walk_urgent_q <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_wait_q <= '0;
    else if (!walk_req.valid || walk_take) walk_wait_q <= '0;
    else if (walk_wait_q != '1) walk_wait_q <= walk_wait_q + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_grant_q <= '0;
    end else if (walk_take || walk_block) begin
      issue_grant_q <= '0;
    end else if (!issue_hold) begin
      issue_grant_q <= arb_grant;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= '0;
    end else if (walk_take) begin
      issue_q          <= '0;
      issue_q.valid    <= 1'b1;
      issue_q.entry    <= entry_t'(Entries - 1);
      issue_q.kind     <= walk_req.kind;
      issue_q.req.line <= walk_req.line;
      issue_q.vic_way  <= walk_req.way;
      issue_q.epoch    <= walk_req.epoch;
    end else if (walk_block) begin
      issue_q <= '0;
    end else if (!issue_hold) begin
      issue_q <= pick;
    end
  end

  // ISSUE
  // A pass waits while an older pass of its set may still write the arrays.
  logic [1:0] issue_bank;

  assign issue_bank = issue_q.req.line[1:0];

  // A data read in L+5 to L+7 may still queue a corrected line, so its set is
  // held until the queue has it, and the queue holds every pass until the
  // line is written.
  always_comb begin
    hazard = !sweep_done || sf_bank_busy[issue_bank] || tag_bank_busy[issue_bank] || dwb_pending;
    if (stage_q[2].valid && may_install(stage_q[2].kind) && stage_q[2].req.line[1:0] == issue_bank)
      hazard = 1'b1;
    // An atomic writes its result into the slot at L+8 through the copy port,
    // so the pass behind it leaves L+7 empty in that cycle.
    if (stage_q[1].valid && stage_q[1].kind == PASS_ATOMIC) hazard = 1'b1;
    for (int s = 1; s <= Stages; s++) begin
      if (stage_q[s].valid &&
          stage_q[s].req.line[HazardWidth-1:0] == issue_q.req.line[HazardWidth-1:0])
        hazard = 1'b1;
    end
    for (int s = 5; s <= 7; s++) begin
      if (dread_valid_q[s] && dread_line_q[s][HazardWidth-1:0] == issue_q.req.line[HazardWidth-1:0])
        hazard = 1'b1;
    end
    if (walk_hold && !is_walk(issue_q.kind) && issue_q.req.line == walk_hold_line) hazard = 1'b1;
  end

  // HELD PASSES
  // A pass of an entry that the hazard drops a second time keeps issue_q, and
  // the arbiter stops until it issues. Dropped each time, it could lose every
  // round to a later pick of its set that issues in the cycle the hazard
  // clears, as victim passes did to decisions replaying for want of the
  // victim buffer entries they would free. Holding at the first drop cost
  // about 6% of the passes in the throughput test.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q <= '0;
    end else if (issue_q.valid && !is_walk(issue_q.kind)) begin
      if (hazard) dropped_q <= dropped_q | issue_grant_q;
      else dropped_q <= dropped_q & ~issue_grant_q;
    end
  end

  assign issue_hold  = issue_q.valid && hazard && !is_walk(issue_q.kind) &&
      (issue_grant_q & dropped_q) != '0;
  assign issue_valid = issue_q.valid && !hazard;
  assign issue_walk = is_walk(issue_q.kind);
  assign walk_issued = issue_valid && is_walk(issue_q.kind) && issue_q.kind != PASS_SCRUB;
  assign walk_held = issue_q.valid && hazard && is_walk(issue_q.kind) && issue_q.kind != PASS_SCRUB;
  assign walk_held_line = issue_q.req.line;
  assign issue_entry = issue_q.entry;
  assign issue_victim = issue_q.victim;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q[1]       <= issue_q;
      stage_q[1].valid <= issue_valid;
      for (int s = 2; s <= Stages; s++) stage_q[s] <= stage_q[s-1];
    end
  end

endmodule
