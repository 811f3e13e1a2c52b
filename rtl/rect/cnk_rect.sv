// Rectifier of one camera: a 64-row line cache filled straight from read beats
// and a bilinear sampler that makes two pixels per cycle when a pair shares its
// banks. Row bounds from cnk_mesh move the window base forward, and the freed
// rows go back to cnk_rdma as credits. Pairs are issued only against a free
// place in the output queue, so nothing behind the issue stage ever stalls.
// The reverse pass keeps the window on mirrored rows and samples exactly as
// the forward pass, in the order the positions come. In the coarse pass of a
// 384-level job the samples go through the decimator, and the output carries
// the 2x2 block averages instead.
module cnk_rect
  import cnk_pkg::*;
  import cnk_rect_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    // Only the image size is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cnk_desc_t i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      i_start,
    input logic      i_clear,
    // Pass of an eight-path job, set in the reverse pass
    input logic      i_rev,
    // Pass of a 384-level job, set in the coarse pass
    input logic      i_coarse,

    // Source rows from cnk_rdma
    input  cnk_beat_t   i_beat,
    output cnk_rowcnt_t o_rows_allowed,

    // Row bounds and positions from cnk_mesh
    input  logic        i_bounds_valid,
    output logic        o_bounds_ready,
    input  cnk_bounds_t i_bounds,
    input  logic        i_pos_valid,
    output logic        o_pos_ready,
    input  cnk_pos_t    i_pos,

    // Rectified pixels
    output logic      o_pix_valid,
    input  logic      i_pix_ready,
    output cnk_rpix_t o_pix,

    output cnk_ecc_evt_t o_ecc
);

  // Job set-up
  logic                                              running_r;
  logic                                              rev_r;
  cnk_col_t                                          width_r;
  cnk_row_t                                          height_r;
  logic            [     WORD_W-1:0]                 last_word_r;
  logic                                              coarse_r;

  // Window
  logic                                              row_ready;
  logic                                              row_tag;
  cnk_edge_t                                         window_low;
  cnk_edge_t                                         window_high;
  logic                                              row_end;
  logic                                              old_pending;

  // Issue and cache
  cnk_bank_mask_t                                    req;
  cnk_bank_addr_t                                    addr;
  cnk_rect_issue_t                                   issue;
  logic                                              pair_start;
  logic            [      BANKS-1:0][AXI_DATA_W-1:0] rdata;
  cnk_bank_mask_t                                    fill_bank;
  logic                                              yield;
  cnk_rowcnt_t                                       rows_written;

  // Output queue and its credits
  logic                                              blend_valid;
  cnk_rpix_t                                         blend_pix;
  logic                                              out_full;
  logic                                              out_empty;
  logic            [OUT_COUNT_W-1:0]                 out_count;
  logic            [OUT_COUNT_W-1:0]                 in_flight_r;
  logic                                              hold;
  logic                                              out_pop;
  cnk_rpix_t                                         sample_pix;
  logic                                              sample_valid;
  logic                                              sample_ready;

  // Decimator
  logic                                              decim_valid;
  cnk_rpix_t                                         decim_pix;
  logic                                              decim_ready;
  cnk_ecc_evt_t                                      cache_ecc;
  cnk_ecc_evt_t                                      decim_ecc;

  // Job set-up
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      running_r <= 1'b0;
      rev_r     <= 1'b0;
      coarse_r  <= 1'b0;
    end else if (i_start) begin
      running_r <= 1'b1;
      rev_r     <= i_rev;
      coarse_r  <= i_coarse;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      width_r     <= '0;
      height_r    <= '0;
      last_word_r <= '0;
    end else if (i_start) begin
      width_r     <= i_desc.width;
      height_r    <= i_desc.height;
      last_word_r <= WORD_W'(i_desc.width >> BYTE_SEL_W) - WORD_W'(1'b1);
    end
  end

  cnk_rect_window u_window (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_running     (running_r),
      .i_rev         (rev_r),
      .i_height      (height_r),
      .i_bounds_valid(i_bounds_valid),
      .o_bounds_ready(o_bounds_ready),
      .i_bounds      (i_bounds),
      .i_row_end     (row_end),
      .i_old_pending (old_pending),
      .i_rows_written(rows_written),
      .o_row_ready   (row_ready),
      .o_row_tag     (row_tag),
      .o_window_low  (window_low),
      .o_window_high (window_high),
      .o_rows_allowed(o_rows_allowed)
  );

  cnk_rect_issue u_issue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_width       (width_r),
      .i_height      (height_r),
      .i_rev         (rev_r),
      .i_pos_valid   (i_pos_valid),
      .o_pos_ready   (o_pos_ready),
      .i_pos         (i_pos),
      .i_row_ready   (row_ready),
      .i_row_tag     (row_tag),
      .i_window_low  (window_low),
      .i_window_high (window_high),
      .o_row_end     (row_end),
      .o_old_pending (old_pending),
      .i_hold        (hold),
      .i_yield       (yield),
      .i_fill_bank   (fill_bank),
      .i_rows_written(rows_written),
      .o_pair_start  (pair_start),
      .o_req         (req),
      .o_addr        (addr),
      .o_issue       (issue)
  );

  cnk_rect_cache u_cache (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_last_word   (last_word_r),
      .i_beat        (i_beat),
      .i_req         (req),
      .i_addr        (addr),
      .o_rdata       (rdata),
      .o_fill_bank   (fill_bank),
      .o_yield       (yield),
      .o_rows_written(rows_written),
      .o_ecc         (cache_ecc)
  );

  cnk_rect_blend u_blend (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_issue(issue),
      .i_rdata(rdata),
      .o_valid(blend_valid),
      .o_pix  (blend_pix)
  );

  // Output credits, one per pair from its first issue to its pop
  assign hold = (in_flight_r + out_count) >= OUT_COUNT_W'(OUT_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      in_flight_r <= '0;
    end else begin
      in_flight_r <= in_flight_r + OUT_COUNT_W'(pair_start) - OUT_COUNT_W'(blend_valid);
    end
  end

  cnk_fifo #(
      .WIDTH($bits(cnk_rpix_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push (blend_valid),
      .i_wdata(blend_pix),
      .o_full (out_full),
      .i_pop  (out_pop),
      .o_rdata(sample_pix),
      .o_empty(out_empty),
      .o_count(out_count)
  );

  assign sample_valid = !out_empty;
  assign sample_ready = coarse_r ? decim_ready : i_pix_ready;
  assign out_pop = sample_valid && sample_ready;

  cnk_rect_decim u_decim (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (i_start),
      .i_clear    (i_clear),
      .i_coarse   (i_coarse),
      .i_width    (i_desc.width),
      .i_pix_valid(sample_valid && coarse_r),
      .o_pix_ready(decim_ready),
      .i_pix      (sample_pix),
      .o_pix_valid(decim_valid),
      .i_pix_ready(i_pix_ready),
      .o_pix      (decim_pix),
      .o_ecc      (decim_ecc)
  );

  // Rectified pixels, or coarse pixels in the coarse pass
  assign o_pix_valid = coarse_r ? decim_valid : sample_valid;
  assign o_pix = coarse_r ? decim_pix : sample_pix;

  // ECC events of both RAMs
  assign o_ecc.corr = cache_ecc.corr + decim_ecc.corr;
  assign o_ecc.uncorr = cache_ecc.uncorr + decim_ecc.uncorr;

  // Assertions
`ifndef SYNTHESIS
  // Arrival index of a beat's row
  cnk_rowcnt_t beat_order;
  assign beat_order = rev_r ? ROWCNT_W'(height_r) - ROWCNT_W'(1'b1) - ROWCNT_W'(i_beat.row)
      : ROWCNT_W'(i_beat.row);

  a_beat_within_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_beat.valid |-> running_r && beat_order < o_rows_allowed);

  a_rev_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) running_r && !i_clear |-> i_rev == rev_r);

  a_coarse_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   running_r && !i_clear |-> i_coarse == coarse_r);

  a_coarse_not_reverse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !(i_coarse && i_rev));

  a_coarse_outside_bypass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !coarse_r |-> !decim_valid);

  a_beat_row_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_beat.valid && i_beat.word == last_word_r |=>
                   !i_beat.valid || i_beat.word == '0);

  a_output_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) blend_valid |-> !out_full);

  a_credit_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(in_flight_r) + 32'(out_count) <= OUT_DEPTH);

  a_pix_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_pix_valid && !i_pix_ready |=> o_pix_valid && $stable(
      o_pix
  ));
`endif

endmodule
