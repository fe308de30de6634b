package xp_tb_pkg;
  import lse_pkg::*;

  localparam int unsigned MaxWidth = DatFlitWidth;
  localparam int unsigned Channels = 4;
  localparam int unsigned ChanDat = 3;

  typedef logic [MaxWidth-1:0] vec_t;

  // FIELD POSITIONS
  function automatic int unsigned chan_width(int unsigned channel);
    case (channel)
      0: return ReqFlitWidth;
      1: return RspFlitWidth;
      2: return SnpFlitWidth;
      default: return DatFlitWidth;
    endcase
  endfunction

  function automatic int unsigned age_lsb(int unsigned channel);
    return chan_width(channel) - 1 - AgeWidth;
  endfunction

  function automatic int unsigned tgt_lsb(int unsigned channel);
    return chan_width(channel) - 1 - AgeWidth - QosWidth - NodeIdWidth;
  endfunction

  function automatic int unsigned src_lsb(int unsigned channel);
    return tgt_lsb(channel) - NodeIdWidth;
  endfunction

  function automatic int unsigned prot_width(int unsigned channel);
    case (channel)
      0: return ReqProtWidth;
      1: return RspProtWidth;
      2: return SnpProtWidth;
      default: return DatProtWidth;
    endcase
  endfunction

  function automatic node_id_t get_tgt(int unsigned channel, vec_t flit);
    return flit[tgt_lsb(channel)+:NodeIdWidth];
  endfunction

  function automatic node_id_t get_src(int unsigned channel, vec_t flit);
    return flit[src_lsb(channel)+:NodeIdWidth];
  endfunction

  function automatic age_t get_age(int unsigned channel, vec_t flit);
    return flit[age_lsb(channel)+:AgeWidth];
  endfunction

  function automatic vec_t clear_age(int unsigned channel, vec_t flit);
    vec_t result = flit;
    result[age_lsb(channel)+:AgeWidth] = '0;
    return result;
  endfunction

  // PARITY MODEL
  function automatic logic header_parity(int unsigned channel, vec_t flit);
    case (channel)
      0: return req_hdr_parity(req_flit_t'(flit[ReqFlitWidth-1:0]));
      1: return rsp_hdr_parity(rsp_flit_t'(flit[RspFlitWidth-1:0]));
      2: return snp_hdr_parity(snp_flit_t'(flit[SnpFlitWidth-1:0]));
      default: return dat_hdr_parity(dat_flit_t'(flit[DatFlitWidth-1:0]));
    endcase
  endfunction

  function automatic logic header_good(int unsigned channel, vec_t flit);
    return flit[chan_width(channel)-1] == header_parity(channel, flit);
  endfunction

  function automatic vec_t seal(int unsigned channel, vec_t flit);
    vec_t result = flit;
    if (channel == ChanDat) begin
      dat_flit_t dat = dat_flit_t'(result[DatFlitWidth-1:0]);
      dat.data_par = data_byte_parity(dat.data);
      result[DatFlitWidth-1:0] = dat;
    end
    result[chan_width(channel)-1] = header_parity(channel, result);
    return result;
  endfunction

  // Expected flit after a crosspoint input: bad data bytes poison their granule
  // and the data parity is made good. A header that was bad stays bad.
  function automatic vec_t expect_after_input(int unsigned channel, vec_t flit,
                                              output logic data_bad);
    vec_t result = flit;
    data_bad = 1'b0;
    if (channel == ChanDat) begin
      dat_flit_t dat = dat_flit_t'(flit[DatFlitWidth-1:0]);
      logic was_good = header_good(channel, flit);
      for (int unsigned b = 0; b < ByteEnWidth; b++) begin
        if ((^dat.data[8*b+:8]) != dat.data_par[b]) begin
          data_bad = 1'b1;
          dat.poison[b/8] = 1'b1;
        end
      end
      dat.data_par = data_byte_parity(dat.data);
      result[DatFlitWidth-1:0] = dat;
      result[DatFlitWidth-1] = header_parity(channel, result) ^ !was_good;
    end
    return result;
  endfunction

  // XY ROUTING MODEL
  // output index: 0 north, 1 east, 2 south, 3 west, 4 + p device port p; -1 unroutable
  function automatic int route(int unsigned x, int unsigned y, int unsigned dim,
                               int unsigned dev_ports, logic [3:0] dev_present, node_id_t tgt);
    int unsigned tx = 32'(tgt[6:5]);
    int unsigned ty = 32'(tgt[4:3]);
    int unsigned tp = 32'(tgt[2:1]);
    if (tx >= dim || ty >= dim) return -1;
    if (tx > x) return 1;
    if (tx < x) return 3;
    if (ty > y) return 0;
    if (ty < y) return 2;
    if (tp >= dev_ports || !dev_present[tp]) return -1;
    return 4 + int'(tp);
  endfunction

  function automatic vec_t random_vec();
    vec_t result;
    logic [31:0] word;
    for (int unsigned w = 0; w < (MaxWidth + 31) / 32; w++) begin
      word = $urandom;
      for (int unsigned b = 0; b < 32; b++) begin
        if (32 * w + b < MaxWidth) result[32*w+b] = word[b];
      end
    end
    return result;
  endfunction

  function automatic vec_t mask_width(int unsigned channel, vec_t flit);
    vec_t result = '0;
    for (int unsigned b = 0; b < chan_width(channel); b++) result[b] = flit[b];
    return result;
  endfunction

endpackage
