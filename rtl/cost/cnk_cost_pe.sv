// Cost of one disparity: census Hamming distance and 5x5 SAD, blended and
// saturated to eight bits. The leaf is a free-running pipeline with no enable.
// LATENCY counts the cycles from the input pins, which the caller drives from
// flops, to o_cost, and it must match the five stages built here.
module cnk_cost_pe
  import cnk_pkg::*;
#(
    parameter int unsigned LATENCY = 5
) (
    input  logic                                         i_clk,
    input  logic [CENSUS_W-1:0]                          i_left_census,
    input  logic [CENSUS_W-1:0]                          i_right_census,
    input  logic [SAD_SIZE-1:0][SAD_SIZE-1:0][PIX_W-1:0] i_left_window,
    input  logic [SAD_SIZE-1:0][SAD_SIZE-1:0][PIX_W-1:0] i_right_window,
    input  logic [WEIGHT_W-1:0]                          i_weight_census,
    input  logic [WEIGHT_W-1:0]                          i_weight_sad,
    input  logic [ SHIFT_W-1:0]                          i_shift,
    output logic [  COST_W-1:0]                          o_cost
);

  localparam int unsigned CHUNK_W = 8;
  localparam int unsigned CHUNKS = (CENSUS_W + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned CHUNK_COUNT_W = $clog2(CHUNK_W + 1);
  localparam int unsigned PAIRS = CHUNKS / 2;
  localparam int unsigned PAIR_COUNT_W = CHUNK_COUNT_W + 1;
  localparam int unsigned HAMMING_W = $clog2(CENSUS_W + 1);
  localparam int unsigned DIFF2_W = PIX_W + 1;
  localparam int unsigned COLUMN_SUM_W = PIX_W + $clog2(SAD_SIZE);
  localparam int unsigned SAD_W = PIX_W + $clog2(SAD_SIZE * SAD_SIZE);
  localparam int unsigned BLEND_W = SAD_W + WEIGHT_W + 1;
  localparam int unsigned COST_SAT = (1 << COST_W) - 1;

  if (LATENCY != 5) begin : g_latency_check
    $error("cnk_cost_pe has five pipeline stages, LATENCY must be 5");
  end

  if (CHUNKS % 2 != 0) begin : g_chunk_check
    $error("cnk_cost_pe pairs census chunks and needs an even chunk count");
  end

  logic [CENSUS_W-1:0] census_diff;
  logic [CHUNKS*CHUNK_W-1:0] census_padded;

  // Stage 1: absolute differences, partial column sums, chunk counts
  logic [SAD_SIZE-1:0][DIFF2_W-1:0] upper_pair_r;
  logic [SAD_SIZE-1:0][DIFF2_W-1:0] lower_pair_r;
  logic [SAD_SIZE-1:0][PIX_W-1:0] bottom_r;
  logic [CHUNKS-1:0][CHUNK_COUNT_W-1:0] chunk_count_r;

  // Stage 2: column sums and chunk pair counts
  logic [SAD_SIZE-1:0][COLUMN_SUM_W-1:0] column_sum_r;
  logic [PAIRS-1:0][PAIR_COUNT_W-1:0] pair_count_r;

  // Stage 3: SAD and Hamming distance
  logic [SAD_W-1:0] sad_r;
  logic [HAMMING_W-1:0] hamming_r;

  // Stage 4: weighted blend
  logic [BLEND_W-1:0] blend_r;

  // Stage 5: shifted and saturated cost
  logic [COST_W-1:0] cost_r;

  function automatic logic [PIX_W-1:0] abs_diff(input logic [PIX_W-1:0] a,
                                                input logic [PIX_W-1:0] b);
    return (a > b) ? a - b : b - a;
  endfunction

  assign census_diff   = i_left_census ^ i_right_census;
  assign census_padded = {{(CHUNKS * CHUNK_W - CENSUS_W) {1'b0}}, census_diff};

  // Stage 1
  always_ff @(posedge i_clk) begin
    for (int unsigned col = 0; col < SAD_SIZE; col++) begin
      upper_pair_r[col] <= DIFF2_W'(abs_diff(
          i_left_window[col][0], i_right_window[col][0]
      )) + DIFF2_W'(abs_diff(
          i_left_window[col][1], i_right_window[col][1]
      ));
      lower_pair_r[col] <= DIFF2_W'(abs_diff(
          i_left_window[col][2], i_right_window[col][2]
      )) + DIFF2_W'(abs_diff(
          i_left_window[col][3], i_right_window[col][3]
      ));
      bottom_r[col] <= abs_diff(i_left_window[col][4], i_right_window[col][4]);
    end
    for (int unsigned chunk = 0; chunk < CHUNKS; chunk++) begin
      chunk_count_r[chunk] <= CHUNK_COUNT_W'($countones(census_padded[chunk*CHUNK_W+:CHUNK_W]));
    end
  end

  // Stage 2
  always_ff @(posedge i_clk) begin
    for (int unsigned col = 0; col < SAD_SIZE; col++) begin
      column_sum_r[col] <= COLUMN_SUM_W'(upper_pair_r[col]) + COLUMN_SUM_W'(lower_pair_r[col])
          + COLUMN_SUM_W'(bottom_r[col]);
    end
    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      pair_count_r[pair] <= PAIR_COUNT_W'(chunk_count_r[2*pair])
          + PAIR_COUNT_W'(chunk_count_r[2*pair+1]);
    end
  end

  // Stage 3
  always_ff @(posedge i_clk) begin
    logic [SAD_W-1:0] sad_sum;
    logic [HAMMING_W-1:0] hamming_sum;
    sad_sum = '0;
    for (int unsigned col = 0; col < SAD_SIZE; col++) begin
      sad_sum = sad_sum + SAD_W'(column_sum_r[col]);
    end
    hamming_sum = '0;
    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      hamming_sum = hamming_sum + HAMMING_W'(pair_count_r[pair]);
    end
    sad_r     <= sad_sum;
    hamming_r <= hamming_sum;
  end

  // Stage 4
  always_ff @(posedge i_clk) begin
    blend_r <= BLEND_W'(i_weight_census) * BLEND_W'(hamming_r)
        + BLEND_W'(i_weight_sad) * BLEND_W'(sad_r);
  end

  // Stage 5
  always_ff @(posedge i_clk) begin
    logic [BLEND_W-1:0] shifted;
    shifted = blend_r >> i_shift;
    cost_r <= (shifted > BLEND_W'(COST_SAT)) ? COST_W'(COST_SAT) : shifted[COST_W-1:0];
  end

  assign o_cost = cost_r;

endmodule
