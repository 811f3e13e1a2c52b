// Four-path semi-global aggregation of the cost groups from cnk_dsi. Each group
// reads its upper-path predecessors from the path buffer in its own cycle, runs
// the four recurrences in three stages once the data is there, and leaves as a
// sum seven cycles after it came in. The left path keeps the lane's last pixel
// in flops and closes its minimum loop in four cycles. The upper paths write
// their results back seven cycles after the read, and a lane's written-back
// column moves on once the row minimum of that column is stored as well.
module cnk_sgm
  import cnk_pkg::*;
  import cnk_sgm_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only size, range and penalties are used here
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
  logic [PATHS-1:0][PATH_W-1:0] min_data;
  logic [PATHS-1:0][BUF_EVT_W-1:0] corr_count;
  logic [PATHS-1:0][BUF_EVT_W-1:0] uncorr_count;
  cnk_sgm_vec_t [PATHS-1:UPPER_FIRST] wr_data_r;
  logic min_wr_req;

  // Recurrence inputs and outputs
  /* verilator lint_off UNUSEDSIGNAL */  // the pixel flag is only needed at the output
  cnk_sgm_ctrl_t ctrl_p;
  cnk_sgm_ctrl_t ctrl_a;
  /* verilator lint_on UNUSEDSIGNAL */
  cnk_sgm_ctrl_t ctrl_s;
  logic [GROUP_W-1:0] group_p;
  logic [GROUP_W-1:0] group_next_p;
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
  cnk_sgm_vec_t [LANES-1:0][MAX_GROUPS-1:0] hold_r;
  logic [LANES-1:0][PATH_W-1:0] hold_min_r;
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
  assign min_wr_req = ctrl_r[STAGE_MIN_WRITE].valid && (ctrl_r[STAGE_MIN_WRITE].group == '0);

  always_ff @(posedge i_clk) begin
    if (ctrl_s.valid) begin
      for (int unsigned path = UPPER_FIRST; path < PATHS; path++) begin
        wr_data_r[path] <= path_cost[path];
      end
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
        .i_wr_data     (wr_data_r[path]),
        .o_bank_data   (bank_data[path]),
        .i_min_rd_req  (min_rd_req[path]),
        .i_min_rd_addr (rd_addr[path]),
        .i_min_wr_req  (min_wr_req),
        .i_min_wr_addr (BUF_ADDR_W'(ctrl_r[STAGE_MIN_WRITE].col)),
        .i_min_wr_data (lane_min[path][ctrl_r[STAGE_MIN_WRITE].lane]),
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

  // Recurrence inputs
  assign ctrl_p = ctrl_r[STAGE_PRED];
  assign ctrl_a = ctrl_r[STAGE_A];
  assign group_p = (32'(ctrl_p.group) < MAX_GROUPS) ? ctrl_p.group : '0;
  assign group_next_p = (32'(group_p) + 1 < MAX_GROUPS) ? group_p + 1'b1 : '0;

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
    pred_p[PATH_UP_LEFT] = hold_r[ctrl_p.lane][group_p];
    next_first_p[PATH_UP_LEFT] = hold_r[ctrl_p.lane][group_next_p][0];
    for (int unsigned path = PATH_UP; path < PATHS; path++) begin
      pred_p[path] = bank_data[path][group_p];
      next_first_p[path] = bank_data[path][group_next_p][0];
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
    if (ctrl_a.valid && (ctrl_a.row != '0) && (ctrl_a.group == '0)) begin
      hold_min_r[ctrl_a.lane] <= min_data[PATH_UP_LEFT];
    end
  end

  // Upper-path minimums for the last stage, taken with group 0
  always_ff @(posedge i_clk) begin
    if (ctrl_a.valid && (ctrl_a.group == '0)) begin
      upper_min_r[PATH_UP_LEFT]  <= hold_min_r[ctrl_a.lane];
      upper_min_r[PATH_UP]       <= min_data[PATH_UP];
      upper_min_r[PATH_UP_RIGHT] <= min_data[PATH_UP_RIGHT];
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
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_clear      (i_clear),
        .i_valid      (ctrl_p.valid),
        .i_has_prev   (ctrl_p.group != '0),
        .i_has_next   (!ctrl_p.last),
        .i_pred       (pred_p[path]),
        .i_next_first (next_first_p[path]),
        .i_p1         (p1_r),
        .i_first      (first_a[path]),
        .i_cost       (cost_a),
        .i_p2         (p2_a[path]),
        .i_min        (min_l[path]),
        .i_bound_check(!uncorr_seen_r),
        .o_cost       (path_cost[path])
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      ctrl_a.valid && ctrl_a.group != '0 |-> p2_index_r[STAGE_A] == $past(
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
        wb_r[lane].valid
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
`endif

endmodule
