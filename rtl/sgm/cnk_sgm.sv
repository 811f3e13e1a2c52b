// Four-path semi-global aggregation of the cost groups from cnk_dsi. Each group
// reads its upper-path predecessors from the path buffer in its own cycle, runs
// the four recurrences in three stages once the slot's three words are there,
// and leaves as a sum eight cycles after it came in. A neighbour's group takes
// part only where its absolute group matches, so windows of different starts
// meet correctly. The left path keeps the lane's last pixel in flops and
// closes its minimum loop in four cycles, and the upper paths write back
// seven cycles after the read, next to each column's minimum and start.
module cnk_sgm
  import cnk_pkg::*;
  import cnk_sgm_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only size, range, mode and penalties are used here
    input cnk_desc_t i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      i_start,
    input logic      i_clear,

    input  cnk_dsi_out_t             i_dsi,
    output cnk_sgm_out_t             o_sgm,
    output cnk_wb_t      [LANES-1:0] o_wb,
    output cnk_ecc_evt_t             o_ecc
);

  localparam int unsigned UPPER_FIRST = PATH_UP_LEFT;
  localparam int unsigned ECC_MAX = (1 << ECC_EVT_W) - 1;
  localparam int unsigned ECC_SUM_W = BUF_EVT_W + 2;

  typedef logic [PATHS-1:0][P2_IDX_W-1:0] p2_index_t;

  // Job settings
  logic [GROUP_W-1:0] last_group_r;
  cnk_col_t last_col_r;
  logic [COST_W-1:0] p1_r;
  logic [P2_ENTRIES-1:0][COST_W-1:0] p2_table_r;

  // Input control and pipeline
  cnk_sgm_ctrl_t in_ctrl;
  cnk_sgm_ctrl_t [CTRL_STAGES:1] ctrl_r;
  cnk_sgm_cost_t [STAGE_A:1] cost_r;
  p2_index_t [STAGE_A:1] p2_index_r;
  logic [STAGE_SUM:1][GROUP_DISP-1:0] invalid_r;

  // Path buffer ports, indexed by path so that only the upper paths are used
  logic [PATHS-1:0] rd_req;
  logic [PATHS-1:0][BUF_ADDR_W-1:0] rd_addr;
  logic [PATHS-1:UPPER_FIRST] min_rd_req;
  cnk_sgm_vec_t [PATHS-1:0][MAX_GROUPS-1:0] bank_data;
  cnk_sgm_rowmin_t [PATHS-1:0] min_data;
  logic [PATHS-1:0][BUF_EVT_W-1:0] corr_count;
  logic [PATHS-1:0][BUF_EVT_W-1:0] uncorr_count;
  logic min_wr_req;
  cnk_sgm_rowmin_t [PATHS-1:UPPER_FIRST] min_wr_data;

  // Recurrence inputs and outputs
  /* verilator lint_off UNUSEDSIGNAL */  // each stage takes only the fields it needs
  cnk_sgm_ctrl_t ctrl_n;
  cnk_sgm_ctrl_t ctrl_p;
  cnk_sgm_ctrl_t ctrl_a;
  /* verilator lint_on UNUSEDSIGNAL */
  cnk_sgm_ctrl_t ctrl_s;
  logic [GROUP_W-1:0] group_p;
  logic [GROUP_W-1:0] group_next_p;
  cnk_agroup_t abs_group_p;
  logic [PATHS-1:0] pred_present;
  logic [PATHS-1:0] lower_present;
  logic [PATHS-1:0] upper_present;
  logic [PATHS-1:0][PATH_W-1:0] wrap_last_p;
  cnk_sgm_cost_t cost_a;
  logic [PATHS-1:0] first_a;
  logic [PATHS-1:0][COST_W-1:0] p2_a;
  cnk_sgm_vec_t [PATHS-1:0] pred_p;
  logic [PATHS-1:0][PATH_W-1:0] next_first_p;
  logic [PATHS-1:0][PATH_W-1:0] min_l;
  cnk_sgm_vec_t [PATHS-1:0] path_cost;
  logic [PATHS-1:0][LANES-1:0][PATH_W-1:0] lane_min;

  // Per-lane state
  cnk_sgm_vec_t [LANES-1:0][MAX_GROUPS-1:0] left_r;
  cnk_start_t [LANES-1:0] left_start_r;
  cnk_sgm_vec_t [LANES-1:0][MAX_GROUPS-1:0] hold_r;
  cnk_sgm_rowmin_t [LANES-1:0] hold_min_r;

  // Neighbour minimum and start of the slot's pixel, per path
  cnk_sgm_rowmin_t [PATHS-1:0] near_r;
  logic [PATHS-1:0][PATH_W-1:0] upper_min_r;

  // Outputs
  logic [GROUP_DISP-1:0][SUM_W-1:0] sum_nxt;
  cnk_sgm_out_t sgm_nxt;
  cnk_sgm_out_t sgm_r;
  cnk_wb_t [LANES-1:0] wb_r;
  cnk_ecc_evt_t ecc_r;
  logic [ECC_SUM_W-1:0] corr_sum;
  logic [ECC_SUM_W-1:0] uncorr_sum;
  logic uncorr_seen_r;

  // Job settings
  // The descriptor is held from start to clear, but we keep our own copy of
  // the few fields we need so that no path starts at the descriptor port.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_group_r <= '0;
      last_col_r   <= '0;
      p1_r         <= '0;
      p2_table_r   <= '0;
    end else if (i_start) begin
      last_group_r <= i_desc.groups - 1'b1;
      last_col_r   <= i_desc.width - 1'b1;
      p1_r         <= i_desc.p1;
      p2_table_r   <= i_desc.p2;
    end
  end

  // Input stage
  assign in_ctrl = '{
          valid: i_dsi.valid,
          lane: i_dsi.lane,
          row: i_dsi.row,
          col: i_dsi.col,
          group: i_dsi.group,
          start: i_dsi.start,
          last: (i_dsi.group == last_group_r),
          left_flag: i_dsi.left_flag
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int unsigned stage = 1; stage <= CTRL_STAGES; stage++) begin
        ctrl_r[stage] <= '0;
      end
    end else begin
      ctrl_r[1] <= in_ctrl;
      for (int unsigned stage = 2; stage <= CTRL_STAGES; stage++) begin
        ctrl_r[stage] <= ctrl_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    cost_r[1]     <= i_dsi.cost;
    p2_index_r[1] <= i_dsi.p2_index;
    invalid_r[1]  <= i_dsi.invalid;
    for (int unsigned stage = 2; stage <= STAGE_A; stage++) begin
      cost_r[stage]     <= cost_r[stage-1];
      p2_index_r[stage] <= p2_index_r[stage-1];
    end
    for (int unsigned stage = 2; stage <= STAGE_SUM; stage++) begin
      invalid_r[stage] <= invalid_r[stage-1];
    end
  end

  // Path buffer reads
  // Every read is issued in the group's own input cycle, so bank g is read
  // only on phase g. Row 0 reads nothing and the up-right path reads no
  // column past the right edge, which keeps every read on data this job wrote.
  always_comb begin
    logic reads_above;
    reads_above = i_dsi.valid && (i_dsi.row != '0);
    rd_req = '0;
    rd_addr = '0;
    rd_req[PATH_UP_LEFT] = reads_above;
    rd_req[PATH_UP] = reads_above;
    rd_req[PATH_UP_RIGHT] = reads_above && (i_dsi.col != last_col_r);
    rd_addr[PATH_UP_LEFT] = BUF_ADDR_W'(i_dsi.col);
    rd_addr[PATH_UP] = BUF_ADDR_W'(i_dsi.col);
    rd_addr[PATH_UP_RIGHT] = BUF_ADDR_W'(i_dsi.col + 1'b1);
    for (int unsigned path = UPPER_FIRST; path < PATHS; path++) begin
      min_rd_req[path] = rd_req[path] && (i_dsi.group == '0);
    end
  end

  // Write-back of path costs and row minimums
  // The path costs go to the banks straight from the path registers, because
  // STAGE_SUM is already 1 modulo 3.
  assign min_wr_req = ctrl_r[STAGE_MIN_WRITE].valid && (ctrl_r[STAGE_MIN_WRITE].group == '0);

  always_comb begin
    for (int unsigned path = UPPER_FIRST; path < PATHS; path++) begin
      min_wr_data[path] = '{
          start: ctrl_r[STAGE_MIN_WRITE].start,
          min: lane_min[path][ctrl_r[STAGE_MIN_WRITE].lane]
      };
    end
  end

  for (genvar path = UPPER_FIRST; path < PATHS; path++) begin : g_buf
    cnk_sgm_pbuf u_pbuf (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_clear       (i_clear),
        .i_rd_req      (rd_req[path]),
        .i_rd_bank     (i_dsi.group),
        .i_rd_addr     (rd_addr[path]),
        .i_wr_req      (ctrl_r[STAGE_WRITE-1].valid),
        .i_wr_bank     (ctrl_r[STAGE_WRITE-1].group),
        .i_wr_addr     (BUF_ADDR_W'(ctrl_r[STAGE_WRITE-1].col)),
        .i_wr_data     (path_cost[path]),
        .o_bank_data   (bank_data[path]),
        .i_min_rd_req  (min_rd_req[path]),
        .i_min_rd_addr (rd_addr[path]),
        .i_min_wr_req  (min_wr_req),
        .i_min_wr_addr (BUF_ADDR_W'(ctrl_r[STAGE_MIN_WRITE].col)),
        .i_min_wr_data (min_wr_data[path]),
        .o_min_data    (min_data[path]),
        .o_corr_count  (corr_count[path]),
        .o_uncorr_count(uncorr_count[path])
    );
  end

  // The left path has no buffer
  assign bank_data[PATH_LEFT] = '0;
  assign min_data[PATH_LEFT] = '0;
  assign corr_count[PATH_LEFT] = '0;
  assign uncorr_count[PATH_LEFT] = '0;

  // Neighbour minimum and start
  // These are taken once per slot with group 0 and hold for its three
  // groups. The row-minimum read of the slot is on the RAM output from offset
  // 2 to 4, and the up-left path takes the column its lane kept from the
  // previous pixel, as the left path takes the previous pixel's start.
  assign ctrl_n = ctrl_r[STAGE_NEAR];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      near_r       <= '0;
      left_start_r <= '0;
      hold_min_r   <= '0;
    end else if (ctrl_n.valid && (ctrl_n.group == '0)) begin
      near_r[PATH_LEFT]         <= '{start: left_start_r[ctrl_n.lane], min: '0};
      near_r[PATH_UP_LEFT]      <= hold_min_r[ctrl_n.lane];
      near_r[PATH_UP]           <= min_data[PATH_UP];
      near_r[PATH_UP_RIGHT]     <= min_data[PATH_UP_RIGHT];
      left_start_r[ctrl_n.lane] <= ctrl_n.start;
      if (ctrl_n.row != '0) begin
        hold_min_r[ctrl_n.lane] <= min_data[PATH_UP_LEFT];
      end
    end
  end

  // Recurrence inputs
  assign ctrl_p = ctrl_r[STAGE_PRED];
  assign ctrl_a = ctrl_r[STAGE_A];
  assign group_p = (32'(ctrl_p.group) < MAX_GROUPS) ? ctrl_p.group : '0;
  assign group_next_p = (32'(group_p) + 1 < MAX_GROUPS) ? group_p + 1'b1 : '0;
  assign abs_group_p = abs_group(ctrl_p.start, group_p);

  // A neighbour's word, and each of its two boundary levels, takes part only
  // when the neighbour searched that absolute group
  always_comb begin
    for (int unsigned path = 0; path < PATHS; path++) begin
      pred_present[path] = in_window(near_r[path].start, last_group_r, {1'b0, abs_group_p});
      lower_present[path] = (abs_group_p != '0) &&
          in_window(near_r[path].start, last_group_r, {1'b0, abs_group_p} - 1'b1);
      upper_present[path] = in_window(near_r[path].start, last_group_r, {1'b0, abs_group_p} + 1'b1);
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < GROUP_DISP; k++) begin
      cost_a[k] = invalid_r[STAGE_A][k] ? COST_W'(COST_MAX) : cost_r[STAGE_A][k];
    end
  end

  always_comb begin
    first_a[PATH_LEFT] = (ctrl_a.col == '0);
    first_a[PATH_UP_LEFT] = (ctrl_a.row == '0) || (ctrl_a.col == '0);
    first_a[PATH_UP] = (ctrl_a.row == '0);
    first_a[PATH_UP_RIGHT] = (ctrl_a.row == '0) || (ctrl_a.col == last_col_r);
    for (int unsigned path = 0; path < PATHS; path++) begin
      p2_a[path] = p2_table_r[p2_index_r[STAGE_A][path]];
    end
  end

  always_comb begin
    pred_p[PATH_LEFT] = left_r[ctrl_p.lane][group_p];
    next_first_p[PATH_LEFT] = left_r[ctrl_p.lane][group_next_p][0];
    wrap_last_p[PATH_LEFT] = left_r[ctrl_p.lane][MAX_GROUPS-1][GROUP_DISP-1];
    pred_p[PATH_UP_LEFT] = hold_r[ctrl_p.lane][group_p];
    next_first_p[PATH_UP_LEFT] = hold_r[ctrl_p.lane][group_next_p][0];
    wrap_last_p[PATH_UP_LEFT] = hold_r[ctrl_p.lane][MAX_GROUPS-1][GROUP_DISP-1];
    for (int unsigned path = PATH_UP; path < PATHS; path++) begin
      pred_p[path] = bank_data[path][group_p];
      next_first_p[path] = bank_data[path][group_next_p][0];
      wrap_last_p[path] = bank_data[path][MAX_GROUPS-1][GROUP_DISP-1];
    end
  end

  // Up-left column store
  // The up-left path of pixel x + 1 needs column x of the row above, which
  // this row overwrites seven cycles after reading it, so each lane keeps the
  // column it read. The old contents feed this group's recurrence first.
  always_ff @(posedge i_clk) begin
    if (ctrl_p.valid && (ctrl_p.row != '0)) begin
      hold_r[ctrl_p.lane][group_p] <= bank_data[PATH_UP_LEFT][group_p];
    end
  end

  // Upper-path minimums for the last stage, taken with group 0
  always_ff @(posedge i_clk) begin
    if (ctrl_a.valid && (ctrl_a.group == '0)) begin
      for (int unsigned path = UPPER_FIRST; path < PATHS; path++) begin
        upper_min_r[path] <= near_r[path].min;
      end
    end
  end

  assign upper_min_r[PATH_LEFT] = '0;

  // Recurrences and their minimums
  assign ctrl_s = ctrl_r[STAGE_SUM];

  always_comb begin
    min_l = upper_min_r;
    min_l[PATH_LEFT] = lane_min[PATH_LEFT][ctrl_r[STAGE_L].lane];
  end

  for (genvar path = 0; path < PATHS; path++) begin : g_path
    cnk_sgm_path u_path (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_clear        (i_clear),
        .i_valid        (ctrl_p.valid),
        .i_phase        (group_p),
        .i_pred_present (pred_present[path]),
        .i_lower_present(lower_present[path]),
        .i_upper_present(upper_present[path]),
        .i_pred         (pred_p[path]),
        .i_next_first   (next_first_p[path]),
        .i_wrap_last    (wrap_last_p[path]),
        .i_p1           (p1_r),
        .i_first        (first_a[path]),
        .i_cost         (cost_a),
        .i_p2           (p2_a[path]),
        .i_min          (min_l[path]),
        .i_bound_check  (!uncorr_seen_r),
        .o_cost         (path_cost[path])
    );

    cnk_sgm_min u_min (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_clear      (i_clear),
        .i_valid      (ctrl_s.valid),
        .i_lane       (ctrl_s.lane),
        .i_first_group(ctrl_s.group == '0),
        .i_last_group (ctrl_s.last),
        .i_cost       (path_cost[path]),
        .o_min        (lane_min[path])
    );
  end

  // Left-path predecessor of the lane's next pixel
  always_ff @(posedge i_clk) begin
    if (ctrl_s.valid) begin
      left_r[ctrl_s.lane][(32'(ctrl_s.group)<MAX_GROUPS)?ctrl_s.group : '0] <= path_cost[PATH_LEFT];
    end
  end

  // Path sums
  always_comb begin
    sgm_nxt           = '0;
    sgm_nxt.valid     = 1'b1;
    sgm_nxt.lane      = ctrl_s.lane;
    sgm_nxt.row       = ctrl_s.row;
    sgm_nxt.col       = ctrl_s.col;
    sgm_nxt.group     = ctrl_s.group;
    sgm_nxt.start     = ctrl_s.start;
    sgm_nxt.left_flag = ctrl_s.left_flag;
    sgm_nxt.invalid   = invalid_r[STAGE_SUM];
    for (int unsigned k = 0; k < GROUP_DISP; k++) begin
      sum_nxt[k] = SUM_W'(path_cost[PATH_LEFT][k]) + SUM_W'(path_cost[PATH_UP_LEFT][k])
          + SUM_W'(path_cost[PATH_UP][k]) + SUM_W'(path_cost[PATH_UP_RIGHT][k]);
    end
    sgm_nxt.sum = sum_nxt;
  end

  // The valid bit is written last so that reset and clear win over the data
  always_ff @(posedge i_clk) begin
    if (ctrl_s.valid) begin
      sgm_r <= sgm_nxt;
    end
    if (!i_rst_n || i_clear) begin
      sgm_r.valid <= 1'b0;
    end else begin
      sgm_r.valid <= ctrl_s.valid;
    end
  end

  assign o_sgm = sgm_r;

  // Written-back columns
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_clear) begin
      wb_r <= '0;
    end else if (min_wr_req) begin
      wb_r[ctrl_r[STAGE_MIN_WRITE].lane] <= '{
          valid: 1'b1,
          row: ctrl_r[STAGE_MIN_WRITE].row,
          cols: {1'b0, ctrl_r[STAGE_MIN_WRITE].col} + 1'b1
      };
    end
  end

  assign o_wb = wb_r;

  // ECC event counts
  always_comb begin
    corr_sum   = '0;
    uncorr_sum = '0;
    for (int unsigned path = 0; path < PATHS; path++) begin
      corr_sum   = corr_sum + ECC_SUM_W'(corr_count[path]);
      uncorr_sum = uncorr_sum + ECC_SUM_W'(uncorr_count[path]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_r <= '0;
    end else begin
      ecc_r.corr   <= ECC_EVT_W'(corr_sum);
      ecc_r.uncorr <= ECC_EVT_W'(uncorr_sum);
    end
  end

  assign o_ecc = ecc_r;

  // Once a read in this job was uncorrectable, later path costs can wrap and
  // leave the 255 + P2 bound. The job is reported CORRUPT and its map is not
  // used, so we only stop the bound check until the next start.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_clear) begin
      uncorr_seen_r <= 1'b0;
    end else if (uncorr_sum != '0) begin
      uncorr_seen_r <= 1'b1;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [GROUP_W-1:0] phase_r;
  logic phase_locked_r;
  cnk_wb_t wb_other;
  logic [COL_W:0] read_limit;

  // Phase of the input slots, locked to the first group of the job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_clear) begin
      phase_r        <= '0;
      phase_locked_r <= 1'b0;
    end else begin
      if (i_dsi.valid && !phase_locked_r) begin
        phase_locked_r <= 1'b1;
        phase_r        <= (i_dsi.group == GROUP_W'(MAX_GROUPS - 1)) ? '0 : i_dsi.group + 1'b1;
      end else begin
        phase_r <= (phase_r == GROUP_W'(MAX_GROUPS - 1)) ? '0 : phase_r + 1'b1;
      end
    end
  end

  assign wb_other   = wb_r[~i_dsi.lane];
  assign read_limit = (COL_W + 1)'(rd_addr[PATH_UP_RIGHT]);

  a_phase_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_clear)
      i_dsi.valid && phase_locked_r |-> i_dsi.group == phase_r)
  else $error("group %0d arrived on phase %0d", i_dsi.group, phase_r);

  a_group_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_dsi.valid |-> i_dsi.group <= last_group_r);

  a_group_sequence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_dsi.valid && i_dsi.group != '0 |-> ctrl_r[1].valid && !ctrl_r[1].last
      && ctrl_r[1].group + 1'b1 == i_dsi.group && ctrl_r[1].lane == i_dsi.lane
      && ctrl_r[1].row == i_dsi.row && ctrl_r[1].col == i_dsi.col);

  // cnk_sgm_min writes the lane minimum only with a pixel's last group, so a
  // pixel cut short would leave the next pixel's left path a stale minimum.
  a_group_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      ctrl_r[1].valid && !ctrl_r[1].last |-> i_dsi.valid
      && i_dsi.group == ctrl_r[1].group + 1'b1 && i_dsi.lane == ctrl_r[1].lane
      && i_dsi.row == ctrl_r[1].row && i_dsi.col == ctrl_r[1].col)
  else
    $error(
        "row %0d column %0d group %0d not followed by its next group",
        ctrl_r[1].row,
        ctrl_r[1].col,
        ctrl_r[1].group
    );

  // The P2 index belongs to the pixel, so every group must read the same
  // table entries. We compare where the table is read, which also covers the
  // index pipeline, against the group one cycle earlier (a_group_sequence).
  a_p2_index_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) $past(
      i_rst_n
  ) && ctrl_a.valid && ctrl_a.group != '0 |-> p2_index_r[STAGE_A] == $past(
      p2_index_r[STAGE_A]
  ))
  else
    $error(
        "row %0d column %0d group %0d P2 index %h after %h",
        ctrl_a.row,
        ctrl_a.col,
        ctrl_a.group,
        p2_index_r[STAGE_A],
        $past(
            p2_index_r[STAGE_A]
        )
    );

  a_lane_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_dsi.valid |-> i_dsi.lane == i_dsi.row[0]);

  // A read of column c in row r needs row r - 1 written back past c
  a_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      rd_req[PATH_UP] |-> wb_other.valid && ((wb_other.row == i_dsi.row - 1'b1
      && wb_other.cols > (rd_req[PATH_UP_RIGHT] ? read_limit : {1'b0, i_dsi.col}))
      || wb_other.row == i_dsi.row + 1'b1))
  else $error("row %0d column %0d read before the row above wrote it", i_dsi.row, i_dsi.col);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_wb_check
    a_wb_monotonic :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_clear)
        wb_r[lane].valid && $past(
        i_rst_n && wb_r[lane].valid
    ) && wb_r[lane].row == $past(
        wb_r[lane].row
    ) |-> wb_r[lane].cols >= $past(
        wb_r[lane].cols
    ));
  end

  a_ecc_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(corr_sum) <= ECC_MAX && 32'(uncorr_sum) <= ECC_MAX)
  else $error("%0d/%0d ECC events do not fit the event field", corr_sum, uncorr_sum);

  a_write_distance :
  assert property (@(posedge i_clk) WRITE_DISTANCE % MAX_GROUPS == 1);

  a_min_write_distance :
  assert property (@(posedge i_clk) STAGE_MIN_WRITE % MAX_GROUPS != 0);

  // Window starts
  a_start_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_dsi.valid && i_dsi.group != '0 |-> i_dsi.start == ctrl_r[1].start);

  a_start_only_fine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_dsi.valid && !i_desc.coarse_fine |-> i_dsi.start == '0);

  a_fine_three_groups :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_dsi.valid && i_desc.coarse_fine |-> 32'(last_group_r) == MAX_GROUPS - 1);

  // The bank of absolute group G is G mod 3, so a read and the write-back of
  // any two windows never meet on one bank
  a_bank_of_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_dsi.valid |-> 32'(abs_group(
      i_dsi.start, i_dsi.group
  )) % MAX_GROUPS == 32'(i_dsi.group));

  a_bank_read_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      rd_req[PATH_UP] && ctrl_r[STAGE_WRITE].valid |-> 32'(abs_group(
      i_dsi.start, i_dsi.group
  )) % MAX_GROUPS != 32'(abs_group(
      ctrl_r[STAGE_WRITE].start, ctrl_r[STAGE_WRITE].group
  )) % MAX_GROUPS)
  else $error("bank of group %0d read while its write-back is due", i_dsi.group);

  // A neighbour term takes part exactly when the neighbour's word at that
  // phase holds the absolute group it stands for. Paths that start at the
  // pixel are left out, because their neighbour start is not defined.
  logic [PATHS-1:0] first_p;

  always_comb begin
    first_p[PATH_LEFT] = (ctrl_p.col == '0);
    first_p[PATH_UP_LEFT] = (ctrl_p.row == '0) || (ctrl_p.col == '0);
    first_p[PATH_UP] = (ctrl_p.row == '0);
    first_p[PATH_UP_RIGHT] = (ctrl_p.row == '0) || (ctrl_p.col == last_col_r);
  end

  for (genvar path = 0; path < PATHS; path++) begin : g_near_check
    cnk_agroup_t same_group;
    cnk_agroup_t lower_group;
    cnk_agroup_t upper_group;

    assign same_group = abs_group(near_r[path].start, group_p);
    assign lower_group = abs_group(
        near_r[path].start, (group_p == '0) ? GROUP_W'(MAX_GROUPS - 1) : group_p - 1'b1
    );
    assign upper_group = abs_group(
        near_r[path].start, (32'(group_p) == MAX_GROUPS - 1) ? '0 : group_p + 1'b1
    );

    a_near_same :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
        ctrl_p.valid && !first_p[path] && pred_present[path] |-> same_group == abs_group_p)
    else $error("path %0d uses group %0d for group %0d", path, same_group, abs_group_p);

    a_near_lower :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
        ctrl_p.valid && !first_p[path] && lower_present[path] |-> lower_group + 1'b1 == abs_group_p)
    else $error("path %0d uses group %0d below group %0d", path, lower_group, abs_group_p);

    a_near_upper :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
        ctrl_p.valid && !first_p[path] && upper_present[path] |-> upper_group == abs_group_p + 1'b1)
    else $error("path %0d uses group %0d above group %0d", path, upper_group, abs_group_p);

    // With three groups every matching neighbour term must also be used
    a_near_complete :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
        ctrl_p.valid && !first_p[path] && 32'(last_group_r) == MAX_GROUPS - 1
        |-> pred_present[path] == (same_group == abs_group_p)
        && lower_present[path] == (abs_group_p != '0 && lower_group + 1'b1 == abs_group_p)
        && upper_present[path] == (upper_group == abs_group_p + 1'b1));
  end
`endif

endmodule
