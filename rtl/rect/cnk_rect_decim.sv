// Decimator of the coarse pass. Each sample pair of a row (pixels 2X and
// 2X + 1) is added, and on an even row the sum and the OR of the two flags go
// into a row RAM at coarse column X. On the odd row the word is read back and
// added to that row's pair sum, so a pair costs exactly one RAM access and the
// sampler keeps its rate. Coarse pixels leave two to a transfer through a small
// queue whose places are reserved when an odd-row pair is taken.
module cnk_rect_decim
  import cnk_pkg::*;
  import cnk_rect_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_start,
    input logic     i_clear,
    input logic     i_coarse,
    input cnk_col_t i_width,

    // Samples from the sampler
    input  logic      i_pix_valid,
    output logic      o_pix_ready,
    input  cnk_rpix_t i_pix,

    // Coarse pixels
    output logic      o_pix_valid,
    input  logic      i_pix_ready,
    output cnk_rpix_t o_pix,

    output cnk_ecc_evt_t o_ecc
);

  localparam int unsigned BLOCK_SUM_W = DECIM_SUM_W + 1;
  localparam int unsigned ROUND_BIAS = 2;
  localparam int unsigned BLOCK_SHIFT = 2;

  typedef logic [DECIM_ADDR_W-1:0] coarse_col_t;

  // Row RAM word, flag in bit 9
  typedef struct packed {
    logic                   flag;
    logic [DECIM_SUM_W-1:0] sum;
  } pair_sum_t;

  // One pair on its way through the RAM access
  typedef struct packed {
    coarse_col_t col;
    pair_sum_t   pair;
  } pair_stage_t;

  // Job set-up
  logic                                 running_r;
  coarse_col_t                          last_col_r;

  // Pair assembly
  logic                                 fire;
  logic                                 pair_done;
  pair_sum_t                            pair_in;
  logic                                 half_r;
  logic                                 half_flag_r;
  cnk_pix_t                             half_pix_r;
  coarse_col_t                          col_r;
  logic                                 odd_row_r;
  logic                                 row_last;

  // RAM access and read pipeline
  logic                                 pair_valid_r;
  logic                                 pair_odd_r;
  pair_stage_t                          pair_r;
  logic        [DECIM_READ_LATENCY-1:0] read_valid_r;
  pair_stage_t                          read_r          [DECIM_READ_LATENCY];
  logic                                 arrived_valid;
  pair_stage_t                          arrived;
  logic                                 ram_write;
  logic                                 ram_read;
  logic                                 row_rvalid;
  pair_sum_t                            upper;
  logic                                 row_corr;
  logic                                 row_uncorr;

  // Block average and packing
  logic        [       BLOCK_SUM_W-1:0] block_sum;
  logic                                 coarse_flag;
  cnk_pix_t                             coarse_pix;
  logic                                 pending_valid_r;
  logic                                 pending_flag_r;
  cnk_pix_t                             pending_pix_r;
  logic                                 out_push;
  cnk_rpix_t                            out_entry;

  // Output queue and its reservations
  logic                                 out_full;
  logic                                 out_empty;
  logic        [     DECIM_COUNT_W-1:0] out_count;
  logic        [     DECIM_COUNT_W-1:0] reserved;
  logic                                 hold;
  logic                                 out_pop;

  // Job set-up
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      running_r <= 1'b0;
    end else if (i_start) begin
      running_r <= i_coarse;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_col_r <= '0;
    end else if (i_start) begin
      last_col_r <= DECIM_ADDR_W'((i_width >> 1) - COL_W'(1));
    end
  end

  // Pair assembly. A lone sample is an even one when no half pair is held and
  // the odd one after it otherwise.
  assign fire = i_pix_valid && o_pix_ready;
  assign pair_done = fire && (i_pix.two || half_r);
  assign row_last = col_r == last_col_r;

  always_comb begin
    if (i_pix.two) begin
      pair_in.flag = i_pix.flag0 | i_pix.flag1;
      pair_in.sum  = DECIM_SUM_W'(i_pix.pix0) + DECIM_SUM_W'(i_pix.pix1);
    end else begin
      pair_in.flag = half_flag_r | i_pix.flag0;
      pair_in.sum  = DECIM_SUM_W'(half_pix_r) + DECIM_SUM_W'(i_pix.pix0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      half_r    <= 1'b0;
      col_r     <= '0;
      odd_row_r <= 1'b0;
    end else if (fire) begin
      half_r <= !i_pix.two && !half_r;
      if (pair_done) begin
        if (row_last) begin
          col_r     <= '0;
          odd_row_r <= !odd_row_r;
        end else begin
          col_r <= col_r + DECIM_ADDR_W'(1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire && !i_pix.two && !half_r) begin
      half_flag_r <= i_pix.flag0;
      half_pix_r  <= i_pix.pix0;
    end
  end

  // An odd-row pair of an odd coarse column takes its queue place now, so
  // nothing after the RAM read stalls
  always_comb begin
    reserved = DECIM_COUNT_W'(pair_valid_r && pair_odd_r && pair_r.col[0]);
    for (int unsigned stage = 0; stage < DECIM_READ_LATENCY; stage++) begin
      reserved = reserved + DECIM_COUNT_W'(read_valid_r[stage] && read_r[stage].col[0]);
    end
  end
  assign hold = (reserved + out_count) >= DECIM_COUNT_W'(DECIM_OUT_DEPTH);
  assign o_pix_ready = running_r && (!odd_row_r || !hold);

  // Pair register, the RAM access of the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pair_valid_r <= 1'b0;
    end else begin
      pair_valid_r <= pair_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pair_done) begin
      pair_odd_r  <= odd_row_r;
      pair_r.col  <= col_r;
      pair_r.pair <= pair_in;
    end
  end

  // Row RAM, written on even rows and read on odd rows
  assign ram_write = pair_valid_r && !pair_odd_r;
  assign ram_read  = pair_valid_r && pair_odd_r;

  // The event interface carries counts only, so the error address stays here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DECIM_ADDR_W-1:0] err_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  cnk_ecc_ram #(
      .DEPTH    (DECIM_DEPTH),
      .DATA_W   (DECIM_WORD_W),
      .GRANULE_W(DECIM_WORD_W)
  ) u_row (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_req     (pair_valid_r),
      .i_we      (ram_write),
      .i_addr    (pair_r.col),
      .i_wdata   (pair_r.pair),
      .o_rvalid  (row_rvalid),
      .o_rdata   (upper),
      .o_corr    (row_corr),
      .o_uncorr  (row_uncorr),
      .o_err_addr(err_addr)
  );

  assign o_ecc.corr   = ECC_EVT_W'(row_corr);
  assign o_ecc.uncorr = ECC_EVT_W'(row_uncorr);

  // Odd-row pairs delayed to their RAM word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      read_valid_r <= '0;
    end else begin
      read_valid_r <= {read_valid_r[DECIM_READ_LATENCY-2:0], ram_read};
    end
  end

  always_ff @(posedge i_clk) begin
    read_r[0] <= pair_r;
    for (int unsigned stage = 1; stage < DECIM_READ_LATENCY; stage++) begin
      read_r[stage] <= read_r[stage-1];
    end
  end

  assign arrived_valid = read_valid_r[DECIM_READ_LATENCY-1];
  assign arrived = read_r[DECIM_READ_LATENCY-1];

  // Block average
  assign block_sum = BLOCK_SUM_W'(upper.sum) + BLOCK_SUM_W'(arrived.pair.sum)
      + BLOCK_SUM_W'(ROUND_BIAS);
  assign coarse_flag = upper.flag | arrived.pair.flag;
  assign coarse_pix = coarse_flag ? '0 : PIX_W'(block_sum >> BLOCK_SHIFT);

  // Packing. The width of a 384-level job is a multiple of 32, so a coarse row
  // always ends on an odd column and every transfer carries two pixels.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pending_valid_r <= 1'b0;
    end else if (arrived_valid) begin
      pending_valid_r <= !arrived.col[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (arrived_valid && !arrived.col[0]) begin
      pending_flag_r <= coarse_flag;
      pending_pix_r  <= coarse_pix;
    end
  end

  assign out_push = arrived_valid && arrived.col[0];

  always_comb begin
    out_entry.two   = 1'b1;
    out_entry.flag0 = pending_flag_r;
    out_entry.pix0  = pending_pix_r;
    out_entry.flag1 = coarse_flag;
    out_entry.pix1  = coarse_pix;
  end

  cnk_fifo #(
      .WIDTH($bits(cnk_rpix_t)),
      .DEPTH(DECIM_OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push (out_push),
      .i_wdata(out_entry),
      .o_full (out_full),
      .i_pop  (out_pop),
      .o_rdata(o_pix),
      .o_empty(out_empty),
      .o_count(out_count)
  );

  assign o_pix_valid = !out_empty;
  assign out_pop = o_pix_valid && i_pix_ready;

  // Assertions
`ifndef SYNTHESIS
  a_samples_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pix_valid |-> running_r);

  a_sample_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_pix_valid && !o_pix_ready |=> i_pix_valid && $stable(
      i_pix
  ));

  a_pair_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire && i_pix.two |-> !half_r);

  a_even_rows_never_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) running_r && !odd_row_r |-> o_pix_ready);

  a_pix_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_pix_valid && !i_pix_ready |=> o_pix_valid && $stable(
      o_pix
  ));

  a_output_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> !out_full);

  a_reserved_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(reserved) + 32'(out_count) <= DECIM_OUT_DEPTH);

  a_odd_after_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> pending_valid_r);

  a_rows_end_odd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) running_r |-> last_col_r[0]);

  a_word_with_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arrived_valid |-> row_rvalid);

  a_one_access_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ram_write && ram_read));

  // Each word is written on an even row and read once on the odd row after
  // it, before the next even row writes it again. The shadow starts empty at
  // every job start.
  logic [DECIM_DEPTH-1:0] unread_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      unread_r <= '0;
    end else if (ram_write) begin
      unread_r[pair_r.col] <= 1'b1;
    end else if (ram_read) begin
      unread_r[pair_r.col] <= 1'b0;
    end
  end

  a_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_read |-> unread_r[pair_r.col]);

  a_write_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_write |-> !unread_r[pair_r.col]);
`endif

endmodule
