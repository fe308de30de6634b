// TYPES
typedef bit [LineAddrWidth-1:0] dv_line_t;
typedef bit [511:0] dv_data_t;
typedef bit [63:0] dv_mask_t;  // byte enables of a whole line
typedef bit [7:0] dv_poison_t;  // one bit per 64-bit granule of a line

typedef enum int {
  CL_I  = 0,
  CL_UC = 1,
  CL_UD = 2,
  CL_SC = 3,
  CL_SD = 4
} cl_state_e;

// Written by the testbench clock on the falling edge, so every process that
// wakes on the rising edge reads a settled value.
longint unsigned dv_cycle = 0;

// RANDOM NUMBERS
// Each model draws from its own xorshift generator, so a seed gives the same
// traffic in every simulator whatever the process order.
class lse_rng;
  bit [63:0] state;

  function new(longint unsigned seed);
    state = 64'(seed) ^ 64'h9e37_79b9_7f4a_7c15;
    if (state == 0) state = 64'h1;
    repeat (8) void'(next());
  endfunction

  function bit [63:0] next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function int unsigned below(int unsigned limit);
    if (limit == 0) return 0;
    return int'(next() % 64'(limit));
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    return low + below(high - low + 1);
  endfunction

  function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  function dv_data_t line_data();
    dv_data_t value;
    for (int i = 0; i < 8; i++) value[64*i+:64] = next();
    return value;
  endfunction
endclass

// CHECK COUNTS
class lse_report;
  static int unsigned passed = 0;
  static int unsigned failed = 0;
  static int unsigned printed = 0;
  static int unsigned print_limit = 40;
  static bit verbose = 0;
  static bit quiet = 0;  // self-tests provoke failures on purpose

  static function void check(bit ok, string what);
    if (ok) begin
      passed++;
      return;
    end
    failed++;
    if (quiet) return;
    if (printed < print_limit) $display("[%0d] FAIL %s", dv_cycle, what);
    else if (printed == print_limit) $display("[%0d] further failures are counted only", dv_cycle);
    printed++;
  endfunction

  static function void fail(string what);
    check(0, what);
  endfunction

  static function void info(string what);
    if (quiet) return;
    $display("[%0d] %s", dv_cycle, what);
  endfunction

  static function void debug(string what);
    if (verbose) $display("[%0d] %s", dv_cycle, what);
  endfunction

  static function void final_line();
    $display("%0d passed, %0d failed", passed, failed);
  endfunction
endclass

// LINES AND DATA
function automatic pa_t line_to_pa(dv_line_t line);
  return {line, 6'b0};
endfunction

function automatic dv_line_t pa_to_line(pa_t addr);
  return addr[PaWidth-1:LineOffsetWidth];
endfunction

// Memory that was never written reads as this pattern.
function automatic dv_data_t dv_initial_line(dv_line_t line);
  dv_data_t value;
  for (int g = 0; g < 8; g++) value[64*g+:64] = {line, 3'(g), 19'h5a5a5};
  return value;
endfunction

function automatic dv_data_t mask_bytes(dv_data_t value, dv_mask_t mask);
  dv_data_t result = '0;
  for (int i = 0; i < 64; i++) if (mask[i]) result[8*i+:8] = value[8*i+:8];
  return result;
endfunction

function automatic dv_data_t merge_bytes(dv_data_t base, dv_data_t update, dv_mask_t mask);
  dv_data_t result = base;
  for (int i = 0; i < 64; i++) if (mask[i]) result[8*i+:8] = update[8*i+:8];
  return result;
endfunction

function automatic dv_mask_t poison_to_mask(dv_poison_t poison);
  dv_mask_t mask = '0;
  for (int g = 0; g < 8; g++) if (poison[g]) mask[8*g+:8] = 8'hff;
  return mask;
endfunction

function automatic bit equal_outside(dv_data_t a, dv_data_t b, dv_mask_t skip);
  for (int i = 0; i < 64; i++) if (!skip[i] && a[8*i+:8] != b[8*i+:8]) return 0;
  return 1;
endfunction

function automatic string state_name(cl_state_e state);
  case (state)
    CL_UC:   return "UC";
    CL_UD:   return "UD";
    CL_SC:   return "SC";
    CL_SD:   return "SD";
    default: return "I";
  endcase
endfunction

function automatic bit is_unique(cl_state_e state);
  return state == CL_UC || state == CL_UD;
endfunction

function automatic bit is_dirty(cl_state_e state);
  return state == CL_UD || state == CL_SD;
endfunction

// completion state of CompData or Comp
function automatic cl_state_e comp_resp_state(resp_e resp);
  case (resp)
    RESP_SC: return CL_SC;
    RESP_UC: return CL_UC;
    RESP_UD_PD: return CL_UD;
    RESP_SD_PD: return CL_SD;
    default: return CL_I;
  endcase
endfunction

// final state named by a snoop response, with PassDirty in bit 2
function automatic cl_state_e snp_resp_state(resp_e resp);
  case (resp)
    RESP_SC, RESP_SC_PD: return CL_SC;
    RESP_UC, RESP_UC_PD: return CL_UC;
    RESP_SD, RESP_SD_PD: return CL_SD;
    default: return CL_I;
  endcase
endfunction

// state carried by CopyBackWrData
function automatic resp_e copyback_resp(cl_state_e state);
  case (state)
    CL_UC:   return RESP_UC;
    CL_UD:   return RESP_UD_PD;
    CL_SC:   return RESP_SC;
    CL_SD:   return RESP_SD_PD;
    default: return RESP_I;
  endcase
endfunction

// FLIT SEALING
function automatic req_flit_t seal_req(req_flit_t flit);
  flit.age = '0;
  flit.hdr_par = req_hdr_parity(flit);
  return flit;
endfunction

function automatic rsp_flit_t seal_rsp(rsp_flit_t flit);
  flit.age = '0;
  flit.hdr_par = rsp_hdr_parity(flit);
  return flit;
endfunction

function automatic dat_flit_t seal_dat(dat_flit_t flit);
  flit.age = '0;
  flit.data_par = data_byte_parity(flit.data);
  flit.hdr_par = dat_hdr_parity(flit);
  return flit;
endfunction

function automatic bit req_flit_ok(req_flit_t flit);
  return flit.hdr_par == req_hdr_parity(flit);
endfunction

function automatic bit rsp_flit_ok(rsp_flit_t flit);
  return flit.hdr_par == rsp_hdr_parity(flit);
endfunction

function automatic bit snp_flit_ok(snp_flit_t flit);
  return flit.hdr_par == snp_hdr_parity(flit);
endfunction

function automatic bit dat_flit_ok(dat_flit_t flit);
  return flit.hdr_par == dat_hdr_parity(flit) && flit.data_par == data_byte_parity(flit.data);
endfunction

// OPCODE GROUPS
function automatic bit op_is_read(req_op_e op);
  return op inside {REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_ONCE, REQ_READ_NO_SNP,
                    REQ_READ_UNIQUE, REQ_READ_NOT_SHARED_DIRTY};
endfunction

function automatic bit op_is_dataless(req_op_e op);
  return op inside {REQ_CLEAN_SHARED, REQ_CLEAN_INVALID, REQ_MAKE_INVALID, REQ_CLEAN_UNIQUE,
                    REQ_MAKE_UNIQUE, REQ_EVICT, REQ_STASH_ONCE_UNIQUE, REQ_STASH_ONCE_SHARED,
                    REQ_DVM_OP};
endfunction

function automatic bit op_is_copyback(req_op_e op);
  return op inside {REQ_WRITE_BACK_FULL, REQ_WRITE_BACK_PTL, REQ_WRITE_CLEAN_FULL,
                    REQ_WRITE_EVICT_FULL};
endfunction

function automatic bit op_is_write(req_op_e op);
  return op inside {REQ_WRITE_UNIQUE_PTL, REQ_WRITE_UNIQUE_FULL, REQ_WRITE_NO_SNP_PTL,
                    REQ_WRITE_NO_SNP_FULL, REQ_WRITE_UNIQUE_FULL_STASH};
endfunction

function automatic bit op_is_atomic(req_op_e op);
  return op inside {REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE};
endfunction

function automatic bit op_has_comp_data(req_op_e op);
  return op_is_read(op) || op inside {REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE};
endfunction
