// System cache tag array.
module lse_hn_sc_tags #(
    parameter int unsigned Sets = 1024,
    parameter int unsigned Ways = lse_pkg::ScWays,
    localparam int unsigned Banks = 4,
    localparam int unsigned SetWidth = $clog2(Sets),
    localparam int unsigned TagWidth = lse_pkg::LineAddrWidth - SetWidth,
    localparam int unsigned WordWidth = TagWidth + 2,
    localparam int unsigned StoreWidth = WordWidth + 2,
    localparam int unsigned CheckWidth = lse_secded_pkg::check_width(StoreWidth)
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    output logic                                               sweep_done,
    output logic                [   Banks-1:0]                 bank_busy,
    input  logic                                               lkp_valid,
    input  lse_pkg::line_addr_t                                lkp_addr,
    output logic                                               res_valid,
    output logic                [    Ways-1:0][ WordWidth-1:0] res_word,
    output logic                [    Ways-1:0]                 res_hit,
    output logic                [    Ways-1:0]                 res_single,
    output logic                [    Ways-1:0]                 res_double,
    output logic                [    Ways-1:0][CheckWidth-1:0] res_syndrome,
    output logic                [    Ways-1:0]                 early_valid,
    output logic                [    Ways-1:0]                 early_double,
    input  logic                                               wb_valid,
    input  logic                [SetWidth-1:0]                 wb_set,
    input  logic                [    Ways-1:0]                 wb_way_en,
    input  logic                [    Ways-1:0][ WordWidth-1:0] wb_word,
    input  lse_pkg::cfg_req_t                                  cfg_req,
    output lse_pkg::cfg_rsp_t                                  cfg_rsp
);

  localparam int unsigned CodeWidth = StoreWidth + CheckWidth;
  localparam int unsigned RowWidth = Ways * CodeWidth;
  localparam int unsigned Rows = Sets / Banks;
  localparam int unsigned RowAddrWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned WayWidth = (Ways > 1) ? $clog2(Ways) : 1;
  localparam int unsigned PosWidth = $clog2(CodeWidth);

  localparam int unsigned ValidBit = 0;
  localparam int unsigned DirtyBit = 1;

  // DIRTY COPIES
  // The dirty bit is stored three times, two copies above the tag. Two flips
  // cannot clear all three copies of a dirty line, and leave one copy set only
  // when they hit the other two, which gives their pair syndrome. A word with a
  // double-bit error therefore reads clean when no copy is set, or when one is
  // and the syndrome is not that of the other pair. Anything else reads dirty.
  localparam int unsigned CopyBit = WordWidth;

  function automatic logic [CheckWidth-1:0] pair_syndrome(int unsigned first, int unsigned second);
    logic [CheckWidth-1:0] first_column;
    logic [CheckWidth-1:0] second_column;
    first_column  = CheckWidth'(lse_secded_pkg::column(StoreWidth, first));
    second_column = CheckWidth'(lse_secded_pkg::column(StoreWidth, second));
    return first_column ^ second_column;
  endfunction

  localparam logic [CheckWidth-1:0] SyndromeCopies = pair_syndrome(CopyBit, CopyBit + 1);
  localparam logic [CheckWidth-1:0] SyndromeDirtyHigh = pair_syndrome(DirtyBit, CopyBit + 1);
  localparam logic [CheckWidth-1:0] SyndromeDirtyLow = pair_syndrome(DirtyBit, CopyBit);

  function automatic logic [StoreWidth-1:0] store_of(logic [WordWidth-1:0] word);
    return {word[DirtyBit], word[DirtyBit], word};
  endfunction

  function automatic logic [WordWidth-1:0] word_of(logic [StoreWidth-1:0] stored, logic double,
                                                   logic [CheckWidth-1:0] syndrome);
    logic [WordWidth-1:0] word;
    logic [2:0] copies;
    logic clean_flip;
    copies = {stored[CopyBit+1], stored[CopyBit], stored[DirtyBit]};
    unique case (copies)
      3'b001:  clean_flip = syndrome != SyndromeCopies;
      3'b010:  clean_flip = syndrome != SyndromeDirtyHigh;
      3'b100:  clean_flip = syndrome != SyndromeDirtyLow;
      default: clean_flip = 1'b0;
    endcase
    word = stored[WordWidth-1:0];
    word[DirtyBit] = (copies != '0) && !(double && clean_flip);
    return word;
  endfunction

  function automatic logic [RowAddrWidth-1:0] row_of(logic [SetWidth-1:0] set);
    return RowAddrWidth'(set >> 2);
  endfunction

  logic [SetWidth-1:0] lkp_set;

  assign lkp_set = lkp_addr[SetWidth-1:0];

  // BANKS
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
  logic                valid_s1;
  logic [RowWidth-1:0] flip_s2;
  logic                inj_valid_s2;
  logic                inj_double_s2;
  logic [WayWidth-1:0] inj_way_s2;
  logic [PosWidth-1:0] inj_pos1_s2;
  logic [PosWidth-1:0] inj_pos2_s2;

  lse_hn_inject #(
      .WordsA(Ways),
      .WidthA(CodeWidth)
  ) u_inject (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_req     (cfg_req),
      .cfg_rsp     (cfg_rsp),
      .read_fire   (valid_s1),
      .flip_q      (flip_s2),
      .inj_valid_q (inj_valid_s2),
      .inj_double_q(inj_double_s2),
      .inj_word_q  (inj_way_s2),
      .inj_pos1_q  (inj_pos1_s2),
      .inj_pos2_q  (inj_pos2_s2)
  );

  // LOOKUP PIPELINE
  logic                valid_s2;
  logic                valid_s3;
  logic                valid_s4;
  logic [TagWidth-1:0] tag_s1;
  logic [TagWidth-1:0] tag_s2;
  logic [TagWidth-1:0] tag_s3;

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
    if (lkp_valid) tag_s1 <= lkp_addr[lse_pkg::LineAddrWidth-1:SetWidth];
    if (valid_s1) tag_s2 <= tag_s1;
    if (valid_s2) tag_s3 <= tag_s2;
  end

  // DECODE
  logic [Ways-1:0][StoreWidth-1:0] word_dec;
  logic [Ways-1:0][CheckWidth-1:0] check_read;
  logic [Ways-1:0]                 single_dec;
  logic [Ways-1:0]                 double_dec;
  logic [Ways-1:0][CheckWidth-1:0] syndrome_dec;

  for (genvar way = 0; way < Ways; way++) begin : g_decode
    logic [CodeWidth-1:0] code;

    assign code = rd_row_q[way*CodeWidth+:CodeWidth] ^ flip_s2[way*CodeWidth+:CodeWidth];
    assign check_read[way] = code[StoreWidth+:CheckWidth];

    lse_secded_dec #(
        .DataWidth(StoreWidth)
    ) u_dec (
        .data          (code[StoreWidth-1:0]),
        .check         (code[StoreWidth+:CheckWidth]),
        .data_corrected(word_dec[way]),
        .single_error  (single_dec[way]),
        .double_error  (double_dec[way]),
        .syndrome      (syndrome_dec[way])
    );
  end

  logic [    Ways-1:0][StoreWidth-1:0] word_s3;
  logic [    Ways-1:0][CheckWidth-1:0] check_s3;
  logic [    Ways-1:0]                 single_s3;
  logic [    Ways-1:0]                 double_s3;
  logic [    Ways-1:0][CheckWidth-1:0] syndrome_s3;
  logic                                inj_valid_s3;
  logic                                inj_double_s3;
  logic [WayWidth-1:0]                 inj_way_s3;
  logic [PosWidth-1:0]                 inj_pos1_s3;
  logic [PosWidth-1:0]                 inj_pos2_s3;

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      word_s3       <= word_dec;
      check_s3      <= check_read;
      single_s3     <= single_dec;
      double_s3     <= double_dec;
      syndrome_s3   <= syndrome_dec;
      inj_valid_s3  <= inj_valid_s2;
      inj_double_s3 <= inj_double_s2;
      inj_way_s3    <= inj_way_s2;
      inj_pos1_s3   <= inj_pos1_s2;
      inj_pos2_s3   <= inj_pos2_s2;
    end
  end

  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) early_valid[way] = word_s3[way][ValidBit];
  end

  assign early_double = double_s3;

  // COMPARE
  logic [Ways-1:0] hit_cmp;

  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      hit_cmp[way] = word_s3[way][ValidBit] && !double_s3[way] &&
          (word_s3[way][WordWidth-1:2] == tag_s3);
    end
  end

  logic [    Ways-1:0][StoreWidth-1:0] store_s4;
  logic [    Ways-1:0][CheckWidth-1:0] check_s4;
  logic                                inj_valid_s4;
  logic                                inj_double_s4;
  logic [WayWidth-1:0]                 inj_way_s4;
  logic [PosWidth-1:0]                 inj_pos1_s4;
  logic [PosWidth-1:0]                 inj_pos2_s4;

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        res_word[way] <= word_of(word_s3[way], double_s3[way], syndrome_s3[way]);
      end
      store_s4      <= word_s3;
      res_hit       <= hit_cmp;
      res_single    <= single_s3;
      res_double    <= double_s3;
      res_syndrome  <= syndrome_s3;
      check_s4      <= check_s3;
      inj_valid_s4  <= inj_valid_s3;
      inj_double_s4 <= inj_double_s3;
      inj_way_s4    <= inj_way_s3;
      inj_pos1_s4   <= inj_pos1_s3;
      inj_pos2_s4   <= inj_pos2_s3;
    end
  end

  assign res_valid = valid_s4;

  // WRITE-BACK
  logic [    Ways-1:0][StoreWidth-1:0] word_s5;
  logic [    Ways-1:0][CheckWidth-1:0] check_s5;
  logic [    Ways-1:0]                 double_s5;
  logic                                inj_valid_s5;
  logic                                inj_double_s5;
  logic [WayWidth-1:0]                 inj_way_s5;
  logic [PosWidth-1:0]                 inj_pos1_s5;
  logic [PosWidth-1:0]                 inj_pos2_s5;

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      word_s5       <= store_s4;
      check_s5      <= check_s4;
      double_s5     <= res_double;
      inj_valid_s5  <= inj_valid_s4;
      inj_double_s5 <= inj_double_s4;
      inj_way_s5    <= inj_way_s4;
      inj_pos1_s5   <= inj_pos1_s4;
      inj_pos2_s5   <= inj_pos2_s4;
    end
  end

  // A way with a double-bit error that the caller leaves alone is written back
  // as stored, with any injected flips undone, so the error stays visible and an
  // injected one is not stored.
  logic [RowWidth-1:0] wb_row;

  for (genvar way = 0; way < Ways; way++) begin : g_encode
    logic [StoreWidth-1:0] enc_word;
    logic [CheckWidth-1:0] enc_check;
    logic [ CodeWidth-1:0] unflip;

    assign enc_word = wb_way_en[way] ? store_of(wb_word[way]) : word_s5[way];

    lse_secded_enc #(
        .DataWidth(StoreWidth)
    ) u_enc (
        .data (enc_word),
        .check(enc_check)
    );

    always_comb begin
      for (int unsigned b = 0; b < CodeWidth; b++) begin
        unflip[b] = inj_valid_s5 && (inj_way_s5 == WayWidth'(way)) &&
            ((inj_pos1_s5 == PosWidth'(b)) || (inj_double_s5 && (inj_pos2_s5 == PosWidth'(b))));
      end
    end

    assign wb_row[way*CodeWidth+:CodeWidth] = (!wb_way_en[way] && double_s5[way]) ?
        ({check_s5[way], word_s5[way]} ^ unflip) : {enc_check, enc_word};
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
