// Feature generator of one lane (lane A even rows, lane B odd rows). Two
// fetchers bring eight-column stacks of the seven census rows of each image,
// and the emitter shifts one clamped column per image into a 9x7 window per
// step. Once a window is centred on column x, the census, the new SAD columns,
// the flags and the P2 pixels of x are queued as one feature entry. In the
// reverse pass the right window runs DMIN + R - 1 columns ahead of the left
// one, and each row starts with R + 3 priming entries that carry only right
// features.
module cnk_cost_lane
  import cnk_pkg::*;
  import cnk_cost_pkg::*;
#(
    parameter int unsigned LANE = LANE_A
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input cnk_col_t               i_width,
    input cnk_row_t               i_height,
    input logic     [ DINT_W-1:0] i_dmin,
    input logic     [GROUP_W-1:0] i_groups,
    input logic                   i_rev,
    input logic                   i_start,
    input logic                   i_clear,

    // Left line buffer
    input  logic          i_left_grant,
    output cnk_lb_read_t  o_left_read,
    input  logic          i_left_read_valid,
    input  cnk_lb_stack_t i_left_read_data,
    input  cnk_rowcnt_t   i_left_written_row,
    input  cnk_lb_addr_t  i_left_written_words,
    output logic          o_left_active,
    output cnk_rowcnt_t   o_left_row,

    // Right line buffer
    input  logic          i_right_grant,
    output cnk_lb_read_t  o_right_read,
    input  logic          i_right_read_valid,
    input  cnk_lb_stack_t i_right_read_data,
    input  cnk_rowcnt_t   i_right_written_row,
    input  cnk_lb_addr_t  i_right_written_words,
    output logic          o_right_active,
    output cnk_rowcnt_t   o_right_row,

    // Features
    output logic      o_feat_valid,
    input  logic      i_feat_ready,
    output cnk_feat_t o_feat
);

  localparam int unsigned ENTRY_W = $bits(cnk_feat_t);
  localparam int unsigned FEAT_COUNT_W = $clog2(FEAT_FIFO_DEPTH + 1);
  localparam cnk_scol_t FIRST_STEP = -cnk_scol_t'(HALF_COLS);
  localparam cnk_scol_t CENTRE_STEP = cnk_scol_t'(HALF_COLS);
  localparam cnk_scol_t STEP_ONE = cnk_scol_t'(1);
  localparam cnk_scol_t PRIME_EXTRA = cnk_scol_t'(SAD_SIZE - 2);
  localparam cnk_scol_t WORD_BACK = cnk_scol_t'(2 * HALF_COLS);

  // Job geometry
  cnk_scol_t                        width_s;
  cnk_scol_t                        dmin_s;
  cnk_scol_t                        right_end;
  cnk_scol_t                        levels_s;
  cnk_scol_t                        prime_steps;
  cnk_scol_t                        first_step;
  cnk_col_t                         rev_first_col;
  cnk_lb_addr_t                     right_first_word;
  cnk_lb_addr_t                     left_last_word;

  // Pass geometry, registered
  cnk_scol_t                        first_step_r;
  cnk_scol_t                        emit_step_r;
  cnk_scol_t                        right_offset_r;
  cnk_lb_addr_t                     right_last_word_r;

  // Fetched stacks
  logic                             left_word_valid;
  cnk_lb_addr_t                     left_word_index;
  cnk_lb_stack_t                    left_word_data;
  logic                             left_word_pop;
  logic                             right_word_valid;
  cnk_lb_addr_t                     right_word_index;
  cnk_lb_stack_t                    right_word_data;
  logic                             right_word_pop;

  // Emitter
  logic                             active_r;
  cnk_rowcnt_t                      row_r;
  cnk_scol_t                        step_r;
  cnk_col_t                         left_col;
  cnk_col_t                         left_col_next;
  cnk_col_t                         right_col;
  cnk_col_t                         right_col_next;
  logic                             last_step;
  logic                             room;
  logic                             step_fire;
  cnk_column_t                      left_column_in;
  cnk_column_t                      right_column_in;
  logic                             left_flag_in;
  logic                             right_flag_in;

  // Windows, column x - 4 first
  cnk_window_t                      left_window_r;
  cnk_window_t                      right_window_r;
  logic          [ CENSUS_COLS-1:0] left_flags_r;
  logic          [ CENSUS_COLS-1:0] right_flags_r;

  // Entry waiting to be queued
  logic                             pending_r;
  logic                             pending_priming_r;
  cnk_col_t                         pending_col_r;
  cnk_row_t                         pending_row_r;
  cnk_feat_t                        entry;

  // Feature queue
  logic                             feat_full;
  logic                             feat_empty;
  logic          [     ENTRY_W-1:0] feat_rdata;
  logic          [FEAT_COUNT_W-1:0] feat_count;

  function automatic cnk_col_t clamp_col(input cnk_scol_t col, input cnk_scol_t width);
    if (col < 0) begin
      return '0;
    end else if (col >= width) begin
      return COL_W'(unsigned'(width - STEP_ONE));
    end
    return COL_W'(unsigned'(col));
  endfunction

  // Geometry
  assign width_s = signed'(SCOL_W'(i_width));
  assign dmin_s = signed'(SCOL_W'(i_dmin));
  assign levels_s = signed'(SCOL_W'(i_groups) * SCOL_W'(GROUP_DISP));
  assign right_end = width_s + CENTRE_STEP - 1 - dmin_s;
  assign left_last_word = LB_ADDR_W'((i_width >> WORD_PIX_W) - 1'b1);
  assign prime_steps = i_rev ? levels_s + PRIME_EXTRA : '0;
  assign first_step = FIRST_STEP - prime_steps;
  assign rev_first_col = clamp_col(dmin_s - WORD_BACK, width_s);
  assign right_first_word = i_rev ? LB_ADDR_W'(rev_first_col >> WORD_PIX_W) : '0;

  // The descriptor and the pass are stable from the start, and the first step
  // waits for a written line-buffer word, so the geometry can lag one cycle.
  // The first step and the first right word are loaded at the start, so they
  // are also used unregistered.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_step_r      <= FIRST_STEP;
      emit_step_r       <= CENTRE_STEP;
      right_offset_r    <= '0;
      right_last_word_r <= '0;
    end else begin
      first_step_r <= first_step;
      emit_step_r  <= CENTRE_STEP - prime_steps;
      if (i_rev) begin
        right_offset_r    <= dmin_s + levels_s - STEP_ONE;
        right_last_word_r <= left_last_word;
      end else begin
        right_offset_r    <= -dmin_s;
        right_last_word_r <= LB_ADDR_W'(clamp_col(right_end, width_s) >> WORD_PIX_W);
      end
    end
  end

  cnk_cost_fetch #(
      .FIRST_ROW(LANE)
  ) u_fetch_left (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_start),
      .i_clear        (i_clear),
      .i_height       (i_height),
      .i_first_word   ('0),
      .i_last_word    (left_last_word),
      .i_grant        (i_left_grant),
      .o_read         (o_left_read),
      .i_read_valid   (i_left_read_valid),
      .i_read_data    (i_left_read_data),
      .i_written_row  (i_left_written_row),
      .i_written_words(i_left_written_words),
      .o_active       (o_left_active),
      .o_row          (o_left_row),
      .o_word_valid   (left_word_valid),
      .o_word_index   (left_word_index),
      .o_word_data    (left_word_data),
      .i_word_pop     (left_word_pop)
  );

  cnk_cost_fetch #(
      .FIRST_ROW(LANE)
  ) u_fetch_right (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_start),
      .i_clear        (i_clear),
      .i_height       (i_height),
      .i_first_word   (right_first_word),
      .i_last_word    (right_last_word_r),
      .i_grant        (i_right_grant),
      .o_read         (o_right_read),
      .i_read_valid   (i_right_read_valid),
      .i_read_data    (i_right_read_data),
      .i_written_row  (i_right_written_row),
      .i_written_words(i_right_written_words),
      .o_active       (o_right_active),
      .o_row          (o_right_row),
      .o_word_valid   (right_word_valid),
      .o_word_index   (right_word_index),
      .o_word_data    (right_word_data),
      .i_word_pop     (right_word_pop)
  );

  // Source columns of this step and the next, clamped to the image
  assign left_col = clamp_col(step_r, width_s);
  assign left_col_next = clamp_col(step_r + STEP_ONE, width_s);
  assign right_col = clamp_col(step_r + right_offset_r, width_s);
  assign right_col_next = clamp_col(step_r + STEP_ONE + right_offset_r, width_s);
  assign last_step = step_r == width_s + CENTRE_STEP - 1;

  // Step control
  assign room = 32'(feat_count) + 32'(pending_r) < FEAT_FIFO_DEPTH;
  assign step_fire = active_r && left_word_valid && right_word_valid && room;
  assign left_word_pop = step_fire
      && (last_step || ((left_col_next != left_col) && (left_col_next[WORD_PIX_W-1:0] == '0)));
  assign right_word_pop = step_fire
      && (last_step || ((right_col_next != right_col) && (right_col_next[WORD_PIX_W-1:0] == '0)));

  // New window columns
  always_comb begin
    logic [LB_PIX_W-1:0] left_pixel;
    logic [LB_PIX_W-1:0] right_pixel;
    left_flag_in  = 1'b0;
    right_flag_in = 1'b0;
    for (int unsigned row = 0; row < CENSUS_ROWS; row++) begin
      left_pixel = left_word_data[row][left_col[WORD_PIX_W-1:0]*LB_PIX_W+:LB_PIX_W];
      right_pixel = right_word_data[row][right_col[WORD_PIX_W-1:0]*LB_PIX_W+:LB_PIX_W];
      left_column_in[row] = left_pixel[PIX_W-1:0];
      right_column_in[row] = right_pixel[PIX_W-1:0];
      if (row == HALF_ROWS) begin
        left_flag_in  = left_pixel[PIX_W];
        right_flag_in = right_pixel[PIX_W];
      end
    end
  end

  // Emitter walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r          <= 1'b0;
      row_r             <= '0;
      step_r            <= '0;
      pending_r         <= 1'b0;
      pending_priming_r <= 1'b0;
    end else if (i_clear) begin
      active_r  <= 1'b0;
      pending_r <= 1'b0;
    end else if (i_start) begin
      active_r  <= LANE < 32'(i_height);
      row_r     <= ROWCNT_W'(LANE);
      step_r    <= first_step;
      pending_r <= 1'b0;
    end else begin
      pending_r         <= step_fire && (step_r >= emit_step_r);
      pending_priming_r <= step_r < CENTRE_STEP;
      if (step_fire) begin
        if (last_step) begin
          row_r    <= row_r + ROWCNT_W'(LANES);
          step_r   <= first_step_r;
          active_r <= row_r + ROWCNT_W'(LANES) < ROWCNT_W'(i_height);
        end else begin
          step_r <= step_r + STEP_ONE;
        end
      end
    end
  end

  // Window shift
  always_ff @(posedge i_clk) begin
    if (step_fire) begin
      left_window_r  <= {left_column_in, left_window_r[CENSUS_COLS-1:1]};
      right_window_r <= {right_column_in, right_window_r[CENSUS_COLS-1:1]};
      left_flags_r   <= {left_flag_in, left_flags_r[CENSUS_COLS-1:1]};
      right_flags_r  <= {right_flag_in, right_flags_r[CENSUS_COLS-1:1]};
      pending_col_r  <= COL_W'(unsigned'(step_r - CENTRE_STEP));
      pending_row_r  <= ROW_W'(row_r);
    end
  end

  // Feature entry of the centred windows
  always_comb begin
    entry              = '0;
    entry.row          = pending_row_r;
    entry.col          = pending_col_r;
    entry.first        = !pending_priming_r && (pending_col_r == '0);
    entry.last         = !pending_priming_r && (pending_col_r == i_width - 1'b1);
    entry.priming      = pending_priming_r;
    entry.left_census  = census_9x7(left_window_r);
    entry.right_census = census_9x7(right_window_r);
    entry.left_flag    = left_flags_r[HALF_COLS];
    entry.right_flag   = right_flags_r[HALF_COLS];
    for (int unsigned row = 0; row < SAD_SIZE; row++) begin
      entry.left_column[row]  = left_window_r[HALF_COLS+SAD_HALF][row+HALF_ROWS-SAD_HALF];
      entry.right_column[row] = right_window_r[HALF_COLS+SAD_HALF][row+HALF_ROWS-SAD_HALF];
      for (int unsigned col = 0; col < 4; col++) begin
        entry.left_prime[col][row] = left_window_r[HALF_COLS-SAD_HALF+col][row+HALF_ROWS-SAD_HALF];
        entry.right_prime[col][row] =
            right_window_r[HALF_COLS-SAD_HALF+col][row+HALF_ROWS-SAD_HALF];
      end
    end
    entry.p2_pixels[P2PIX_CENTRE]   = left_window_r[HALF_COLS][HALF_ROWS];
    entry.p2_pixels[P2PIX_LEFT]     = left_window_r[HALF_COLS-1][HALF_ROWS];
    entry.p2_pixels[P2PIX_UP_LEFT]  = left_window_r[HALF_COLS-1][HALF_ROWS-1];
    entry.p2_pixels[P2PIX_UP]       = left_window_r[HALF_COLS][HALF_ROWS-1];
    entry.p2_pixels[P2PIX_UP_RIGHT] = left_window_r[HALF_COLS+1][HALF_ROWS-1];
  end

  cnk_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(FEAT_FIFO_DEPTH)
  ) u_feat_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear | i_start),
      .i_push (pending_r),
      .i_wdata(entry),
      .o_full (feat_full),
      .i_pop  (o_feat_valid & i_feat_ready),
      .o_rdata(feat_rdata),
      .o_empty(feat_empty),
      .o_count(feat_count)
  );

  assign o_feat_valid = ~feat_empty;
  assign o_feat = feat_rdata;

  // Assertions
`ifndef SYNTHESIS
  // The block SDC gives the paths from i_height to the read requests two cycles
  cnk_held_job_check #(
      .HELD_W($bits(i_height))
  ) u_held_job_check (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (i_start),
      .i_clear (i_clear),
      .i_held  (i_height),
      .i_active(o_left_read.req || o_right_read.req)
  );

  a_left_word_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   step_fire |-> left_word_index == LB_ADDR_W'(left_col >> WORD_PIX_W));

  a_right_word_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   step_fire |-> right_word_index == LB_ADDR_W'(right_col >> WORD_PIX_W));

  a_no_feat_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |-> !feat_full);

  a_feat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || i_start)
                   o_feat_valid && !i_feat_ready |=> o_feat_valid && $stable(
      o_feat
  ));

  a_feat_lane_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_feat_valid |-> o_feat.row[0] == LANE[0]);
`endif

endmodule
