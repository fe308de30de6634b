// Opcode classes of the request of a pass.
module lse_hn_decide_op
  import lse_pkg::*;
  import lse_hn_pkg::*;
  import lse_hn_decide_pkg::*;
(
    input  req_op_e   opcode,
    input  logic      is_cluster,
    input  logic      atomic_bad,
    output op_class_t op
);

  always_comb begin
    op = '0;
    op.fwd_op = SNP_SHARED_FWD;
    unique case (opcode)
      REQ_READ_SHARED:                              op.read_shared = is_cluster;
      REQ_READ_CLEAN: begin
        op.read_shared = is_cluster;
        op.fwd_op      = SNP_CLEAN_FWD;
      end
      REQ_READ_NOT_SHARED_DIRTY: begin
        op.read_shared = is_cluster;
        op.fwd_op      = SNP_NOT_SHARED_DIRTY_FWD;
      end
      REQ_READ_UNIQUE:                              op.read_unique = is_cluster;
      REQ_CLEAN_UNIQUE:                             op.clean_unique = is_cluster;
      REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL, REQ_WRITE_EVICT_FULL: begin
        op.copy_back    = is_cluster;
        op.write_no_snp = !is_cluster;
      end
      REQ_WRITE_BACK_PTL: begin
        op.copy_back    = is_cluster;
        op.write_no_snp = !is_cluster;
        op.ptl          = 1'b1;
      end
      REQ_WRITE_NO_SNP_FULL:                        op.write_no_snp = 1'b1;
      REQ_WRITE_NO_SNP_PTL: begin
        op.write_no_snp = 1'b1;
        op.ptl          = 1'b1;
      end
      REQ_WRITE_UNIQUE_FULL:                        op.write_unique = 1'b1;
      REQ_WRITE_UNIQUE_PTL: begin
        op.write_unique = 1'b1;
        op.ptl          = 1'b1;
      end
      REQ_MAKE_UNIQUE:                              op.make_unique = is_cluster;
      REQ_CLEAN_SHARED:                             op.clean_shared = 1'b1;
      REQ_CLEAN_INVALID, REQ_MAKE_INVALID:          op.invalidate = 1'b1;
      REQ_WRITE_UNIQUE_FULL_STASH:                  op.write_unique = 1'b1;
      REQ_WRITE_UNIQUE_PTL_STASH: begin
        op.write_unique = 1'b1;
        op.ptl          = 1'b1;
      end
      REQ_STASH_ONCE_UNIQUE, REQ_STASH_ONCE_SHARED: op.stash_once = 1'b1;
      REQ_ATOMIC_STORE: begin
        op.write_bad = atomic_bad;
        op.atomic    = !atomic_bad;
      end
      REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE: begin
        op.write_bad   = atomic_bad;
        op.atomic      = !atomic_bad;
        op.atomic_data = 1'b1;
      end
      REQ_READ_ONCE:                                op.read_once = 1'b1;
      default:                                      ;
    endcase
    if (!is_cluster && (opcode == REQ_READ_SHARED || opcode == REQ_READ_CLEAN ||
                            opcode == REQ_READ_NOT_SHARED_DIRTY || opcode == REQ_READ_UNIQUE))
      op.read_bad = 1'b1;
  end

endmodule
