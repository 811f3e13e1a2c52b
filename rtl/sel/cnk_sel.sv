// Winner selection. Every group of 64 sums goes through a three-stage argmin
// tree, and the merge stage folds the groups of a pixel, which arrive on
// consecutive cycles, into one winner with the lowest disparity on ties. The
// last stage turns the winner into the integer disparity and the invalid codes,
// so o_disp follows the pixel's last group by a fixed five cycles.
module cnk_sel
  import cnk_pkg::*;
  import cnk_sel_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    // Only the range and the minimum disparity are used on the integer path
    /* verilator lint_off UNUSEDSIGNAL */
    input cnk_desc_t i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      i_start,
    input logic      i_clear,

    input  cnk_sgm_out_t i_sgm,
    output cnk_disp_t    o_disp,
    output cnk_rwin_t    [LANES-1:0] o_rwin,
    output cnk_ecc_evt_t o_ecc
);

  cnk_sel_ctrl_t                 in_ctrl;
  cnk_sel_ctrl_t [TREE_STAGES:1] ctrl_r;
  cnk_sel_ctrl_t                 tree_ctrl;
  cnk_sel_cand_t                 group_best;
  logic          [  LEVEL_W-1:0] group_level;
  logic                          group_takes;
  logic                          last_group;
  cnk_sel_best_t                 best_r;
  cnk_sel_win_t                  win_r;
  cnk_disp_t                     disp_r;
  logic          [   CODE_W-1:0] code;
  logic          [   DINT_W-1:0] dint;

  // Input control
  always_comb begin
    in_ctrl.valid     = i_sgm.valid;
    in_ctrl.lane      = i_sgm.lane;
    in_ctrl.row       = i_sgm.row;
    in_ctrl.col       = i_sgm.col;
    in_ctrl.group     = i_sgm.group;
    in_ctrl.left_flag = i_sgm.left_flag;
  end

  // Group argmin
  cnk_sel_argmin u_argmin (
      .i_clk    (i_clk),
      .i_sum    (i_sgm.sum),
      .i_invalid(i_sgm.invalid),
      .o_best   (group_best)
  );

  // Control beside the tree
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ctrl_r <= '0;
    end else begin
      ctrl_r[1] <= in_ctrl;
      for (int unsigned stage = 2; stage <= TREE_STAGES; stage++) begin
        ctrl_r[stage] <= ctrl_r[stage-1];
      end
    end
  end

  assign tree_ctrl = ctrl_r[TREE_STAGES];

  // Group merge
  assign group_level = {tree_ctrl.group, group_best.index};
  assign group_takes = (tree_ctrl.group == '0)
      || (group_best.found && (!best_r.found || (group_best.cost < best_r.cost)));
  assign last_group = tree_ctrl.group == i_desc.groups - GROUP_W'(1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      best_r <= '0;
    end else if (tree_ctrl.valid && group_takes) begin
      best_r.found <= group_best.found;
      best_r.cost  <= group_best.cost;
      best_r.level <= group_level;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      win_r <= '0;
    end else begin
      win_r.valid     <= tree_ctrl.valid && last_group;
      win_r.lane      <= tree_ctrl.lane;
      win_r.row       <= tree_ctrl.row;
      win_r.col       <= tree_ctrl.col;
      win_r.left_flag <= tree_ctrl.left_flag;
      if (group_takes) begin
        win_r.found <= group_best.found;
        win_r.level <= group_level;
      end else begin
        win_r.found <= best_r.found;
        win_r.level <= best_r.level;
      end
    end
  end

  // Codes and integer disparity
  always_comb begin
    if (win_r.left_flag) begin
      code = CODE_OUTSIDE;
    end else if (!win_r.found) begin
      code = CODE_NO_MATCH;
    end else begin
      code = '0;
    end
    dint = win_r.found ? i_desc.dmin + win_r.level : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      disp_r <= '0;
    end else begin
      disp_r.valid  <= win_r.valid;
      disp_r.lane   <= win_r.lane;
      disp_r.row    <= win_r.row;
      disp_r.col    <= win_r.col;
      disp_r.dint   <= dint;
      disp_r.code   <= code;
      disp_r.disp16 <= (code < CODE_NO_MATCH) ? {dint, 4'b0000} : '0;
    end
  end

  assign o_disp = disp_r;

  // Sub-pixel, uniqueness and the right-view winners are not built, so the
  // descriptor check refuses jobs that enable them.
  assign o_rwin = '0;
  assign o_ecc  = '0;

  // Assertions
`ifndef SYNTHESIS
  a_group_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_sgm.valid |-> i_sgm.group < i_desc.groups);

  a_group_follows_previous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_sgm.valid && i_sgm.group != '0 |-> $past(
      i_sgm.valid
  ) && $past(
      i_sgm.group
  ) == i_sgm.group - GROUP_W'(1'b1) && $past(
      i_sgm.lane
  ) == i_sgm.lane && $past(
      i_sgm.row
  ) == i_sgm.row && $past(
      i_sgm.col
  ) == i_sgm.col);

  a_group_continues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_sgm.valid && i_sgm.group < i_desc.groups - GROUP_W'(1'b1) |=> i_sgm.valid
                   && i_sgm.group == $past(
      i_sgm.group
  ) + GROUP_W'(1'b1));

  a_flag_stable_in_pixel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_sgm.valid && i_sgm.group != '0 |-> $past(
      i_sgm.left_flag
  ) == i_sgm.left_flag);

  a_winner_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   win_r.valid && win_r.found |->
                   32'(win_r.level) < GROUP_DISP * 32'(i_desc.groups));

  a_disparity_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   win_r.valid && win_r.found |->
                   32'(i_desc.dmin) + 32'(win_r.level) < DISP_LIMIT);

  a_no_right_winners :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_rwin[LANE_A].valid && !o_rwin[LANE_B].valid);
`endif

endmodule
