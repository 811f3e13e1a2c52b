// Left-right check of one lane. Right-view winners are written into a ring
// indexed by their column, and the lane's left pixels wait in a pending queue in
// column order. The head pixel x is decided as soon as winner x - dint has
// arrived, one pixel per cycle, and its verdict goes into a queue that the fill
// side pops together with the pixel. Pixels that need no check pass at once.
module cnk_post_lr
  import cnk_pkg::*;
  import cnk_post_pkg::*;
#(
    parameter logic LANE = 1'b0
) (
    input logic           i_clk,
    input logic           i_rst_n,
    input logic           i_start,
    input logic           i_clear,
    input cnk_col_t       i_width,
    input logic           i_lr_en,
    input logic     [1:0] i_lr_thresh,

    input logic                       i_push,
    input logic                       i_pix_valid,
    input logic     [WIDE_DINT_W-1:0] i_dint,
    // Position of the pushed pixel, checked against the decision order
    /* verilator lint_off UNUSEDSIGNAL */
    input cnk_row_t                   i_row,
    input cnk_col_t                   i_col,
    /* verilator lint_on UNUSEDSIGNAL */

    input cnk_rwin_t i_rwin,

    output logic o_verdict_valid,
    output logic o_fail,
    input  logic i_verdict_pop
);

  localparam int unsigned PEND_W = 1 + WIDE_DINT_W;

  // Winner ring and arrival position
  logic     [  WIDE_DINT_W-1:0] ring_r        [RING];
  cnk_row_t                     win_row_r;
  cnk_col_t                     win_col_r;

  // Pending queue
  logic     [       PEND_W-1:0] pend_head;
  logic                         pend_check;
  logic     [  WIDE_DINT_W-1:0] pend_dint;
  logic                         pend_empty;
  // Occupancy is bounded by the credits, which the fill side checks
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         pend_full;
  logic     [INBUF_COUNT_W-1:0] pend_count;
  logic                         verdict_full;
  logic     [INBUF_COUNT_W-1:0] verdict_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Decision
  cnk_row_t                     dec_row_r;
  cnk_col_t                     dec_col_r;
  cnk_col_t                     need_col;
  logic                         present;
  logic                         decide;
  logic                         check_r;
  logic                         decided_r;
  logic     [  WIDE_DINT_W-1:0] dint_r;
  logic     [  WIDE_DINT_W-1:0] right_r;
  logic     [  WIDE_DINT_W-1:0] distance;
  logic                         fail;
  logic                         verdict_empty;

  // Winner ring
  always_ff @(posedge i_clk) begin
    if (i_rwin.valid) begin
      ring_r[i_rwin.col[RING_W-1:0]] <= i_rwin.dint;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      win_row_r <= cnk_row_t'(LANE);
      win_col_r <= '0;
    end else if (i_rwin.valid) begin
      if (i_rwin.col == i_width - cnk_col_t'(1)) begin
        win_row_r <= win_row_r + cnk_row_t'(LANES);
        win_col_r <= '0;
      end else begin
        win_col_r <= win_col_r + cnk_col_t'(1);
      end
    end
  end

  // Pending queue
  cnk_fifo #(
      .WIDTH(PEND_W),
      .DEPTH(INBUF_DEPTH)
  ) u_pending (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear || i_start),
      .i_push (i_push),
      .i_wdata({i_lr_en && i_pix_valid, i_dint}),
      .o_full (pend_full),
      .i_pop  (decide),
      .o_rdata(pend_head),
      .o_empty(pend_empty),
      .o_count(pend_count)
  );

  assign pend_check = pend_head[WIDE_DINT_W];
  assign pend_dint = pend_head[WIDE_DINT_W-1:0];

  // Winner presence. Winners come in column order, so winner x - dint is in the
  // ring once the arrival position has passed it in the pixel's row or a later
  // row has begun.
  assign need_col = dec_col_r - cnk_col_t'(pend_dint);
  assign present = !pend_check || (win_row_r > dec_row_r)
      || ((win_row_r == dec_row_r) && (win_col_r > need_col));
  assign decide = !pend_empty && present;

  // The ring keeps winner x - dint until the pixel is decided. At that point the
  // newest winner is at most x - DMIN, because every earlier pixel was decided
  // as soon as its winner came, and x - dint >= x - DMIN - R + 1, so the two are
  // at most 383 columns apart (R = 384 in the fine pass of a 384-level job) and
  // the ring slot has not been reused. The next row's winners start only after
  // its first R - 1 pixels, long after this row's last pixel was decided.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      dec_row_r <= cnk_row_t'(LANE);
      dec_col_r <= '0;
      decided_r <= 1'b0;
    end else begin
      decided_r <= decide;
      if (decide) begin
        if (dec_col_r == i_width - cnk_col_t'(1)) begin
          dec_row_r <= dec_row_r + cnk_row_t'(LANES);
          dec_col_r <= '0;
        end else begin
          dec_col_r <= dec_col_r + cnk_col_t'(1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (decide) begin
      check_r <= pend_check;
      dint_r  <= pend_dint;
      right_r <= ring_r[need_col[RING_W-1:0]];
    end
  end

  // Verdict
  assign distance = (dint_r > right_r) ? dint_r - right_r : right_r - dint_r;
  assign fail = check_r && (distance > WIDE_DINT_W'(i_lr_thresh));

  cnk_fifo #(
      .WIDTH(1),
      .DEPTH(INBUF_DEPTH)
  ) u_verdict (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear || i_start),
      .i_push (decided_r),
      .i_wdata(fail),
      .o_full (verdict_full),
      .i_pop  (i_verdict_pop),
      .o_rdata(o_fail),
      .o_empty(verdict_empty),
      .o_count(verdict_count)
  );

  assign o_verdict_valid = !verdict_empty;

  // Assertions
`ifndef SYNTHESIS
  cnk_row_t sva_slot_row_r[RING];
  cnk_col_t sva_slot_col_r[RING];
  logic sva_slot_found_r[RING];
  logic sva_slot_written_r[RING];
  cnk_row_t sva_push_row_r;
  cnk_col_t sva_push_col_r;

  // Position of every winner in the ring, and the expected push order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      for (int unsigned slot = 0; slot < RING; slot++) begin
        sva_slot_written_r[slot] <= 1'b0;
      end
    end else if (i_rwin.valid) begin
      sva_slot_row_r[i_rwin.col[RING_W-1:0]]     <= i_rwin.row;
      sva_slot_col_r[i_rwin.col[RING_W-1:0]]     <= i_rwin.col;
      sva_slot_found_r[i_rwin.col[RING_W-1:0]]   <= i_rwin.found;
      sva_slot_written_r[i_rwin.col[RING_W-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      sva_push_row_r <= cnk_row_t'(LANE);
      sva_push_col_r <= '0;
    end else if (i_push) begin
      if (i_col == i_width - cnk_col_t'(1)) begin
        sva_push_row_r <= sva_push_row_r + cnk_row_t'(LANES);
        sva_push_col_r <= '0;
      end else begin
        sva_push_col_r <= i_col + cnk_col_t'(1);
      end
    end
  end

  a_winners_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_rwin.valid |-> i_rwin.row == win_row_r && i_rwin.col == win_col_r);

  a_pixels_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_push |-> i_row == sva_push_row_r && i_col == sva_push_col_r);

  a_no_push_into_full_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_push |-> !pend_full);

  a_no_verdict_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   decided_r |-> !verdict_full || i_verdict_pop);

  a_decided_with_its_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   decide && pend_check |-> dec_col_r >= cnk_col_t'(pend_dint)
                   && sva_slot_written_r[need_col[RING_W-1:0]]
                   && sva_slot_row_r[need_col[RING_W-1:0]] == dec_row_r
                   && sva_slot_col_r[need_col[RING_W-1:0]] == need_col
                   && sva_slot_found_r[need_col[RING_W-1:0]]);

  a_verdict_pop_only_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_verdict_pop |-> !verdict_empty);
`endif

endmodule
