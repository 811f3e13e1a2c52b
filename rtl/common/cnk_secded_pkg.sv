// SECDED code construction shared by the encoder and decoder
package cnk_secded_pkg;

  // Widest check field a column can describe
  localparam int unsigned SECDED_MAX_CHECK_W = 16;

  typedef logic [SECDED_MAX_CHECK_W-1:0] secded_column_t;

  // Extended Hamming check width, also used by the Hsiao code
  function automatic int unsigned secded_check_width(int unsigned data_width);
    int unsigned hamming_bits = 1;
    while ((32'd1 << hamming_bits) < data_width + hamming_bits + 1) begin
      hamming_bits++;
    end
    return hamming_bits + 1;
  endfunction

  // Next Hsiao column after the given one. Columns are the odd-weight vectors of
  // weight three and up, lightest first and in increasing value within a weight.
  // Pass zero to get the first column. Zero comes back once the vectors run out.
  function automatic secded_column_t secded_next_column(int unsigned check_width,
                                                        secded_column_t column);
    int unsigned weight = unsigned'($countones(column));
    int unsigned value = 32'(column) + 32'd1;
    if (weight < 3) begin
      weight = 3;
      value  = 0;
    end
    while (weight <= check_width) begin
      for (; value < (32'd1 << check_width); value++) begin
        if (unsigned'($countones(value)) == weight) begin
          return secded_column_t'(value);
        end
      end
      weight += 2;
      value = 0;
    end
    return '0;
  endfunction

endpackage
