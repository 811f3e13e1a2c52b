// Guide buffer of one lane in the fine pass of a 384-level job. cnk_rdma
// delivers the lane's guide rows in order, so the beats form a queue whose head
// always covers the lane's next 16 pixels. We keep only the window starts of
// each beat, grant bursts to cnk_rdma as a running count once their beats fit
// beside those not yet freed, and free the head when its last pixel issues.
module cnk_dsi_guide
  import cnk_pkg::*;
  import cnk_dsi_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_start,
    input logic                  i_clear,
    input logic                  i_enable,
    input logic     [WORD_W-1:0] i_row_beats,
    input cnk_row_t              i_height,

    // Only bits 1:0 of each guide pixel are kept, and the assertions check
    // the position of a beat
    /* verilator lint_off UNUSEDSIGNAL */
    input  cnk_beat_t                       i_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [REC_BURST_CNT_W-1:0] o_allowed,

    // Next pixel of the lane, its row only checked by the assertions
    input  cnk_row_t   i_row,
    input  cnk_col_t   i_col,
    input  logic       i_issue,
    output logic       o_ready,
    output cnk_start_t o_start
);

  localparam logic [GUIDE_COUNT_W-1:0] BURST_BEATS = GUIDE_COUNT_W'(MAX_BURST_BEATS);
  localparam logic [GUIDE_COUNT_W-1:0] ROOM = GUIDE_COUNT_W'(GUIDE_BEATS);
  localparam int unsigned BURST_INDEX_W = WORD_W - $clog2(MAX_BURST_BEATS);
  localparam logic [BEAT_COL_W-1:0] LAST_BEAT_COL = '1;

  typedef logic [BURST_INDEX_W-1:0] burst_index_t;

  // Row geometry
  logic         [         WORD_W-1:0]              row_beats;
  burst_index_t                                    last_burst;
  logic         [  GUIDE_COUNT_W-1:0]              tail_beats;

  // Grants
  logic                                            active_r;
  cnk_row_t                                        rows_r;
  burst_index_t                                    last_burst_r;
  logic         [  GUIDE_COUNT_W-1:0]              tail_beats_r;
  cnk_row_t                                        grant_row_r;
  burst_index_t                                    grant_burst_r;
  logic         [  GUIDE_COUNT_W-1:0]              reserved_r;
  logic         [REC_BURST_CNT_W-1:0]              allowed_r;
  logic         [  GUIDE_COUNT_W-1:0]              next_beats;
  logic                                            grant;

  // Buffer
  logic                                            push;
  logic                                            pop;
  logic         [ GUIDE_PER_BEAT-1:0][START_W-1:0] push_starts;
  logic         [ GUIDE_PER_BEAT-1:0][START_W-1:0] head_starts;
  logic                                            full;
  logic                                            empty;
  logic         [  GUIDE_COUNT_W-1:0]              count;

  // A guide row of W bytes comes in bursts of 16 beats but the last, which
  // takes the remainder when W is not a multiple of 256
  assign row_beats = i_row_beats;
  assign last_burst = burst_index_t'(row_beats[WORD_W-1:WORD_W-BURST_INDEX_W])
      - burst_index_t'(row_beats[WORD_W-BURST_INDEX_W-1:0] == '0);
  assign tail_beats = (row_beats[WORD_W-BURST_INDEX_W-1:0] == '0) ? BURST_BEATS
      : GUIDE_COUNT_W'(row_beats[WORD_W-BURST_INDEX_W-1:0]);

  // Grant the next burst once all its beats fit
  assign next_beats = (grant_burst_r == last_burst_r) ? tail_beats_r : BURST_BEATS;
  assign grant = active_r && (grant_row_r < rows_r) && (reserved_r + next_beats <= ROOM);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r      <= 1'b0;
      rows_r        <= '0;
      last_burst_r  <= '0;
      tail_beats_r  <= '0;
      grant_row_r   <= '0;
      grant_burst_r <= '0;
      reserved_r    <= '0;
      allowed_r     <= '0;
    end else if (i_clear) begin
      active_r   <= 1'b0;
      reserved_r <= '0;
      allowed_r  <= '0;
    end else if (i_start) begin
      active_r      <= i_enable;
      rows_r        <= i_height >> 1;
      last_burst_r  <= last_burst;
      tail_beats_r  <= tail_beats;
      grant_row_r   <= '0;
      grant_burst_r <= '0;
      reserved_r    <= '0;
      allowed_r     <= '0;
    end else begin
      if (grant) begin
        allowed_r <= allowed_r + 1'b1;
        if (grant_burst_r == last_burst_r) begin
          grant_row_r   <= grant_row_r + 1'b1;
          grant_burst_r <= '0;
        end else begin
          grant_burst_r <= grant_burst_r + 1'b1;
        end
      end
      reserved_r <= reserved_r + (grant ? next_beats : '0) - GUIDE_COUNT_W'(pop);
    end
  end

  assign o_allowed = allowed_r;

  // Window starts of the eight guide pixels of a beat
  always_comb begin
    for (int unsigned pixel = 0; pixel < GUIDE_PER_BEAT; pixel++) begin
      push_starts[pixel] = i_beat.data[GUIDE_W*pixel+GUIDE_START_LSB+:START_W];
    end
  end

  assign push = active_r & i_beat.valid;
  assign pop  = active_r & i_issue & (i_col[BEAT_COL_W-1:0] == LAST_BEAT_COL);

  cnk_fifo #(
      .WIDTH(GUIDE_BEAT_W),
      .DEPTH(GUIDE_BEATS)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear | i_start),
      .i_push (push),
      .i_wdata(push_starts),
      .o_full (full),
      .i_pop  (pop),
      .o_rdata(head_starts),
      .o_empty(empty),
      .o_count(count)
  );

  // Guide pixel x >> 1 of the head beat
  assign o_ready = !active_r || !empty;
  assign o_start = active_r ? head_starts[i_col[BEAT_COL_W-1:1]] : '0;

  // Assertions
`ifndef SYNTHESIS
  cnk_row_t                       beat_row_r;
  logic     [         WORD_W-1:0] beat_word_r;
  cnk_row_t                       head_row_r;
  logic     [         WORD_W-1:0] head_word_r;

  logic     [REC_BURST_CNT_W-1:0] allowed_before_r;
  logic                           restarted_r;

  // Grant count of the cycle before, unless a clear or start came between
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restarted_r      <= 1'b1;
      allowed_before_r <= '0;
    end else begin
      restarted_r      <= i_clear || i_start;
      allowed_before_r <= allowed_r;
    end
  end

  // Expected position of the next beat and of the head
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      beat_row_r  <= '0;
      beat_word_r <= '0;
      head_row_r  <= '0;
      head_word_r <= '0;
    end else begin
      if (push) begin
        if (beat_word_r + 1'b1 == row_beats) begin
          beat_row_r  <= beat_row_r + 1'b1;
          beat_word_r <= '0;
        end else begin
          beat_word_r <= beat_word_r + 1'b1;
        end
      end
      if (pop) begin
        if (head_word_r + 1'b1 == row_beats) begin
          head_row_r  <= head_row_r + 1'b1;
          head_word_r <= '0;
        end else begin
          head_word_r <= head_word_r + 1'b1;
        end
      end
    end
  end

  a_reserved_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserved_r <= ROOM);

  a_held_within_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count <= reserved_r);

  a_grants_within_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_row_r <= rows_r);

  a_beat_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> count < reserved_r && !full);

  a_beat_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   push |-> i_beat.row == beat_row_r && i_beat.word == beat_word_r);

  a_issue_with_guide :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   active_r && i_issue |-> !empty && (i_row >> 1) == head_row_r
                   && i_col[COL_W-1:BEAT_COL_W] == head_word_r[COL_W-BEAT_COL_W-1:0]);

  a_allowed_never_falls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !restarted_r |-> allowed_r >= allowed_before_r);
`endif

endmodule
