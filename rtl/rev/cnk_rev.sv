// Reverse-path records of eight-path mode. In the reverse pass the encoder
// turns each pixel's reverse sums into one record, which goes into its lane's
// record buffer until cnk_wdma takes the whole burst. In the forward pass the
// record beats from cnk_rdma go into the same buffers, and the decoder finds
// each pixel's record at the head of its lane at a fixed cycle. In four-path
// jobs the sums pass through with the same latency.
module cnk_rev
  import cnk_pkg::*;
  import cnk_rev_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only size, range and mode are used here
    input cnk_desc_t i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      i_start,
    input logic      i_clear,
    input logic      i_rev,

    // Path sums in, total sums out, REV_LATENCY cycles later
    input  cnk_sgm_out_t  i_sgm,
    output cnk_tsum_out_t o_sum,

    // Per-lane issue credits to cnk_dsi
    output logic [LANES-1:0] o_credit,

    // Complete record bursts to cnk_wdma in the reverse pass
    output logic     [LANES-1:0]            o_burst_valid,
    output cnk_row_t [LANES-1:0]            o_burst_row,
    output cnk_col_t [LANES-1:0]            o_burst_col,
    input  logic     [LANES-1:0]            i_burst_take,
    output logic     [LANES-1:0]            o_beat_valid,
    output logic     [LANES-1:0][REC_W-1:0] o_beat,
    input  logic     [LANES-1:0]            i_beat_pop,

    // Records from cnk_rdma in the forward pass, the row and word of a beat
    // are not needed because each lane's stream arrives in pixel order
    /* verilator lint_off UNUSEDSIGNAL */
    input  cnk_beat_t [LANES-1:0]                      i_rec_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [LANES-1:0][REC_BURST_CNT_W-1:0] o_rec_allowed,

    output logic         o_rec_mismatch,
    output cnk_ecc_evt_t o_ecc
);

  // Mode of the running pass
  logic                                           reverse_r;
  logic                                           forward_r;
  logic                                           restart_sums;
  logic                                           flush;
  logic         [  GROUP_W-1:0]                   last_group_r;
  cnk_col_t                                       col_last_r;
  cnk_row_t                                       row_last_r;

  // Encoder and record buffers
  logic                                           enc_valid;
  logic                                           enc_lane;
  cnk_rec_t                                       enc_rec;
  logic         [    LANES-1:0]                   rec_push;
  logic         [    LANES-1:0][       REC_W-1:0] head;
  logic         [    LANES-1:0]                   head_valid;
  logic         [    LANES-1:0]                   pop;
  logic         [    LANES-1:0][REC_GRANULES-1:0] ram_corr;
  logic         [    LANES-1:0][REC_GRANULES-1:0] ram_uncorr;

  // Decoder and signatures
  logic                                           use_valid;
  logic         [    REC_W-1:0]                   use_data;
  cnk_col_t                                       use_col;
  cnk_row_t                                       use_row;
  logic         [REC_SUM_W-1:0]                   write_sum;
  logic         [REC_SUM_W-1:0]                   read_sum;
  logic                                           mismatch_r;
  cnk_ecc_evt_t                                   ecc_r;

  // Pass, set by the start and ended by the clear
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reverse_r <= 1'b0;
      forward_r <= 1'b0;
    end else if (i_start) begin
      reverse_r <= i_desc.eight_path & i_rev;
      forward_r <= i_desc.eight_path & ~i_rev;
    end else if (i_clear) begin
      reverse_r <= 1'b0;
      forward_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    last_group_r <= i_desc.groups - 1'b1;
    col_last_r   <= i_desc.width - 1'b1;
    row_last_r   <= i_desc.height - 1'b1;
  end

  // The sums run over both passes of a job
  assign restart_sums = i_start & (i_rev | ~i_desc.eight_path);
  assign flush = i_start | i_clear;

  // Reverse pass
  cnk_rev_encode u_encode (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (flush),
      .i_enable    (reverse_r),
      .i_col_last  (col_last_r),
      .i_row_last  (row_last_r),
      .i_last_group(last_group_r),
      .i_sgm       (i_sgm),
      .o_valid     (enc_valid),
      .o_lane      (enc_lane),
      .o_rec       (enc_rec)
  );

  // Record buffers
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign rec_push[lane] = enc_valid & (enc_lane == lane[0]);

    cnk_rev_buf u_buf (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_clear      (flush),
        .i_forward    (forward_r),
        .i_reverse    (reverse_r),
        .i_fill_valid (i_rec_beat[lane].valid),
        .i_fill_data  (i_rec_beat[lane].data),
        .o_allowed    (o_rec_allowed[lane]),
        .o_head       (head[lane]),
        .o_head_valid (head_valid[lane]),
        .i_pop        (pop[lane]),
        .i_rec_valid  (rec_push[lane]),
        .i_rec        (enc_rec),
        .o_burst_valid(o_burst_valid[lane]),
        .o_burst_row  (o_burst_row[lane]),
        .o_burst_col  (o_burst_col[lane]),
        .i_burst_take (i_burst_take[lane]),
        .o_beat_valid (o_beat_valid[lane]),
        .o_beat       (o_beat[lane]),
        .i_beat_pop   (i_beat_pop[lane]),
        .o_credit     (o_credit[lane]),
        .o_corr       (ram_corr[lane]),
        .o_uncorr     (ram_uncorr[lane])
    );
  end

  // Decoder
  cnk_rev_decode u_decode (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (flush),
      .i_forward   (forward_r),
      .i_reverse   (reverse_r),
      .i_last_group(last_group_r),
      .i_sgm       (i_sgm),
      .o_sum       (o_sum),
      .i_head      (head),
      .i_head_valid(head_valid),
      .o_pop       (pop),
      .o_use_valid (use_valid),
      .o_use_data  (use_data),
      .o_use_col   (use_col),
      .o_use_row   (use_row)
  );

  // Signatures of the records as written and as used
  cnk_beat_sig u_write_sig (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_restart(restart_sums),
      .i_flush  (i_clear),
      .i_valid  (enc_valid),
      .i_data   (enc_rec.data),
      .i_col    (enc_rec.col),
      .i_row    (enc_rec.row),
      .o_sum    (write_sum)
  );

  cnk_beat_sig u_read_sig (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_restart(restart_sums),
      .i_flush  (i_clear),
      .i_valid  (use_valid),
      .i_data   (use_data),
      .i_col    (use_col),
      .i_row    (use_row),
      .o_sum    (read_sum)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mismatch_r <= 1'b0;
    end else begin
      mismatch_r <= write_sum != read_sum;
    end
  end

  assign o_rec_mismatch = mismatch_r;

  // ECC events of both record RAMs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_r <= '0;
    end else begin
      ecc_r.corr   <= ECC_EVT_W'($countones(ram_corr));
      ecc_r.uncorr <= ECC_EVT_W'($countones(ram_uncorr));
    end
  end

  assign o_ecc = ecc_r;

  // Assertions
`ifndef SYNTHESIS
  a_bursts_in_reverse_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_burst_valid | o_beat_valid) != '0 |-> reverse_r);

  a_credits_in_eight_path_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_credit != '0 |-> reverse_r || forward_r);
`endif

endmodule
