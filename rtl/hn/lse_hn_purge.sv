// Filter purge decision for the ways that name an isolated cluster.
module lse_hn_purge
  import lse_pkg::*;
  import lse_hn_pkg::*;
#(
    parameter int unsigned Entries = 64,
    parameter int unsigned Clusters = 16,
    parameter int unsigned SfSets = 2048,
    parameter int unsigned Ways = lse_pkg::SfWays,
    localparam int unsigned SfSetWidth = $clog2(SfSets),
    localparam int unsigned SfTagWidth = LineAddrWidth - SfSetWidth,
    localparam int unsigned TagWordWidth = SfTagWidth + 3,
    localparam int unsigned OwnerWidth = (Clusters > 1) ? $clog2(Clusters) : 1,
    localparam int unsigned VecWordWidth = Clusters + OwnerWidth + 2
) (
    input logic clk,
    input logic rst_n,

    // active entries, compared with the pass in L+3
    input logic       [   Entries-1:0] entry_valid,
    input entry_req_t [   Entries-1:0] entry_req,
    input logic       [SfSetWidth-1:0] l3_set,

    // passes issued, and the set whose new passes are held
    input  logic                     issue_valid,
    input  logic                     issue_walk,
    input  entry_t                   issue_entry,
    input  logic                     force_valid,
    input  line_addr_t               force_set,
    output logic       [Entries-1:0] entry_hold,

    // walker pass at L+4
    input logic       valid,
    input pass_kind_e kind,
    input line_addr_t line,
    input logic       epoch,
    input logic       vb_hit,       // the line is in the victim buffer
    input cvec_t      purge,
    input logic       release_lost, // free every LOST way as well

    input logic [Ways-1:0]                   sf_hit,
    input logic [Ways-1:0][TagWordWidth-1:0] sf_tag_word,
    input logic [Ways-1:0][VecWordWidth-1:0] sf_vec_word,
    input logic [Ways-1:0]                   sf_tag_double,
    input logic [Ways-1:0]                   sf_vec_double,

    output logic                                   sf_wb,
    output logic      [Ways-1:0]                   sf_tag_en,
    output logic      [Ways-1:0]                   sf_vec_en,
    output logic      [Ways-1:0][VecWordWidth-1:0] sf_vec_new,
    output logic                                   sc_drop,     // drop the cache copy of the line
    output logic                                   poison,      // write the line to memory poisoned
    output walk_res_t                              walk_res     // L+5
);

  // HELD SET
  // While the walker holds a set, entries of that set that have not made a
  // pass yet get none, and only entries that have made one keep the set busy.
  // An entry in its first valid cycle is held whatever its set, because its
  // compare is not registered yet. The maintenance entry is never held,
  // because a held set may wait for the rebuild of its pending way.
  localparam logic [Entries-1:0] Holdable = {1'b0, {(Entries - 1) {1'b1}}};

  logic [Entries-1:0] started_q;
  logic [Entries-1:0] seen_q;
  logic [Entries-1:0] hold_q;
  logic               force_l3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
      seen_q    <= '0;
      hold_q    <= '0;
    end else begin
      seen_q <= entry_valid;
      for (int e = 0; e < Entries; e++) begin
        started_q[e] <= entry_valid[e] &&
            (started_q[e] || (issue_valid && !issue_walk && issue_entry == entry_t'(e)));
        hold_q[e] <= force_valid && entry_valid[e] && !started_q[e] &&
            entry_req[e].line[SfSetWidth-1:0] == force_set[SfSetWidth-1:0];
      end
    end
  end

  assign entry_hold = (hold_q | ((force_valid ? entry_valid : '0) & ~seen_q)) & Holdable;
  assign force_l3   = force_valid && l3_set == force_set[SfSetWidth-1:0];

  // SET BUSY
  // An active entry on the set holds off the purge. The compare is made on the
  // pass in L+3, so an entry that has made a pass before this one is seen. A
  // poison pass also waits for a victim buffer write of its line.
  logic                          set_busy_q;
  logic                          set_busy;
  logic         [SfSetWidth-1:0] set;
  walk_status_e                  status;
  line_addr_t                    poison_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_busy_q <= 1'b0;
    end else begin
      set_busy_q <= 1'b0;
      for (int e = 0; e < Entries; e++) begin
        if (entry_valid[e] && entry_req[e].line[SfSetWidth-1:0] == l3_set &&
            (started_q[e] || !force_l3))
          set_busy_q <= 1'b1;
      end
    end
  end

  assign set = line[SfSetWidth-1:0];
  assign set_busy = set_busy_q || (kind == PASS_POISON && vb_hit);

  // Every way whose vector names a purged cluster loses that cluster. A way
  // that names one as unique or dirty owner is left for a poison pass, which
  // looks the line up by its address and clears the way in the same pass that
  // drops the cache copy and writes memory.
  logic [Ways-1:0] named;
  logic [Ways-1:0] lost_named;
  logic [Ways-1:0] owned;
  logic [Ways-1:0] usable;
  logic [Ways-1:0] pending;
  logic            any_owned;
  way_t            owned_way;

  function automatic logic [VecWordWidth-1:0] strip(logic [VecWordWidth-1:0] word, cvec_t clusters);
    logic [VecWordWidth-1:0] result;
    logic [  OwnerWidth-1:0] owner;
    result = word;
    owner = word[Clusters+:OwnerWidth];
    result[Clusters-1:0] = word[Clusters-1:0] & ~clusters[Clusters-1:0];
    if (clusters[cidx_t'(owner)]) begin
      result[Clusters+OwnerWidth]   = 1'b0;
      result[Clusters+OwnerWidth+1] = 1'b0;
    end
    return result;
  endfunction

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      logic [OwnerWidth-1:0] owner;
      logic                  owns;
      owner = sf_vec_word[w][Clusters+:OwnerWidth];
      owns = sf_vec_word[w][Clusters+OwnerWidth] || sf_vec_word[w][Clusters+OwnerWidth+1];
      usable[w] = sf_tag_word[w][0] && !sf_tag_word[w][1] && !sf_tag_word[w][2] &&
          !sf_tag_double[w] && !sf_vec_double[w];
      owned[w] = usable[w] && owns && purge[cidx_t'(owner)];
      pending[w] = sf_tag_word[w][0] && !sf_tag_word[w][1] && !sf_tag_double[w] &&
          (sf_tag_word[w][2] || sf_vec_double[w]);
      named[w] = usable[w] && ((cvec_t'(sf_vec_word[w][Clusters-1:0]) & purge) != '0 || owned[w]);
      lost_named[w] = ((sf_tag_word[w][0] && sf_tag_word[w][1]) || sf_tag_double[w]) &&
          !sf_vec_double[w] && ((cvec_t'(sf_vec_word[w][Clusters-1:0]) & purge) != '0 ||
                                (owns && purge[cidx_t'(owner)]));
    end
    any_owned = owned != '0;
    owned_way = '0;
    for (int w = Ways - 1; w >= 0; w--) if (owned[w]) owned_way = way_t'(w);
  end

  always_comb begin
    sf_wb       = 1'b0;
    sf_tag_en   = '0;
    sf_vec_en   = '0;
    sc_drop     = 1'b0;
    poison      = 1'b0;
    status      = WALK_DONE;
    poison_line = {sf_tag_word[owned_way][TagWordWidth-1:3], set};
    for (int w = 0; w < Ways; w++) sf_vec_new[w] = strip(sf_vec_word[w], purge);

    if (set_busy) begin
      status = WALK_BUSY;
    end else if (kind == PASS_PURGE) begin
      for (int w = 0; w < Ways; w++) begin
        if (named[w] && !owned[w]) begin
          sf_wb        = 1'b1;
          sf_vec_en[w] = 1'b1;
          sf_tag_en[w] = sf_vec_new[w][Clusters-1:0] == '0;
        end
        // A LOST way loses the purged cluster too, so that the loss it showed
        // is reported once.
        if (lost_named[w]) begin
          sf_wb        = 1'b1;
          sf_vec_en[w] = 1'b1;
        end
        if (release_lost && sf_tag_word[w][0] && sf_tag_word[w][1] && !sf_tag_double[w]) begin
          sf_wb        = 1'b1;
          sf_tag_en[w] = 1'b1;
        end
      end
      // A pending way may belong to the purged cluster, so its set is walked
      // again until the way is rebuilt. The walk's lookup also hands the line
      // to the rebuild once that register is free.
      if (any_owned) status = WALK_POISON;
      else if (pending != '0) status = WALK_BUSY;
    end else if (kind == PASS_POISON) begin
      // The owner may have changed since the purge pass found the way, and
      // then the line is left alone.
      for (int w = 0; w < Ways; w++) begin
        if (sf_hit[w] && owned[w]) begin
          sf_wb        = 1'b1;
          sf_vec_en[w] = 1'b1;
          sf_tag_en[w] = sf_vec_new[w][Clusters-1:0] == '0;
          sc_drop      = 1'b1;
          poison       = 1'b1;
        end
      end
    end
  end

  // RESULT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_res <= '0;
    end else begin
      walk_res.valid  <= valid && kind != PASS_SCRUB;
      walk_res.kind   <= kind;
      walk_res.status <= status;
      walk_res.line   <= (kind == PASS_POISON) ? line : poison_line;
      walk_res.epoch  <= epoch;
    end
  end

  logic unused;
  assign unused = ^force_set[LineAddrWidth-1:SfSetWidth];

endmodule
