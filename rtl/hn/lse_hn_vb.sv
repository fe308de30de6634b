// Victim buffer of lines on their way to memory.
module lse_hn_vb
  import lse_pkg::*;
  import lse_hn_pkg::*;
#(
    parameter int unsigned Entries   = 64,
    parameter int unsigned VbEntries = lse_hn_pkg::VbEntries
) (
    input logic clk,
    input logic rst_n,

    input action_t                  act,
    input line_addr_t [Entries-1:0] victim_line,

    input logic       write_valid,   // back-invalidation returned dirty data
    input vb_t        write_idx,
    input logic       evict_valid,   // dirty cache victim, its data lands in the slot at L+7
    input line_addr_t evict_line,
    input logic       alloc_next,    // a pass at L+4 takes an entry in the next cycle
    input logic       cancel_valid,  // no dirty data came back
    input vb_t        cancel_idx,

    input logic [VbEntries-1:0] slot_busy,  // memory request or write data pending

    output logic                       avail,
    output vb_t                        alloc_idx,
    output logic       [VbEntries-1:0] valid,
    output line_addr_t [VbEntries-1:0] line,
    output logic       [VbEntries-1:0] free,

    // memory write of an entry, one a cycle
    output logic mem_write_valid,
    output vb_t  mem_write_idx
);

  logic       [VbEntries-1:0] valid_q;
  logic       [VbEntries-1:0] writing_q;
  logic       [VbEntries-1:0] started_q;
  logic       [VbEntries-1:0] start_wait_q;  // write not yet handed to the memory requests
  line_addr_t [VbEntries-1:0] line_q;
  logic                       alloc;
  logic       [          3:0] free_count;

  assign valid = valid_q;
  assign line  = line_q;
  assign alloc = (act.valid && act.vb_reserve) || evict_valid;

  // A back-invalidation's write goes at once. An eviction's write waits for a
  // cycle without one. Its request cannot reach memory before the copy into
  // the slot at L+7, because the request takes at least four cycles to leave.
  logic start_evict;
  vb_t  start_idx;

  always_comb begin
    start_evict = 1'b0;
    start_idx   = '0;
    for (int v = VbEntries - 1; v >= 0; v--) begin
      if (start_wait_q[v]) begin
        start_evict = 1'b1;
        start_idx   = vb_t'(v);
      end
    end
  end

  assign mem_write_valid = write_valid || start_evict;
  assign mem_write_idx   = write_valid ? write_idx : start_idx;

  always_comb begin
    alloc_idx  = '0;
    free_count = '0;
    for (int v = VbEntries - 1; v >= 0; v--) begin
      if (!valid_q[v]) alloc_idx = vb_t'(v);
    end
    for (int v = 0; v < VbEntries; v++) free_count += 4'(!valid_q[v]);
  end

  // AVAILABILITY
  // Registered for timing, so it is taken from this cycle's count less this
  // cycle's allocation and the one that the pass at L+4 makes next. The pass's
  // flag arrives late and only picks between two precomputed compares. Frees
  // show a cycle late.
  logic avail_q;
  logic room_one;
  logic room_two;

  assign room_one = free_count > 4'(alloc);
  assign room_two = free_count > 4'(alloc) + 4'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail_q <= 1'b0;
    end else begin
      avail_q <= alloc_next ? room_two : room_one;
    end
  end

  assign avail = avail_q;

  // The write is done once the port has taken the request and the data has left.
  always_comb begin
    for (int v = 0; v < VbEntries; v++) begin
      free[v] = (valid_q[v] && writing_q[v] && !start_wait_q[v] && started_q[v] && !slot_busy[v]) ||
                (cancel_valid && cancel_idx == vb_t'(v));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q      <= '0;
      writing_q    <= '0;
      started_q    <= '0;
      start_wait_q <= '0;
    end else begin
      for (int v = 0; v < VbEntries; v++) begin
        if (free[v]) begin
          valid_q[v]   <= 1'b0;
          writing_q[v] <= 1'b0;
          started_q[v] <= 1'b0;
        end
        if (writing_q[v] && !start_wait_q[v] && slot_busy[v]) started_q[v] <= 1'b1;
      end
      if (write_valid) writing_q[write_idx] <= 1'b1;
      if (!write_valid && start_evict) start_wait_q[start_idx] <= 1'b0;
      if (alloc) begin
        valid_q[alloc_idx]      <= 1'b1;
        writing_q[alloc_idx]    <= evict_valid;
        started_q[alloc_idx]    <= 1'b0;
        start_wait_q[alloc_idx] <= evict_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) line_q[alloc_idx] <= evict_valid ? evict_line : victim_line[act.entry];
  end

endmodule
