// Second pass over a pixel's groups once its winner is known. Each group runs
// through a second argmin tree with the winner and its two neighbours masked,
// and the sums at the winner's neighbours are picked out on the way, so the
// second cost and the sub-pixel fit see the whole range whatever group the
// winner sits in. Levels are absolute, so a neighbour is only found in a group
// of the pixel's own window, and the merge does not depend on the group order.
module cnk_sel_second
  import cnk_pkg::*;
  import cnk_sel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic [GROUP_W-1:0] i_groups,

    input  cnk_sel_group_t i_group,
    input  cnk_sel_win_t   i_winner,
    output cnk_sel_pixel_t o_pixel
);

  typedef struct packed {
    cnk_sel_ctrl_t ctrl;
    cnk_sel_win_t  winner;
    cnk_sel_cost_t below;
    cnk_sel_cost_t above;
  } side_t;

  logic           [   LEVEL_W-1:0]             below_level;
  logic           [   LEVEL_W-1:0]             above_level;
  logic           [GROUP_DISP-1:0][TSUM_W-1:0] group_sum;
  logic           [GROUP_DISP-1:0]             near;
  logic           [GROUP_DISP-1:0]             masked;
  // The second pass needs no index
  /* verilator lint_off UNUSEDSIGNAL */
  cnk_sel_cand_t                               group_second;
  /* verilator lint_on UNUSEDSIGNAL */
  side_t                                       side_in;
  side_t          [ TREE_STAGES:1]             side_r;
  side_t                                       tree_side;
  logic                                        first_group;
  logic                                        last_group;
  cnk_sel_cost_t                               second_r;
  cnk_sel_cost_t                               below_r;
  cnk_sel_cost_t                               above_r;
  cnk_sel_cost_t                               second;
  cnk_sel_cost_t                               below;
  cnk_sel_cost_t                               above;
  cnk_sel_pixel_t                              pixel_r;

  function automatic cnk_sel_cost_t lower(input cnk_sel_cost_t low, input cnk_sel_cost_t high);
    if (high.found && (!low.found || (high.cost < low.cost))) begin
      return high;
    end
    return low;
  endfunction

  // Winner neighbours
  assign below_level = i_winner.level - LEVEL_W'(1);
  assign above_level = i_winner.level + LEVEL_W'(1);

  always_comb begin
    for (int unsigned k = 0; k < GROUP_DISP; k++) begin
      near[k] = ({i_group.ctrl.agroup, INDEX_W'(k)} == i_winner.level)
          || ({i_group.ctrl.agroup, INDEX_W'(k)} == below_level)
          || ({i_group.ctrl.agroup, INDEX_W'(k)} == above_level);
    end
    masked = i_group.invalid | near;
  end

  // The sums are renamed because Verible reads .sum[] as the array method
  assign group_sum = i_group.sum;

  // Neighbour sums. Level 0 has no lower neighbour, and a neighbour outside
  // the pixel's groups never matches one of them.
  always_comb begin
    side_in.ctrl = i_group.ctrl;
    side_in.winner = i_winner;
    side_in.below.found = i_winner.found && (i_winner.level != '0)
        && (below_level[LEVEL_W-1:INDEX_W] == i_group.ctrl.agroup)
        && !i_group.invalid[below_level[INDEX_W-1:0]];
    side_in.below.cost = group_sum[below_level[INDEX_W-1:0]];
    side_in.above.found = i_winner.found
        && (above_level[LEVEL_W-1:INDEX_W] == i_group.ctrl.agroup)
        && !i_group.invalid[above_level[INDEX_W-1:0]];
    side_in.above.cost = group_sum[above_level[INDEX_W-1:0]];
  end

  // Second argmin
  cnk_sel_argmin u_argmin (
      .i_clk    (i_clk),
      .i_sum    (i_group.sum),
      .i_invalid(masked),
      .o_best   (group_second)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      side_r <= '0;
    end else begin
      side_r[1] <= side_in;
      for (int unsigned stage = 2; stage <= TREE_STAGES; stage++) begin
        side_r[stage] <= side_r[stage-1];
      end
    end
  end

  assign tree_side   = side_r[TREE_STAGES];

  // Group merge
  assign first_group = tree_side.ctrl.group == '0;
  assign last_group  = tree_side.ctrl.group == i_groups - GROUP_W'(1'b1);

  always_comb begin
    if (first_group) begin
      second = '{found: group_second.found, cost: group_second.cost};
      below  = tree_side.below;
      above  = tree_side.above;
    end else begin
      second = lower(second_r, '{found: group_second.found, cost: group_second.cost});
      below  = tree_side.below.found ? tree_side.below : below_r;
      above  = tree_side.above.found ? tree_side.above : above_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tree_side.ctrl.valid) begin
      second_r <= second;
      below_r  <= below;
      above_r  <= above;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pixel_r <= '0;
    end else begin
      pixel_r.valid     <= tree_side.ctrl.valid && last_group;
      pixel_r.lane      <= tree_side.ctrl.lane;
      pixel_r.row       <= tree_side.ctrl.row;
      pixel_r.col       <= tree_side.ctrl.col;
      pixel_r.left_flag <= tree_side.ctrl.left_flag;
      pixel_r.found     <= tree_side.winner.found;
      pixel_r.best      <= tree_side.winner.cost;
      pixel_r.level     <= tree_side.winner.level;
      pixel_r.second    <= second;
      pixel_r.below     <= below;
      pixel_r.above     <= above;
    end
  end

  assign o_pixel = pixel_r;

  // Assertions
`ifndef SYNTHESIS
  a_winner_is_pixel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_group.ctrl.valid |-> i_winner.valid
                   && i_winner.lane == i_group.ctrl.lane
                   && i_winner.row == i_group.ctrl.row && i_winner.col == i_group.ctrl.col);

  a_second_not_below_best :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   pixel_r.valid && pixel_r.found && pixel_r.second.found |->
                   pixel_r.second.cost >= pixel_r.best);

  a_neighbours_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   tree_side.ctrl.valid && last_group |->
                   (!below.found || 32'(tree_side.winner.level) > GROUP_DISP * 32'(tree_side.ctrl.start))
                   && (!above.found || 32'(tree_side.winner.level) + 1
                       < GROUP_DISP * (32'(tree_side.ctrl.start) + 32'(i_groups))));

  a_neighbours_not_below_best :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   pixel_r.valid && pixel_r.found |->
                   (!pixel_r.below.found || pixel_r.below.cost >= pixel_r.best)
                   && (!pixel_r.above.found || pixel_r.above.cost >= pixel_r.best));
`endif

endmodule
