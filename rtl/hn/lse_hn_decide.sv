// Decision of one pipeline pass from the filter and cache lookups.
module lse_hn_decide
  import lse_pkg::*;
  import lse_hn_pkg::*;
#(
    parameter int unsigned Clusters = 16,
    parameter int unsigned SfSets = 2048,
    localparam int unsigned Ways = SfWays,
    localparam int unsigned SfSetWidth = $clog2(SfSets),
    localparam int unsigned SfTagWidth = LineAddrWidth - SfSetWidth,
    localparam int unsigned TagWordWidth = SfTagWidth + 3,
    localparam int unsigned OwnerWidth = (Clusters > 1) ? $clog2(Clusters) : 1,
    localparam int unsigned VecWordWidth = Clusters + OwnerWidth + 2,
    parameter int unsigned ScSets = 1024,
    localparam int unsigned ScSetWidth = $clog2(ScSets),
    localparam int unsigned ScTagWidth = LineAddrWidth - ScSetWidth
) (
    // pass at L+4
    input logic       valid,
    input entry_t     entry,
    input pass_kind_e kind,
    input entry_req_t req,
    input logic       vic_claimed,
    input logic       flag,
    input way_t       vic_way,
    input snoop_sum_t snoop,
    input resp_e      wb_state,
    input logic       vb_avail,
    input logic       hit_room,

    // cache tag results
    input wayvec_t sc_hit,
    input wayvec_t sc_valid,
    input wayvec_t sc_dirty,
    input wayvec_t sc_double,

    // filter results
    input logic [Ways-1:0]                   sf_hit,
    input logic [Ways-1:0][TagWordWidth-1:0] sf_tag_word,
    input logic [Ways-1:0][VecWordWidth-1:0] sf_vec_word,
    input logic [Ways-1:0]                   sf_tag_double,

    output action_t act,

    // filter write-back of one way
    output logic                    sf_wb,
    output way_t                    sf_wb_way,
    output logic                    sf_wb_tag_en,
    output logic [TagWordWidth-1:0] sf_wb_tag_word,
    output logic                    sf_wb_vec_en,
    output logic [VecWordWidth-1:0] sf_wb_vec_word,
    output logic                    sf_touch,

    // filter victim choice
    output logic            sf_vic_req,
    output logic [Ways-1:0] sf_vic_preferred,

    // cache write-back of the hit way or of the victim way
    output logic                     sc_wb,
    output logic                     sc_wb_hit_way,
    output way_t                     sc_hit_way,
    output logic    [ScTagWidth+1:0] sc_wb_word,
    output logic                     sc_data_wr,
    output logic                     sc_touch,
    output logic                     sc_vic_req,
    output wayvec_t                  sc_vic_excluded,
    output wayvec_t                  sc_vic_preferred
);

  // FILTER WAY DECODE
  typedef struct packed {
    cvec_t pres;
    cidx_t owner;
    logic  own_u;
    logic  own_d;
  } vec_t;

  function automatic vec_t unpack_vec(logic [VecWordWidth-1:0] word);
    vec_t vec;
    vec       = '0;
    vec.pres  = cvec_t'(word[Clusters-1:0]);
    vec.owner = cidx_t'(word[Clusters+:OwnerWidth]);
    vec.own_u = word[Clusters+OwnerWidth];
    vec.own_d = word[Clusters+OwnerWidth+1];
    return vec;
  endfunction

  function automatic logic [VecWordWidth-1:0] pack_vec(vec_t vec);
    logic [VecWordWidth-1:0] word;
    word                        = '0;
    word[Clusters-1:0]          = vec.pres[Clusters-1:0];
    word[Clusters+:OwnerWidth]  = vec.owner[OwnerWidth-1:0];
    word[Clusters+OwnerWidth]   = vec.own_u;
    word[Clusters+OwnerWidth+1] = vec.own_d;
    return word;
  endfunction

  logic            hit;
  way_t            hit_way;
  logic [Ways-1:0] way_valid;
  logic            inv_any;
  way_t            inv_way;
  vec_t            cur;
  vec_t            vic;

  always_comb begin
    hit     = 1'b0;
    hit_way = '0;
    inv_any = 1'b0;
    inv_way = '0;
    for (int w = 0; w < Ways; w++) begin
      way_valid[w] = sf_tag_word[w][0] || sf_tag_double[w];
      if (sf_hit[w]) begin
        hit = 1'b1;
        hit_way |= way_t'(w);
      end
    end
    for (int w = Ways - 1; w >= 0; w--) begin
      if (!way_valid[w]) begin
        inv_any = 1'b1;
        inv_way = way_t'(w);
      end
    end
    cur = hit ? unpack_vec(sf_vec_word[hit_way]) : '0;
    vic = unpack_vec(sf_vec_word[vic_way]);
  end

  // CACHE DECODE
  // Dirty ways are never victims, and clean ones hold nothing memory lacks.
  logic sc_any;
  logic sc_hit_dirty;
  logic sc_can_install;

  always_comb begin
    sc_any     = sc_hit != '0;
    sc_hit_way = '0;
    for (int w = 0; w < Ways; w++) if (sc_hit[w]) sc_hit_way |= way_t'(w);
    sc_hit_dirty     = sc_dirty[sc_hit_way];
    sc_vic_excluded  = (sc_valid & sc_dirty) | sc_double;
    sc_vic_preferred = ~sc_valid & ~sc_double;
    sc_can_install   = sc_vic_excluded != '1;
  end

  // REQUESTER VIEW
  cvec_t rbit;
  cvec_t pres_o;
  cvec_t owner_bit;
  logic  owner_o;
  logic  others;
  logic  r_present;

  assign rbit = req.is_cluster ? cvec_t'(1) << req.cluster : '0;
  assign pres_o = cur.pres & ~rbit;
  assign owner_bit = cvec_t'(1) << cur.owner;
  assign owner_o = hit && (cur.own_u || cur.own_d) && !(req.is_cluster && cur.owner == req.cluster);
  assign others = pres_o != '0;
  assign r_present = hit && (cur.pres & rbit) != '0;

  // OPCODE CLASSES
  logic op_read_shared;
  logic op_read_unique;
  logic op_clean_unique;
  logic op_copy_back;
  logic op_write_no_snp;
  logic op_read_bad;
  logic op_write_bad;
  logic op_atomic_data;
  logic op_read_once;
  logic op_write_unique;
  logic op_ptl;
  logic op_make_unique;
  logic op_clean_shared;
  logic op_invalidate;  // CleanInvalid or MakeInvalid
  snp_op_e fwd_op;

  always_comb begin
    op_read_shared  = 1'b0;
    op_read_unique  = 1'b0;
    op_clean_unique = 1'b0;
    op_copy_back    = 1'b0;
    op_write_no_snp = 1'b0;
    op_read_bad     = 1'b0;
    op_write_bad    = 1'b0;
    op_atomic_data  = 1'b0;
    op_read_once    = 1'b0;
    op_write_unique = 1'b0;
    op_ptl          = 1'b0;
    op_make_unique  = 1'b0;
    op_clean_shared = 1'b0;
    op_invalidate   = 1'b0;
    fwd_op          = SNP_SHARED_FWD;
    unique case (req.opcode)
      REQ_READ_SHARED:                               op_read_shared = req.is_cluster;
      REQ_READ_CLEAN: begin
        op_read_shared = req.is_cluster;
        fwd_op         = SNP_CLEAN_FWD;
      end
      REQ_READ_NOT_SHARED_DIRTY: begin
        op_read_shared = req.is_cluster;
        fwd_op         = SNP_NOT_SHARED_DIRTY_FWD;
      end
      REQ_READ_UNIQUE:                               op_read_unique = req.is_cluster;
      REQ_CLEAN_UNIQUE:                              op_clean_unique = req.is_cluster;
      REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL, REQ_WRITE_EVICT_FULL: begin
        op_copy_back    = req.is_cluster;
        op_write_no_snp = !req.is_cluster;
      end
      REQ_WRITE_BACK_PTL: begin
        op_copy_back    = req.is_cluster;
        op_write_no_snp = !req.is_cluster;
        op_ptl          = 1'b1;
      end
      REQ_WRITE_NO_SNP_FULL:                         op_write_no_snp = 1'b1;
      REQ_WRITE_NO_SNP_PTL: begin
        op_write_no_snp = 1'b1;
        op_ptl          = 1'b1;
      end
      REQ_WRITE_UNIQUE_FULL:                         op_write_unique = 1'b1;
      REQ_WRITE_UNIQUE_PTL: begin
        op_write_unique = 1'b1;
        op_ptl          = 1'b1;
      end
      REQ_MAKE_UNIQUE:                               op_make_unique = req.is_cluster;
      REQ_CLEAN_SHARED:                              op_clean_shared = 1'b1;
      REQ_CLEAN_INVALID, REQ_MAKE_INVALID:           op_invalidate = 1'b1;
      REQ_WRITE_UNIQUE_FULL_STASH, REQ_ATOMIC_STORE: op_write_bad = 1'b1;
      REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE: begin
        op_write_bad   = 1'b1;
        op_atomic_data = 1'b1;
      end
      REQ_READ_ONCE:                                 op_read_once = 1'b1;
      default:                                       ;
    endcase
    if (!req.is_cluster && (req.opcode == REQ_READ_SHARED || req.opcode == REQ_READ_CLEAN ||
                            req.opcode == REQ_READ_NOT_SHARED_DIRTY || req.opcode == REQ_READ_UNIQUE))
      op_read_bad = 1'b1;
  end

  // Requests that add the requester to the filter need a way on a miss.
  logic needs_way;
  logic clean_unique_lost;

  assign clean_unique_lost = op_clean_unique && (!r_present || flag);
  assign needs_way = (op_read_shared || op_read_unique || op_clean_unique || op_make_unique) && !hit;

  // DECISION
  logic  use_way;
  way_t  new_way;
  vec_t  nv;
  logic  tag_invalidate;
  logic  vb_need;
  resp_e grant;
  cvec_t left;
  cvec_t holders;
  logic  home;  // CompData from the home with home_resp
  resp_e home_resp;
  logic  home_ack;
  logic  sc_drop;  // newer data goes to memory, so the cache copy goes
  logic  sc_put;  // install the slot's line
  logic  sc_put_dirty;
  logic  sc_clean;  // the line went to memory, the cache copy stays clean
  logic  filter_write;
  logic  ptl_base;  // bring the line into the slot before the write data
  logic  cmo_done;  // CleanShared, CleanInvalid or MakeInvalid finishes here

  assign holders = pres_o | (owner_o ? owner_bit : '0);

  always_comb begin
    act              = '0;
    act.valid        = valid;
    act.entry        = entry;
    act.send_ack_req = 1'b1;
    sf_wb            = 1'b0;
    sf_wb_way        = hit_way;
    sf_wb_tag_en     = 1'b0;
    sf_wb_tag_word   = '0;
    sf_wb_vec_en     = 1'b0;
    sf_wb_vec_word   = '0;
    sf_touch         = 1'b0;
    sf_vic_req       = 1'b0;
    sf_vic_preferred = ~way_valid;
    use_way          = 1'b0;
    new_way          = hit_way;
    nv               = cur;
    tag_invalidate   = 1'b0;
    vb_need          = 1'b0;
    grant            = RESP_SC;
    left             = '0;
    home             = 1'b0;
    home_resp        = RESP_I;
    home_ack         = 1'b1;
    sc_drop          = 1'b0;
    sc_put           = 1'b0;
    sc_put_dirty     = 1'b0;
    sc_clean         = 1'b0;
    filter_write     = 1'b0;
    ptl_base         = 1'b0;
    cmo_done         = 1'b0;

    unique case (kind)
      // FIRST PASS
      PASS_DECIDE: begin
        // a way for the requester: claimed victim, free way, or a victim to check
        if (needs_way) begin
          if (vic_claimed) begin
            use_way = 1'b1;
            new_way = vic_way;
            vb_need = vic.own_u || vic.own_d;
          end else if (inv_any) begin
            use_way = 1'b1;
            new_way = inv_way;
          end
        end else if (vic_claimed) begin
          // the claim is not needed any more, so it is let go at once
          act.vsnoop = 1'b1;
        end

        if (needs_way && !use_way) begin
          sf_vic_req = 1'b1;
          act.vchk   = 1'b1;
        end else if (vb_need && !vb_avail) begin
          act.replay      = 1'b1;
          act.replay_kind = PASS_DECIDE;
        end else begin
          if (use_way && vic_claimed) begin
            act.vsnoop     = 1'b1;
            act.vsnp_vec   = vic.pres;
            act.vb_reserve = vb_need;
          end

          if (op_read_shared) begin
            act.wait_ack = 1'b1;
            filter_write = 1'b1;
            nv.pres      = pres_o | rbit;
            if (owner_o) begin
              act.snoop    = 1'b1;
              act.snp_op   = fwd_op;
              act.snp_vec  = owner_bit;
              act.complete = 1'b1;
              nv.own_u     = 1'b0;
              nv.own_d     = 1'b1;
            end else begin
              home      = 1'b1;
              home_resp = others ? RESP_SC : RESP_UC;
              nv.own_u  = !others;
              nv.own_d  = 1'b0;
              nv.owner  = req.cluster;
            end
          end else if (op_read_unique || clean_unique_lost) begin
            act.wait_ack = 1'b1;
            act.set_flag = clean_unique_lost;
            filter_write = 1'b1;
            nv.pres      = pres_o | rbit;
            if (!others && !owner_o) begin
              home      = 1'b1;
              home_resp = RESP_UC;
              nv.own_u  = 1'b1;
              nv.own_d  = 1'b0;
              nv.owner  = req.cluster;
            end else if (owner_o && pres_o == owner_bit && !clean_unique_lost) begin
              act.snoop    = 1'b1;
              act.snp_op   = SNP_UNIQUE_FWD;
              act.snp_vec  = owner_bit;
              act.complete = 1'b1;
            end else begin
              // A lost CleanUnique is never forwarded, because an owner would
              // pass UD_PD and the requester may only get CompData_UC.
              act.snoop     = 1'b1;
              act.snp_op    = SNP_UNIQUE;
              act.snp_vec   = (owner_o && !clean_unique_lost) ? (pres_o & ~owner_bit) : pres_o;
              act.fwd_after = owner_o && !clean_unique_lost;
              act.fwd_owner = cur.owner;
              act.complete  = 1'b1;
            end
          end else if (op_clean_unique) begin
            act.wait_ack = 1'b1;
            filter_write = 1'b1;
            if (!others && !owner_o) begin
              act.rsp      = 1'b1;
              act.rsp_op   = RSP_COMP;
              act.rsp_resp = RESP_UC;
              nv.pres      = rbit;
              nv.own_u     = 1'b1;
              nv.own_d     = 1'b0;
              nv.owner     = req.cluster;
            end else begin
              act.snoop    = 1'b1;
              act.snp_op   = SNP_CLEAN_INVALID;
              act.snp_vec  = holders;
              act.complete = 1'b1;
            end
          end else if (op_make_unique) begin
            act.wait_ack = 1'b1;
            filter_write = 1'b1;
            if (!others && !owner_o) begin
              act.rsp      = 1'b1;
              act.rsp_op   = RSP_COMP;
              act.rsp_resp = RESP_UC;
              nv.pres      = rbit;
              nv.own_u     = 1'b1;
              nv.own_d     = 1'b0;
              nv.owner     = req.cluster;
            end else begin
              act.snoop    = 1'b1;
              act.snp_op   = SNP_MAKE_INVALID;
              act.snp_vec  = holders;
              act.complete = 1'b1;
            end
          end else if (op_read_once) begin
            act.wait_ack = req.exp_comp_ack;
            if (owner_o) begin
              act.snoop    = 1'b1;
              act.snp_op   = SNP_ONCE_FWD;
              act.snp_vec  = owner_bit;
              act.complete = 1'b1;
            end else begin
              home      = 1'b1;
              home_resp = RESP_I;
              home_ack  = req.exp_comp_ack;
            end
          end else if (op_write_unique && holders != '0) begin
            // a partial write needs any dirty copy back to merge into
            act.snoop    = 1'b1;
            act.snp_op   = op_ptl ? SNP_CLEAN_INVALID : SNP_MAKE_INVALID;
            act.snp_vec  = holders;
            act.complete = 1'b1;
          end else if (op_clean_shared && owner_o) begin
            act.snoop    = 1'b1;
            act.snp_op   = SNP_CLEAN_SHARED;
            act.snp_vec  = owner_bit;
            act.complete = 1'b1;
          end else if (op_invalidate && (holders | (r_present ? rbit : '0)) != '0) begin
            act.snoop    = 1'b1;
            act.snp_op   = (req.opcode == REQ_MAKE_INVALID) ? SNP_MAKE_INVALID : SNP_CLEAN_INVALID;
            act.snp_vec  = holders | (r_present ? rbit : '0);
            act.complete = 1'b1;
          end else if (op_clean_shared || op_invalidate) begin
            cmo_done = 1'b1;
          end else if (req.opcode == REQ_EVICT) begin
            act.rsp      = 1'b1;
            act.rsp_op   = RSP_COMP;
            act.rsp_resp = RESP_I;
            if (r_present) begin
              filter_write   = 1'b1;
              nv.pres        = pres_o;
              tag_invalidate = pres_o == '0;
              if (cur.owner == req.cluster) begin
                nv.own_u = 1'b0;
                nv.own_d = 1'b0;
              end
            end
          end else if (op_ptl) begin
            ptl_base = 1'b1;
          end else if (op_copy_back || op_write_no_snp || op_write_bad || op_write_unique) begin
            act.rsp         = 1'b1;
            act.rsp_op      = RSP_COMP_DBID_RESP;
            act.rsp_resp    = RESP_I;
            act.rsp_err     = op_write_bad ? RESP_ERR_NDERR : RESP_ERR_OK;
            act.wait_wrdata = 1'b1;
            if (op_atomic_data) begin
              act.send         = 1'b1;
              act.send_now     = 1'b1;
              act.send_zero    = 1'b1;
              act.send_resp    = RESP_I;
              act.send_err     = RESP_ERR_NDERR;
              act.send_ack_req = 1'b0;
            end
          end else if (req.opcode == REQ_READ_NO_SNP) begin
            act.wait_ack = req.exp_comp_ack;
            home         = 1'b1;
            home_resp    = RESP_UC;
            home_ack     = req.exp_comp_ack;
          end else if (op_read_bad) begin
            act.send         = 1'b1;
            act.send_now     = 1'b1;
            act.send_zero    = 1'b1;
            act.send_resp    = RESP_I;
            act.send_err     = RESP_ERR_NDERR;
            act.send_ack_req = req.exp_comp_ack;
            act.wait_ack     = req.exp_comp_ack;
          end else begin
            act.rsp      = 1'b1;
            act.rsp_op   = RSP_COMP;
            act.rsp_resp = RESP_I;
            act.rsp_err  = RESP_ERR_NDERR;
          end

          if (filter_write) begin
            sf_wb        = 1'b1;
            sf_wb_way    = new_way;
            sf_wb_vec_en = 1'b1;
            sf_touch     = 1'b1;
            if (use_way || tag_invalidate) sf_wb_tag_en = 1'b1;
          end
        end
      end

      // AFTER THE SNOOPS
      PASS_COMPLETE: begin
        sf_wb        = hit;
        sf_wb_vec_en = hit;
        sf_touch     = hit;
        left         = (cur.pres & ~snoop.invalidated) & ~rbit;
        nv.pres      = left | rbit;
        sc_drop      = snoop.data && snoop.data_dirty;
        if (op_read_shared) begin
          grant    = (left != '0) ? RESP_SC : RESP_UC;
          nv.own_u = 1'b0;
          nv.own_d = 1'b0;
          if (snoop.owner_sd) begin
            nv.own_d = 1'b1;
            nv.owner = snoop.owner_sd_idx;
          end
          // Dirty data passed with a forward still goes to memory.
          act.memwr = snoop.data && snoop.data_dirty;
          if (!snoop.fwded) begin
            if (snoop.data) begin
              act.send      = 1'b1;
              act.send_resp = grant;
              act.send_now  = 1'b1;
            end else begin
              home      = 1'b1;
              home_resp = grant;
            end
            if (grant == RESP_UC) begin
              nv.own_u = 1'b1;
              nv.owner = req.cluster;
            end
          end
        end else if (op_read_unique || clean_unique_lost) begin
          nv.pres  = rbit;
          nv.own_u = 1'b1;
          nv.own_d = 1'b0;
          nv.owner = req.cluster;
          if (!snoop.fwded) begin
            if (snoop.data) begin
              act.send      = 1'b1;
              act.send_resp = (snoop.data_dirty && !clean_unique_lost) ? RESP_UD_PD : RESP_UC;
              act.send_now  = 1'b1;
              act.memwr     = snoop.data_dirty && clean_unique_lost;
            end else begin
              home      = 1'b1;
              home_resp = RESP_UC;
            end
          end
        end else if (op_read_once) begin
          nv.pres = left;
          if ((snoop.invalidated & owner_bit) != '0) begin
            nv.own_u = 1'b0;
            nv.own_d = 1'b0;
          end
          tag_invalidate = left == '0;
          sf_wb_tag_en   = hit && left == '0;
          act.memwr      = snoop.data && snoop.data_dirty;
          if (!snoop.fwded) begin
            if (snoop.data) begin
              act.send         = 1'b1;
              act.send_resp    = RESP_I;
              act.send_now     = 1'b1;
              act.send_ack_req = req.exp_comp_ack;
            end else begin
              home      = 1'b1;
              home_resp = RESP_I;
              home_ack  = req.exp_comp_ack;
            end
          end
        end else if (op_write_unique) begin
          nv             = '0;
          tag_invalidate = 1'b1;
          sf_wb_tag_en   = hit;
          if (op_ptl && !snoop.data) begin
            ptl_base = 1'b1;
          end else begin
            act.rsp         = 1'b1;
            act.rsp_op      = RSP_COMP_DBID_RESP;
            act.rsp_resp    = RESP_I;
            act.wait_wrdata = 1'b1;
          end
        end else if (op_make_unique) begin
          nv.pres      = rbit;
          nv.own_u     = 1'b1;
          nv.own_d     = 1'b0;
          nv.owner     = req.cluster;
          act.rsp      = 1'b1;
          act.rsp_op   = RSP_COMP;
          act.rsp_resp = RESP_UC;
        end else if (op_clean_shared) begin
          if ((snoop.invalidated & owner_bit) != '0) begin
            nv.own_u = 1'b0;
            nv.own_d = 1'b0;
          end
          nv.pres = cur.pres & ~snoop.invalidated;
          nv.own_d = 1'b0;
          tag_invalidate = nv.pres == '0;
          sf_wb_tag_en = hit && nv.pres == '0;
          act.memwr = snoop.data && snoop.data_dirty;
          cmo_done = 1'b1;
        end else if (op_invalidate) begin
          nv             = '0;
          tag_invalidate = 1'b1;
          sf_wb_tag_en   = hit;
          act.memwr      = snoop.data && snoop.data_dirty && req.opcode == REQ_CLEAN_INVALID;
          cmo_done       = 1'b1;
        end else begin
          nv.pres      = rbit;
          nv.own_u     = 1'b1;
          nv.own_d     = 1'b0;
          nv.owner     = req.cluster;
          act.rsp      = 1'b1;
          act.rsp_op   = RSP_COMP;
          act.rsp_resp = RESP_UC;
          act.memwr    = snoop.data && snoop.data_dirty;
        end
      end

      // AFTER THE WRITE DATA
      PASS_WBDATA: begin
        if (op_copy_back) begin
          if (r_present && req.opcode == REQ_WRITE_CLEAN_FULL) begin
            act.memwr = wb_state[2];
            sc_drop   = wb_state[2];
          end else if (r_present && (wb_state[2] || req.opcode == REQ_WRITE_EVICT_FULL)) begin
            if (sc_any || sc_can_install) begin
              sc_put       = 1'b1;
              sc_put_dirty = wb_state[2] || (sc_any && sc_hit_dirty);
            end else begin
              act.memwr = wb_state[2];
            end
          end
          if (r_present) begin
            sf_wb        = 1'b1;
            sf_wb_vec_en = 1'b1;
            if (req.opcode == REQ_WRITE_CLEAN_FULL) begin
              if (cur.owner == req.cluster) nv.own_d = 1'b0;
            end else begin
              nv.pres = pres_o;
              if (cur.owner == req.cluster) begin
                nv.own_u = 1'b0;
                nv.own_d = 1'b0;
              end
              if (pres_o == '0) begin
                sf_wb_tag_en   = 1'b1;
                tag_invalidate = 1'b1;
              end
            end
          end
        end else if (op_write_no_snp || op_write_unique) begin
          act.memwr = 1'b1;
          sc_drop   = 1'b1;
        end
      end

      // FILL INTO THE CACHE
      PASS_INSTALL: begin
        if (op_ptl) begin
          act.rsp         = 1'b1;
          act.rsp_op      = RSP_COMP_DBID_RESP;
          act.rsp_resp    = RESP_I;
          act.wait_wrdata = 1'b1;
        end else begin
          sc_put = !sc_any && sc_can_install;
        end
      end

      // A BACK-INVALIDATED LINE WENT TO MEMORY
      PASS_VICTIM: begin
        act.victim_pass = 1'b1;
        sc_drop         = 1'b1;
      end

      default: ;
    endcase

    // PARTIAL WRITE BASE
    // The write data is asked for once the current line is in the slot: the
    // cache copy at L+7, or a memory fill that ends in an install pass.
    if (ptl_base) begin
      if (sc_any) begin
        act.copy        = 1'b1;
        act.rsp         = 1'b1;
        act.rsp_op      = RSP_COMP_DBID_RESP;
        act.rsp_resp    = RESP_I;
        act.wait_wrdata = 1'b1;
      end else begin
        act.fill    = 1'b1;
        act.install = 1'b1;
      end
    end

    // CACHE MAINTENANCE
    // Dirty data goes to memory before the Comp: snoop data from the slot, or
    // else a dirty cache copy through the slot.
    if (cmo_done) begin
      act.rsp      = 1'b1;
      act.rsp_op   = RSP_COMP;
      act.rsp_resp = RESP_I;
      if (!act.memwr && sc_any && sc_hit_dirty && req.opcode != REQ_MAKE_INVALID) begin
        act.copy  = 1'b1;
        act.memwr = 1'b1;
      end
      if (op_invalidate || (act.memwr && !act.copy)) sc_drop = 1'b1;
      else if (act.copy) sc_clean = 1'b1;
    end

    // home data: a cache hit goes straight out, a miss reads memory and fills
    if (home) begin
      act.send_resp    = home_resp;
      act.send_ack_req = home_ack;
      if (sc_any) begin
        act.hit_send = 1'b1;
      end else begin
        act.fill    = 1'b1;
        act.send    = 1'b1;
        act.install = 1'b1;
      end
    end

    sf_wb_vec_word = pack_vec(nv);
    sf_wb_tag_word = tag_invalidate ? '0 : {req.line[LineAddrWidth-1:SfSetWidth], 3'b001};

    // cache update
    sc_wb          = 1'b0;
    sc_wb_hit_way  = 1'b1;
    sc_wb_word     = '0;
    sc_data_wr     = 1'b0;
    sc_touch       = sc_any && (home || act.hit_send);
    sc_vic_req     = 1'b0;
    if (sc_drop && sc_any) begin
      sc_wb = 1'b1;
    end else if (sc_clean && sc_any) begin
      sc_wb      = 1'b1;
      sc_wb_word = {req.line[LineAddrWidth-1:ScSetWidth], 1'b0, 1'b1};
    end else if (sc_put) begin
      sc_wb         = 1'b1;
      sc_wb_hit_way = sc_any;
      sc_wb_word    = {req.line[LineAddrWidth-1:ScSetWidth], sc_put_dirty, 1'b1};
      sc_data_wr    = 1'b1;
      sc_touch      = 1'b1;
      sc_vic_req    = !sc_any;
    end

    // no room for hit data: the whole pass goes again
    if (act.hit_send && !hit_room) begin
      act             = '0;
      act.valid       = valid;
      act.entry       = entry;
      act.replay      = 1'b1;
      act.replay_kind = kind;
      sf_wb           = 1'b0;
      sf_wb_tag_en    = 1'b0;
      sf_wb_vec_en    = 1'b0;
      sf_touch        = 1'b0;
      sc_wb           = 1'b0;
      sc_data_wr      = 1'b0;
      sc_touch        = 1'b0;
      sc_vic_req      = 1'b0;
    end
  end

  logic unused;
  assign unused = ^{snoop, sf_tag_word[0][2:1], vic.owner, vic.own_u, vic.own_d, wb_state[1:0]};

endmodule
