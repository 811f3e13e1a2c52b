// Left-right check of one lane. Right-view winners are written into a ring
// indexed by their column, and the lane's left pixels wait in a pending queue in
// column order. The head pixel x is decided as soon as winner x - dint has
// arrived, one pixel per cycle, and its verdict goes into a queue that the fill
// side pops together with the pixel. Pixels that need no check pass at once.
// The ring and the pending queue sit on two-port SECDED RAMs. The ring is read
// in the cycle of the decision, and the verdict follows two cycles later with
// the winner.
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
    input  logic i_verdict_pop,

    // ECC events of the pending queue (bit 0) and the ring (bit 1)
    output logic [1:0] o_corr,
    output logic [1:0] o_uncorr
);

  localparam int unsigned PEND_W = 1 + WIDE_DINT_W;
  localparam int unsigned RING_LATENCY = 2;

  // Winner ring and arrival position
  logic                         ring_read;
  logic     [ RING_LATENCY-1:0] ring_reading_r;
  logic                         ring_corr;
  logic                         ring_uncorr;
  // Reads are tracked by ring_reading_r, which a clear empties
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         ring_rvalid;
  /* verilator lint_on UNUSEDSIGNAL */
  cnk_row_t                     win_row_r;
  cnk_col_t                     win_col_r;

  // Pending queue
  logic     [       PEND_W-1:0] pend_head;
  logic                         pend_check;
  logic                         pend_checked;
  logic     [  WIDE_DINT_W-1:0] pend_dint;
  logic                         pend_empty;
  // Occupancy is bounded by the credits, which the fill side checks
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         pend_full;
  logic     [INBUF_COUNT_W-1:0] pend_count;
  logic                         pend_corr;
  logic                         pend_uncorr;
  logic                         unchecked_r;
  logic                         verdict_full;
  logic     [INBUF_COUNT_W-1:0] verdict_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Decision
  cnk_row_t                     dec_row_r;
  cnk_col_t                     dec_col_r;
  cnk_col_t                     need_col;
  logic                         present;
  logic                         decide;
  logic                         deciding_r;
  logic                         check_read_r;
  logic     [  WIDE_DINT_W-1:0] dint_read_r;
  logic                         check_r;
  logic                         decided_r;
  logic     [  WIDE_DINT_W-1:0] dint_r;
  logic     [  WIDE_DINT_W-1:0] right_r;
  logic     [  WIDE_DINT_W-1:0] distance;
  logic                         fail;
  logic                         verdict_empty;

  // Arrival position of the winners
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
  cnk_post_queue #(
      .WIDTH(PEND_W),
      .DEPTH(INBUF_DEPTH)
  ) u_pending (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (i_clear || i_start),
      .i_push  (i_push),
      .i_wdata ({i_lr_en && i_pix_valid, i_dint}),
      .o_full  (pend_full),
      .i_pop   (decide),
      .o_rdata (pend_head),
      .o_empty (pend_empty),
      .o_count (pend_count),
      .o_corr  (pend_corr),
      .o_uncorr(pend_uncorr)
  );

  assign pend_check = pend_head[WIDE_DINT_W];
  assign pend_dint = pend_head[WIDE_DINT_W-1:0];

  // An uncorrectable pending entry has a made-up check and disparity, which
  // could keep its pixel waiting for a winner that comes only with pixels
  // beyond the lane's credits. It comes out of the RAM at least a cycle before
  // its decision, and from then on the lane passes its pixels unchecked until
  // the next job, whose map the error has already marked corrupt.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      unchecked_r <= 1'b0;
    end else if (pend_uncorr) begin
      unchecked_r <= 1'b1;
    end
  end

  // Winner presence. Winners come in column order, so winner x - dint is in the
  // ring once the arrival position has passed it in the pixel's row or a later
  // row has begun.
  assign pend_checked = pend_check && !unchecked_r;
  assign need_col = dec_col_r - cnk_col_t'(pend_dint);
  assign present = !pend_checked || (win_row_r > dec_row_r)
      || ((win_row_r == dec_row_r) && (win_col_r > need_col));
  assign decide = !pend_empty && present;

  // The ring keeps winner x - dint until the pixel is decided. At that point the
  // newest winner is at most x - DMIN, because every earlier pixel was decided
  // as soon as its winner came, and x - dint >= x - DMIN - R + 1, so the two are
  // at most 383 columns apart (R = 384 in the fine pass of a 384-level job) and
  // the ring slot has not been reused. A head read from the pending queue's RAM
  // can reach the decision a few cycles late, which lets a few more winners
  // in, well inside the other 128 slots. The next row's winners start only
  // after its first R - 1 pixels, long after this row's last pixel was decided.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      dec_row_r  <= cnk_row_t'(LANE);
      dec_col_r  <= '0;
      deciding_r <= 1'b0;
      decided_r  <= 1'b0;
    end else begin
      deciding_r <= decide;
      decided_r  <= deciding_r;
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

  // Winner ring. A checked pixel reads its winner in the cycle of its decision,
  // and the winner comes out of the RAM two cycles later, together with the
  // pixel's check and disparity. The slot read is never the one written in the
  // same cycle, by the bound on slot reuse above.
  assign ring_read = decide && pend_checked;

  cnk_ecc_ram_2p #(
      .DEPTH (RING),
      .DATA_W(WIDE_DINT_W)
  ) u_ring (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_re    (ring_read),
      .i_raddr (need_col[RING_W-1:0]),
      .o_rvalid(ring_rvalid),
      .o_rdata (right_r),
      .o_corr  (ring_corr),
      .o_uncorr(ring_uncorr),
      .i_we    (i_rwin.valid),
      .i_waddr (i_rwin.col[RING_W-1:0]),
      .i_wdata (i_rwin.dint)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      ring_reading_r <= '0;
    end else begin
      ring_reading_r <= {ring_reading_r[RING_LATENCY-2:0], ring_read};
    end
  end

  always_ff @(posedge i_clk) begin
    if (decide) begin
      check_read_r <= pend_checked;
      dint_read_r  <= pend_dint;
    end
    if (deciding_r) begin
      check_r <= check_read_r;
      dint_r  <= dint_read_r;
    end
  end

  // ECC events, reads in flight at a clear dropped
  assign o_corr   = {ring_reading_r[RING_LATENCY-1] && ring_corr, pend_corr};
  assign o_uncorr = {ring_reading_r[RING_LATENCY-1] && ring_uncorr, pend_uncorr};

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
                   decide && pend_checked |-> dec_col_r >= cnk_col_t'(pend_dint)
                   && sva_slot_written_r[need_col[RING_W-1:0]]
                   && sva_slot_row_r[need_col[RING_W-1:0]] == dec_row_r
                   && sva_slot_col_r[need_col[RING_W-1:0]] == need_col
                   && sva_slot_found_r[need_col[RING_W-1:0]]);

  a_ring_read_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   ring_read && i_rwin.valid |-> i_rwin.col[RING_W-1:0] != need_col[RING_W-1:0]);

  a_verdict_pop_only_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_verdict_pop |-> !verdict_empty);
`endif

endmodule
