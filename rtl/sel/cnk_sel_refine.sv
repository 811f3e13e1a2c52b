// Codes and sub-pixel offset of a decided pixel. The first stage applies the
// code priority and forms the parabola's numerator and denominator, the
// divider turns them into a quotient, and the last stage adds the offset to
// 16 x dint. The numerator carries a bias of 16 x den, so it is never
// negative, and the floor of the signed fit is the quotient minus 8. In the
// fine pass of a 384-level job the field is rounded to 1/8 pixel.
module cnk_sel_refine
  import cnk_pkg::*;
  import cnk_sel_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_clear,
    input logic [ DINT_W-1:0] i_dmin,
    input logic               i_eight_path,
    input logic               i_fine,
    input logic               i_subpix_en,
    input logic               i_uniq_en,
    input logic [RATIO_W-1:0] i_uniq_ratio,
    input logic               i_conf_en,
    input logic [SHIFT_W-1:0] i_conf_shift,

    input  cnk_sel_pixel_t i_pixel,
    output cnk_disp_t      o_disp
);

  localparam int unsigned DIV_STAGES = QUOTIENT_W;
  localparam int unsigned OFFSET_W = QUOTIENT_W + 1;

  logic         [    TSUM_W-1:0] margin;
  logic         [    TSUM_W-1:0] shifted_margin;
  logic         [    CONF_W-1:0] conf;
  logic                          ambiguous;
  logic         [    CODE_W-1:0] code;
  logic         [     DEN_W-1:0] den;
  cnk_sel_fit_t                  fit;
  logic         [   NUMER_W-1:0] numer;
  cnk_sel_fit_t                  fit_r;
  logic         [   NUMER_W-1:0] numer_r;
  logic         [ DIVISOR_W-1:0] divisor_r;
  cnk_sel_fit_t [  DIV_STAGES:1] pipe_r;
  cnk_sel_fit_t                  done;
  logic                          quotient_valid;
  logic         [QUOTIENT_W-1:0] quotient;
  logic signed  [  OFFSET_W-1:0] offset;
  logic signed  [  OFFSET_W-1:0] eighth_offset;
  logic         [  DISP16_W-1:0] sixteenths;
  logic         [  DISP16_W-1:0] eighths;
  logic         [  DISP16_W-1:0] disp16;
  cnk_disp_t                     disp_r;

  // Confidence level
  always_comb begin
    if (i_pixel.second.found) begin
      margin = i_pixel.second.cost - i_pixel.best;
    end else if (i_eight_path) begin
      margin = NO_SECOND_EIGHT_PATH;
    end else begin
      margin = NO_SECOND_FOUR_PATH;
    end
    shifted_margin = margin >> i_conf_shift;
    conf = (shifted_margin > TSUM_W'(CONF_MAX)) ? CONF_W'(CONF_MAX) : shifted_margin[CONF_W-1:0];
  end

  // Uniqueness test
  assign ambiguous = i_uniq_en && i_pixel.second.found
      && ((PRODUCT_W'(i_pixel.second.cost) << 4)
          < (PRODUCT_W'(i_pixel.best) * PRODUCT_W'({1'b1, i_uniq_ratio})));

  // Codes in priority order
  always_comb begin
    if (i_pixel.left_flag) begin
      code = CODE_OUTSIDE;
    end else if (!i_pixel.found) begin
      code = CODE_NO_MATCH;
    end else if (ambiguous) begin
      code = CODE_UNIQUE;
    end else if (i_conf_en) begin
      code = CODE_W'(conf);
    end else begin
      code = '0;
    end
  end

  // Parabola through the winner and its neighbours
  always_comb begin
    den = DEN_W'(i_pixel.below.cost) + DEN_W'(i_pixel.above.cost) - (DEN_W'(i_pixel.best) << 1);
    numer = NUMER_W'(33 * 32'(i_pixel.below.cost)) + NUMER_W'(i_pixel.above.cost)
        - NUMER_W'(34 * 32'(i_pixel.best));
    fit.valid = i_pixel.valid;
    fit.lane = i_pixel.lane;
    fit.row = i_pixel.row;
    fit.col = i_pixel.col;
    fit.code = code;
    fit.dint = i_pixel.found ? WIDE_DINT_W'(i_dmin) + i_pixel.level : '0;
    fit.fit = i_subpix_en && i_pixel.found && i_pixel.below.found && i_pixel.above.found
        && (den != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      fit_r <= '0;
    end else begin
      fit_r <= fit;
    end
  end

  always_ff @(posedge i_clk) begin
    numer_r   <= fit.fit ? numer : '0;
    divisor_r <= fit.fit ? {den, 1'b0} : DIVISOR_W'(1);
  end

  // Divider and the pixel beside it
  cnk_sel_divider u_divider (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (i_clear),
      .i_valid   (fit_r.valid && fit_r.fit),
      .i_numer   (numer_r),
      .i_divisor (divisor_r),
      .o_valid   (quotient_valid),
      .o_quotient(quotient)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pipe_r <= '0;
    end else begin
      pipe_r[1] <= fit_r;
      for (int unsigned stage = 2; stage <= DIV_STAGES; stage++) begin
        pipe_r[stage] <= pipe_r[stage-1];
      end
    end
  end

  assign done = pipe_r[DIV_STAGES];

  // Disparity field. The 1/8-pixel field (16 dint + off + 1) >> 1 is taken as
  // 8 dint + ((off + 1) >> 1), which is the same because 16 dint is even.
  assign eighth_offset = (offset + signed'(OFFSET_W'(1))) >>> 1;

  always_comb begin
    offset = done.fit ? signed'(OFFSET_W'(quotient)) - signed'(OFFSET_W'(OFFSET_BIAS)) : '0;
    sixteenths = DISP16_W'({done.dint, 4'b0000}) + DISP16_W'(offset);
    eighths = {done.dint, 3'b000} + DISP16_W'(eighth_offset);
    disp16 = i_fine ? eighths : sixteenths;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      disp_r <= '0;
    end else begin
      disp_r.valid  <= done.valid;
      disp_r.lane   <= done.lane;
      disp_r.row    <= done.row;
      disp_r.col    <= done.col;
      disp_r.dint   <= done.dint;
      disp_r.code   <= done.code;
      disp_r.disp16 <= (done.code < CODE_NO_MATCH) ? disp16 : '0;
    end
  end

  assign o_disp = disp_r;

  // Assertions
`ifndef SYNTHESIS
  a_divider_beside_pixel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   quotient_valid == (done.valid && done.fit));

  a_offset_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   done.valid |-> offset >= -signed'(OFFSET_W'(OFFSET_BIAS))
                   && offset <= signed'(OFFSET_W'(OFFSET_BIAS)));

  a_fit_inside_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   done.valid && done.fit |-> done.dint > WIDE_DINT_W'(i_dmin));

  a_field_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   done.valid && done.code < CODE_NO_MATCH |->
                   (i_fine ? 32'(done.dint) * 8 + 4 : 32'(done.dint) * 16 + 8) < (1 << DISP16_W));

  a_invalid_codes_clear_field :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   disp_r.valid && disp_r.code >= CODE_NO_MATCH |-> disp_r.disp16 == '0);
`endif

endmodule
