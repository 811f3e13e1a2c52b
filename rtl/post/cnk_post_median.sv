// Pipelined median of a 3x3 window of disparity fields. Neighbours with an
// invalid code take the centre's field, then the 19-exchange median-of-9
// network runs in three register stages of three exchange levels each. The
// centre pixel rides along, and an invalid centre or a cleared enable leaves it
// unchanged. The pipeline never stalls, so the caller reserves room for it.
module cnk_post_median
  import cnk_pkg::*;
  import cnk_post_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_enable,

    input logic                     i_valid,
    input cnk_post_pix_t [TAPS-1:0] i_window,

    output logic                                        o_valid,
    output cnk_post_pix_t                               o_pix,
    output logic          [$clog2(MEDIAN_STAGES+1)-1:0] o_in_flight
);

  localparam int unsigned CENTRE = 4;
  localparam int unsigned FLIGHT_W = $clog2(MEDIAN_STAGES + 1);

  typedef cnk_post_value_t [TAPS-1:0] values_t;

  logic            [MEDIAN_STAGES-1:0] valid_r;
  cnk_post_pix_t   [MEDIAN_STAGES-1:0] centre_r;
  cnk_post_pix_t   [         TAPS-1:0] window_r;
  values_t                             taps;
  values_t                             level3;
  values_t                             level6;
  values_t                             level9;
  values_t                             stage1_r;
  values_t                             stage2_r;
  cnk_post_value_t                     median_r;

  // Compare-exchange, the smaller value ends in position low
  function automatic values_t exchange(values_t values, int unsigned low, int unsigned high);
    values_t result = values;
    if (values[low] > values[high]) begin
      result[low]  = values[high];
      result[high] = values[low];
    end
    return result;
  endfunction

  // Input register
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      window_r <= i_window;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[MEDIAN_STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    centre_r[0] <= i_window[CENTRE];
    for (int unsigned stage = 1; stage < MEDIAN_STAGES; stage++) begin
      centre_r[stage] <= centre_r[stage-1];
    end
  end

  // Invalid neighbours take the centre's field
  always_comb begin
    for (int unsigned tap = 0; tap < TAPS; tap++) begin
      taps[tap] = (window_r[tap][OPIX_W-1:DISP16_W] < CODE_NO_MATCH) ? window_r[tap][DISP16_W-1:0]
          : window_r[CENTRE][DISP16_W-1:0];
    end
  end

  // Exchange levels 1 to 3
  always_comb begin
    level3 = taps;
    level3 = exchange(level3, 1, 2);
    level3 = exchange(level3, 4, 5);
    level3 = exchange(level3, 7, 8);
    level3 = exchange(level3, 0, 1);
    level3 = exchange(level3, 3, 4);
    level3 = exchange(level3, 6, 7);
    level3 = exchange(level3, 1, 2);
    level3 = exchange(level3, 4, 5);
    level3 = exchange(level3, 7, 8);
  end

  always_ff @(posedge i_clk) begin
    stage1_r <= level3;
  end

  // Exchange levels 4 to 6
  always_comb begin
    level6 = stage1_r;
    level6 = exchange(level6, 0, 3);
    level6 = exchange(level6, 5, 8);
    level6 = exchange(level6, 4, 7);
    level6 = exchange(level6, 3, 6);
    level6 = exchange(level6, 1, 4);
    level6 = exchange(level6, 2, 5);
    level6 = exchange(level6, 4, 7);
  end

  always_ff @(posedge i_clk) begin
    stage2_r <= level6;
  end

  // Exchange levels 7 to 9, the median ends in position 4
  always_comb begin
    level9 = stage2_r;
    level9 = exchange(level9, 4, 2);
    level9 = exchange(level9, 6, 4);
    level9 = exchange(level9, 4, 2);
  end

  always_ff @(posedge i_clk) begin
    median_r <= level9[CENTRE];
  end

  // Output
  assign o_valid = valid_r[MEDIAN_STAGES-1];
  assign o_pix = (i_enable && (centre_r[MEDIAN_STAGES-1][OPIX_W-1:DISP16_W] < CODE_NO_MATCH))
      ? {centre_r[MEDIAN_STAGES-1][OPIX_W-1:DISP16_W], median_r} : centre_r[MEDIAN_STAGES-1];

  always_comb begin
    o_in_flight = '0;
    for (int unsigned stage = 0; stage < MEDIAN_STAGES; stage++) begin
      o_in_flight = o_in_flight + FLIGHT_W'(valid_r[stage]);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  values_t [MEDIAN_STAGES-1:1] sva_taps_r;
  int unsigned sva_below;
  int unsigned sva_above;

  // The taps of each stage, to check the rank of the result
  always_ff @(posedge i_clk) begin
    sva_taps_r[1] <= taps;
    for (int unsigned stage = 2; stage < MEDIAN_STAGES; stage++) begin
      sva_taps_r[stage] <= sva_taps_r[stage-1];
    end
  end

  always_comb begin
    sva_below = 0;
    sva_above = 0;
    for (int unsigned tap = 0; tap < TAPS; tap++) begin
      sva_below += int'(sva_taps_r[MEDIAN_STAGES-1][tap] < median_r);
      sva_above += int'(sva_taps_r[MEDIAN_STAGES-1][tap] > median_r);
    end
  end

  a_median_is_fifth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_valid |-> sva_below <= TAPS / 2 && sva_above <= TAPS / 2);
`endif

endmodule
