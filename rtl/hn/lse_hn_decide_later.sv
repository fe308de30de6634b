// Completion, write data, install and victim passes.
module lse_hn_decide_later
  import lse_pkg::*;
  import lse_hn_pkg::*;
  import lse_hn_decide_pkg::*;
(
    input verdict_t   base,
    input pass_kind_e kind,
    input entry_req_t req,
    input op_class_t  op,
    input snoop_sum_t snoop,
    input resp_e      wb_state,
    input cvec_t      isolate,

    // lookup
    input logic hit,
    input vec_t cur,
    input logic lost_copy,
    input logic clean_unique_lost,
    input logic sc_any,
    input logic sc_hit_dirty,
    input logic sc_can_install,

    // requester view
    input cvec_t rbit,
    input cvec_t pres_o,
    input cvec_t owner_bit,
    input logic  r_present,

    output verdict_t verdict
);

  action_t act;
  logic    sf_wb;
  logic    sf_wb_tag_en;
  logic    sf_wb_vec_en;
  logic    sf_touch;
  vec_t    nv;
  logic    tag_invalidate;
  logic    home;
  resp_e   home_resp;
  logic    home_ack;
  logic    sc_drop;
  logic    sc_put;
  logic    sc_put_dirty;
  logic    ptl_base;
  logic    cmo_done;
  logic    atom_base;
  resp_e   grant;
  cvec_t   left;
  cvec_t   gone;  // holders that left at a stash snoop

  always_comb begin
    act            = base.act;
    sf_wb          = base.sf_wb;
    sf_wb_tag_en   = base.sf_wb_tag_en;
    sf_wb_vec_en   = base.sf_wb_vec_en;
    sf_touch       = base.sf_touch;
    nv             = base.nv;
    tag_invalidate = base.tag_invalidate;
    home           = base.home;
    home_resp      = base.home_resp;
    home_ack       = base.home_ack;
    sc_drop        = base.sc_drop;
    sc_put         = base.sc_put;
    sc_put_dirty   = base.sc_put_dirty;
    ptl_base       = base.ptl_base;
    cmo_done       = base.cmo_done;
    atom_base      = base.atom_base;
    grant          = RESP_SC;
    left           = '0;
    gone           = snoop.invalidated & ~isolate;

    unique case (kind)
      // AFTER THE SNOOPS
      PASS_COMPLETE: begin
        sf_wb        = hit;
        sf_wb_vec_en = hit;
        sf_touch     = hit;
        left         = (cur.pres & ~snoop.invalidated) & ~rbit;
        nv.pres      = left | rbit;
        sc_drop      = snoop.data && snoop.data_dirty;
        if (op.read_shared) begin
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
        end else if (op.read_unique || clean_unique_lost) begin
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
        end else if (op.read_once) begin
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
        end else if (op.stash_once) begin
          // A target with a write-back outstanding answers I, dirty or not. It
          // leaves the filter, and its dirty data goes to memory, because its
          // CopyBack will carry I. An isolated target stays for the purge.
          sf_touch = 1'b0;
          nv.pres  = cur.pres & ~gone;
          if ((gone & owner_bit) != '0) begin
            nv.own_u = 1'b0;
            nv.own_d = 1'b0;
          end
          tag_invalidate = nv.pres == '0;
          sf_wb_tag_en   = hit && nv.pres == '0;
          act.memwr      = snoop.data && snoop.data_dirty;
          act.rsp        = 1'b1;
          act.rsp_op     = RSP_COMP;
          act.rsp_resp   = RESP_I;
        end else if (op.atomic) begin
          nv             = '0;
          tag_invalidate = 1'b1;
          sf_wb_tag_en   = hit;
          atom_base      = 1'b1;
          if (req.opcode == REQ_ATOMIC_STORE) begin
            act.rsp      = 1'b1;
            act.rsp_op   = RSP_COMP_DBID_RESP;
            act.rsp_resp = RESP_I;
          end
        end else if (op.write_unique) begin
          nv             = '0;
          tag_invalidate = 1'b1;
          sf_wb_tag_en   = hit;
          if (op.ptl && !snoop.data) begin
            ptl_base = 1'b1;
          end else begin
            act.rsp         = 1'b1;
            act.rsp_op      = RSP_COMP_DBID_RESP;
            act.rsp_resp    = RESP_I;
            act.wait_wrdata = 1'b1;
          end
        end else if (op.make_unique) begin
          nv.pres      = rbit;
          nv.own_u     = 1'b1;
          nv.own_d     = 1'b0;
          nv.owner     = req.cluster;
          act.rsp      = 1'b1;
          act.rsp_op   = RSP_COMP;
          act.rsp_resp = RESP_UC;
        end else if (op.clean_shared) begin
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
        end else if (op.invalidate) begin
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
        if (op.copy_back) begin
          if ((r_present || lost_copy) && req.opcode == REQ_WRITE_CLEAN_FULL) begin
            act.memwr = wb_state[2];
            sc_drop   = wb_state[2];
          end else if ((r_present || lost_copy) && (wb_state[2] ||
                       (req.opcode == REQ_WRITE_EVICT_FULL && wb_state != RESP_I))) begin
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
        end else if (op.write_no_snp || op.write_unique) begin
          act.memwr = 1'b1;
          sc_drop   = 1'b1;
        end
      end

      // FILL INTO THE CACHE
      PASS_INSTALL: begin
        if (op.ptl) begin
          act.rsp         = 1'b1;
          act.rsp_op      = RSP_COMP_DBID_RESP;
          act.rsp_resp    = RESP_I;
          act.wait_wrdata = 1'b1;
        end else if (op.atomic) begin
          // the atomic's new line, dirty in the cache or else to memory
          if (sc_any || sc_can_install) begin
            sc_put       = 1'b1;
            sc_put_dirty = 1'b1;
          end else begin
            act.memwr = 1'b1;
          end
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

    verdict                = base;
    verdict.act            = act;
    verdict.sf_wb          = sf_wb;
    verdict.sf_wb_tag_en   = sf_wb_tag_en;
    verdict.sf_wb_vec_en   = sf_wb_vec_en;
    verdict.sf_touch       = sf_touch;
    verdict.nv             = nv;
    verdict.tag_invalidate = tag_invalidate;
    verdict.home           = home;
    verdict.home_resp      = home_resp;
    verdict.home_ack       = home_ack;
    verdict.sc_drop        = sc_drop;
    verdict.sc_put         = sc_put;
    verdict.sc_put_dirty   = sc_put_dirty;
    verdict.ptl_base       = ptl_base;
    verdict.cmo_done       = cmo_done;
    verdict.atom_base      = atom_base;
  end

  logic unused;
  assign unused = ^{req.excl, req.lpid, req.atomic_op, req.size, req.offset, req.endian,
                    req.stash, req.stash_cluster, req.atomic_bad, req.line, req.src_id, req.txn_id, req.qos, req.is_cluster, op.read_bad,
                    op.clean_unique, op.write_bad, op.atomic_data, op.fwd_op, cur.own_u, cur.own_d};

endmodule
