// Hsiao SECDED encoder, check bits above the unchanged data bits
module cnk_secded_enc #(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned CODE_W = DATA_W + cnk_secded_pkg::secded_check_width(DATA_W)
) (
    input  logic [DATA_W-1:0] i_data,
    output logic [CODE_W-1:0] o_code
);

  localparam int unsigned CHECK_W = CODE_W - DATA_W;

  typedef logic [CHECK_W-1:0][DATA_W-1:0] row_masks_t;

  // Parity-check rows
  function automatic row_masks_t build_row_masks();
    row_masks_t masks = '0;
    cnk_secded_pkg::secded_column_t column = '0;
    for (int unsigned index = 0; index < DATA_W; index++) begin
      column = cnk_secded_pkg::secded_next_column(CHECK_W, column);
      for (int unsigned row = 0; row < CHECK_W; row++) begin
        masks[row][index] = column[row];
      end
    end
    return masks;
  endfunction

  localparam row_masks_t ROW_MASKS = build_row_masks();

  // Check bits
  for (genvar row = 0; row < CHECK_W; row++) begin : g_check
    assign o_code[DATA_W+row] = ^(i_data & ROW_MASKS[row]);
  end

  assign o_code[DATA_W-1:0] = i_data;

endmodule
