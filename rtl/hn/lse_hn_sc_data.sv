// System cache data array.
module lse_hn_sc_data #(
    parameter int unsigned Sets = 1024,
    parameter bit Sweep = 1'b1,
    parameter int unsigned Ways = lse_pkg::ScWays,
    localparam int unsigned Banks = 4,
    localparam int unsigned SetWidth = $clog2(Sets),
    localparam int unsigned WayWidth = $clog2(lse_pkg::ScWays),  // way numbers of the largest slice
    localparam int unsigned Granules = 8,
    localparam int unsigned LineWidth = Granules * lse_pkg::GranuleWidth,
    localparam int unsigned CheckWidth = lse_secded_pkg::check_width(lse_pkg::GranuleWidth + 1)
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    output logic                                              sweep_done,
    output logic              [    Banks-1:0]                 bank_busy,
    input  logic                                              rd_valid,
    input  logic                                              rd_keep,          // the read is used
    input  logic              [ SetWidth-1:0]                 rd_set,
    input  logic              [ WayWidth-1:0]                 rd_way,
    output logic                                              rd_res_valid,
    output logic              [LineWidth-1:0]                 rd_res_line,
    output logic              [ Granules-1:0]                 rd_res_poison,
    output logic              [ Granules-1:0]                 rd_res_single,
    output logic              [ Granules-1:0]                 rd_res_double,
    output logic              [ Granules-1:0][CheckWidth-1:0] rd_res_syndrome,
    input  logic                                              wr_valid,
    input  logic              [ SetWidth-1:0]                 wr_set,
    input  logic              [ WayWidth-1:0]                 wr_way,
    input  logic              [LineWidth-1:0]                 wr_line,
    input  logic              [ Granules-1:0]                 wr_poison,
    input  lse_pkg::cfg_req_t                                 cfg_req,
    output lse_pkg::cfg_rsp_t                                 cfg_rsp
);

  localparam int unsigned GranuleWidth = lse_pkg::GranuleWidth;
  localparam int unsigned PayloadWidth = GranuleWidth + 1;  // data and poison
  localparam int unsigned CodeWidth = PayloadWidth + CheckWidth;
  localparam int unsigned WordWidth = Granules * CodeWidth;
  localparam int unsigned Rows = (Sets / Banks) * Ways;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned WayBits = $clog2(Ways);
  localparam int unsigned GranuleIndexWidth = $clog2(Granules);
  localparam int unsigned PosWidth = $clog2(CodeWidth);

  // Ways are a power of two, and the way of a build with fewer than the
  // layout's 16 has its upper bits at zero.
  function automatic logic [RowWidth-1:0] row_of(logic [SetWidth-1:0] set,
                                                 logic [WayWidth-1:0] way);
    return RowWidth'(((SetWidth + WayWidth)'(set >> 2) << WayBits) | (SetWidth + WayWidth)'(way));
  endfunction

  // BANKS
  logic                 wr_valid_q;
  logic [ SetWidth-1:0] wr_set_q;
  logic [ WayWidth-1:0] wr_way_q;
  logic [WordWidth-1:0] wr_word_q;
  logic [WordWidth-1:0] rd_word_q;

  // One RAM per row of 2048-word macros keeps the fan-out of each address pin
  // driver at one macro row.
  lse_hn_arr_banks #(
      .Rows    (Rows),
      .Width   (WordWidth),
      .Sweep   (Sweep),
      .PartRows((Rows > 2048) ? 2048 : Rows)
  ) u_banks (
      .clk       (clk),
      .rst_n     (rst_n),
      .sweep_done(sweep_done),
      .bank_busy (bank_busy),
      .rd_valid  (rd_valid),
      .rd_bank   (rd_set[1:0]),
      .rd_row    (row_of(rd_set, rd_way)),
      .rd_data_q (rd_word_q),
      .wr_valid  (wr_valid_q),
      .wr_bank   (wr_set_q[1:0]),
      .wr_row    (row_of(wr_set_q, wr_way_q)),
      .wr_data   (wr_word_q)
  );

  // INJECTION
  logic                         valid_s1;
  logic                         keep_s1;  // a used read, the only kind injected
  logic                         valid_s2;
  logic                         valid_s3;
  logic [        WordWidth-1:0] flip_s2;
  logic                         inj_valid_unused;
  logic                         inj_double_unused;
  logic [GranuleIndexWidth-1:0] inj_word_unused;
  logic [         PosWidth-1:0] inj_pos1_unused;
  logic [         PosWidth-1:0] inj_pos2_unused;

  lse_hn_inject #(
      .WordsA(Granules),
      .WidthA(CodeWidth)
  ) u_inject (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_req     (cfg_req),
      .cfg_rsp     (cfg_rsp),
      .read_fire   (keep_s1),
      .flip_q      (flip_s2),
      .inj_valid_q (inj_valid_unused),
      .inj_double_q(inj_double_unused),
      .inj_word_q  (inj_word_unused),
      .inj_pos1_q  (inj_pos1_unused),
      .inj_pos2_q  (inj_pos2_unused)
  );

  // READ PIPELINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      keep_s1  <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= rd_valid;
      keep_s1  <= rd_valid && rd_keep;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  // DECODE
  logic [Granules-1:0][GranuleWidth-1:0] data_dec;
  logic [Granules-1:0]                   poison_dec;
  logic [Granules-1:0]                   single_dec;
  logic [Granules-1:0]                   double_dec;
  logic [Granules-1:0][  CheckWidth-1:0] syndrome_dec;

  for (genvar granule = 0; granule < Granules; granule++) begin : g_decode
    logic [   CodeWidth-1:0] code;
    logic [PayloadWidth-1:0] payload;

    assign code = rd_word_q[granule*CodeWidth+:CodeWidth] ^ flip_s2[granule*CodeWidth+:CodeWidth];

    lse_secded_dec #(
        .DataWidth(PayloadWidth)
    ) u_dec (
        .data          (code[PayloadWidth-1:0]),
        .check         (code[PayloadWidth+:CheckWidth]),
        .data_corrected(payload),
        .single_error  (single_dec[granule]),
        .double_error  (double_dec[granule]),
        .syndrome      (syndrome_dec[granule])
    );

    assign data_dec[granule]   = payload[GranuleWidth-1:0];
    assign poison_dec[granule] = payload[GranuleWidth] || double_dec[granule];
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      rd_res_line     <= data_dec;
      rd_res_poison   <= poison_dec;
      rd_res_single   <= single_dec;
      rd_res_double   <= double_dec;
      rd_res_syndrome <= syndrome_dec;
    end
  end

  assign rd_res_valid = valid_s3;

  // WRITE
  logic [WordWidth-1:0] wr_word;

  for (genvar granule = 0; granule < Granules; granule++) begin : g_encode
    logic [PayloadWidth-1:0] payload;
    logic [  CheckWidth-1:0] check;

    assign payload = {wr_poison[granule], wr_line[granule*GranuleWidth+:GranuleWidth]};

    lse_secded_enc #(
        .DataWidth(PayloadWidth)
    ) u_enc (
        .data (payload),
        .check(check)
    );

    assign wr_word[granule*CodeWidth+:CodeWidth] = {check, payload};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      wr_set_q  <= wr_set;
      wr_way_q  <= wr_way;
      wr_word_q <= wr_word;
    end
  end

endmodule
