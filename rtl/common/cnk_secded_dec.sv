// Hsiao SECDED decoder. A syndrome equal to a data column flips that data bit
// and a weight-one syndrome marks a bad check bit, both reported as corrected.
// Every other non-zero syndrome, which covers all double errors, is reported as
// uncorrectable and the data bits pass through unchanged.
module cnk_secded_dec #(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned CODE_W = DATA_W + cnk_secded_pkg::secded_check_width(DATA_W)
) (
    input  logic [CODE_W-1:0] i_code,
    output logic [DATA_W-1:0] o_data,
    output logic              o_corr,
    output logic              o_uncorr
);

  localparam int unsigned CHECK_W = CODE_W - DATA_W;

  typedef logic [DATA_W-1:0][CHECK_W-1:0] columns_t;

  // Parity-check columns
  function automatic columns_t build_columns();
    columns_t columns = '0;
    cnk_secded_pkg::secded_column_t column = '0;
    for (int unsigned index = 0; index < DATA_W; index++) begin
      column = cnk_secded_pkg::secded_next_column(CHECK_W, column);
      columns[index] = column[CHECK_W-1:0];
    end
    return columns;
  endfunction

  localparam columns_t COLUMNS = build_columns();

  /* verilator lint_off UNUSEDSIGNAL */  // only the check field of the re-encoded word is compared
  logic [ CODE_W-1:0] recoded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CHECK_W-1:0] syndrome;
  logic [ DATA_W-1:0] flip;
  logic [CHECK_W-1:0] check_flip;

  // Syndrome
  cnk_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data(i_code[DATA_W-1:0]),
      .o_code(recoded)
  );

  assign syndrome = recoded[CODE_W-1:DATA_W] ^ i_code[CODE_W-1:DATA_W];

  // Error location
  for (genvar index = 0; index < DATA_W; index++) begin : g_locate
    assign flip[index] = syndrome == COLUMNS[index];
  end

  for (genvar row = 0; row < CHECK_W; row++) begin : g_check_locate
    assign check_flip[row] = syndrome == (CHECK_W'(1'b1) << row);
  end

  // Correction and flags
  assign o_data   = i_code[DATA_W-1:0] ^ flip;
  assign o_corr   = (|flip) | (|check_flip);
  assign o_uncorr = (|syndrome) & ~o_corr;

endmodule
