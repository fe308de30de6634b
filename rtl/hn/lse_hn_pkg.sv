// Home slice types shared by the slice units.
package lse_hn_pkg;

  import lse_pkg::*;

  // WIDTHS
  // Indices are sized for the largest slice, so smaller proof builds keep
  // the same encodings with the upper bits zero.
  localparam int unsigned EntryWidth = 6;
  localparam int unsigned VbEntries = 8;
  localparam int unsigned VbWidth = 3;
  localparam int unsigned SlotWidth = 7;  // entries, then victim buffer entries
  localparam int unsigned ClusterIdxWidth = 4;
  localparam int unsigned WayWidth = 4;
  localparam int unsigned ClassWidth = 2;
  localparam int unsigned LineWidth = BeatsPerLine * DataWidth;
  localparam int unsigned LineGranules = BeatsPerLine * GranulesPerBeat;

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [VbWidth-1:0] vb_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [ClusterIdxWidth-1:0] cidx_t;
  typedef logic [MaxClusters-1:0] cvec_t;
  typedef logic [WayWidth-1:0] way_t;
  typedef logic [ScWays-1:0] wayvec_t;
  typedef logic [ClassWidth-1:0] class_t;

  // PASS KINDS
  typedef enum logic [3:0] {
    PASS_DECIDE   = 4'd0,  // first pass of a request, or its replay
    PASS_COMPLETE = 4'd1,  // after every snoop response is in
    PASS_WBDATA   = 4'd2,  // after the requester's write data is in
    PASS_INSTALL  = 4'd3,  // memory fill into the system cache
    PASS_VICTIM   = 4'd4,  // drops the cache copy of a back-invalidated dirty line
    PASS_PURGE    = 4'd5,  // filter purge of one set
    PASS_POISON   = 4'd6,  // poisons one line that an isolated cluster owned
    PASS_SCRUB    = 4'd7,  // patrol scrub of one set and one data way
    PASS_ATOMIC   = 4'd8   // atomic operation on the line in the slot
  } pass_kind_e;

  // WALKER PASSES
  // Purge, poison and scrub passes come from the walker, not from an entry.
  typedef enum logic [1:0] {
    WALK_DONE   = 2'd0,
    WALK_BUSY   = 2'd1,  // an active entry maps to the set, come back later
    WALK_POISON = 2'd2   // a way names a purged cluster as owner
  } walk_status_e;

  typedef struct packed {
    logic       valid;
    pass_kind_e kind;
    line_addr_t line;
    way_t       way;    // data way of a scrub pass
    logic       epoch;
  } walk_req_t;

  typedef struct packed {
    logic         valid;
    pass_kind_e   kind;
    walk_status_e status;
    line_addr_t   line;    // line to poison
    logic         epoch;
  } walk_res_t;

  function automatic logic is_walk(pass_kind_e kind);
    return kind == PASS_PURGE || kind == PASS_POISON || kind == PASS_SCRUB;
  endfunction

  // request fields kept per entry
  typedef struct packed {
    line_addr_t                 line;
    req_op_e                    opcode;
    node_id_t                   src_id;
    txn_id_t                    txn_id;
    qos_t                       qos;
    cidx_t                      cluster;
    logic                       is_cluster;
    logic                       exp_comp_ack;
    logic                       excl;           // exclusive read or CleanUnique from a cluster
    lpid_t                      lpid;
    atomic_op_e                 atomic_op;
    logic [2:0]                 size;
    logic [LineOffsetWidth-1:0] offset;
    logic                       endian;
    logic                       stash;          // the stash target is another cluster of the build
    cidx_t                      stash_cluster;
    logic                       atomic_bad;     // atomic size or alignment refused
  } entry_req_t;

  // snoop outcome of an entry, read by its completion pass
  typedef struct packed {
    cvec_t invalidated;   // answered with state I
    logic  fwded;         // the owner forwarded the data
    logic  owner_sd;      // a holder answered SD
    cidx_t owner_sd_idx;
    logic  data;          // snoop data is in the slot
    logic  data_dirty;
  } snoop_sum_t;

  // decision of one pass, applied by the units at L+5
  typedef struct packed {
    logic       valid;
    entry_t     entry;
    logic       replay;        // request the same pass again
    pass_kind_e replay_kind;
    logic       rsp;           // response from the entry
    rsp_op_e    rsp_op;
    resp_e      rsp_resp;
    resp_err_e  rsp_err;
    logic       send;          // CompData from the slot once its data is in
    logic       send_now;      // the data is in the slot already
    logic       send_zero;     // CompData with zero data
    resp_e      send_resp;
    resp_err_e  send_err;
    logic       send_ack_req;
    logic       fill;          // memory read into the slot
    logic       memwr;         // write the slot to memory
    logic       wait_wrdata;
    logic       wait_ack;
    logic       snoop;
    snp_op_e    snp_op;
    cvec_t      snp_vec;
    logic       fwd_after;     // Fwd snoop to the owner after the others
    cidx_t      fwd_owner;
    logic       complete;      // completion pass once the snoops are done
    logic       vsnoop;        // back-invalidation of the filter victim
    cvec_t      vsnp_vec;
    cidx_t      vsnp_owner;    // the victim's owner, when vsnp_owned
    logic       vsnp_owned;
    logic       vb_reserve;
    logic       vchk;          // filter victim to check against the CAM
    way_t       vchk_way;
    logic       set_flag;      // a CleanUnique that lost its copy runs as ReadUnique
    logic       hit_send;      // CompData straight from the cache read
    logic       copy;          // cache line read into the entry's slot
    logic       install;       // install the fill in the cache afterwards
    logic       victim_pass;
    logic       poison;        // the line copied into the slot is all poison
    logic       stash;         // the stash target gets stash_op in place of snp_op
    snp_op_e    stash_op;
    logic       atom_alloc;    // reserve an operand entry for the atomic
    logic       atom_base;     // the atomic's line is in the slot or on its way
  } action_t;

endpackage
