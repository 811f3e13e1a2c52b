// Minimum over all disparities of one pixel's path costs, per lane. Each group
// goes through a two-stage 64-wide tree, and the third stage merges the groups
// of a pixel, which always arrive on consecutive cycles. The lane result is
// written in the cycle after the tree for the last group, because the left
// path reads it four cycles after that group's costs were registered.
module cnk_sgm_min
  import cnk_pkg::*;
  import cnk_sgm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic         i_valid,
    input logic         i_lane,
    input logic         i_first_group,
    input logic         i_last_group,
    input cnk_sgm_vec_t i_cost,

    output logic [LANES-1:0][PATH_W-1:0] o_min
);

  localparam int unsigned TREE_WAYS = 8;

  typedef struct packed {
    logic valid;
    logic lane;
    logic first;
    logic last;
  } min_ctrl_t;

  function automatic logic [PATH_W-1:0] min_of(input logic [PATH_W-1:0] left_value,
                                               input logic [PATH_W-1:0] right_value);
    return (right_value < left_value) ? right_value : left_value;
  endfunction

  min_ctrl_t ctrl_1_r;
  min_ctrl_t ctrl_2_r;
  logic [TREE_WAYS-1:0][PATH_W-1:0] partial_nxt;
  logic [TREE_WAYS-1:0][PATH_W-1:0] partial_r;
  logic [PATH_W-1:0] group_min_nxt;
  logic [PATH_W-1:0] group_min_r;
  logic [PATH_W-1:0] pixel_min;
  logic [PATH_W-1:0] acc_r;
  logic [LANES-1:0][PATH_W-1:0] lane_min_r;

  // Eight-way partial minimums
  always_comb begin
    for (int unsigned way = 0; way < TREE_WAYS; way++) begin
      logic [3:0][PATH_W-1:0] level_1;
      logic [1:0][PATH_W-1:0] level_2;
      for (int unsigned pair = 0; pair < 4; pair++) begin
        level_1[pair] = min_of(i_cost[way*8+2*pair], i_cost[way*8+2*pair+1]);
      end
      level_2[0] = min_of(level_1[0], level_1[1]);
      level_2[1] = min_of(level_1[2], level_1[3]);
      partial_nxt[way] = min_of(level_2[0], level_2[1]);
    end
  end

  // Group minimum
  always_comb begin
    logic [3:0][PATH_W-1:0] level_1;
    logic [1:0][PATH_W-1:0] level_2;
    for (int unsigned pair = 0; pair < 4; pair++) begin
      level_1[pair] = min_of(partial_r[2*pair], partial_r[2*pair+1]);
    end
    level_2[0]    = min_of(level_1[0], level_1[1]);
    level_2[1]    = min_of(level_1[2], level_1[3]);
    group_min_nxt = min_of(level_2[0], level_2[1]);
  end

  assign pixel_min = ctrl_2_r.first ? group_min_r : min_of(acc_r, group_min_r);

  // Stage control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ctrl_1_r <= '0;
      ctrl_2_r <= '0;
    end else begin
      ctrl_1_r <= '{valid: i_valid, lane: i_lane, first: i_first_group, last: i_last_group};
      ctrl_2_r <= ctrl_1_r;
    end
  end

  // Tree and merge data
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      partial_r <= partial_nxt;
    end
    if (ctrl_1_r.valid) begin
      group_min_r <= group_min_nxt;
    end
    if (ctrl_2_r.valid) begin
      acc_r <= pixel_min;
    end
    if (ctrl_2_r.valid && ctrl_2_r.last) begin
      lane_min_r[ctrl_2_r.lane] <= pixel_min;
    end
  end

  assign o_min = lane_min_r;

  // Assertions
`ifndef SYNTHESIS
  a_groups_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_valid && !i_first_group |-> ctrl_1_r.valid && !ctrl_1_r.last && ctrl_1_r.lane == i_lane);
`endif

endmodule
