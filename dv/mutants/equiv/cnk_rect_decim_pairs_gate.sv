// Decimator as cnk_rect drives it. Its samples come from the blend stage
// through a queue, and the blend stage sends two pixels in every transfer.
// The descriptor check passes widths of MIN_WIDTH to MAX_WIDTH only. With
// a width outside that range the row RAM would be addressed past its end, and
// the two copies of the miter would read different undefined words there.
module cnk_rect_decim_pairs_gate
  import cnk_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_start,
    input logic     i_clear,
    input logic     i_coarse,
    input cnk_col_t i_width,

    input  logic      i_pix_valid,
    output logic      o_pix_ready,
    input  cnk_rpix_t i_pix,

    output logic      o_pix_valid,
    input  logic      i_pix_ready,
    output cnk_rpix_t o_pix,

    output cnk_ecc_evt_t o_ecc
);

  cnk_col_t  width;
  cnk_rpix_t pix;

  assign width = (i_width < cnk_col_t'(MIN_WIDTH) || i_width > cnk_col_t'(MAX_WIDTH)) ?
      cnk_col_t'(MAX_WIDTH) : i_width;

  always_comb begin
    pix     = i_pix;
    pix.two = 1'b1;
  end

  cnk_rect_decim u_decim (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (i_start),
      .i_clear    (i_clear),
      .i_coarse   (i_coarse),
      .i_width    (width),
      .i_pix_valid(i_pix_valid),
      .o_pix_ready(o_pix_ready),
      .i_pix      (pix),
      .o_pix_valid(o_pix_valid),
      .i_pix_ready(i_pix_ready),
      .o_pix      (o_pix),
      .o_ecc      (o_ecc)
  );

endmodule
