// Guide pixel of the coarse pass of a 384-level job, on the 3x3 window that the
// median uses. We take the lowest and highest coarse disparity of the valid
// taps, turn them into fine levels 2k and pick the window start whose three
// groups hold both with a margin, else the start of the centre or of the
// highest level. The pipeline has the latency of the median and never stalls.
module cnk_post_guide
  import cnk_pkg::*;
  import cnk_post_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_clear,
    input logic       [DINT_W-1:0] i_dmin,
    input cnk_start_t              i_default_start,

    input logic                     i_valid,
    input cnk_post_pix_t [TAPS-1:0] i_window,

    output cnk_post_pix_t o_pix
);

  localparam int unsigned CENTRE = 4;
  localparam int unsigned STARTS = MAX_START + 1;
  localparam int unsigned LEVEL_LSB = GUIDE_DINT_LSB;
  localparam int unsigned GROUP_LSB = WIDE_LEVEL_W - AGROUP_W;
  localparam logic [WIDE_LEVEL_W-1:0] LOW_LEVEL = WIDE_LEVEL_W'(GUIDE_MARGIN);
  localparam logic [WIDE_LEVEL_W-1:0] HIGH_LEVEL = WIDE_LEVEL_W'(MAX_DISP - 1 - GUIDE_MARGIN);

  typedef logic [DINT_W-1:0] dint_t;
  typedef logic [WIDE_LEVEL_W-1:0] level_t;

  // Window and tap values
  cnk_post_pix_t [TAPS-1:0] window_r;
  logic [TAPS-1:0] tap_valid;
  dint_t [TAPS-1:0] tap_dint;
  dint_t [TAPS-1:0] low_in;
  dint_t [TAPS-1:0] high_in;
  dint_t lowest;
  dint_t highest;

  // Stage 1, range of the valid taps
  logic any_r;
  dint_t lowest_r;
  dint_t highest_r;
  logic [CODE_W-1:0] centre_code_r;
  dint_t centre_dint_r;

  // Stage 2, candidate starts
  level_t low_level;
  level_t high_level;
  level_t centre_level;
  level_t middle;
  cnk_start_t middle_start;
  logic [STARTS-1:0] low_fits;
  logic [STARTS-1:0] high_fits;
  logic any_2r;
  logic fits_r;
  cnk_start_t middle_start_r;
  cnk_start_t centre_start_r;
  cnk_start_t high_start_r;
  logic [CODE_W-1:0] centre_code_2r;
  dint_t centre_dint_2r;

  // Stage 3, guide pixel
  logic centre_valid;
  cnk_start_t start;
  cnk_post_pix_t pix;
  cnk_post_pix_t pix_r;

  // Start whose window is centred nearest to a level, from the level's group
  function automatic cnk_start_t fit(cnk_agroup_t group);
    if (group == '0) begin
      return '0;
    end else if (group > AGROUP_W'(MAX_START)) begin
      return START_W'(MAX_START);
    end
    return START_W'(group - AGROUP_W'(1));
  endfunction

  function automatic logic pixel_valid(logic [CODE_W-1:0] code);
    return code < CODE_NO_MATCH;
  endfunction


  // Input register
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      window_r <= i_window;
    end
  end

  // The field of a coarse pixel is 16 x dint
  always_comb begin
    for (int unsigned tap = 0; tap < TAPS; tap++) begin
      tap_valid[tap] = pixel_valid(window_r[tap][OPIX_W-1:DISP16_W]);
      tap_dint[tap]  = window_r[tap][LEVEL_LSB+:DINT_W];
    end
  end

  function automatic dint_t smaller(dint_t first, dint_t second);
    return (second < first) ? second : first;
  endfunction

  function automatic dint_t larger(dint_t first, dint_t second);
    return (second > first) ? second : first;
  endfunction

  // Invalid taps lose both comparisons. With no valid tap the range is unused.
  always_comb begin
    for (int unsigned tap = 0; tap < TAPS; tap++) begin
      low_in[tap]  = tap_valid[tap] ? tap_dint[tap] : '1;
      high_in[tap] = tap_valid[tap] ? tap_dint[tap] : '0;
    end
  end

  // Lowest and highest valid disparity, a tree of four levels
  assign lowest = smaller(
      smaller(
          smaller(low_in[0], low_in[1]), smaller(low_in[2], low_in[3])
      ),
      smaller(
          smaller(low_in[4], low_in[5]), smaller(low_in[6], smaller(low_in[7], low_in[8])))
  );
  assign highest = larger(
      larger(
          larger(high_in[0], high_in[1]), larger(high_in[2], high_in[3])
      ),
      larger(
          larger(high_in[4], high_in[5]), larger(high_in[6], larger(high_in[7], high_in[8])))
  );

  always_ff @(posedge i_clk) begin
    any_r         <= |tap_valid;
    lowest_r      <= lowest;
    highest_r     <= highest;
    centre_code_r <= window_r[CENTRE][OPIX_W-1:DISP16_W];
    centre_dint_r <= window_r[CENTRE][LEVEL_LSB+:DINT_W];
  end

  // Levels are 2k with k = dint - dmin, so (lo + hi) >> 1 is the sum of the two k
  assign low_level = {lowest_r - i_dmin, 1'b0};
  assign high_level = {highest_r - i_dmin, 1'b0};
  assign centre_level = {centre_dint_r - i_dmin, 1'b0};
  assign middle = WIDE_LEVEL_W'(lowest_r - i_dmin) + WIDE_LEVEL_W'(highest_r - i_dmin);
  assign middle_start = fit(cnk_agroup_t'(middle >> GROUP_LSB));

  // Margin tests of every start, picked by the middle's start below
  always_comb begin
    for (int unsigned candidate = 0; candidate < STARTS; candidate++) begin
      low_fits[candidate] = (candidate == 0)
          || (low_level >= level_t'(candidate * GROUP_DISP) + LOW_LEVEL);
      high_fits[candidate] = (candidate == MAX_START)
          || (high_level <= level_t'(candidate * GROUP_DISP) + HIGH_LEVEL);
    end
  end

  always_ff @(posedge i_clk) begin
    any_2r         <= any_r;
    fits_r         <= low_fits[middle_start] && high_fits[middle_start];
    middle_start_r <= middle_start;
    centre_start_r <= fit(cnk_agroup_t'(centre_level >> GROUP_LSB));
    high_start_r   <= fit(cnk_agroup_t'(high_level >> GROUP_LSB));
    centre_code_2r <= centre_code_r;
    centre_dint_2r <= centre_dint_r;
  end

  // Rule order: no valid tap, the range fits, the centre, the highest level
  assign centre_valid = pixel_valid(centre_code_2r);

  always_comb begin
    if (!any_2r) begin
      start = i_default_start;
    end else if (fits_r) begin
      start = middle_start_r;
    end else if (centre_valid) begin
      start = centre_start_r;
    end else begin
      start = high_start_r;
    end
  end

  always_comb begin
    pix = '0;
    pix[GUIDE_CODE_LSB+:CODE_W] = centre_code_2r;
    pix[GUIDE_START_LSB+:START_W] = start;
    if (centre_valid) begin
      pix[GUIDE_DINT_LSB+:DINT_W] = centre_dint_2r;
    end
  end

  always_ff @(posedge i_clk) begin
    pix_r <= pix;
  end

  assign o_pix = pix_r;

  // Assertions
`ifndef SYNTHESIS
  logic [MEDIAN_STAGES-1:0] sva_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sva_valid_r <= '0;
    end else begin
      sva_valid_r <= {sva_valid_r[MEDIAN_STAGES-2:0], i_valid};
    end
  end

  // Valid coarse pixels carry 16 x dint with dint in DMIN / 2 to DMIN / 2 + 191
  for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap_sva
    a_coarse_tap_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                     sva_valid_r[0] && tap_valid[tap] |->
                     window_r[tap][LEVEL_LSB-1:0] == '0 && tap_dint[tap] >= i_dmin
                     && 32'(tap_dint[tap]) - 32'(i_dmin) < MAX_DISP);
  end

  a_guide_layout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   sva_valid_r[MEDIAN_STAGES-1] |-> pix_r[GUIDE_DINT_LSB-1:START_W] == '0
                   && (pix_r[GUIDE_CODE_LSB+:CODE_W] < CODE_NO_MATCH
                   || pix_r[GUIDE_DINT_LSB+:DINT_W] == '0));
`endif

endmodule
