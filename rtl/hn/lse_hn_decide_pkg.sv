// Types passed between the parts of the pass decision.
package lse_hn_decide_pkg;
  import lse_pkg::*;
  import lse_hn_pkg::*;

  // filter vector word of one way
  typedef struct packed {
    cvec_t pres;
    cidx_t owner;
    logic  own_u;
    logic  own_d;
  } vec_t;

  // OPCODE CLASSES
  typedef struct packed {
    logic    read_shared;
    logic    read_unique;
    logic    clean_unique;
    logic    copy_back;
    logic    write_no_snp;
    logic    read_bad;
    logic    write_bad;
    logic    atomic_data;
    logic    atomic;        // an atomic the ALU takes
    logic    read_once;
    logic    write_unique;
    logic    ptl;
    logic    make_unique;
    logic    clean_shared;
    logic    invalidate;    // CleanInvalid or MakeInvalid
    logic    stash_once;
    snp_op_e fwd_op;
  } op_class_t;

  // decision of one pass kind, before the steps shared by all kinds
  typedef struct packed {
    action_t act;
    logic    sf_wb;
    way_t    sf_wb_way;
    logic    sf_wb_tag_en;
    logic    sf_wb_vec_en;
    logic    sf_touch;
    logic    sf_vic_req;
    vec_t    nv;
    logic    tag_invalidate;
    logic    home;  // CompData from the home with home_resp
    resp_e   home_resp;
    logic    home_ack;
    logic    sc_drop;  // newer data goes to memory, so the cache copy goes
    logic    sc_put;  // install the slot's line
    logic    sc_put_dirty;
    logic    ptl_base;  // bring the line into the slot before the write data
    logic    cmo_done;  // CleanShared, CleanInvalid or MakeInvalid finishes here
    logic    atom_base;  // bring the atomic's line into the slot
  } verdict_t;

endpackage
