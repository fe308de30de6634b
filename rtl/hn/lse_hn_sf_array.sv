// Snoop filter array.
module lse_hn_sf_array #(
    parameter int unsigned Sets = lse_pkg::SfSets,
    parameter int unsigned Clusters = 16,
    parameter int unsigned Ways = lse_pkg::SfWays,
    localparam int unsigned Banks = 4,
    localparam int unsigned SetWidth = $clog2(Sets),
    localparam int unsigned TagWidth = lse_pkg::LineAddrWidth - SetWidth,
    localparam int unsigned TagWordWidth = TagWidth + 3,
    localparam int unsigned OwnerWidth = (Clusters > 1) ? $clog2(Clusters) : 1,
    localparam int unsigned VecWordWidth = Clusters + OwnerWidth + 2,
    localparam int unsigned TagCheckWidth = lse_secded_pkg::check_width(TagWordWidth),
    localparam int unsigned VecCheckWidth = lse_secded_pkg::check_width(VecWordWidth)
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    output logic                                                  sweep_done,
    output logic                [   Banks-1:0]                    bank_busy,
    input  logic                                                  lkp_valid,
    input  lse_pkg::line_addr_t                                   lkp_addr,
    output logic                                                  res_valid,
    output logic                [    Ways-1:0][ TagWordWidth-1:0] res_tag_word,
    output logic                [    Ways-1:0][ VecWordWidth-1:0] res_vec_word,
    output logic                [    Ways-1:0]                    res_hit,
    output logic                [    Ways-1:0]                    res_tag_single,
    output logic                [    Ways-1:0]                    res_tag_double,
    output logic                [    Ways-1:0]                    res_vec_single,
    output logic                [    Ways-1:0]                    res_vec_double,
    output logic                [    Ways-1:0][TagCheckWidth-1:0] res_tag_syndrome,
    output logic                [    Ways-1:0][VecCheckWidth-1:0] res_vec_syndrome,
    output logic                                                  res_hit_any,
    output lse_hn_pkg::way_t                                      res_hit_way,
    output logic                [VecWordWidth-1:0]                res_hit_vec,
    output logic                                                  res_free_any,
    output lse_hn_pkg::way_t                                      res_free_way,
    output logic                                                  res_lost_any,
    output lse_hn_pkg::way_t                                      res_lost_way,
    output logic                                                  res_pending_any,
    output lse_hn_pkg::way_t                                      res_pending_way,
    input  logic                                                  wb_valid,
    input  logic                [SetWidth-1:0]                    wb_set,
    input  logic                [    Ways-1:0]                    wb_tag_en,
    input  logic                [    Ways-1:0][ TagWordWidth-1:0] wb_tag_word,
    input  logic                [    Ways-1:0]                    wb_vec_en,
    input  logic                [    Ways-1:0][ VecWordWidth-1:0] wb_vec_word,
    input  lse_pkg::cfg_req_t                                     cfg_req,
    output lse_pkg::cfg_rsp_t                                     cfg_rsp
);

  localparam int unsigned TagCodeWidth = TagWordWidth + TagCheckWidth;
  localparam int unsigned VecCodeWidth = VecWordWidth + VecCheckWidth;
  localparam int unsigned VecBase = Ways * TagCodeWidth;
  localparam int unsigned RowWidth = Ways * (TagCodeWidth + VecCodeWidth);
  localparam int unsigned Rows = Sets / Banks;
  localparam int unsigned RowAddrWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned WordIndexWidth = $clog2(2 * Ways);
  localparam int unsigned PosWidth = $clog2(
      (TagCodeWidth > VecCodeWidth) ? TagCodeWidth : VecCodeWidth
  );

  localparam int unsigned ValidBit = 0;
  localparam int unsigned LostBit = 1;
  localparam int unsigned PendingBit = 2;

  function automatic logic [RowAddrWidth-1:0] row_of(logic [SetWidth-1:0] set);
    return RowAddrWidth'(set >> 2);
  endfunction

  logic [SetWidth-1:0] lkp_set;

  assign lkp_set = lkp_addr[SetWidth-1:0];

  // BANKS
  // Row layout: the tag code words in the low bits, then the vector code words.
  logic                wr_valid_q;
  logic [SetWidth-1:0] wr_set_q;
  logic [RowWidth-1:0] wr_row_q;
  logic [RowWidth-1:0] rd_row_q;

  lse_hn_arr_banks #(
      .Rows (Rows),
      .Width(RowWidth)
  ) u_banks (
      .clk       (clk),
      .rst_n     (rst_n),
      .sweep_done(sweep_done),
      .bank_busy (bank_busy),
      .rd_valid  (lkp_valid),
      .rd_bank   (lkp_set[1:0]),
      .rd_row    (row_of(lkp_set)),
      .rd_data_q (rd_row_q),
      .wr_valid  (wr_valid_q),
      .wr_bank   (wr_set_q[1:0]),
      .wr_row    (row_of(wr_set_q)),
      .wr_data   (wr_row_q)
  );

  // INJECTION
  logic                      valid_s1;
  logic [      RowWidth-1:0] flip_s2;
  logic                      inj_valid_s2;
  logic                      inj_double_s2;
  logic [WordIndexWidth-1:0] inj_word_s2;
  logic [      PosWidth-1:0] inj_pos1_s2;
  logic [      PosWidth-1:0] inj_pos2_s2;

  lse_hn_inject #(
      .WordsA(Ways),
      .WidthA(TagCodeWidth),
      .WordsB(Ways),
      .WidthB(VecCodeWidth),
      .LastBaseB(lse_pkg::SfWays)
  ) u_inject (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_req     (cfg_req),
      .cfg_rsp     (cfg_rsp),
      .read_fire   (valid_s1),
      .flip_q      (flip_s2),
      .inj_valid_q (inj_valid_s2),
      .inj_double_q(inj_double_s2),
      .inj_word_q  (inj_word_s2),
      .inj_pos1_q  (inj_pos1_s2),
      .inj_pos2_q  (inj_pos2_s2)
  );

  // LOOKUP PIPELINE
  logic                valid_s2;
  logic                valid_s3;
  logic                valid_s4;
  logic [TagWidth-1:0] lookup_tag_s1;
  logic [TagWidth-1:0] lookup_tag_s2;
  logic [TagWidth-1:0] lookup_tag_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s1 <= lkp_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (lkp_valid) lookup_tag_s1 <= lkp_addr[lse_pkg::LineAddrWidth-1:SetWidth];
    if (valid_s1) lookup_tag_s2 <= lookup_tag_s1;
    if (valid_s2) lookup_tag_s3 <= lookup_tag_s2;
  end

  // DECODE
  logic [Ways-1:0][ TagWordWidth-1:0] tag_dec;
  logic [Ways-1:0][TagCheckWidth-1:0] tag_check_read;
  logic [Ways-1:0]                    tag_single_dec;
  logic [Ways-1:0]                    tag_double_dec;
  logic [Ways-1:0][TagCheckWidth-1:0] tag_syndrome_dec;
  logic [Ways-1:0][ VecWordWidth-1:0] vec_dec;
  logic [Ways-1:0][VecCheckWidth-1:0] vec_check_read;
  logic [Ways-1:0]                    vec_single_dec;
  logic [Ways-1:0]                    vec_double_dec;
  logic [Ways-1:0][VecCheckWidth-1:0] vec_syndrome_dec;

  for (genvar way = 0; way < Ways; way++) begin : g_decode
    logic [TagCodeWidth-1:0] tag_code;
    logic [VecCodeWidth-1:0] vec_code;

    assign tag_code = rd_row_q[way*TagCodeWidth+:TagCodeWidth] ^
        flip_s2[way*TagCodeWidth+:TagCodeWidth];
    assign vec_code = rd_row_q[VecBase+way*VecCodeWidth+:VecCodeWidth] ^
        flip_s2[VecBase+way*VecCodeWidth+:VecCodeWidth];
    assign tag_check_read[way] = tag_code[TagWordWidth+:TagCheckWidth];
    assign vec_check_read[way] = vec_code[VecWordWidth+:VecCheckWidth];

    lse_secded_dec #(
        .DataWidth(TagWordWidth)
    ) u_tag_dec (
        .data          (tag_code[TagWordWidth-1:0]),
        .check         (tag_code[TagWordWidth+:TagCheckWidth]),
        .data_corrected(tag_dec[way]),
        .single_error  (tag_single_dec[way]),
        .double_error  (tag_double_dec[way]),
        .syndrome      (tag_syndrome_dec[way])
    );

    lse_secded_dec #(
        .DataWidth(VecWordWidth)
    ) u_vec_dec (
        .data          (vec_code[VecWordWidth-1:0]),
        .check         (vec_code[VecWordWidth+:VecCheckWidth]),
        .data_corrected(vec_dec[way]),
        .single_error  (vec_single_dec[way]),
        .double_error  (vec_double_dec[way]),
        .syndrome      (vec_syndrome_dec[way])
    );
  end

  logic [          Ways-1:0][ TagWordWidth-1:0] tag_s3;
  logic [          Ways-1:0][TagCheckWidth-1:0] tag_check_s3;
  logic [          Ways-1:0]                    tag_single_s3;
  logic [          Ways-1:0]                    tag_double_s3;
  logic [          Ways-1:0][TagCheckWidth-1:0] tag_syndrome_s3;
  logic [          Ways-1:0][ VecWordWidth-1:0] vec_s3;
  logic [          Ways-1:0][VecCheckWidth-1:0] vec_check_s3;
  logic [          Ways-1:0]                    vec_single_s3;
  logic [          Ways-1:0]                    vec_double_s3;
  logic [          Ways-1:0][VecCheckWidth-1:0] vec_syndrome_s3;
  logic                                         inj_valid_s3;
  logic                                         inj_double_s3;
  logic [WordIndexWidth-1:0]                    inj_word_s3;
  logic [      PosWidth-1:0]                    inj_pos1_s3;
  logic [      PosWidth-1:0]                    inj_pos2_s3;

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      tag_s3          <= tag_dec;
      tag_check_s3    <= tag_check_read;
      tag_single_s3   <= tag_single_dec;
      tag_double_s3   <= tag_double_dec;
      tag_syndrome_s3 <= tag_syndrome_dec;
      vec_s3          <= vec_dec;
      vec_check_s3    <= vec_check_read;
      vec_single_s3   <= vec_single_dec;
      vec_double_s3   <= vec_double_dec;
      vec_syndrome_s3 <= vec_syndrome_dec;
      inj_valid_s3    <= inj_valid_s2;
      inj_double_s3   <= inj_double_s2;
      inj_word_s3     <= inj_word_s2;
      inj_pos1_s3     <= inj_pos1_s2;
      inj_pos2_s3     <= inj_pos2_s2;
    end
  end

  // COMPARE
  // A hit on a way that waits for a rebuild, or whose vector word fails now,
  // is told apart here, so the decision does not wait for the vector flags.
  logic [Ways-1:0] hit_cmp;
  logic [Ways-1:0] pending_cmp;

  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      hit_cmp[way] = tag_s3[way][ValidBit] && !tag_s3[way][LostBit] && !tag_double_s3[way] &&
          (tag_s3[way][TagWordWidth-1:3] == lookup_tag_s3);
      pending_cmp[way] = tag_s3[way][PendingBit] || vec_double_s3[way];
    end
  end

  // LOOKUP SUMMARY
  // The clean hit way with its vector word and the lowest free, LOST and
  // pending ways are found here, a stage ahead of the decision that reads them.
  logic [        Ways-1:0] clean_cmp;
  logic                    hit_any_cmp;
  lse_hn_pkg::way_t        hit_way_cmp;
  logic [VecWordWidth-1:0] hit_vec_cmp;
  logic                    free_any_cmp;
  lse_hn_pkg::way_t        free_way_cmp;
  logic                    lost_any_cmp;
  lse_hn_pkg::way_t        lost_way_cmp;
  logic                    pending_any_cmp;
  lse_hn_pkg::way_t        pending_way_cmp;

  always_comb begin
    clean_cmp       = hit_cmp & ~pending_cmp;
    hit_any_cmp     = clean_cmp != '0;
    hit_way_cmp     = '0;
    hit_vec_cmp     = '0;
    free_any_cmp    = 1'b0;
    free_way_cmp    = '0;
    lost_any_cmp    = 1'b0;
    lost_way_cmp    = '0;
    pending_any_cmp = (hit_cmp & pending_cmp) != '0;
    pending_way_cmp = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      if (clean_cmp[way]) begin
        hit_way_cmp |= lse_hn_pkg::way_t'(way);
        hit_vec_cmp |= vec_s3[way];
      end
    end
    for (int way = Ways - 1; way >= 0; way--) begin
      if (!tag_s3[way][ValidBit] && !tag_double_s3[way]) begin
        free_any_cmp = 1'b1;
        free_way_cmp = lse_hn_pkg::way_t'(way);
      end
      if ((tag_s3[way][ValidBit] && tag_s3[way][LostBit]) || tag_double_s3[way] ||
          (hit_cmp[way] && pending_cmp[way])) begin
        lost_any_cmp = 1'b1;
        lost_way_cmp = lse_hn_pkg::way_t'(way);
      end
      if (hit_cmp[way] && pending_cmp[way]) pending_way_cmp = lse_hn_pkg::way_t'(way);
    end
  end

  logic [          Ways-1:0][TagCheckWidth-1:0] tag_check_s4;
  logic [          Ways-1:0][VecCheckWidth-1:0] vec_check_s4;
  logic                                         inj_valid_s4;
  logic                                         inj_double_s4;
  logic [WordIndexWidth-1:0]                    inj_word_s4;
  logic [      PosWidth-1:0]                    inj_pos1_s4;
  logic [      PosWidth-1:0]                    inj_pos2_s4;

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      res_tag_word     <= tag_s3;
      res_vec_word     <= vec_s3;
      res_hit          <= hit_cmp;
      res_tag_single   <= tag_single_s3;
      res_tag_double   <= tag_double_s3;
      res_vec_single   <= vec_single_s3;
      res_vec_double   <= vec_double_s3;
      res_tag_syndrome <= tag_syndrome_s3;
      res_vec_syndrome <= vec_syndrome_s3;
      res_hit_any      <= hit_any_cmp;
      res_hit_way      <= hit_way_cmp;
      res_hit_vec      <= hit_vec_cmp;
      res_free_any     <= free_any_cmp;
      res_free_way     <= free_way_cmp;
      res_lost_any     <= lost_any_cmp;
      res_lost_way     <= lost_way_cmp;
      res_pending_any  <= pending_any_cmp;
      res_pending_way  <= pending_way_cmp;
      tag_check_s4     <= tag_check_s3;
      vec_check_s4     <= vec_check_s3;
      inj_valid_s4     <= inj_valid_s3;
      inj_double_s4    <= inj_double_s3;
      inj_word_s4      <= inj_word_s3;
      inj_pos1_s4      <= inj_pos1_s3;
      inj_pos2_s4      <= inj_pos2_s3;
    end
  end

  assign res_valid = valid_s4;

  // WRITE-BACK
  logic [          Ways-1:0][ TagWordWidth-1:0] tag_s5;
  logic [          Ways-1:0][TagCheckWidth-1:0] tag_check_s5;
  logic [          Ways-1:0]                    tag_double_s5;
  logic [          Ways-1:0][ VecWordWidth-1:0] vec_s5;
  logic [          Ways-1:0][VecCheckWidth-1:0] vec_check_s5;
  logic [          Ways-1:0]                    vec_double_s5;
  logic                                         inj_valid_s5;
  logic                                         inj_double_s5;
  logic [WordIndexWidth-1:0]                    inj_word_s5;
  logic [      PosWidth-1:0]                    inj_pos1_s5;
  logic [      PosWidth-1:0]                    inj_pos2_s5;

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      tag_s5        <= res_tag_word;
      tag_check_s5  <= tag_check_s4;
      tag_double_s5 <= res_tag_double;
      vec_s5        <= res_vec_word;
      vec_check_s5  <= vec_check_s4;
      vec_double_s5 <= res_vec_double;
      inj_valid_s5  <= inj_valid_s4;
      inj_double_s5 <= inj_double_s4;
      inj_word_s5   <= inj_word_s4;
      inj_pos1_s5   <= inj_pos1_s4;
      inj_pos2_s5   <= inj_pos2_s4;
    end
  end

  function automatic logic injected_bit(logic [WordIndexWidth-1:0] word, logic [PosWidth-1:0] b,
                                        logic valid, logic double, logic [WordIndexWidth-1:0] index,
                                        logic [PosWidth-1:0] pos1, logic [PosWidth-1:0] pos2);
    return valid && (index == word) && ((pos1 == b) || (double && (pos2 == b)));
  endfunction

  // A word with a double-bit error that the caller leaves alone is written back
  // as stored, with any injected flips undone, so the error stays visible and an
  // injected one is not stored.
  logic [RowWidth-1:0] wb_row;

  for (genvar way = 0; way < Ways; way++) begin : g_encode
    logic [ TagWordWidth-1:0] tag_enc_word;
    logic [TagCheckWidth-1:0] tag_enc_check;
    logic [ TagCodeWidth-1:0] tag_unflip;
    logic [ VecWordWidth-1:0] vec_enc_word;
    logic [VecCheckWidth-1:0] vec_enc_check;
    logic [ VecCodeWidth-1:0] vec_unflip;

    assign tag_enc_word = wb_tag_en[way] ? wb_tag_word[way] : tag_s5[way];
    assign vec_enc_word = wb_vec_en[way] ? wb_vec_word[way] : vec_s5[way];

    lse_secded_enc #(
        .DataWidth(TagWordWidth)
    ) u_tag_enc (
        .data (tag_enc_word),
        .check(tag_enc_check)
    );

    lse_secded_enc #(
        .DataWidth(VecWordWidth)
    ) u_vec_enc (
        .data (vec_enc_word),
        .check(vec_enc_check)
    );

    always_comb begin
      for (int unsigned b = 0; b < TagCodeWidth; b++) begin
        tag_unflip[b] = injected_bit(
          WordIndexWidth'(way),
          PosWidth'(b),
          inj_valid_s5,
          inj_double_s5,
          inj_word_s5,
          inj_pos1_s5,
          inj_pos2_s5
        );
      end
      for (int unsigned b = 0; b < VecCodeWidth; b++) begin
        vec_unflip[b] = injected_bit(
          WordIndexWidth'(Ways + way),
          PosWidth'(b),
          inj_valid_s5,
          inj_double_s5,
          inj_word_s5,
          inj_pos1_s5,
          inj_pos2_s5
        );
      end
    end

    assign wb_row[way*TagCodeWidth+:TagCodeWidth] = (!wb_tag_en[way] && tag_double_s5[way]) ?
        ({tag_check_s5[way], tag_s5[way]} ^ tag_unflip) : {tag_enc_check, tag_enc_word};
    assign wb_row[VecBase+way*VecCodeWidth+:VecCodeWidth] =
        (!wb_vec_en[way] && vec_double_s5[way]) ?
        ({vec_check_s5[way], vec_s5[way]} ^ vec_unflip) : {vec_enc_check, vec_enc_word};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= wb_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wb_valid) begin
      wr_set_q <= wb_set;
      wr_row_q <= wb_row;
    end
  end

endmodule
