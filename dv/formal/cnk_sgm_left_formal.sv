// Left-path bound, proved in two parts that meet at the minimum input of
// cnk_sgm_path. The link says that a group off column 0 gets a minimum at or
// below each predecessor cost it used at the pick. With MIN_PART set the path
// is replaced by free costs and cnk_sgm_min must deliver the link, checked at
// one predecessor position chosen freely and held. With MIN_PART clear the
// minimum is a free input held to the link, and the bound is asserted. With
// FREE_PRESENT set, jobs have three groups as in the fine pass, the level
// below group 0 and the level above group 2 wrap to the other end of the
// slot, and the loop leaves free which neighbour terms take part.
module cnk_sgm_left_formal
  import cnk_pkg::*;
  import cnk_sgm_pkg::*;
  import cnk_sgm_formal_pkg::*;
#(
    parameter bit MIN_PART = 1'b0,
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
    input cnk_sgm_vec_t                i_path_cost,
    input logic          [ PATH_W-1:0] i_min,
    input logic                        i_pred_present,
    input logic                        i_lower_present,
    input logic                        i_upper_present
);

  localparam int unsigned MIN_STAGES = 2;
  localparam int unsigned TRACK_STAGES = STAGE_SUM + MIN_STAGES;
  localparam int unsigned PICK_W = $clog2(GROUP_DISP);
  localparam logic [PATH_W-1:0] PATH_MAX = '1;
  localparam logic [AP_W-1:0] AP_NEVER = AP_W'((1 << PATH_W) - 1);
  localparam int unsigned TREE_WAYS = 8;
  localparam int unsigned SIDES = 3;


  typedef logic [SIDES-1:0][PATH_W-1:0] near_t;

  function automatic logic [PATH_W-1:0] min_of(logic [PATH_W-1:0] left_value,
                                               logic [PATH_W-1:0] right_value);
    return (right_value < left_value) ? right_value : left_value;
  endfunction

  function automatic logic [GROUP_W-1:0] clamp(logic [GROUP_W-1:0] group);
    return (32'(group) < MAX_GROUPS) ? group : '0;
  endfunction

  // Disparity picked freely and held
  logic [PICK_W-1:0] pick;
  always_ff @(posedge i_clk) pick <= pick;

  // Job and slots
  logic first_cycle;
  logic issue;
  logic [GROUP_W-1:0] groups_r;
  track_t beat;
  track_t [TRACK_STAGES:1] track_r;
  logic [LANES-1:0] lane_busy;
  logic [LANES-1:0] started_r;

  cnk_sgm_slots_formal #(
      .TRACK_STAGES (TRACK_STAGES),
      .SHAPE_HELPERS(MIN_PART)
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
      .o_issue      (issue),
      .o_groups     (groups_r),
      .o_beat       (beat),
      .o_track      (track_r),
      .o_lane_busy  (lane_busy)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      started_r <= '0;
    end else if (issue) begin
      started_r[i_lane] <= 1'b1;
    end
  end

  // A pixel off column 0 follows a pixel of its own lane in the same job.
  // The fine pass always has three groups.
  always_comb begin
    assume (!issue || i_first || started_r[i_lane]);
    if (FREE_PRESENT) begin
      assume (!i_start || 32'(i_groups) == MAX_GROUPS);
    end
  end

  always_comb begin
    if (i_rst_n && !first_cycle) begin
      h_fine_groups : assert (!FREE_PRESENT || !u_slots.running_r || 32'(groups_r) == MAX_GROUPS);
    end
  end

  // Pipeline glue of cnk_sgm
  track_t ctrl_p;
  track_t ctrl_a;
  track_t ctrl_l;
  track_t ctrl_s;
  logic [GROUP_W-1:0] group_p;
  logic [GROUP_W-1:0] group_next_p;
  cnk_sgm_vec_t pred;
  logic [PATH_W-1:0] next_first;
  logic [PATH_W-1:0] wrap_last;
  logic [PATH_W-1:0] min_l;
  cnk_sgm_vec_t path_cost;
  cnk_sgm_vec_t [LANES-1:0][MAX_GROUPS-1:0] left_r;

  assign ctrl_p = track_r[STAGE_PRED];
  assign ctrl_a = track_r[STAGE_A];
  assign ctrl_l = track_r[STAGE_L];
  assign ctrl_s = track_r[STAGE_SUM];
  assign group_p = clamp(ctrl_p.group);
  assign group_next_p = (32'(group_p) + 1 < MAX_GROUPS) ? group_p + 1'b1 : '0;
  assign pred = left_r[ctrl_p.lane][group_p];
  assign next_first = left_r[ctrl_p.lane][group_next_p][0];
  assign wrap_last = left_r[ctrl_p.lane][MAX_GROUPS-1][GROUP_DISP-1];

  always_ff @(posedge i_clk) begin
    if (ctrl_s.valid) begin
      left_r[ctrl_s.lane][clamp(ctrl_s.group)] <= path_cost;
    end
  end

  // Predecessor costs of the pick. Level 64G + 64 of the last group comes
  // from the phase-0 word that group 0 of the slot read, as in cnk_sgm_path.
  logic [PATH_W-1:0] last_pred_r;
  logic [PATH_W-1:0] first_pred_r;
  near_t near_p;
  near_t near_a_r;
  near_t near_l_r;
  logic [PATH_W-1:0] floor_l;
  logic link_ok;

  always_ff @(posedge i_clk) begin
    if (ctrl_p.valid) begin
      last_pred_r <= pred[GROUP_DISP-1];
    end
    if (ctrl_p.valid && ctrl_p.group == '0) begin
      first_pred_r <= pred[0];
    end
    near_a_r <= near_p;
    near_l_r <= near_a_r;
  end

  always_comb begin
    if (pick == '0) begin
      if (ctrl_p.group != '0) begin
        near_p[0] = last_pred_r;
      end else begin
        near_p[0] = FREE_PRESENT ? wrap_last : PATH_MAX;
      end
    end else begin
      near_p[0] = pred[pick-1'b1];
    end
    near_p[1] = pred[pick];
    if (pick == PICK_W'(GROUP_DISP - 1)) begin
      if (!ctrl_p.last) begin
        near_p[2] = next_first;
      end else begin
        near_p[2] = FREE_PRESENT ? first_pred_r : PATH_MAX;
      end
    end else begin
      near_p[2] = pred[pick+1'b1];
    end
  end

  // The link: a group off column 0 gets a minimum at or below each
  // predecessor cost it used at the pick
  assign floor_l = min_of(min_of(near_l_r[0], near_l_r[1]), near_l_r[2]);
  assign link_ok = !ctrl_l.valid || ctrl_l.first || (min_l <= floor_l);

  if (MIN_PART) begin : g_min
    logic [LANES-1:0][PATH_W-1:0] lane_min;

    assign path_cost = i_path_cost;
    assign min_l = lane_min[ctrl_l.lane];

    cnk_sgm_min u_min (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_clear      (i_clear),
        .i_valid      (ctrl_s.valid),
        .i_lane       (ctrl_s.lane),
        .i_first_group(ctrl_s.group == '0),
        .i_last_group (ctrl_s.last),
        .i_cost       (path_cost),
        .o_min        (lane_min)
    );

    // One predecessor position of a pixel, picked freely and held. The link
    // is asserted on every side whose predecessor sits there, so with the
    // pick free as well it is proved on all three sides.
    logic [GROUP_W-1:0] watch_group;
    logic [ PICK_W-1:0] watch_disp;

    always_ff @(posedge i_clk) begin
      watch_group <= watch_group;
      watch_disp  <= watch_disp;
    end

    function automatic logic watched(track_t entry, int unsigned side);
      logic [GROUP_W-1:0] group;
      group = clamp(entry.group);
      case (side)
        0: begin
          if (pick != '0) begin
            return group == watch_group && pick - 1'b1 == watch_disp;
          end
          if (group == '0) begin
            return FREE_PRESENT && watch_group == GROUP_W'(MAX_GROUPS - 1)
                && watch_disp == PICK_W'(GROUP_DISP - 1);
          end
          return group - 1'b1 == watch_group && watch_disp == PICK_W'(GROUP_DISP - 1);
        end
        1: return group == watch_group && pick == watch_disp;
        default: begin
          if (pick != PICK_W'(GROUP_DISP - 1)) begin
            return group == watch_group && pick + 1'b1 == watch_disp;
          end
          if (entry.last) begin
            return FREE_PRESENT && watch_group == '0 && watch_disp == '0;
          end
          return group + 1'b1 == watch_group && watch_disp == '0;
        end
      endcase
    endfunction

    logic link_watched_ok;

    always_comb begin
      link_watched_ok = 1'b1;
      for (int unsigned side = 0; side < SIDES; side++) begin
        if (ctrl_l.valid && !ctrl_l.first && watched(ctrl_l, side) && min_l > near_l_r[side]) begin
          link_watched_ok = 1'b0;
        end
      end
    end

    always_comb begin
      if (i_rst_n && !first_cycle) begin
        a_min_link : assert (link_watched_ok);
      end
    end

    // Induction helpers
    //
    // same_r marks the left-store words whose pixel has also written the
    // lane minimum. The lane minimum is at or below the watched cost of a
    // marked word, and a group finds the words it reads marked unless the
    // last group of its lane's previous pixel is still on its way to the
    // minimum.
    logic [LANES-1:0][MAX_GROUPS-1:0] same_r;
    logic [LANES-1:0][PATH_W-1:0] watch_cost;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear || i_start) begin
        same_r <= '0;
      end else begin
        if (track_r[TRACK_STAGES].valid && track_r[TRACK_STAGES].last) begin
          same_r[track_r[TRACK_STAGES].lane] <= '1;
        end
        if (ctrl_s.valid) begin
          same_r[ctrl_s.lane][clamp(ctrl_s.group)] <= 1'b0;
        end
      end
    end

    always_comb begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        watch_cost[lane] = left_r[lane][clamp(watch_group)][watch_disp];
      end
    end

    // The phase-0 word above the last group is overwritten by group 0 of the
    // same pixel before that group reaches the minimum stage, so it is
    // required only up to the penalty stage.
    function automatic logic marked(track_t entry, logic upper_wrap);
      logic lower_word;
      logic upper_word;
      if (entry.group == '0) begin
        lower_word = !FREE_PRESENT || same_r[entry.lane][MAX_GROUPS-1];
      end else begin
        lower_word = same_r[entry.lane][clamp(entry.group-1'b1)];
      end
      if (entry.last) begin
        upper_word = !FREE_PRESENT || !upper_wrap || same_r[entry.lane][0];
      end else begin
        upper_word = same_r[entry.lane][clamp(entry.group+1'b1)];
      end
      return same_r[entry.lane][clamp(entry.group)] && lower_word && upper_word;
    endfunction

    logic pending_ok;
    logic near_ok;

    always_comb begin
      track_t [TRACK_STAGES:0] chain;
      chain = {track_r, beat};
      pending_ok = 1'b1;
      for (int unsigned stage = 0; stage <= STAGE_L; stage++) begin
        track_t entry;
        logic   earlier;
        entry   = chain[stage];
        earlier = 1'b0;
        for (int unsigned older = stage + 1; older <= TRACK_STAGES; older++) begin
          if (chain[older].valid && chain[older].last && chain[older].lane == entry.lane
              && older + 32'(chain[older].group) != stage + 32'(entry.group)) begin
            earlier = 1'b1;
          end
        end
        if (entry.valid && !entry.first && !marked(entry, stage < STAGE_L) && !earlier) begin
          pending_ok = 1'b0;
        end
      end
    end

    // Predecessor costs of the pick at the watched position
    always_comb begin
      near_ok = 1'b1;
      if (ctrl_p.valid && !ctrl_p.first && ctrl_p.group != '0 && clamp(
              ctrl_p.group - 1'b1
          ) == watch_group && watch_disp == PICK_W'(GROUP_DISP - 1) &&
              last_pred_r != watch_cost[ctrl_p.lane]) begin
        near_ok = 1'b0;
      end
      for (int unsigned side = 0; side < SIDES; side++) begin
        if (ctrl_a.valid && !ctrl_a.first && watched(
                ctrl_a, side
            ) && near_a_r[side] != watch_cost[ctrl_a.lane]) begin
          near_ok = 1'b0;
        end
        if (ctrl_l.valid && !ctrl_l.first && watched(
                ctrl_l, side
            ) && !(FREE_PRESENT && side == 2 && ctrl_l.last)
            && near_l_r[side] != watch_cost[ctrl_l.lane]) begin
          near_ok = 1'b0;
        end
      end
    end

    // Minimum tree and lane minimum at the watched position
    logic tree_ok;
    logic [LANES-1:0] lane_min_below;
    logic [LANES-1:0] lane_settled;

    always_comb begin
      track_t entry_1;
      track_t entry_2;
      entry_1 = track_r[STAGE_SUM+1];
      entry_2 = track_r[STAGE_SUM+2];
      tree_ok = (u_min.ctrl_1_r.valid == entry_1.valid)
          && (u_min.ctrl_2_r.valid == entry_2.valid)
          && (!entry_1.valid || u_min.ctrl_1_r == {entry_1.valid, entry_1.lane, entry_1.group == '0, entry_1.last})
          && (!entry_2.valid || u_min.ctrl_2_r == {entry_2.valid, entry_2.lane, entry_2.group == '0, entry_2.last});
      if (entry_1.valid && clamp(
              entry_1.group
          ) == watch_group &&
              u_min.partial_r[watch_disp/TREE_WAYS] > watch_cost[entry_1.lane]) begin
        tree_ok = 1'b0;
      end
      if (entry_2.valid && clamp(
              entry_2.group
          ) == watch_group && u_min.group_min_r > watch_cost[entry_2.lane]) begin
        tree_ok = 1'b0;
      end
      if (entry_2.valid && watch_group < entry_2.group && u_min.acc_r > watch_cost[entry_2.lane]) begin
        tree_ok = 1'b0;
      end
    end

    always_comb begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        lane_min_below[lane] = !(watch_group < groups_r && same_r[lane][clamp(watch_group)] &&
                                 watch_cost[lane] < lane_min[lane]);
        lane_settled[lane] = 1'b1;
        for (int unsigned group = 0; group < MAX_GROUPS; group++) begin
          if (32'(group) < 32'(groups_r) && !same_r[lane][group]) begin
            lane_settled[lane] = 1'b0;
          end
        end
        if (!started_r[lane] || lane_busy[lane]) begin
          lane_settled[lane] = 1'b1;
        end
      end
    end

    always_comb begin
      if (i_rst_n && !first_cycle) begin
        h_ready : assert (!ctrl_l.valid || ctrl_l.first || marked(ctrl_l, 1'b0));
        h_pending : assert (pending_ok);
        h_near : assert (near_ok);
        h_tree : assert (tree_ok);
        h_lane_min : assert (lane_min_below == '1);
        h_lane_settled : assert (lane_settled == '1);
      end
    end

    // The wrapped word above the last group is checked against the lane
    // minimum at the penalty stage, the last stage where it is still stored
    if (FREE_PRESENT) begin : g_wrap
      always_comb begin
        if (i_rst_n && !first_cycle) begin
          h_first_pred :
          assert (!ctrl_p.valid || ctrl_p.group == '0
                  || first_pred_r == left_r[ctrl_p.lane][0][0]);
          h_wrap_link :
          assert (!(ctrl_a.valid && !ctrl_a.first && ctrl_a.last && watched(ctrl_a, 2))
                  || lane_min[ctrl_a.lane] <= near_a_r[2]);
        end
      end
    end
  end else begin : g_loop
    logic bound_ok;
    logic best_ok;
    logic apply_ok;

    assign min_l = i_min;

    cnk_sgm_path u_path (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_clear      (i_clear),
        .i_valid        (ctrl_p.valid),
        .i_phase        (group_p),
        .i_pred_present (FREE_PRESENT ? i_pred_present : 1'b1),
        .i_lower_present(FREE_PRESENT ? i_lower_present : (ctrl_p.group != '0)),
        .i_upper_present(FREE_PRESENT ? i_upper_present : !ctrl_p.last),
        .i_pred         (pred),
        .i_next_first   (next_first),
        .i_wrap_last    (FREE_PRESENT ? wrap_last : PATH_MAX),
        .i_p1           (i_p1),
        .i_first      (ctrl_a.first),
        .i_cost       (i_cost),
        .i_p2         (i_p2),
        .i_min        (min_l),
        .i_bound_check(1'b1),
        .o_cost       (path_cost)
    );

    always_comb begin
      if (i_rst_n && !first_cycle) begin
        assume (link_ok);
      end
    end

    // Path-cost bound of a_cost_bound in cnk_sgm_path, at the pick
    assign bound_ok = !u_path.l_valid_r
        || 32'(u_path.cost_r[pick]) <= COST_MAX + 32'(u_path.l_p2_r);

    always_comb begin
      if (i_rst_n && !first_cycle) begin
        a_cost_bound : assert (bound_ok);
      end
    end

    // Induction helpers
    //
    // The best term of a group is never below the smallest predecessor cost
    // it used at the pick, and that floor travels with it to the minimum.
    // With terms left out, a best term from a boundary level alone can pass
    // 511, and one with no term at all is BEST_NONE, whose sums are not used.
    localparam logic [BEST_W-1:0] BEST_NONE = '1;
    localparam logic [AP_W-1:0] BEST_TOP = FREE_PRESENT ?
        AP_W'(PATH_MAX) + AP_W'(COST_MAX) : AP_W'(PATH_MAX);

    always_comb begin
      logic [  AP_W-1:0] best;
      logic [PATH_W-1:0] floor_a;
      floor_a = min_of(min_of(near_a_r[0], near_a_r[1]), near_a_r[2]);
      best = u_path.ap_r[pick] + AP_W'(u_path.p2_r);
      best_ok = u_path.best_r[pick] >= BEST_W'(floor_a);
      if (FREE_PRESENT && u_path.best_r[pick] != BEST_NONE
          && AP_W'(u_path.best_r[pick]) > BEST_TOP) begin
        best_ok = 1'b0;
      end
      apply_ok = (32'(u_path.pc_r[pick]) <= COST_MAX + 32'(u_path.p2_r))
          && (!ctrl_l.first || u_path.ap_r[pick] == AP_NEVER);
      if (!ctrl_l.first && !(FREE_PRESENT && best == AP_W'(BEST_NONE))
          && (best > BEST_TOP || best < AP_W'(floor_l)
              || AP_W'(u_path.ac_r[pick]) < best
              || AP_W'(u_path.ac_r[pick]) > best + AP_W'(COST_MAX))) begin
        apply_ok = 1'b0;
      end
    end

    always_comb begin
      if (i_rst_n && !first_cycle) begin
        h_path_valid :
        assert (u_path.best_valid_r == ctrl_a.valid
                && u_path.a_valid_r == ctrl_l.valid
                && u_path.l_valid_r == ctrl_s.valid);
        h_prev : assert (!ctrl_p.valid || ctrl_p.group == '0 || u_path.prev_last_r == last_pred_r);
        h_first :
        assert (!FREE_PRESENT || !ctrl_p.valid || ctrl_p.group == '0
                || u_path.phase0_first_r == first_pred_r);
        h_best : assert (!ctrl_a.valid || ctrl_a.first || best_ok);
        h_apply : assert (!ctrl_l.valid || apply_ok);
      end
    end
  end

endmodule
