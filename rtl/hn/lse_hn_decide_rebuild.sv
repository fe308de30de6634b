// Decision of the passes that rebuild a filter way.
module lse_hn_decide_rebuild
  import lse_pkg::*;
  import lse_hn_pkg::*;
  import lse_hn_decide_pkg::*;
(
    input verdict_t   base,
    input pass_kind_e kind,
    input snoop_sum_t snoop,
    input cvec_t      unpurged,
    input cvec_t      all_clusters,

    input logic pending_any,
    input way_t pending_way,
    input logic sc_any,
    input logic sc_can_install,

    output verdict_t verdict
);

  always_comb begin
    verdict = base;

    unique case (kind)
      // every cluster gives the line up, and its dirty data comes back
      PASS_DECIDE: begin
        if (pending_any) begin
          verdict.act.snoop    = 1'b1;
          verdict.act.snp_op   = SNP_CLEAN_INVALID;
          verdict.act.snp_vec  = all_clusters;
          verdict.act.complete = 1'b1;
        end
      end

      // No cluster holds the line now, so the way is freed. Dirty data goes to
      // the cache in an install pass. Without it, an isolated cluster that the
      // purge has not finished with may have owned the line, which is then
      // written poisoned.
      PASS_COMPLETE: begin
        if (pending_any) begin
          verdict.sf_wb          = 1'b1;
          verdict.sf_wb_way      = pending_way;
          verdict.sf_wb_tag_en   = 1'b1;
          verdict.sf_wb_vec_en   = 1'b1;
          verdict.tag_invalidate = 1'b1;
          verdict.nv             = '0;
          if (snoop.data && snoop.data_dirty) begin
            verdict.act.replay      = 1'b1;
            verdict.act.replay_kind = PASS_INSTALL;
          end else if ((unpurged & all_clusters) != '0) begin
            verdict.act.copy   = 1'b1;
            verdict.act.poison = 1'b1;
            verdict.act.memwr  = 1'b1;
            verdict.sc_drop    = 1'b1;
          end
        end
      end

      // the dirty line from the slot, or to memory when no way takes it
      PASS_INSTALL: begin
        if (sc_any || sc_can_install) begin
          verdict.sc_put       = 1'b1;
          verdict.sc_put_dirty = 1'b1;
        end else begin
          verdict.act.memwr = 1'b1;
        end
      end

      default: ;
    endcase
  end

  logic unused;
  assign unused = ^{snoop.invalidated, snoop.fwded, snoop.owner_sd, snoop.owner_sd_idx};

endmodule
