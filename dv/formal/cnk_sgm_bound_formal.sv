// Proof harness of the path-cost bound on an upper path. The predecessors come
// from a free path buffer whose row minimum is at or below every cost of the
// column it returns, and the groups arrive in the lagged-pair slot order. With
// FREE_PRESENT set, the neighbour's word and its two boundary levels are
// present or absent at will, which covers every pair of window starts.
module cnk_sgm_bound_formal
  import cnk_pkg::*;
  import cnk_sgm_pkg::*;
  import cnk_sgm_formal_pkg::*;
#(
    parameter bit FREE_PRESENT = 1'b0
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_start,
    input logic                        i_clear,
    input logic          [GROUP_W-1:0] i_groups,
    input logic                        i_issue,
    input logic                        i_lane,
    input logic                        i_first,
    input logic          [ COST_W-1:0] i_p1,
    input cnk_sgm_cost_t               i_cost,
    input logic          [ COST_W-1:0] i_p2,
    input cnk_sgm_vec_t                i_pred,
    input logic          [ PATH_W-1:0] i_next_first,
    input logic          [ PATH_W-1:0] i_wrap_last,
    input logic                        i_pred_present,
    input logic                        i_lower_present,
    input logic                        i_upper_present,
    input logic          [ PATH_W-1:0] i_row_min,
    input logic                        i_uncorr
);

  localparam int unsigned MIN_STAGES = 2;
  localparam int unsigned TRACK_STAGES = STAGE_SUM + MIN_STAGES;

  // One disparity, picked freely and held, is followed through the path.
  // Since the pick is free, the proof covers every disparity.
  localparam int unsigned PICK_W = $clog2(GROUP_DISP);
  logic [PICK_W-1:0] pick;
  always_ff @(posedge i_clk) pick <= pick;

  // Job and slots
  logic first_cycle;
  track_t [TRACK_STAGES:1] track_r;

  cnk_sgm_slots_formal #(
      .TRACK_STAGES(TRACK_STAGES)
  ) u_slots (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_start),
      .i_clear      (i_clear),
      .i_groups     (i_groups),
      .i_issue      (i_issue),
      .i_lane       (i_lane),
      .i_first      (i_first),
      .o_first_cycle(first_cycle),
      .o_issue      (),
      .o_groups     (),
      .o_beat       (),
      .o_track      (track_r),
      .o_lane_busy  ()
  );

  // Recurrence
  track_t ctrl_p;
  track_t ctrl_a;
  track_t ctrl_l;
  track_t ctrl_s;
  cnk_sgm_vec_t pred;
  logic [PATH_W-1:0] next_first;
  logic pred_present;
  logic lower_present;
  logic upper_present;
  logic [PATH_W-1:0] min_l;
  logic bound_check;
  cnk_sgm_vec_t path_cost;

  assign ctrl_p = track_r[STAGE_PRED];
  assign ctrl_a = track_r[STAGE_A];
  assign ctrl_l = track_r[STAGE_L];
  assign ctrl_s = track_r[STAGE_SUM];

  cnk_sgm_path u_path (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_valid        (ctrl_p.valid),
      .i_phase        (ctrl_p.group),
      .i_pred_present (pred_present),
      .i_lower_present(lower_present),
      .i_upper_present(upper_present),
      .i_pred         (pred),
      .i_next_first   (next_first),
      .i_wrap_last    (i_wrap_last),
      .i_p1           (i_p1),
      .i_first      (ctrl_a.first),
      .i_cost       (i_cost),
      .i_p2         (i_p2),
      .i_min        (min_l),
      .i_bound_check(bound_check),
      .o_cost       (path_cost)
  );

  // Free path buffer of the upper paths. The row minimum comes with group 0
  // and is carried along with every group of the pixel to the minimum stage.
  logic [PATH_W-1:0] pixel_min;
  logic [PATH_W-1:0] pixel_min_r;
  logic [PATH_W-1:0] min_a_r;
  logic [PATH_W-1:0] min_l_r;
  logic uncorr_seen_r;

  assign pixel_min = (ctrl_p.group == '0) ? i_row_min : pixel_min_r;

  always_ff @(posedge i_clk) begin
    if (ctrl_p.valid) begin
      pixel_min_r <= pixel_min;
    end
    min_a_r <= pixel_min;
    min_l_r <= min_a_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_clear) begin
      uncorr_seen_r <= 1'b0;
    end else if (i_uncorr) begin
      uncorr_seen_r <= 1'b1;
    end
  end

  assign pred        = i_pred;
  assign next_first  = i_next_first;

  // Without FREE_PRESENT every start is 0, so only the two ends of the
  // window lose a boundary level
  assign pred_present  = FREE_PRESENT ? i_pred_present : 1'b1;
  assign lower_present = FREE_PRESENT ? i_lower_present : (ctrl_p.group != '0);
  assign upper_present = FREE_PRESENT ? i_upper_present : !ctrl_p.last;
  assign min_l       = min_l_r;
  assign bound_check = !uncorr_seen_r;

  // The row above was written by this path, each word with the minimum
  // that cnk_sgm_min found over the same pixel. An uncorrectable read is
  // reported with its data and turns the check off for the rest of the job.
  // All three words of a slot belong to the neighbour's window, so a word is
  // at or above the minimum whether or not its group matches.
  always_comb begin
    if (ctrl_p.valid && !ctrl_p.first && !uncorr_seen_r && !i_uncorr) begin
      for (int unsigned k = 0; k < GROUP_DISP; k++) begin
        assume (i_pred[k] >= pixel_min);
      end
      assume (ctrl_p.last || i_next_first >= pixel_min);
      if (FREE_PRESENT) begin
        assume (i_next_first >= pixel_min);
        assume (i_wrap_last >= pixel_min);
      end
    end
  end

  // Path-cost bound of a_cost_bound in cnk_sgm_path, at the picked disparity
  always_comb begin
    if (i_rst_n && !first_cycle) begin
      a_cost_bound :
      assert (!(u_path.l_valid_r && u_path.i_bound_check)
              || 32'(u_path.cost_r[pick]) <= COST_MAX + 32'(u_path.l_p2_r));
    end
  end

  // Induction helpers
  //
  // Each group is followed through the path with the carried row minimum as a
  // floor that its best term never goes below.
  localparam logic [AP_W-1:0] AP_NEVER = AP_W'((1 << PATH_W) - 1);
  localparam logic [PATH_W-1:0] PATH_MAX = '1;
  localparam logic [BEST_W-1:0] BEST_NONE = '1;
  localparam logic [AP_W-1:0] BEST_TOP = AP_W'(PATH_MAX) + AP_W'(COST_MAX);

  // Path stages
  logic checked_p;
  logic checked_a;
  logic checked_l;
  logic [PATH_W-1:0] floor_a;
  logic [PATH_W-1:0] floor_l;
  logic prev_ok;
  logic first_ok;
  logic best_ok;
  logic apply_ok;

  assign checked_p = ctrl_p.valid && !ctrl_p.first && !uncorr_seen_r;
  assign checked_a = ctrl_a.valid && !ctrl_a.first && !uncorr_seen_r;
  assign checked_l = ctrl_l.valid && !ctrl_l.first && !uncorr_seen_r;
  assign floor_a   = min_a_r;
  assign floor_l   = min_l_r;
  assign prev_ok   = u_path.prev_last_r >= pixel_min_r;
  assign first_ok  = !FREE_PRESENT || u_path.phase0_first_r >= pixel_min_r;

  always_comb begin
    logic [AP_W-1:0] best;
    // A best term from a boundary level alone can pass 511, and one with no
    // present term at all is BEST_NONE, whose sums are never used
    best = u_path.ap_r[pick] + AP_W'(u_path.p2_r);
    best_ok = (u_path.best_r[pick] >= BEST_W'(floor_a))
        && (u_path.best_r[pick] == BEST_NONE || AP_W'(u_path.best_r[pick]) <= BEST_TOP);
    apply_ok = (32'(u_path.pc_r[pick]) <= COST_MAX + 32'(u_path.p2_r))
        && (!ctrl_l.first || u_path.ap_r[pick] == AP_NEVER);
    if (checked_l && best != AP_W'(BEST_NONE)
        && (best > BEST_TOP || best < AP_W'(floor_l)
            || AP_W'(u_path.ac_r[pick]) < best
            || AP_W'(u_path.ac_r[pick]) > best + AP_W'(COST_MAX))) begin
      apply_ok = 1'b0;
    end
  end

  always_comb begin
    if (i_rst_n && !first_cycle) begin
      h_path_valid :
      assert (u_path.best_valid_r == track_r[STAGE_A].valid
              && u_path.a_valid_r == track_r[STAGE_L].valid
              && u_path.l_valid_r == track_r[STAGE_SUM].valid);
      h_prev : assert (!checked_p || ctrl_p.group == '0 || prev_ok);
      h_first : assert (!checked_p || ctrl_p.group == '0 || first_ok);
      h_best : assert (!checked_a || best_ok);
      h_apply : assert (!ctrl_l.valid || apply_ok);
    end
  end

endmodule
