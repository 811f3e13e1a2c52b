// Reverse-path records of eight-path mode. In the reverse pass the encoder
// turns each pixel's reverse sums into one record for cnk_wdma. In the forward
// pass the decoder expands the pixel's record and adds it to the four-path sum.
// In four-path mode the sums pass through with the same fixed latency.
module cnk_rev
  import cnk_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input cnk_desc_t i_desc,
    input logic      i_start,
    input logic      i_rev,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      i_clear,

    // Path sums in, total sums out, REV_LATENCY cycles later
    input  cnk_sgm_out_t  i_sgm,
    output cnk_tsum_out_t o_sum,

    // Per-lane issue credits to cnk_dsi
    output logic [LANES-1:0] o_credit,

    // Records to cnk_wdma in the reverse pass
    output logic     [LANES-1:0] o_rec_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [LANES-1:0] i_rec_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output cnk_rec_t [LANES-1:0] o_rec,

    // Records from cnk_rdma in the forward pass
    /* verilator lint_off UNUSEDSIGNAL */
    input  cnk_beat_t [LANES-1:0]                      i_rec_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [LANES-1:0][REC_BURST_CNT_W-1:0] o_rec_allowed,

    output logic         o_rec_mismatch,
    output cnk_ecc_evt_t o_ecc
);

  cnk_tsum_out_t [REV_LATENCY:1] sum_r;
  logic          [REV_LATENCY:1] valid_r;
  cnk_tsum_out_t                 sum_in;

  // Widen
  always_comb begin
    sum_in.valid     = i_sgm.valid;
    sum_in.lane      = i_sgm.lane;
    sum_in.row       = i_sgm.row;
    sum_in.col       = i_sgm.col;
    sum_in.group     = i_sgm.group;
    sum_in.left_flag = i_sgm.left_flag;
    sum_in.invalid   = i_sgm.invalid;
    for (int k = 0; k < GROUP_DISP; k++) sum_in.sum[k] = TSUM_W'(i_sgm.sum[k]);
  end

  // Delay line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) valid_r <= '0;
    else valid_r <= {valid_r[REV_LATENCY-1:1], i_sgm.valid};
  end

  always_ff @(posedge i_clk) begin
    sum_r <= {sum_r[REV_LATENCY-1:1], sum_in};
  end

  always_comb begin
    o_sum = sum_r[REV_LATENCY];
    o_sum.valid = valid_r[REV_LATENCY];
  end

  // Record side, not yet built
  assign o_credit = '0;
  assign o_rec_valid = '0;
  assign o_rec = '0;
  assign o_rec_allowed = '0;
  assign o_rec_mismatch = 1'b0;
  assign o_ecc = '0;

endmodule
