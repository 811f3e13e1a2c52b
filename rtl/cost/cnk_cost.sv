// Census and SAD features for both lanes. Rectified rows of each image are
// packed into a ten-slot line buffer, and each lane generator reads its rows
// back as seven-row stacks and emits one feature entry per pixel. A row slot is
// refilled only when neither lane can still read the row it holds.
module cnk_cost
  import cnk_pkg::*;
  import cnk_cost_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    // Only the image size, the minimum disparity and the range are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cnk_desc_t i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      i_start,
    input logic      i_clear,
    // Pass of an eight-path job, set in the reverse pass
    input logic      i_rev,

    // Rectified pixels
    input  logic      i_left_valid,
    output logic      o_left_ready,
    input  cnk_rpix_t i_left_pix,
    input  logic      i_right_valid,
    output logic      o_right_ready,
    input  cnk_rpix_t i_right_pix,

    // Features per lane
    output logic      [LANES-1:0] o_feat_valid,
    input  logic      [LANES-1:0] i_feat_ready,
    output cnk_feat_t [LANES-1:0] o_feat,

    output cnk_ecc_evt_t o_ecc
);

  localparam int unsigned LEFT_READ_PHASE = 0;
  localparam int unsigned LEFT_WRITE_PHASE = 2;
  localparam int unsigned RIGHT_READ_PHASE = 2;
  localparam int unsigned RIGHT_WRITE_PHASE = 0;

  logic          [LB_PHASE_W-1:0] phase_r;

  // Left image
  cnk_rowcnt_t                    left_limit;
  logic          [     LANES-1:0] left_grant;
  cnk_lb_read_t  [     LANES-1:0] left_read;
  logic          [     LANES-1:0] left_read_valid;
  cnk_lb_stack_t [     LANES-1:0] left_read_data;
  cnk_rowcnt_t                    left_written_row;
  cnk_lb_addr_t                   left_written_words;
  logic          [     LANES-1:0] left_active;
  cnk_rowcnt_t   [     LANES-1:0] left_row;
  logic          [ ECC_EVT_W-1:0] left_corr;
  logic          [ ECC_EVT_W-1:0] left_uncorr;

  // Right image
  cnk_rowcnt_t                    right_limit;
  logic          [     LANES-1:0] right_grant;
  cnk_lb_read_t  [     LANES-1:0] right_read;
  logic          [     LANES-1:0] right_read_valid;
  cnk_lb_stack_t [     LANES-1:0] right_read_data;
  cnk_rowcnt_t                    right_written_row;
  cnk_lb_addr_t                   right_written_words;
  logic          [     LANES-1:0] right_active;
  cnk_rowcnt_t   [     LANES-1:0] right_row;
  logic          [ ECC_EVT_W-1:0] right_corr;
  logic          [ ECC_EVT_W-1:0] right_uncorr;

  cnk_ecc_evt_t                   ecc_r;

  // A row may be written once both lanes are more than three rows past the row
  // that shares its slot. A finished lane no longer holds any row.
  function automatic cnk_rowcnt_t row_limit(input logic [LANES-1:0] active,
                                            input cnk_rowcnt_t [LANES-1:0] row);
    cnk_rowcnt_t limit;
    limit = '1;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (active[lane] && (row[lane] + ROWCNT_W'(LB_ROWS_AHEAD) < limit)) begin
        limit = row[lane] + ROWCNT_W'(LB_ROWS_AHEAD);
      end
    end
    return limit;
  endfunction

  // Line-buffer phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else if (i_start || i_clear) begin
      phase_r <= '0;
    end else begin
      phase_r <= phase_r + 1'b1;
    end
  end

  assign left_limit  = row_limit(left_active, left_row);
  assign right_limit = row_limit(right_active, right_row);

  cnk_cost_linebuf #(
      .READ_PHASE (LEFT_READ_PHASE),
      .WRITE_PHASE(LEFT_WRITE_PHASE)
  ) u_left_buffer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_start),
      .i_clear        (i_clear),
      .i_width        (i_desc.width),
      .i_height       (i_desc.height),
      .i_phase        (phase_r),
      .i_pix_valid    (i_left_valid),
      .o_pix_ready    (o_left_ready),
      .i_pix          (i_left_pix),
      .i_row_limit    (left_limit),
      .o_read_grant   (left_grant),
      .i_read         (left_read),
      .o_read_valid   (left_read_valid),
      .o_read_data    (left_read_data),
      .o_written_row  (left_written_row),
      .o_written_words(left_written_words),
      .o_corr         (left_corr),
      .o_uncorr       (left_uncorr)
  );

  cnk_cost_linebuf #(
      .READ_PHASE (RIGHT_READ_PHASE),
      .WRITE_PHASE(RIGHT_WRITE_PHASE)
  ) u_right_buffer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_start),
      .i_clear        (i_clear),
      .i_width        (i_desc.width),
      .i_height       (i_desc.height),
      .i_phase        (phase_r),
      .i_pix_valid    (i_right_valid),
      .o_pix_ready    (o_right_ready),
      .i_pix          (i_right_pix),
      .i_row_limit    (right_limit),
      .o_read_grant   (right_grant),
      .i_read         (right_read),
      .o_read_valid   (right_read_valid),
      .o_read_data    (right_read_data),
      .o_written_row  (right_written_row),
      .o_written_words(right_written_words),
      .o_corr         (right_corr),
      .o_uncorr       (right_uncorr)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    cnk_cost_lane #(
        .LANE(lane)
    ) u_lane (
        .i_clk                (i_clk),
        .i_rst_n              (i_rst_n),
        .i_width              (i_desc.width),
        .i_height             (i_desc.height),
        .i_dmin               (i_desc.dmin),
        .i_groups             (i_desc.groups),
        .i_rev                (i_rev),
        .i_start              (i_start),
        .i_clear              (i_clear),
        .i_left_grant         (left_grant[lane]),
        .o_left_read          (left_read[lane]),
        .i_left_read_valid    (left_read_valid[lane]),
        .i_left_read_data     (left_read_data[lane]),
        .i_left_written_row   (left_written_row),
        .i_left_written_words (left_written_words),
        .o_left_active        (left_active[lane]),
        .o_left_row           (left_row[lane]),
        .i_right_grant        (right_grant[lane]),
        .o_right_read         (right_read[lane]),
        .i_right_read_valid   (right_read_valid[lane]),
        .i_right_read_data    (right_read_data[lane]),
        .i_right_written_row  (right_written_row),
        .i_right_written_words(right_written_words),
        .o_right_active       (right_active[lane]),
        .o_right_row          (right_row[lane]),
        .o_feat_valid         (o_feat_valid[lane]),
        .i_feat_ready         (i_feat_ready[lane]),
        .o_feat               (o_feat[lane])
    );
  end

  // ECC events, left and right reads never return in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_r <= '0;
    end else begin
      ecc_r.corr   <= left_corr + right_corr;
      ecc_r.uncorr <= left_uncorr + right_uncorr;
    end
  end

  assign o_ecc = ecc_r;

  // Assertions
`ifndef SYNTHESIS
  a_reads_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !((|left_read_valid) && (|right_read_valid)));

  a_limit_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_clear) $past(
      i_rst_n && !i_start
  ) |-> left_limit >= $past(
      left_limit
  ) && right_limit >= $past(
      right_limit
  ));
`endif

endmodule
