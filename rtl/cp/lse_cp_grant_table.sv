// Unused PCrdGrants held by the cluster, counted per home and QoS class.
module lse_cp_grant_table
  import lse_pkg::*;
  import lse_cp_pkg::*;
#(
    parameter int unsigned            Slices   = 2,
    parameter logic        [7:0][6:0] SliceIds = '0,
    parameter node_id_t               MiscId   = '0,
    parameter node_id_t               IoHomeId = '0
) (
    input logic clk,
    input logic rst_n,

    input cp_time_t now,
    input cp_time_t timeout,
    input logic     isolated,

    // grant delivered (or absorbed while isolated)
    input  logic       grant_valid,
    input  node_id_t   grant_home,
    input  pcrd_type_t grant_class,
    output logic       grant_tracked, // low: no home of the build sends this pair

    // grant used by a resend or returned by the cluster
    input logic       use_valid,
    input node_id_t   use_home,
    input pcrd_type_t use_class,

    // PCrdReturn by proxy
    output logic       proxy_valid,
    output node_id_t   proxy_home,
    output pcrd_type_t proxy_class,
    input  logic       proxy_sent,

    output logic                       held,    // any grant unused
    output logic [GrantCountWidth-1:0] total,   // a cycle late, saturated
    output logic                       expired
);

  // PAIRS
  // Each slice grants in every QoS class, the misc node in its two DVM types
  // and the I/O home in class 0, so every pair a cluster can hold has a
  // counter of its own.
  localparam int unsigned SlicePairs = Slices * QosClasses;
  localparam int unsigned Pairs = SlicePairs + MiscGrantClasses + IoHomeGrantClasses;
  localparam int unsigned TotalWidth = GrantCountWidth + $clog2(Pairs);

  typedef logic [GrantCountWidth-1:0] count_t;
  typedef logic [TotalWidth-1:0] total_t;

  function automatic logic [Pairs-1:0][NodeIdWidth-1:0] pair_homes();
    logic [Pairs-1:0][NodeIdWidth-1:0] homes;
    for (int unsigned s = 0; s < Slices; s++) begin
      for (int unsigned c = 0; c < QosClasses; c++) homes[s*QosClasses+c] = SliceIds[s];
    end
    for (int unsigned c = 0; c < MiscGrantClasses; c++) homes[SlicePairs+c] = MiscId;
    for (int unsigned c = 0; c < IoHomeGrantClasses; c++) begin
      homes[SlicePairs+MiscGrantClasses+c] = IoHomeId;
    end
    return homes;
  endfunction

  function automatic logic [Pairs-1:0][PcrdTypeWidth-1:0] pair_classes();
    logic [Pairs-1:0][PcrdTypeWidth-1:0] classes;
    for (int unsigned s = 0; s < Slices; s++) begin
      for (int unsigned c = 0; c < QosClasses; c++) classes[s*QosClasses+c] = PcrdTypeWidth'(c);
    end
    for (int unsigned c = 0; c < MiscGrantClasses; c++) classes[SlicePairs+c] = PcrdTypeWidth'(c);
    for (int unsigned c = 0; c < IoHomeGrantClasses; c++) begin
      classes[SlicePairs+MiscGrantClasses+c] = PcrdTypeWidth'(c);
    end
    return classes;
  endfunction

  localparam logic [Pairs-1:0][NodeIdWidth-1:0] PairHomes = pair_homes();
  localparam logic [Pairs-1:0][PcrdTypeWidth-1:0] PairClasses = pair_classes();

  typedef struct packed {
    count_t   count;
    logic     armed;
    cp_time_t deadline;
  } pair_t;

  pair_t [Pairs-1:0] pair_q;
  pair_t [Pairs-1:0] pair_d;
  logic [Pairs-1:0] grant_hit;
  logic [Pairs-1:0] use_hit;
  logic [Pairs-1:0] add;
  logic [Pairs-1:0] remove;
  logic [Pairs-1:0] late;
  logic [Pairs-1:0] proxy_need;
  logic [Pairs-1:0] proxy_first;
  logic proxy_valid_q;
  logic [Pairs-1:0] proxy_pick_q;  // one-hot
  node_id_t proxy_home_q;
  pcrd_type_t proxy_class_q;
  node_id_t proxy_home_next;
  pcrd_type_t proxy_class_next;
  logic [Pairs-1:0] nonzero;
  total_t total_sum;
  logic [GrantCountWidth-1:0] total_q;

  // DECODE
  always_comb begin
    for (int unsigned p = 0; p < Pairs; p++) begin
      grant_hit[p] = grant_home == PairHomes[p] && grant_class == PairClasses[p];
      use_hit[p]   = use_home == PairHomes[p] && use_class == PairClasses[p];
    end
  end

  assign grant_tracked = |grant_hit;

  // UPDATE
  // A use refreshes the deadline of the grants still held, so one timestamp
  // per pair stands for the oldest grant the cluster is still sitting on.
  always_comb begin
    pair_d = pair_q;
    for (int unsigned p = 0; p < Pairs; p++) begin
      add[p] = grant_valid && grant_hit[p];
      remove[p] = (use_valid && use_hit[p] && pair_q[p].count != '0) ||
          (proxy_sent && proxy_pick_q[p]);
      pair_d[p].count = pair_q[p].count + count_t'(add[p]) - count_t'(remove[p]);
      if ((add[p] && pair_q[p].count == '0) || (remove[p] && !add[p])) begin
        pair_d[p].armed = timeout != '0;
        pair_d[p].deadline = now + timeout;
      end
    end
  end

  // PROXY PICK
  always_comb begin
    logic found;
    found = 1'b0;
    proxy_first = '0;
    proxy_home_next = '0;
    proxy_class_next = '0;
    for (int unsigned p = 0; p < Pairs; p++) begin
      late[p] = pair_q[p].count != '0 && pair_q[p].armed && pair_q[p].deadline == now;
      proxy_need[p] = isolated && pair_q[p].count != '0 && !(proxy_sent && proxy_pick_q[p]);
      if (proxy_need[p] && !found) begin
        proxy_first[p] = 1'b1;
        found = 1'b1;
      end
      if (proxy_first[p]) begin
        proxy_home_next  = proxy_home_next | PairHomes[p];
        proxy_class_next = proxy_class_next | PairClasses[p];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_q <= '0;
      total_q <= '0;
      proxy_valid_q <= 1'b0;
      proxy_pick_q <= '0;
      proxy_home_q <= '0;
      proxy_class_q <= '0;
      expired <= 1'b0;
    end else begin
      pair_q <= pair_d;
      total_q <= total_sum > total_t'({GrantCountWidth{1'b1}}) ? '1 : count_t'(total_sum);
      proxy_valid_q <= |proxy_need;
      proxy_pick_q <= proxy_first;
      proxy_home_q <= proxy_home_next;
      proxy_class_q <= proxy_class_next;
      expired <= |late;
    end
  end

  // Nothing but the proxy takes grants while the cluster is isolated, so a
  // picked pair still holds a grant and its count need not be read again.
  assign proxy_valid = proxy_valid_q && isolated;
  assign proxy_home  = proxy_home_q;
  assign proxy_class = proxy_class_q;

  // STATUS
  // The count for the register is summed from the pair registers a cycle
  // late, to keep the adder off the request path. The test for none held is
  // exact.
  always_comb begin
    total_sum = '0;
    for (int unsigned p = 0; p < Pairs; p++) begin
      nonzero[p] = pair_q[p].count != '0;
      total_sum  = total_sum + total_t'(pair_q[p].count);
    end
  end

  assign held  = |nonzero;
  assign total = total_q;

endmodule
