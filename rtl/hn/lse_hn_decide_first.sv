// First pass of a request: way choice, snoops and the response.
module lse_hn_decide_first
  import lse_pkg::*;
  import lse_hn_pkg::*;
  import lse_hn_decide_pkg::*;
(
    input verdict_t   base,
    input entry_req_t req,
    input op_class_t  op,
    input logic       vic_claimed,
    input way_t       vic_way,
    input logic       vb_avail,
    input logic       atom_avail,  // an operand entry is free

    // filter ways
    input way_t  hit_way,
    input logic  inv_any,
    input way_t  inv_way,
    input vec_t  cur,
    input vec_t  vic,
    input logic  lost_bcast,
    input logic  needs_way,
    input logic  clean_unique_lost,
    input logic  excl_fail,
    input cvec_t stash_bit,  // a valid stash target
    input cvec_t all_clusters,

    // requester view
    input cvec_t rbit,
    input cvec_t pres_o,
    input cvec_t owner_bit,
    input logic  owner_o,
    input logic  others,
    input logic  r_present,
    input cvec_t holders,

    output verdict_t verdict
);

  function automatic snp_op_e plain_op(snp_op_e fwd_op);
    unique case (fwd_op)
      SNP_CLEAN_FWD: return SNP_CLEAN;
      SNP_NOT_SHARED_DIRTY_FWD: return SNP_NOT_SHARED_DIRTY;
      default: return SNP_SHARED;
    endcase
  endfunction

  action_t act;
  logic    sf_wb;
  way_t    sf_wb_way;
  logic    sf_wb_tag_en;
  logic    sf_wb_vec_en;
  logic    sf_touch;
  logic    sf_vic_req;
  vec_t    nv;
  logic    tag_invalidate;
  logic    home;
  resp_e   home_resp;
  logic    home_ack;
  logic    ptl_base;
  logic    cmo_done;
  logic    atom_base;
  logic    use_way;
  way_t    new_way;
  logic    vb_need;
  logic    filter_write;

  always_comb begin
    act            = base.act;
    sf_wb          = base.sf_wb;
    sf_wb_way      = base.sf_wb_way;
    sf_wb_tag_en   = base.sf_wb_tag_en;
    sf_wb_vec_en   = base.sf_wb_vec_en;
    sf_touch       = base.sf_touch;
    sf_vic_req     = base.sf_vic_req;
    nv             = base.nv;
    tag_invalidate = base.tag_invalidate;
    home           = base.home;
    home_resp      = base.home_resp;
    home_ack       = base.home_ack;
    ptl_base       = base.ptl_base;
    cmo_done       = base.cmo_done;
    atom_base      = base.atom_base;
    use_way        = 1'b0;
    new_way        = hit_way;
    vb_need        = 1'b0;
    filter_write   = 1'b0;

    // a way for the requester: claimed victim, free way, or a victim to check
    if (lost_bcast && !(op.atomic && !atom_avail)) begin
      act.snoop = 1'b1;
      act.snp_op = SNP_CLEAN_INVALID;
      act.snp_vec = all_clusters & ~rbit;
      // A requester that may hold the line is snooped too, because its copy
      // may be the only dirty one and must be back before the request is served.
      if (op.read_unique || op.clean_unique || op.make_unique || op.clean_shared || op.invalidate ||
          op.atomic)
        act.snp_vec = all_clusters;
      act.complete = 1'b1;
      act.set_flag = 1'b1;
      act.wait_ack = op.read_shared || op.read_unique || op.clean_unique || op.make_unique ||
          (op.read_once && req.exp_comp_ack);
    end else if (needs_way) begin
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

    if (lost_bcast && op.atomic && !atom_avail) begin
      act.replay      = 1'b1;
      act.replay_kind = PASS_DECIDE;
    end else if (lost_bcast) begin
      // An atomic takes its operand entry and asks for the operand now, and
      // everything else waits for the completion pass.
      if (op.atomic) begin
        act.atom_alloc = 1'b1;
        act.rsp        = req.opcode != REQ_ATOMIC_STORE;
        act.rsp_op     = RSP_DBID_RESP;
        act.rsp_resp   = RESP_I;
      end
    end else if (needs_way && !use_way) begin
      sf_vic_req = 1'b1;
      act.vchk   = 1'b1;
    end else if ((vb_need && !vb_avail) || (op.atomic && !atom_avail)) begin
      act.replay      = 1'b1;
      act.replay_kind = PASS_DECIDE;
    end else begin
      if (use_way && vic_claimed) begin
        act.vsnoop     = 1'b1;
        act.vsnp_vec   = vic.pres;
        act.vsnp_owner = vic.owner;
        act.vsnp_owned = vb_need;
        act.vb_reserve = vb_need;
      end

      if (excl_fail) begin
        act.rsp      = 1'b1;
        act.rsp_op   = RSP_COMP;
        act.rsp_resp = RESP_I;
        act.wait_ack = 1'b1;
      end else if (op.read_shared) begin
        act.wait_ack = 1'b1;
        filter_write = 1'b1;
        nv.pres      = pres_o | rbit;
        if (owner_o) begin
          // An exclusive read takes the data through the home, which adds EXOK.
          act.snoop    = 1'b1;
          act.snp_op   = req.excl ? plain_op(op.fwd_op) : op.fwd_op;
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
      end else if (op.read_unique || clean_unique_lost) begin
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
      end else if (op.clean_unique || op.make_unique) begin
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
          act.snp_op   = op.clean_unique ? SNP_CLEAN_INVALID : SNP_MAKE_INVALID;
          act.snp_vec  = holders;
          act.complete = 1'b1;
        end
      end else if (op.atomic) begin
        // Every copy goes, the requester's included, and the operand may
        // arrive meanwhile.
        act.atom_alloc = 1'b1;
        act.rsp        = req.opcode != REQ_ATOMIC_STORE;
        act.rsp_op     = RSP_DBID_RESP;
        act.rsp_resp   = RESP_I;
        if ((holders | (r_present ? rbit : '0)) != '0) begin
          act.snoop    = 1'b1;
          act.snp_op   = SNP_UNIQUE;
          act.snp_vec  = holders | (r_present ? rbit : '0);
          act.complete = 1'b1;
        end else begin
          atom_base = 1'b1;
          act.rsp   = 1'b1;
          if (req.opcode == REQ_ATOMIC_STORE) act.rsp_op = RSP_COMP_DBID_RESP;
        end
      end else if (op.read_once) begin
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
      end else if (op.write_unique && (holders | stash_bit) != '0) begin
        // a partial write needs any dirty copy back to merge into
        act.snoop    = 1'b1;
        act.snp_op   = op.ptl ? SNP_CLEAN_INVALID : SNP_MAKE_INVALID;
        act.snp_vec  = holders | stash_bit;
        act.complete = 1'b1;
        act.stash    = stash_bit != '0;
        act.stash_op = op.ptl ? SNP_UNIQUE_STASH : SNP_MAKE_INVALID_STASH;
      end else if (op.stash_once && stash_bit != '0) begin
        act.snoop    = 1'b1;
        act.snp_op   = SNP_STASH_SHARED;
        act.snp_vec  = stash_bit;
        act.complete = 1'b1;
        act.stash    = 1'b1;
        act.stash_op = req.opcode == REQ_STASH_ONCE_UNIQUE ? SNP_STASH_UNIQUE : SNP_STASH_SHARED;
      end else if (op.stash_once) begin
        act.rsp      = 1'b1;
        act.rsp_op   = RSP_COMP;
        act.rsp_resp = RESP_I;
      end else if (op.clean_shared && owner_o) begin
        act.snoop    = 1'b1;
        act.snp_op   = SNP_CLEAN_SHARED;
        act.snp_vec  = owner_bit;
        act.complete = 1'b1;
      end else if (op.invalidate && (holders | (r_present ? rbit : '0)) != '0) begin
        act.snoop    = 1'b1;
        act.snp_op   = (req.opcode == REQ_MAKE_INVALID) ? SNP_MAKE_INVALID : SNP_CLEAN_INVALID;
        act.snp_vec  = holders | (r_present ? rbit : '0);
        act.complete = 1'b1;
      end else if (op.clean_shared || op.invalidate) begin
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
      end else if (op.ptl) begin
        ptl_base = 1'b1;
      end else if (op.copy_back || op.write_no_snp || op.write_bad || op.write_unique) begin
        act.rsp         = 1'b1;
        act.rsp_op      = op.atomic_data ? RSP_DBID_RESP : RSP_COMP_DBID_RESP;
        act.rsp_resp    = RESP_I;
        act.rsp_err     = op.write_bad ? RESP_ERR_NDERR : RESP_ERR_OK;
        act.wait_wrdata = 1'b1;
        if (op.atomic_data) begin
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
      end else if (op.read_bad) begin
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

    verdict                = base;
    verdict.act            = act;
    verdict.sf_wb          = sf_wb;
    verdict.sf_wb_way      = sf_wb_way;
    verdict.sf_wb_tag_en   = sf_wb_tag_en;
    verdict.sf_wb_vec_en   = sf_wb_vec_en;
    verdict.sf_touch       = sf_touch;
    verdict.sf_vic_req     = sf_vic_req;
    verdict.nv             = nv;
    verdict.tag_invalidate = tag_invalidate;
    verdict.home           = home;
    verdict.home_resp      = home_resp;
    verdict.home_ack       = home_ack;
    verdict.ptl_base       = ptl_base;
    verdict.cmo_done       = cmo_done;
    verdict.atom_base      = atom_base;
  end

  logic unused;
  assign unused = ^{req.lpid, req.atomic_op, req.size, req.offset, req.endian, req.stash,
                    req.stash_cluster, req.atomic_bad, req.line, req.src_id, req.txn_id, req.qos, req.is_cluster, op.read_bad, cur.pres,
                    cur.own_u, cur.own_d};

endmodule
