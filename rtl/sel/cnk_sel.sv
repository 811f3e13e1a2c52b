// Winner selection. Every group of 64 sums goes through a three-stage argmin
// tree, and the merge stage folds the groups of a pixel, which arrive on
// consecutive cycles, into one winner. Levels are ranked by their absolute
// value 64G + k, because the fine pass of a 384-level job issues the groups of
// a window in phase order (start 1 gives groups 3, 1, 2). The groups wait in a
// delay line until the winner is known and then make a second pass for the
// second cost and the winner's neighbours, after which the codes and the
// sub-pixel offset are applied, so o_disp follows the pixel's last group by 17
// cycles. The right-view winners are updated from the first delay stage, one
// window per lane.
module cnk_sel
  import cnk_pkg::*;
  import cnk_sel_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    // Addresses, weights and the other units' enables are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cnk_desc_t i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      i_start,
    input logic      i_clear,

    input  cnk_tsum_out_t i_sum,
    output cnk_disp_t    o_disp,
    output cnk_rwin_t    [LANES-1:0] o_rwin,
    output cnk_ecc_evt_t o_ecc
);

  typedef struct packed {
    logic [GROUP_DISP-1:0][TSUM_W-1:0] sum;
    logic [GROUP_DISP-1:0] invalid;
  } sums_t;

  cnk_sel_ctrl_t                    in_ctrl;
  cnk_sel_ctrl_t  [  TREE_STAGES:1] ctrl_r;
  cnk_sel_ctrl_t                    tree_ctrl;
  cnk_sel_cand_t                    group_best;
  logic           [    LEVEL_W-1:0] group_level;
  logic                             group_lower;
  logic                             group_takes;
  logic                             last_group;
  cnk_sel_best_t                    best_r;
  cnk_sel_win_t                     win_r;
  cnk_sel_win_t   [WINNER_TAPS-1:1] tap_r;
  cnk_sel_win_t                     tap_winner;
  logic           [    GROUP_W-1:0] tap;
  cnk_sel_ctrl_t  [ DELAY_STAGES:1] delay_ctrl_r;
  sums_t          [ DELAY_STAGES:1] delay_sums_r;
  cnk_sel_group_t [ DELAY_STAGES:1] delay;
  cnk_sel_pixel_t                   pixel;

  // Input control
  always_comb begin
    in_ctrl.valid     = i_sum.valid;
    in_ctrl.lane      = i_sum.lane;
    in_ctrl.row       = i_sum.row;
    in_ctrl.col       = i_sum.col;
    in_ctrl.group     = i_sum.group;
    in_ctrl.start     = i_sum.start;
    in_ctrl.agroup    = abs_group(i_sum.start, i_sum.group);
    in_ctrl.left_flag = i_sum.left_flag;
  end

  // Group argmin
  cnk_sel_argmin u_argmin (
      .i_clk    (i_clk),
      .i_sum    (i_sum.sum),
      .i_invalid(i_sum.invalid),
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

  // Group merge, lowest absolute level on equal sums
  assign group_level = {tree_ctrl.agroup, group_best.index};
  assign group_lower = {group_best.cost, group_level} < {best_r.cost, best_r.level};
  assign group_takes = (tree_ctrl.group == '0)
      || (group_best.found && (!best_r.found || group_lower));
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
        win_r.cost  <= group_best.cost;
        win_r.level <= group_level;
      end else begin
        win_r.found <= best_r.found;
        win_r.cost  <= best_r.cost;
        win_r.level <= best_r.level;
      end
    end
  end

  // Winner taps, group g of a pixel with G groups meets its winner on tap g + 3 - G
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      tap_r <= '0;
    end else begin
      tap_r[1] <= win_r;
      for (int unsigned stage = 2; stage < WINNER_TAPS; stage++) begin
        tap_r[stage] <= tap_r[stage-1];
      end
    end
  end

  assign tap = delay[DELAY_STAGES].ctrl.group + GROUP_W'(MAX_GROUPS) - i_desc.groups;

  always_comb begin
    case (tap)
      GROUP_W'(0): tap_winner = win_r;
      GROUP_W'(1): tap_winner = tap_r[1];
      default:     tap_winner = tap_r[2];
    endcase
  end

  // Group delay line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      delay_ctrl_r <= '0;
    end else begin
      delay_ctrl_r[1] <= in_ctrl;
      for (int unsigned stage = 2; stage <= DELAY_STAGES; stage++) begin
        delay_ctrl_r[stage] <= delay_ctrl_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    delay_sums_r[1] <= '{sum: i_sum.sum, invalid: i_sum.invalid};
    for (int unsigned stage = 2; stage <= DELAY_STAGES; stage++) begin
      delay_sums_r[stage] <= delay_sums_r[stage-1];
    end
  end

  always_comb begin
    for (int unsigned stage = 1; stage <= DELAY_STAGES; stage++) begin
      delay[stage].ctrl    = delay_ctrl_r[stage];
      delay[stage].sum     = delay_sums_r[stage].sum;
      delay[stage].invalid = delay_sums_r[stage].invalid;
    end
  end

  // Second cost and the winner's neighbours
  cnk_sel_second u_second (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (i_clear),
      .i_groups(i_desc.groups),
      .i_group (delay[DELAY_STAGES]),
      .i_winner(tap_winner),
      .o_pixel (pixel)
  );

  // Codes and sub-pixel offset
  cnk_sel_refine u_refine (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_dmin      (i_desc.dmin),
      .i_eight_path(i_desc.eight_path),
      .i_fine      (i_desc.coarse_fine),
      .i_subpix_en (i_desc.subpix_en),
      .i_uniq_en   (i_desc.uniq_en),
      .i_uniq_ratio(i_desc.uniq_ratio),
      .i_conf_en   (i_desc.conf_en),
      .i_conf_shift(i_desc.conf_shift),
      .i_pixel     (pixel),
      .o_disp      (o_disp)
  );

  // Right-view winners, one window pair per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    cnk_sel_rwin u_rwin (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_start (i_start),
        .i_clear (i_clear),
        .i_width (i_desc.width),
        .i_dmin  (i_desc.dmin),
        .i_groups(i_desc.groups),
        .i_fine  (i_desc.coarse_fine),
        .i_valid (delay[1].ctrl.valid && (delay[1].ctrl.lane == lane[0])),
        .i_group (delay[1]),
        .o_rwin  (o_rwin[lane])
    );
  end

  assign o_ecc = '0;

  // Assertions
`ifndef SYNTHESIS
  a_group_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_sum.valid |-> i_sum.group < i_desc.groups);

  a_group_follows_previous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) $past(
      i_rst_n
  ) && i_sum.valid && i_sum.group != '0 |-> $past(
      i_sum.valid
  ) && $past(
      i_sum.group
  ) == i_sum.group - GROUP_W'(1'b1) && $past(
      i_sum.lane
  ) == i_sum.lane && $past(
      i_sum.row
  ) == i_sum.row && $past(
      i_sum.col
  ) == i_sum.col);

  a_group_continues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_sum.valid && i_sum.group < i_desc.groups - GROUP_W'(1'b1) |=> i_sum.valid
                   && i_sum.group == $past(
      i_sum.group
  ) + GROUP_W'(1'b1));

  a_flag_stable_in_pixel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) $past(
      i_rst_n
  ) && i_sum.valid && i_sum.group != '0 |-> $past(
      i_sum.left_flag
  ) == i_sum.left_flag);

  a_start_stable_in_pixel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) $past(
      i_rst_n
  ) && i_sum.valid && i_sum.group != '0 |-> $past(
      i_sum.start
  ) == i_sum.start);

  a_start_only_in_fine_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_sum.valid && !i_desc.coarse_fine |-> i_sum.start == '0);

  a_fine_pass_three_groups :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_sum.valid && i_desc.coarse_fine |-> 32'(i_desc.groups) == MAX_GROUPS
                   && i_desc.dmin[0] == 1'b0 && 32'(i_desc.dmin) <= WIDE_DMIN_MAX);

  // Tie rule, whatever the group order: the merged winner is never above a
  // candidate of the same sum, and never above any lower sum
  a_merge_keeps_lowest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   tree_ctrl.valid && tree_ctrl.group != '0 && group_best.found
                   && best_r.found |=> win_r.found
                   && {win_r.cost, win_r.level} <= {$past(
      group_best.cost
  ), $past(
      group_level
  )} && {win_r.cost, win_r.level} <= {$past(
      best_r.cost
  ), $past(
      best_r.level
  )});

  a_winner_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) $past(
      i_rst_n
  ) && win_r.valid && win_r.found |-> 32'(win_r.level) >= GROUP_DISP * 32'($past(
      tree_ctrl.start
  )) && 32'(win_r.level) < GROUP_DISP * (32'($past(
      tree_ctrl.start
  )) + 32'(i_desc.groups)));

  a_disparity_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   win_r.valid && win_r.found |->
                   32'(i_desc.dmin) + 32'(win_r.level)
                   < (i_desc.coarse_fine ? WIDE_DISP_LIMIT : DISP_LIMIT));

  a_tap_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   delay[DELAY_STAGES].ctrl.valid |-> 32'(tap) < WINNER_TAPS);
`endif

endmodule
