// Types and helpers of the cluster port.
package lse_cp_pkg;

  import lse_pkg::*;

  // TIME
  localparam int unsigned TimeWidth = 20;
  localparam int unsigned TimeoutReset = 4096;
  localparam int unsigned GrantCountWidth = 7;

  // GRANT CLASSES OF THE HOMES
  localparam int unsigned MiscGrantClasses = 2;  // non-sync and Sync DVMOp
  localparam int unsigned IoHomeGrantClasses = 1;

  typedef logic [TimeWidth-1:0] cp_time_t;

  // STATES
  typedef enum logic [1:0] {
    LINK_STOP       = 2'd0,
    LINK_ACTIVATE   = 2'd1,
    LINK_RUN        = 2'd2,
    LINK_DEACTIVATE = 2'd3
  } link_state_e;

  typedef enum logic [1:0] {
    DOMAIN_OUT   = 2'd0,
    DOMAIN_ENTER = 2'd1,
    DOMAIN_IN    = 2'd2,
    DOMAIN_EXIT  = 2'd3
  } domain_state_e;

  // REQUEST CLASSES
  typedef struct packed {
    logic expects_data;     // CompData, two beats
    logic expects_comp;
    logic expects_dbid;     // cluster owes two write data beats
    logic copyback;
    logic expects_receipt;  // ReadReceipt, which may follow the CompData
  } req_class_t;

  // The I/O home sends a ReadReceipt for every ordered ReadNoSnp it accepts,
  // and no other home sends one.
  function automatic req_class_t classify_request(req_op_e opcode, order_e order, logic to_io_home);
    req_class_t cls;
    cls = '0;
    case (opcode)
      REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_ONCE, REQ_READ_NO_SNP, REQ_READ_UNIQUE,
      REQ_READ_NOT_SHARED_DIRTY:
      cls.expects_data = 1'b1;
      REQ_WRITE_EVICT_FULL, REQ_WRITE_CLEAN_FULL, REQ_WRITE_BACK_PTL, REQ_WRITE_BACK_FULL: begin
        cls.expects_comp = 1'b1;
        cls.expects_dbid = 1'b1;
        cls.copyback = 1'b1;
      end
      REQ_WRITE_UNIQUE_PTL, REQ_WRITE_UNIQUE_FULL, REQ_WRITE_NO_SNP_PTL, REQ_WRITE_NO_SNP_FULL,
      REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH, REQ_ATOMIC_STORE: begin
        cls.expects_comp = 1'b1;
        cls.expects_dbid = 1'b1;
      end
      REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE: begin
        cls.expects_data = 1'b1;
        cls.expects_dbid = 1'b1;
      end
      default: cls.expects_comp = 1'b1;
    endcase
    cls.expects_receipt = opcode == REQ_READ_NO_SNP && order != ORDER_NONE && to_io_home;
    return cls;
  endfunction

  // requests that give the cluster a line or take one from it
  function automatic logic moves_line(req_op_e opcode);
    return opcode inside {REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY,
                          REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE, REQ_EVICT,
                          REQ_WRITE_BACK_FULL, REQ_WRITE_BACK_PTL, REQ_WRITE_CLEAN_FULL,
                          REQ_WRITE_EVICT_FULL};
  endfunction

  function automatic logic is_snoop_forward(snp_op_e opcode);
    return opcode inside {SNP_SHARED_FWD, SNP_CLEAN_FWD, SNP_ONCE_FWD, SNP_NOT_SHARED_DIRTY_FWD,
                          SNP_UNIQUE_FWD};
  endfunction

  // PARITY
  // Field rewrites patch the header parity instead of recomputing it, so a
  // header that arrived with bad parity still leaves with bad parity.
  function automatic logic parity_delta10(logic [9:0] old_value, logic [9:0] new_value);
    return ^(old_value ^ new_value);
  endfunction

  function automatic logic parity_delta7(logic [6:0] old_value, logic [6:0] new_value);
    return ^(old_value ^ new_value);
  endfunction

  // DATA PARITY CHECK
  // A granule with a bad byte is poisoned, and the byte parity is regenerated.
  typedef struct packed {
    logic      bad_data;
    dat_flit_t flit;
  } dat_check_t;

  function automatic dat_check_t check_dat_data(dat_flit_t flit);
    dat_check_t result;
    byte_en_t   computed;
    byte_en_t   bad_bytes;
    poison_t    bad_granules;
    computed  = data_byte_parity(flit.data);
    bad_bytes = computed ^ flit.data_par;
    for (int g = 0; g < GranulesPerBeat; g++) begin
      bad_granules[g] = |bad_bytes[g*(GranuleWidth/8)+:(GranuleWidth/8)];
    end
    result.bad_data = |bad_bytes;
    result.flit = flit;
    result.flit.data_par = computed;
    result.flit.poison = flit.poison | bad_granules;
    result.flit.hdr_par = flit.hdr_par ^ (^(bad_granules & ~flit.poison));
    return result;
  endfunction

endpackage
