// Tracker admission by QoS class, RetryAck and PCrdGrant queues.
module lse_hn_retry
  import lse_pkg::*;
  import lse_hn_pkg::*;
#(
    parameter node_id_t NodeId = '0,
    parameter int unsigned Requesters = 32,
    parameter int unsigned GrantLimit = 8,  // PCrdGrants outstanding per class
    localparam int unsigned CountWidth = EntryWidth + 1
) (
    input logic clk,
    input logic rst_n,

    // class minimums from the registers
    input logic [QosClasses-1:0][CountWidth-1:0] cfg_class_min,

    // free request entries, from the tracker
    input logic [CountWidth-1:0] trk_free_count,

    // request under decision
    input  logic      req_valid,
    input  req_flit_t req_flit,
    output logic      req_admit,
    output logic      req_stall,      // no room for a RetryAck this cycle
    output logic      req_bad_credit,

    // an entry of the class retired
    input logic   retire_valid,
    input class_t retire_class,

    // RetryAck and PCrdGrant towards RSP egress
    output logic      rsp_valid,
    output rsp_flit_t rsp_flit,
    input  logic      rsp_ready,

    // counters for the checker and the registers
    output logic [QosClasses-1:0][CountWidth-1:0] used_q,
    output logic [QosClasses-1:0][CountWidth-1:0] granted_q,
    output logic [QosClasses-1:0]                 waiters
);

  localparam int unsigned IdWidth = NodeIdWidth - 1;
  localparam int unsigned Ids = 1 << IdWidth;
  localparam int unsigned OwedWidth = 7;
  // One entry more than requesters, because a grant pushes its requester back
  // in the cycle it pops it, and a full FIFO refuses that write.
  localparam int unsigned QueueDepth = Requesters + 1;

  // REQUEST DECODE
  class_t req_class;
  class_t return_class;
  logic   req_is_pcrd_return;
  logic   req_needs_entry;

  // A PCrdReturn names its class by pcrd_type, every other request by qos.
  assign req_class          = class_t'(req_flit.qos[QosWidth-1-:ClassWidth]);
  assign return_class       = class_t'(req_flit.pcrd_type);
  assign req_is_pcrd_return = req_flit.opcode == REQ_PCRD_RETURN;
  assign req_needs_entry    = req_valid && !req_is_pcrd_return;

  // CLASS MARGINS, ONE CYCLE AHEAD
  // The sums are taken from the registered counters and compared with the
  // margins needed for up to two more consumed entries. The last cycle's
  // admission, grant and RetryAck are not in the counters the sums came from,
  // so the decision asks for one more free entry per such event. PCrdReturn
  // and retirement never lower a margin and are left out, so with no
  // consuming event the fit is exact.
  localparam int unsigned SumWidth = CountWidth + 3;
  localparam int unsigned Spare = 3;
  localparam int unsigned OwedCountWidth = $clog2(Requesters * ((1 << OwedWidth) - 1) + 1);

  logic [QosClasses-1:0][    CountWidth-1:0] shortfall;
  logic [  SumWidth-1:0]                     granted_total;
  logic [  SumWidth-1:0]                     avail;
  logic [QosClasses-1:0][      SumWidth-1:0] others_short;
  logic [QosClasses-1:0][      SumWidth-1:0] class_held;
  logic [QosClasses-1:0]                     owed_under_room;
  logic [QosClasses-1:0]                     owed_over_room;
  logic [  SumWidth-1:0]                     held_back;
  logic [  SumWidth-1:0]                     short_total;
  logic                                      minimums_kept;
  logic [QosClasses-1:0][OwedCountWidth-1:0] owed_class_q;

  always_comb begin
    granted_total = '0;
    for (int c = 0; c < QosClasses; c++) begin
      shortfall[c] = (used_q[c] + granted_q[c] < cfg_class_min[c]) ?
          CountWidth'(cfg_class_min[c] - used_q[c] - granted_q[c]) : '0;
      granted_total += SumWidth'(granted_q[c]);
    end

    // entries kept for grants still to be sent, at most the limit per class
    held_back = '0;
    for (int c = 0; c < QosClasses; c++) begin
      logic [SumWidth-1:0] room;
      room = (SumWidth'(granted_q[c]) < SumWidth'(GrantLimit)) ?
          SumWidth'(GrantLimit) - SumWidth'(granted_q[c]) : '0;
      owed_under_room[c] = owed_class_q[c] < OwedCountWidth'(room);
      owed_over_room[c] = owed_class_q[c] > OwedCountWidth'(room);
      class_held[c] = owed_under_room[c] ? SumWidth'(owed_class_q[c]) : room;
      held_back += class_held[c];
    end

    avail = (SumWidth'(trk_free_count) > granted_total) ?
        SumWidth'(trk_free_count) - granted_total : '0;
    for (int c = 0; c < QosClasses; c++) begin
      others_short[c] = '0;
      for (int o = 0; o < QosClasses; o++) if (o != c) others_short[c] += SumWidth'(shortfall[o]);
    end

    // Every admission and grant keeps the minimums covered, so only a minimum
    // raised while busy or a protocol error can leave them uncovered.
    short_total   = others_short[0] + SumWidth'(shortfall[0]);
    minimums_kept = avail >= short_total;
  end

  logic [QosClasses-1:0][Spare-1:0] fits_q;  // free entries over the others' shortfall plus k
  logic [QosClasses-1:0][Spare-1:0] fresh_q;  // the same, plus the held back grants
  logic [QosClasses-1:0][      1:0] reserve_q;  // shortfall over the class's own held back plus k
  logic [QosClasses-1:0]            short_q;  // class below its minimum

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fits_q    <= '0;
      fresh_q   <= '0;
      reserve_q <= '0;
      short_q   <= '0;
    end else begin
      for (int c = 0; c < QosClasses; c++) begin
        for (int k = 0; k < Spare; k++) begin
          fits_q[c][k]  <= avail > others_short[c] + SumWidth'(k);
          fresh_q[c][k] <= avail > others_short[c] + held_back + SumWidth'(k);
        end
        for (int k = 0; k < 2; k++) begin
          reserve_q[c][k] <= minimums_kept &&
              SumWidth'(shortfall[c]) > class_held[c] + SumWidth'(k);
        end
        short_q[c] <= shortfall[c] != '0;
      end
    end
  end

  // EVENTS NOT YET IN THE MARGINS
  // A credit admission frees room under the grant limit, so it can raise
  // the held back count by one like a RetryAck does. Admission and RetryAck
  // never happen in one cycle.
  logic       consume;
  logic       consume_q;
  logic       admit_q;
  logic       grant_q;
  logic       push_q;
  logic [1:0] fit_spare;
  logic [1:0] fresh_spare;

  assign fit_spare   = 2'(consume_q) + 2'(grant_q);
  assign fresh_spare = 2'(admit_q) + 2'(push_q);

  // Only a request of the class itself lowers its reserve margin: a fresh
  // admission takes a reserved entry, a RetryAck or a credit admission can
  // raise its held back count. One request is decided per cycle, so one
  // spare is enough, and it is chosen per class at the end of the cycle. A
  // grant lowers the shortfall and the held back count together. With the
  // minimums kept, a class still short has a free entry that no grant holds,
  // so the reserve test needs no free count of its own.
  logic [QosClasses-1:0] reserve_spare;
  logic [QosClasses-1:0] reserve_spare_q;

  logic [QosClasses-1:0] class_fits;
  logic [QosClasses-1:0] class_fresh;
  logic [QosClasses-1:0] class_reserve;

  always_comb begin
    for (int c = 0; c < QosClasses; c++) begin
      class_fits[c]    = 32'(fit_spare) < Spare && fits_q[c][fit_spare];
      class_fresh[c]   = 32'(fresh_spare) < Spare && fresh_q[c][fresh_spare];
      class_reserve[c] = reserve_q[c][reserve_spare_q[c]];
    end
  end

  // OWED GRANTS
  logic   owed_push;

  // ADMISSION
  // A fresh request is admitted only when the free entries cover the grants
  // that can still be sent under the limit, so it never takes an entry a
  // waiter is about to be granted. Reserving an entry for every owed grant
  // let the reservations fill the tracker while the resends were stuck behind
  // a full REQ path.
  // A class below its minimum takes one of its own reserved entries instead.
  // That leaves every other class's margin as it was, so only the class's
  // own waiters need to be covered.
  logic   fresh_admit;
  logic   credit_admit;
  logic   req_retry;
  logic   grant_fire;
  logic   grant_found;
  class_t grant_class;

  assign fresh_admit = req_flit.allow_retry && (class_fresh[req_class] || class_reserve[req_class]);
  assign credit_admit = !req_flit.allow_retry && (granted_q[req_class] != '0);
  assign req_bad_credit = req_needs_entry && !req_flit.allow_retry && (granted_q[req_class] == '0);
  assign req_admit      = req_needs_entry && (fresh_admit || credit_admit || (req_bad_credit && class_fits[req_class]));
  assign req_retry = req_needs_entry && !req_admit && !grant_found;
  // A waiting grant goes before a new RetryAck, so the REQ head waits a cycle.
  assign req_stall = req_needs_entry && !req_admit && (grant_found || !rsp_ready);
  assign consume = req_admit && !credit_admit;

  always_comb begin
    for (int c = 0; c < QosClasses; c++) begin
      reserve_spare[c] = req_class == class_t'(c) && (consume ||
          (owed_push && owed_under_room[c]) || (req_admit && credit_admit && owed_over_room[c]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      consume_q       <= 1'b0;
      admit_q         <= 1'b0;
      grant_q         <= 1'b0;
      push_q          <= 1'b0;
      reserve_spare_q <= '0;
    end else begin
      consume_q       <= consume;
      admit_q         <= req_admit;
      grant_q         <= grant_fire;
      push_q          <= owed_push;
      reserve_spare_q <= reserve_spare;
    end
  end

  // GRANT QUEUES
  logic [QosClasses-1:0]                                          queue_push;
  logic [QosClasses-1:0][             IdWidth-1:0]                queue_push_id;
  logic [QosClasses-1:0]                                          queue_pop;
  logic [QosClasses-1:0]                                          queue_valid;
  logic [QosClasses-1:0][             IdWidth-1:0]                queue_head;
  logic [QosClasses-1:0][$clog2(QueueDepth+1)-1:0]                queue_count;
  logic [QosClasses-1:0][                 Ids-1:0][OwedWidth-1:0] owed_q;

  for (genvar c = 0; c < QosClasses; c++) begin : g_queue
    logic queue_ready;
    lse_fifo #(
        .Width(IdWidth),
        .Depth(QueueDepth)
    ) u_queue (
        .clk     (clk),
        .rst_n   (rst_n),
        .wr_valid(queue_push[c]),
        .wr_data (queue_push_id[c]),
        .wr_ready(queue_ready),
        .rd_valid(queue_valid[c]),
        .rd_data (queue_head[c]),
        .rd_ready(queue_pop[c]),
        .count   (queue_count[c])
    );
  end

  assign waiters = queue_valid;

  // GRANT CHOICE
  // A class below its minimum goes first, then the highest class that fits.
  // The minimum test uses last cycle's counts, which only changes the order.
  logic [QosClasses-1:0] below_limit_q;
  logic [QosClasses-1:0] grant_ok;

  assign grant_ok = queue_valid & class_fits & below_limit_q;

  always_comb begin
    grant_found = 1'b0;
    grant_class = '0;
    for (int c = 0; c < QosClasses; c++) begin
      if (grant_ok[c]) begin
        grant_found = 1'b1;
        grant_class = class_t'(c);
      end
    end
    for (int c = 0; c < QosClasses; c++) begin
      if (grant_ok[c] && short_q[c]) begin
        grant_class = class_t'(c);
      end
    end
  end

  assign grant_fire = grant_found && rsp_ready;

  // QUEUE UPDATES
  // Push data and counts are formed per class from registers and the REQ head,
  // and picked by grant_ok, because a grant and a RetryAck never share a cycle.
  logic [IdWidth-1:0]                   retry_id;
  logic [IdWidth-1:0]                   grant_id;
  logic [QosClasses-1:0][OwedWidth-1:0] owed_retry;  // count of the retried requester
  logic [QosClasses-1:0][OwedWidth-1:0] owed_head;  // count of the queue head

  assign retry_id  = req_flit.src_id[NodeIdWidth-1:1];
  assign grant_id  = queue_head[grant_class];
  assign owed_push = req_retry && rsp_ready;

  always_comb begin
    for (int c = 0; c < QosClasses; c++) begin
      owed_retry[c] = owed_q[c][retry_id];
      owed_head[c] = owed_q[c][queue_head[c]];
      queue_pop[c] = grant_fire && grant_class == class_t'(c);
      // the requester goes back to the tail while it is owed more
      queue_push[c] = (owed_push && req_class == class_t'(c) && owed_retry[c] == '0) ||
          (queue_pop[c] && owed_head[c] > OwedWidth'(1));
      queue_push_id[c] = grant_ok[c] ? queue_head[c] : retry_id;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q       <= '0;
      owed_class_q <= '0;
    end else begin
      for (int c = 0; c < QosClasses; c++) begin
        for (int i = 0; i < Ids; i++) begin
          if ((owed_push && req_class == class_t'(c) && retry_id == IdWidth'(i)) ||
              (queue_pop[c] && queue_head[c] == IdWidth'(i)))
            owed_q[c][i] <= grant_ok[c] ? owed_head[c] - 1'b1 : owed_retry[c] + 1'b1;
        end
        if (owed_push && req_class == class_t'(c)) owed_class_q[c] <= owed_class_q[c] + 1'b1;
        else if (queue_pop[c]) owed_class_q[c] <= owed_class_q[c] - 1'b1;
      end
    end
  end

  // CLASS COUNTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q        <= '0;
      granted_q     <= '0;
      below_limit_q <= '1;
    end else begin
      for (int c = 0; c < QosClasses; c++) begin
        logic [CountWidth-1:0] used_next;
        logic [CountWidth-1:0] granted_next;
        used_next    = used_q[c];
        granted_next = granted_q[c];
        if (req_admit && req_class == class_t'(c)) used_next = used_next + 1'b1;
        if (retire_valid && retire_class == class_t'(c)) used_next = used_next - 1'b1;
        if (req_valid && req_is_pcrd_return && return_class == class_t'(c) && granted_q[c] != '0)
          granted_next = granted_next - 1'b1;
        if (req_admit && !req_flit.allow_retry && req_class == class_t'(c) && granted_q[c] != '0)
          granted_next = granted_next - 1'b1;
        if (grant_fire && grant_class == class_t'(c)) granted_next = granted_next + 1'b1;
        used_q[c]        <= used_next;
        granted_q[c]     <= granted_next;
        below_limit_q[c] <= granted_next < CountWidth'(GrantLimit);
      end
    end
  end

  // RESPONSE
  always_comb begin
    rsp_flit        = '0;
    rsp_flit.src_id = NodeId;
    rsp_valid       = 1'b0;
    if (req_retry) begin
      rsp_valid          = 1'b1;
      rsp_flit.qos       = req_flit.qos;
      rsp_flit.tgt_id    = req_flit.src_id;
      rsp_flit.txn_id    = req_flit.txn_id;
      rsp_flit.opcode    = RSP_RETRY_ACK;
      rsp_flit.pcrd_type = pcrd_type_t'(req_class);
    end else if (grant_found) begin
      rsp_valid          = 1'b1;
      rsp_flit.qos       = {grant_class, 2'b00};
      rsp_flit.tgt_id    = {grant_id, 1'b0};
      rsp_flit.opcode    = RSP_PCRD_GRANT;
      rsp_flit.pcrd_type = pcrd_type_t'(grant_class);
    end
    rsp_flit.hdr_par = rsp_hdr_parity(rsp_flit);
  end

  logic unused_count;
  assign unused_count = ^queue_count;

endmodule
