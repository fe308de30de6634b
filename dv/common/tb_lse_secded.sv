module tb;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  `include "tb_common.svh"

  // One encoder and decoder pair per width, driven one case at a time.
  localparam int unsigned Widths = 4;
  localparam int unsigned DataWidths[Widths] = '{64, 26, 20, 40};
  localparam int unsigned MaxData = 64;
  localparam int unsigned MaxCheck = 8;
  localparam int unsigned WordsPerWidth = 24;

  logic [Widths-1:0][MaxData-1:0] data;
  logic [Widths-1:0][MaxCheck-1:0] check_bits;
  logic [Widths-1:0][MaxData-1:0] data_flip;
  logic [Widths-1:0][MaxCheck-1:0] check_flip;
  logic [Widths-1:0][MaxData-1:0] data_corrected;
  logic [Widths-1:0] single_error;
  logic [Widths-1:0] double_error;
  logic [Widths-1:0][MaxCheck-1:0] syndrome;

  for (genvar w = 0; w < Widths; w++) begin : g_width
    localparam int unsigned DataWidth = DataWidths[w];
    localparam int unsigned CheckWidth = lse_secded_pkg::check_width(DataWidth);

    logic [CheckWidth-1:0] check_enc;
    logic [CheckWidth-1:0] syndrome_dec;
    logic [ DataWidth-1:0] corrected_dec;

    lse_secded_enc #(
        .DataWidth(DataWidth)
    ) u_enc (
        .data (data[w][DataWidth-1:0]),
        .check(check_enc)
    );

    lse_secded_dec #(
        .DataWidth(DataWidth)
    ) u_dec (
        .data(data[w][DataWidth-1:0] ^ data_flip[w][DataWidth-1:0]),
        .check(check_enc ^ check_flip[w][CheckWidth-1:0]),
        .data_corrected(corrected_dec),
        .single_error(single_error[w]),
        .double_error(double_error[w]),
        .syndrome(syndrome_dec)
    );

    assign check_bits[w] = MaxCheck'(check_enc);
    assign syndrome[w] = MaxCheck'(syndrome_dec);
    assign data_corrected[w] = MaxData'(corrected_dec);
  end

  function automatic int unsigned check_width_of(int unsigned w);
    return $clog2(DataWidths[w] + $clog2(DataWidths[w]) + 1) + 1;
  endfunction

  // Flip codeword bit position (data bits first, then check bits).
  task automatic flip(int unsigned w, int unsigned position);
    if (position < DataWidths[w]) data_flip[w][position] ^= 1'b1;
    else check_flip[w][position-DataWidths[w]] ^= 1'b1;
  endtask

  task automatic clean_case(int unsigned w);
    data_flip[w]  = '0;
    check_flip[w] = '0;
    #1;
    check(!single_error[w] && !double_error[w] && syndrome[w] == '0 && data_corrected[w] == data[w],
          $sformatf("width %0d clean word flagged", DataWidths[w]));
  endtask

  task automatic single_case(int unsigned w, int unsigned position);
    data_flip[w]  = '0;
    check_flip[w] = '0;
    flip(w, position);
    #1;
    check(single_error[w] && !double_error[w] && data_corrected[w] == data[w] && syndrome[w] != '0,
          $sformatf(
          "width %0d single error at %0d: single %b double %b",
          DataWidths[w],
          position,
          single_error[w],
          double_error[w]
          ));
    if (position >= DataWidths[w]) begin
      check(syndrome[w] == MaxCheck'(1) << (position - DataWidths[w]), $sformatf(
            "width %0d check bit %0d syndrome %b", DataWidths[w], position, syndrome[w]));
    end
  endtask

  task automatic double_case(int unsigned w, int unsigned first, int unsigned second);
    data_flip[w]  = '0;
    check_flip[w] = '0;
    flip(w, first);
    flip(w, second);
    #1;
    check(!single_error[w] && double_error[w] && syndrome[w] != '0, $sformatf(
          "width %0d double error at %0d, %0d", DataWidths[w], first, second));
  endtask

  initial begin
    seed_from_plusarg(41);
    data = '0;
    data_flip = '0;
    check_flip = '0;

    for (int unsigned w = 0; w < Widths; w++) begin
      automatic int unsigned positions = DataWidths[w] + check_width_of(w);
      check(lse_secded_pkg::check_width(DataWidths[w]) == check_width_of(w), "check width");
      for (int unsigned word = 0; word < WordsPerWidth; word++) begin
        logic [MaxData-1:0] value;
        value = {rand32(), rand32()};
        if (word == 0) value = '0;
        if (word == 1) value = '1;
        data[w] = value & ((MaxData'(1) << DataWidths[w]) - 1'b1);
        if (DataWidths[w] == MaxData) data[w] = value;
        clean_case(w);
        for (int unsigned first = 0; first < positions; first++) begin
          single_case(w, first);
          for (int unsigned second = first + 1; second < positions; second++) begin
            double_case(w, first, second);
          end
        end
      end
    end
    finish_test();
  end

  initial watchdog(100000);

endmodule
