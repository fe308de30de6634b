// Hsiao SECDED code construction shared by the encoder and the decoder.
package lse_secded_pkg;

  localparam int unsigned MaxCheckWidth = 16;

  function automatic int unsigned check_width(int unsigned data_width);
    return $clog2(data_width + $clog2(data_width) + 1) + 1;
  endfunction

  function automatic int unsigned popcount(logic [MaxCheckWidth-1:0] value);
    int unsigned ones = 0;
    for (int unsigned i = 0; i < MaxCheckWidth; i++) ones += value[i];
    return ones;
  endfunction

  // Column of data bit index in the parity check matrix. Columns are the odd
  // weight values of three or more ones, lightest first and in ascending order
  // within a weight, so every column differs from a check bit column and from
  // the sum of any two columns.
  function automatic logic [MaxCheckWidth-1:0] column(int unsigned data_width, int unsigned index);
    int unsigned width = check_width(data_width);
    int unsigned found = 0;
    for (int unsigned weight = 3; weight <= width; weight += 2) begin
      for (int unsigned value = 1; value < (1 << width); value++) begin
        if (popcount(MaxCheckWidth'(value)) == weight) begin
          if (found == index) return MaxCheckWidth'(value);
          found++;
        end
      end
    end
    return '0;
  endfunction

endpackage
