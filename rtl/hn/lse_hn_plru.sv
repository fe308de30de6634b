// Tree pseudo-LRU state of a home array.
module lse_hn_plru #(
    parameter int unsigned Sets = 1024,
    parameter int unsigned Ways = 16,
    localparam int unsigned Banks = 4,
    localparam int unsigned SetWidth = $clog2(Sets),
    localparam int unsigned WayWidth = $clog2(lse_pkg::ScWays)  // way numbers of the largest slice
) (
    input  logic                clk,
    input  logic                rst_n,
    output logic                sweep_done,
    input  logic                rd_valid,
    input  logic [SetWidth-1:0] rd_set,
    input  logic                vic_req,
    input  logic [    Ways-1:0] vic_allowed,
    input  logic [    Ways-1:0] vic_excluded,
    input  logic [    Ways-1:0] vic_preferred,
    output logic                vic_valid,
    output logic                vic_found,
    output logic [WayWidth-1:0] vic_way,
    output logic [WayWidth-1:0] vic_way_now,    // the same choice at L+4, before its register
    input  logic [    Ways-1:0] pre_excluded,   // masks of the same pass a cycle earlier
    input  logic [    Ways-1:0] pre_preferred,
    output logic [WayWidth-1:0] pre_way_q,      // their choice, ready at L+4
    input  logic                upd_valid,
    input  logic [SetWidth-1:0] upd_set,
    input  logic [WayWidth-1:0] upd_way
);

  // PARAMETER CHECKS
  if (Ways < 1 || Ways > 16 || (Ways & (Ways - 1)) != 0) begin : g_bad_ways
    $error("lse_hn_plru: Ways must be 1, 2, 4, 8 or 16");
  end

  if (Sets < Banks || (Sets & (Sets - 1)) != 0) begin : g_bad_sets
    $error("lse_hn_plru: Sets must be a power of two of at least four");
  end

  if (Ways > 1) begin : g_tree
    localparam int unsigned Levels = $clog2(Ways);
    localparam int unsigned Nodes = Ways - 1;
    localparam int unsigned Rows = Sets / Banks;
    localparam int unsigned RowAddrWidth = (Rows > 1) ? $clog2(Rows) : 1;

    function automatic logic [RowAddrWidth-1:0] row_of(logic [SetWidth-1:0] set);
      return RowAddrWidth'(set >> 2);
    endfunction

    // SWEEP
    logic                    sweep_active;
    logic [RowAddrWidth-1:0] sweep_row;

    lse_hn_arr_sweep #(
        .Rows(Rows)
    ) u_sweep (
        .clk         (clk),
        .rst_n       (rst_n),
        .sweep_active(sweep_active),
        .sweep_row   (sweep_row),
        .sweep_done  (sweep_done)
    );

    // BANKS
    logic                wr_valid_q;
    logic [SetWidth-1:0] wr_set_q;
    logic [   Nodes-1:0] wr_bits_q;
    logic [   Nodes-1:0] bank_rdata [Banks];

    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      logic bank_write;

      assign bank_write = wr_valid_q && (wr_set_q[1:0] == 2'(bank));

      lse_ram_1r1w #(
          .Words(Rows),
          .Width(Nodes)
      ) u_ram (
          .clk    (clk),
          .wr_en  (sweep_active || bank_write),
          .wr_addr(sweep_active ? sweep_row : row_of(wr_set_q)),
          .wr_data(sweep_active ? '0 : wr_bits_q),
          .rd_en  (rd_valid && (rd_set[1:0] == 2'(bank))),
          .rd_addr(row_of(rd_set)),
          .rd_data(bank_rdata[bank])
      );
    end

    // READ PIPELINE
    logic             valid_s1;
    logic             valid_s2;
    logic             valid_s3;
    logic             valid_s4;
    logic [      1:0] bank_s1;
    logic [Nodes-1:0] bits_s2;
    logic [Nodes-1:0] bits_s3;
    logic [Nodes-1:0] bits_s4;
    logic [Nodes-1:0] bits_s5;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_s1 <= 1'b0;
        valid_s2 <= 1'b0;
        valid_s3 <= 1'b0;
        valid_s4 <= 1'b0;
        bank_s1  <= '0;
      end else begin
        valid_s1 <= rd_valid;
        valid_s2 <= valid_s1;
        valid_s3 <= valid_s2;
        valid_s4 <= valid_s3;
        if (rd_valid) bank_s1 <= rd_set[1:0];
      end
    end

    always_ff @(posedge clk) begin
      if (valid_s1) bits_s2 <= bank_rdata[bank_s1];
      if (valid_s2) bits_s3 <= bits_s2;
      if (valid_s3) bits_s4 <= bits_s3;
      if (valid_s4) bits_s5 <= bits_s4;
    end

    // VICTIM
    // Node n of the heap (1 to Ways-1) is bit n-1; leaves Ways to 2*Ways-1 are the
    // ways. The candidate flags of every subtree are an OR tree, so the walk is
    // one level of muxes per tree level whatever the masks.
    function automatic logic [Levels-1:0] walk(logic [Nodes-1:0] bits, logic [Ways-1:0] candidate);
      logic [2*Ways-1:1] has_candidate;
      logic [  Levels:0] node;
      logic              upper;
      for (int unsigned way = 0; way < Ways; way++) has_candidate[Ways+way] = candidate[way];
      for (int unsigned index = Ways - 1; index >= 1; index--) begin
        has_candidate[index] = has_candidate[2*index] || has_candidate[2*index+1];
      end
      node = (Levels + 1)'(1);
      for (int unsigned level = 0; level < Levels; level++) begin
        if (bits[node-1]) begin
          upper = has_candidate[2*node+1] || !has_candidate[2*node];
        end else begin
          upper = !has_candidate[2*node] && has_candidate[2*node+1];
        end
        node = {node[Levels-1:0], upper};
      end
      return node[Levels-1:0];
    endfunction

    logic [  Ways-1:0] eligible;
    logic [  Ways-1:0] candidate;
    logic [Levels-1:0] walk_way;

    assign eligible = vic_allowed & ~vic_excluded;
    assign candidate = ((eligible & vic_preferred) != '0) ? (eligible & vic_preferred) : eligible;
    assign walk_way = walk(bits_s4, candidate);

    assign vic_way_now = WayWidth'(walk_way);

    // EARLY VICTIM
    // The same walk a cycle ahead, from the masks of the pass at L+3, gives a
    // victim way from a register. It equals vic_way_now when the masks do not
    // change between the two cycles and vic_allowed is all ones.
    logic [Ways-1:0] pre_eligible;
    logic [Ways-1:0] pre_candidate;

    assign pre_eligible = ~pre_excluded;
    assign pre_candidate = ((pre_eligible & pre_preferred) != '0) ?
        (pre_eligible & pre_preferred) : pre_eligible;

    always_ff @(posedge clk) begin
      if (valid_s3) pre_way_q <= WayWidth'(walk(bits_s3, pre_candidate));
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        vic_valid <= 1'b0;
      end else begin
        vic_valid <= vic_req;
      end
    end

    always_ff @(posedge clk) begin
      if (vic_req) begin
        vic_found <= (eligible != '0);
        vic_way   <= WayWidth'(walk_way);
      end
    end

    // UPDATE
    // Every node on the path to the touched way is pointed at the other half.
    logic [Nodes-1:0] touched;

    always_comb begin
      logic [Levels:0] node;
      touched = bits_s5;
      node = (Levels + 1)'(1);
      for (int unsigned level = 0; level < Levels; level++) begin
        touched[node-1] = !upd_way[Levels-1-level];
        node = {node[Levels-1:0], upd_way[Levels-1-level]};
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_valid_q <= 1'b0;
      end else begin
        wr_valid_q <= upd_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (upd_valid) begin
        wr_set_q  <= upd_set;
        wr_bits_q <= touched;
      end
    end
  end else begin : g_one
    // One way needs no tree and no state: the victim is way 0 when it may be taken.
    logic eligible;

    assign sweep_done = 1'b1;
    assign eligible = vic_allowed[0] && !vic_excluded[0];
    assign vic_way_now = '0;
    assign pre_way_q = '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        vic_valid <= 1'b0;
      end else begin
        vic_valid <= vic_req;
      end
    end

    always_ff @(posedge clk) begin
      if (vic_req) begin
        vic_found <= eligible;
        vic_way   <= '0;
      end
    end

    logic unused;
    assign unused = ^{rd_valid, rd_set, vic_preferred, pre_excluded, pre_preferred, upd_valid,
                      upd_set, upd_way};
  end

endmodule
