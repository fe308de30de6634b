// Hit, free and LOST ways of the filter lookup, and the cache way choice.
module lse_hn_decide_lookup
  import lse_pkg::*;
  import lse_hn_pkg::*;
  import lse_hn_decide_pkg::*;
#(
    parameter int unsigned Clusters = 16,
    parameter int unsigned SfSets = 2048,
    parameter int unsigned ScWays = lse_pkg::ScWays,
    parameter int unsigned SfWays = lse_pkg::SfWays,
    localparam int unsigned Ways = SfWays,
    localparam int unsigned SfSetWidth = $clog2(SfSets),
    localparam int unsigned SfTagWidth = LineAddrWidth - SfSetWidth,
    localparam int unsigned TagWordWidth = SfTagWidth + 3,
    localparam int unsigned OwnerWidth = (Clusters > 1) ? $clog2(Clusters) : 1,
    localparam int unsigned VecWordWidth = Clusters + OwnerWidth + 2
) (
    input pass_kind_e kind,
    input logic       flag,
    input logic       snoop_data,
    input way_t       vic_way,
    input logic       vb_avail,

    input logic [Ways-1:0][TagWordWidth-1:0] sf_tag_word,
    input logic [Ways-1:0][VecWordWidth-1:0] sf_vec_word,
    input logic [Ways-1:0]                   sf_tag_double,
    input logic [Ways-1:0]                   sf_vec_double,
    input logic                              sf_hit_any,
    input way_t                              sf_hit_way,
    input logic [VecWordWidth-1:0]           sf_hit_vec,
    input logic                              sf_free_any,
    input way_t                              sf_free_way,
    input logic                              sf_lost_any,
    input way_t                              sf_lost_way,
    input logic                              sf_pending_any,
    input way_t                              sf_pending_way,

    input logic [ScWays-1:0] sc_hit,
    input logic [ScWays-1:0] sc_valid,
    input logic [ScWays-1:0] sc_dirty,
    input logic [ScWays-1:0] sc_double,
    input logic [ScWays-1:0] sc_allowed,  // ways of the requester's partition

    // filter ways
    output logic            hit,
    output way_t            hit_way,
    output logic [Ways-1:0] way_valid,
    output logic            inv_any,
    output way_t            inv_way,
    output logic            lost_any,
    output logic            bcast_take,
    output logic            bcast_replay,
    output vec_t            cur,
    output vec_t            vic,

    // cache ways
    output logic    sc_any,
    output way_t    sc_hit_way,
    output logic    sc_hit_dirty,
    output logic    sc_can_install,
    output logic [ScWays-1:0] sc_vic_excluded,
    output logic [ScWays-1:0] sc_vic_preferred,
    output logic    sc_evict
);

  function automatic vec_t unpack_vec(logic [VecWordWidth-1:0] word);
    vec_t vec;
    vec       = '0;
    vec.pres  = cvec_t'(word[Clusters-1:0]);
    vec.owner = cidx_t'(word[Clusters+:OwnerWidth]);
    vec.own_u = word[Clusters+OwnerWidth];
    vec.own_d = word[Clusters+OwnerWidth+1];
    return vec;
  endfunction

  // LOST WAYS
  // A way whose tag word failed is LOST, so it never hits. A miss in a set with
  // a LOST way invalidates the line at every other cluster first. When a
  // cluster returns dirty data, the line was a lost one, and the first LOST way
  // takes its entry at the completion pass. Otherwise the request decides
  // again as a plain miss, marked by the entry flag.
  //
  // A way of the line itself that waits for a rebuild (or whose vector word
  // fails now) counts as a LOST way of this line only. It is taken first, and
  // the plain miss takes it as its free way. Until then every cluster may hold
  // the line. The array finds the hit, free, LOST and pending ways a stage
  // early.
  way_t lost_way;

  always_comb begin
    for (int w = 0; w < Ways; w++) way_valid[w] = sf_tag_word[w][0] || sf_tag_double[w];
    hit      = sf_hit_any;
    hit_way  = sf_hit_way;
    inv_any  = sf_free_any;
    inv_way  = sf_free_way;
    lost_any = sf_lost_any;
    lost_way = sf_pending_any ? sf_pending_way : sf_lost_way;
    if (sf_pending_any && flag) begin
      inv_any = 1'b1;
      inv_way = sf_pending_way;
    end
    bcast_take   = kind == PASS_COMPLETE && flag && !sf_hit_any && sf_lost_any && snoop_data;
    bcast_replay = kind == PASS_COMPLETE && flag && !sf_hit_any && !snoop_data;
    if (bcast_take) begin
      hit     = 1'b1;
      hit_way = lost_way;
    end
    cur = sf_hit_any ? unpack_vec(sf_hit_vec) : '0;
    if (sf_pending_any && !flag) cur.pres = cvec_t'((1 << Clusters) - 1);
    // A claimed victim whose vector has failed since is invalidated at every
    // cluster, with room kept for dirty data.
    vic = unpack_vec(sf_vec_word[vic_way]);
    if (sf_tag_word[vic_way][2] || sf_vec_double[vic_way]) begin
      vic.pres  = cvec_t'((1 << Clusters) - 1);
      vic.own_d = 1'b1;
    end
  end

  // CACHE DECODE
  // An invalid way is taken first, then the pseudo-LRU choice. A dirty victim
  // needs a free victim buffer entry, and without one only clean ways may go.
  logic sc_clean_room;
  logic sc_dirty_ok;

  always_comb begin
    sc_any     = sc_hit != '0;
    sc_hit_way = '0;
    for (int w = 0; w < ScWays; w++) if (sc_hit[w]) sc_hit_way |= way_t'(w);
    sc_hit_dirty     = sc_dirty[sc_hit_way];
    sc_clean_room    = ((sc_valid & sc_dirty) | sc_double) != '1;
    sc_dirty_ok      = vb_avail && (kind == PASS_INSTALL || kind == PASS_WBDATA);
    sc_vic_excluded  = sc_double | (sc_dirty_ok ? '0 : (sc_valid & sc_dirty));
    sc_vic_preferred = ~sc_valid & ~sc_double;
    sc_can_install   = (sc_clean_room || sc_dirty_ok) && (sc_vic_excluded | ~sc_allowed) != '1;
    sc_evict         = sc_dirty_ok;
  end

  logic unused;
  assign unused = ^{sf_tag_word[0][1]};

endmodule
