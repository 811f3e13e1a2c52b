// Disparity space image. The scheduler issues one pixel per three-cycle slot,
// alternating lanes, and the issued entry shifts into its lane's windows. On
// the following slot each cycle selects one group of 64 disparities from that
// lane's right window and feeds the 64 cost leaves, so group g of the pixel
// leaves on phase g a fixed DSI_LATENCY cycles after the issue. Nothing after
// the issue can stall. In the reverse pass the right windows hold disparity k
// at index k with the newest column at the top of the range, and the priming
// entries at each row start shift in through a one-entry stage per lane. In
// the fine pass of a 384-level job each pixel brings its window start s from
// the lane's guide buffer, and phase p takes absolute group abs_group(s, p)
// from the 384-column windows.
module cnk_dsi
  import cnk_pkg::*;
  import cnk_dsi_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    // Only the geometry, range and cost fields of the descriptor are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cnk_desc_t i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      i_start,
    input logic      i_clear,
    // Pass of an eight-path job, set in the reverse pass
    input logic      i_rev,

    // Features per lane
    input  logic      [LANES-1:0] i_feat_valid,
    output logic      [LANES-1:0] o_feat_ready,
    input  cnk_feat_t [LANES-1:0] i_feat,

    // Issue conditions
    input cnk_wb_t [LANES-1:0] i_wb,
    input logic    [LANES-1:0] i_post_credit,
    input logic    [LANES-1:0] i_rev_credit,

    // Guide beats and burst grants, fine pass
    input  cnk_beat_t [LANES-1:0]                      i_guide_beat,
    output logic      [LANES-1:0][REC_BURST_CNT_W-1:0] o_guide_allowed,

    // Cost groups
    output cnk_dsi_out_t o_dsi
);

  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(SLOT_CYCLES - 1);

  if (DSI_LATENCY % SLOT_CYCLES != 0) begin : g_latency_check
    $error("cnk_dsi: group g must leave on phase g, so the latency must be a multiple of the slot");
  end

  // Scheduler
  logic           [         LANES-1:0]                                      issue;
  logic           [       PHASE_W-1:0]                                      phase;
  logic                                                                     slot_lane;
  logic                                                                     fine;
  logic           [         LANES-1:0]                                      guide_ready;
  cnk_start_t     [         LANES-1:0]                                      guide_start;

  // Issue stage
  logic                                                                     issue_r;
  logic                                                                     issue_lane_r;
  cnk_feat_t                                                                entry_r;
  cnk_start_t                                                               entry_start_r;
  cnk_dcol_t                                                                reach_r;
  cnk_dcol_t                                                                reach_base;
  cnk_dcol_t                                                                reach_step;
  cnk_dcol_t                                                                edge_r;
  logic                                                                     shifted_r;
  logic                                                                     shifted_lane_r;
  logic                                                                     group_slot_r;
  logic                                                                     group_lane_r;
  cnk_start_t                                                               group_start_r;
  cnk_agroup_t                                                              agroup_r;

  // Priming stage per lane
  logic           [         LANES-1:0]                                      priming_pop;
  logic           [         LANES-1:0]                                      priming_r;
  cnk_feat_t      [         LANES-1:0]                                      priming_entry_r;
  logic           [         LANES-1:0]                                      window_read_next;
  logic           [         LANES-1:0]                                      priming_write;
  logic           [         LANES-1:0]                                      priming_room;
  logic           [         LANES-1:0]                                      priming_held;

  // Lane windows
  logic           [         LANES-1:0]                                      shift;
  cnk_dsi_pixel_t [         LANES-1:0]                                      pixel;
  cnk_sad_col_t   [         LANES-1:0][   RIGHT_SAD_COLS-1:0]               right_columns;
  logic           [         LANES-1:0][RIGHT_CENTRE_COLS-1:0][CENSUS_W-1:0] right_census;
  logic           [         LANES-1:0][RIGHT_CENTRE_COLS-1:0]               right_flags;
  logic           [         LANES-1:0][RIGHT_CENTRE_COLS-1:0]               base_invalid;

  // Group selection
  logic                                                                     group_valid;
  logic           [       GROUP_W-1:0]                                      group;
  cnk_dsi_pixel_t                                                           group_pixel;
  cnk_sad_col_t   [GROUP_SAD_COLS-1:0]                                      group_columns;
  logic           [    GROUP_DISP-1:0][         CENSUS_W-1:0]               group_census;
  logic           [    GROUP_DISP-1:0]                                      group_flags;
  logic           [    GROUP_DISP-1:0]                                      group_invalid;

  // Leaf inputs, registered
  logic           [      CENSUS_W-1:0]                                      leaf_left_census_r;
  cnk_sad_col_t   [     LEFT_COLS-1:0]                                      leaf_left_columns_r;
  cnk_sad_col_t   [GROUP_SAD_COLS-1:0]                                      leaf_right_columns_r;
  logic           [    GROUP_DISP-1:0][         CENSUS_W-1:0]               leaf_right_census_r;
  logic           [    GROUP_DISP-1:0][           COST_W-1:0]               leaf_cost;

  // Side information alongside the leaves
  cnk_dsi_out_t                                                             side_nxt;
  cnk_dsi_out_t   [      PE_LATENCY:0]                                      side_r;
  logic           [      PE_LATENCY:0]                                      side_valid_r;

  cnk_dsi_sched u_sched (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_width       (i_desc.width),
      .i_start       (i_start),
      .i_clear       (i_clear),
      .i_rev         (i_rev),
      .i_eight       (i_desc.eight_path),
      .i_feat_valid  (i_feat_valid),
      .i_feat        (i_feat),
      .i_wb          (i_wb),
      .i_post_credit (i_post_credit),
      .i_rev_credit  (i_rev_credit),
      .i_guide_ready (guide_ready),
      .o_issue       (issue),
      .i_priming_room(priming_room),
      .i_priming_held(priming_held),
      .o_priming_pop (priming_pop),
      .o_phase       (phase),
      .o_slot_lane   (slot_lane)
  );

  assign o_feat_ready = issue | priming_pop;

  // Issue stage, then the shift into the lane windows one cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r        <= 1'b0;
      issue_lane_r   <= 1'b0;
      shifted_r      <= 1'b0;
      shifted_lane_r <= 1'b0;
      group_slot_r   <= 1'b0;
      group_lane_r   <= 1'b0;
    end else if (i_clear) begin
      issue_r      <= 1'b0;
      shifted_r    <= 1'b0;
      group_slot_r <= 1'b0;
    end else begin
      issue_r        <= |issue;
      issue_lane_r   <= issue[LANE_B];
      shifted_r      <= issue_r;
      shifted_lane_r <= issue_lane_r;
      if (phase == LAST_PHASE) begin
        group_slot_r <= shifted_r;
        group_lane_r <= shifted_lane_r;
      end
    end
  end

  // Window start of the pixel in the group slot, and the absolute group of
  // the next cycle, registered ahead of the wide group multiplexers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_start_r <= '0;
      agroup_r      <= '0;
    end else if (i_clear || i_start) begin
      group_start_r <= '0;
      agroup_r      <= '0;
    end else if (phase == LAST_PHASE) begin
      group_start_r <= shifted_r ? entry_start_r : '0;
      agroup_r      <= abs_group(shifted_r ? entry_start_r : '0, '0);
    end else begin
      agroup_r <= abs_group(group_start_r, phase + 1'b1);
    end
  end

  // Highest k inside the image is x - DMIN, or W - 1 - DMIN - x in the
  // reverse pass. The descriptor is stable, so W - 1 - DMIN is registered.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edge_r <= '0;
    end else begin
      edge_r <= cnk_dcol_t'(i_desc.width) - cnk_dcol_t'(1) - cnk_dcol_t'(i_desc.dmin);
    end
  end

  assign reach_base = i_rev ? edge_r : cnk_dcol_t'(i_feat[slot_lane].col);
  assign reach_step = i_rev ? cnk_dcol_t'(i_feat[slot_lane].col) : cnk_dcol_t'(i_desc.dmin);

  // Only the slot's own lane can issue, so its entry is selected by the slot
  // register rather than by the late issue decision
  always_ff @(posedge i_clk) begin
    if (|issue) begin
      entry_r       <= i_feat[slot_lane];
      entry_start_r <= guide_start[slot_lane];
      reach_r       <= reach_base - reach_step;
    end
  end

  // A priming entry is written once the lane window is not read in the next
  // cycle, which is the case outside the group slot of the lane's last pixel.
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      window_read_next[lane] = (group_slot_r && (group_lane_r == lane[0])
                                && (phase != LAST_PHASE))
          || (shifted_r && (shifted_lane_r == lane[0]) && (phase == LAST_PHASE));
      priming_write[lane] = priming_r[lane] && !window_read_next[lane];
      priming_room[lane] = !priming_r[lane] || priming_write[lane];
      priming_held[lane] = priming_r[lane] && !priming_write[lane];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      priming_r <= '0;
    end else if (i_clear || i_start) begin
      priming_r <= '0;
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (priming_pop[lane]) begin
          priming_r[lane] <= 1'b1;
        end else if (priming_write[lane]) begin
          priming_r[lane] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (priming_pop[lane]) begin
        priming_entry_r[lane] <= i_feat[lane];
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_window
    assign shift[lane] = issue_r && (issue_lane_r == lane[0]);

    cnk_dsi_window u_window (
        .i_clk          (i_clk),
        .i_width        (i_desc.width),
        .i_groups       (i_desc.groups),
        .i_rev          (i_rev),
        .i_shift        (shift[lane]),
        .i_reach        (reach_r),
        .i_feat         (entry_r),
        .i_priming      (priming_write[lane]),
        .i_priming_feat (priming_entry_r[lane]),
        .o_pixel        (pixel[lane]),
        .o_right_columns(right_columns[lane]),
        .o_right_census (right_census[lane]),
        .o_right_flags  (right_flags[lane]),
        .o_base_invalid (base_invalid[lane])
    );
  end

  // Guide buffers
  assign fine = i_desc.coarse_fine && !i_rev;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_guide
    cnk_dsi_guide u_guide (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_start    (i_start),
        .i_clear    (i_clear),
        .i_enable   (fine),
        .i_row_beats(i_desc.width[COL_W-1:BEAT_COL_W]),
        .i_height   (i_desc.height),
        .i_beat     (i_guide_beat[lane]),
        .o_allowed  (o_guide_allowed[lane]),
        .i_row      (i_feat[lane].row),
        .i_col      (i_feat[lane].col),
        .i_issue    (issue[lane]),
        .o_ready    (guide_ready[lane]),
        .o_start    (guide_start[lane])
    );
  end

  // Group selection. Phase p of the slot after the issue takes absolute group
  // abs_group(s, p), which is p outside the fine pass.
  assign group = phase;
  assign group_valid = group_slot_r && (group < i_desc.groups);
  assign group_pixel = pixel[group_lane_r];

  always_comb begin
    for (int unsigned col = 0; col < GROUP_SAD_COLS; col++) begin
      group_columns[col] = right_columns[group_lane_r][GROUP_DISP*agroup_r+col];
    end
    for (int unsigned disp = 0; disp < GROUP_DISP; disp++) begin
      group_census[disp] = right_census[group_lane_r][GROUP_DISP*agroup_r+disp];
      group_flags[disp]  = right_flags[group_lane_r][GROUP_DISP*agroup_r+disp];
    end
  end

  always_comb begin
    for (int unsigned disp = 0; disp < GROUP_DISP; disp++) begin
      group_invalid[disp] = base_invalid[group_lane_r][GROUP_DISP*agroup_r+disp] | group_flags[disp];
    end
  end

  always_comb begin
    side_nxt           = '0;
    side_nxt.valid     = group_valid;
    side_nxt.lane      = group_lane_r;
    side_nxt.row       = group_pixel.row;
    side_nxt.col       = group_pixel.col;
    side_nxt.left_flag = group_pixel.left_flag;
    side_nxt.group     = group;
    side_nxt.start     = group_start_r;
    side_nxt.invalid   = group_invalid;
    side_nxt.p2_index  = group_pixel.p2_index;
  end

  // Leaf input registers, free running
  always_ff @(posedge i_clk) begin
    leaf_left_census_r   <= group_pixel.left_census;
    leaf_left_columns_r  <= group_pixel.left_columns;
    leaf_right_columns_r <= group_columns;
    leaf_right_census_r  <= group_census;
  end

  for (genvar disp = 0; disp < GROUP_DISP; disp++) begin : g_leaf
    cnk_cost_pe #(
        .LATENCY(PE_LATENCY)
    ) u_pe (
        .i_clk          (i_clk),
        .i_left_census  (leaf_left_census_r),
        .i_right_census (leaf_right_census_r[disp]),
        .i_left_window  (leaf_left_columns_r),
        .i_right_window (leaf_right_columns_r[disp+:LEFT_COLS]),
        .i_weight_census(i_desc.weight_census),
        .i_weight_sad   (i_desc.weight_sad),
        .i_shift        (i_desc.cost_shift),
        .o_cost         (leaf_cost[disp])
    );
  end

  // Side pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_valid_r <= '0;
    end else if (i_clear) begin
      side_valid_r <= '0;
    end else begin
      side_valid_r <= {side_valid_r[PE_LATENCY-1:0], side_nxt.valid};
    end
  end

  always_ff @(posedge i_clk) begin
    side_r <= {side_r[PE_LATENCY-1:0], side_nxt};
  end

  always_comb begin
    o_dsi       = side_r[PE_LATENCY];
    o_dsi.valid = side_valid_r[PE_LATENCY];
    o_dsi.cost  = leaf_cost;
  end

  // Assertions
`ifndef SYNTHESIS
  a_group_on_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dsi.valid |-> o_dsi.group == phase);

  a_group_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_dsi.valid |-> o_dsi.group < i_desc.groups);

  a_lane_owns_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_dsi.valid |-> o_dsi.lane == o_dsi.row[0]);

  a_slot_lane_fixed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_dsi.valid |-> o_dsi.lane == (slot_lane ^ 1'((DSI_LATENCY / SLOT_CYCLES) % 2)));

  for (genvar lane = 0; lane < LANES; lane++) begin : g_priming_checks
    a_priming_apart_from_shift :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(priming_write[lane] && shift[lane]));

    a_priming_not_in_group_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                     priming_write[lane] |=> !(group_slot_r && group_lane_r == lane[0]));
  end

  a_start_only_fine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_dsi.valid && !fine |-> o_dsi.start == '0);

  a_agroup_follows_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_valid |-> agroup_r == abs_group(
      group_start_r, phase
  ));

  a_groups_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) $past(
      i_rst_n
  ) && o_dsi.valid && (o_dsi.group != '0) |-> $past(
      o_dsi.valid
  ) && $past(
      o_dsi.col
  ) == o_dsi.col && $past(
      o_dsi.row
  ) == o_dsi.row && $past(
      o_dsi.start
  ) == o_dsi.start);
`endif

endmodule
