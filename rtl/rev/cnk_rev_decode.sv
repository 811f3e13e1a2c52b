// Record decoder and sum stage. The first stage takes the record at the head
// of the group's lane queue and marks where its winner falls in the group, the
// second expands it into the saturated reverse sum of each disparity, and the
// third adds that to the four-path sum. In four-path jobs the reverse sum is
// zero, and in the reverse pass nothing leaves.
module cnk_rev_decode
  import cnk_pkg::*;
  import cnk_rev_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_clear,
    input logic               i_forward,
    input logic               i_reverse,
    input logic [GROUP_W-1:0] i_last_group,

    input  cnk_sgm_out_t  i_sgm,
    output cnk_tsum_out_t o_sum,

    // Lane queue heads, popped after the pixel's last group
    input  logic [LANES-1:0][REC_W-1:0] i_head,
    input  logic [LANES-1:0]            i_head_valid,
    output logic [LANES-1:0]            o_pop,

    // Records as used, once per pixel, for the read signature
    output logic                 o_use_valid,
    output logic     [REC_W-1:0] o_use_data,
    output cnk_col_t             o_use_col,
    output cnk_row_t             o_use_row
);

  // Positions of the winner relative to the group that can touch it
  localparam int unsigned SPAN = GROUP_DISP + 2 * FINE_REACH;
  localparam int unsigned REL_W = KB_W + 2;

  typedef logic [GROUP_DISP-1:0][SUM_W-1:0] group_sums_t;
  typedef logic [GROUP_BINS-1:0][REC_BIN_W-1:0] group_codes_t;

  /* verilator lint_off UNUSEDSIGNAL */  // the unused record bits are zero
  rev_rec_fields_t                              head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed     [     REL_W-1:0]             relative;
  logic            [      SPAN-1:0]             hit;
  group_codes_t                                 codes;
  logic                                         take;
  logic            [     LANES-1:0]             pop_r;

  // Stage 1
  logic                                         valid1_r;
  logic                                         expand1_r;
  cnk_sgm_out_t                                 sgm1_r;
  logic            [      SPAN-1:0]             hit1_r;
  rev_sum_t                                     sb1_r;
  rev_fine_t                                    fine1_r;
  group_codes_t                                 codes1_r;
  logic                                         use_r;
  logic            [     REC_W-1:0]             use_data_r;
  cnk_col_t                                     use_col_r;
  cnk_row_t                                     use_row_r;

  // Stage 2
  group_sums_t                                  reverse;
  logic                                         valid2_r;
  /* verilator lint_off UNUSEDSIGNAL */  // valid travels in its own reset flop
  cnk_sgm_out_t                                 sgm2_r;
  /* verilator lint_on UNUSEDSIGNAL */
  group_sums_t                                  reverse2_r;

  // Stage 3
  group_sums_t                                  forward_sums;
  logic            [GROUP_DISP-1:0][TSUM_W-1:0] added;
  cnk_tsum_out_t                                total;
  logic                                         valid3_r;
  cnk_tsum_out_t                                sum3_r;

  // Head of the group's lane
  assign head = rev_rec_fields_t'(i_head[i_sgm.lane]);
  assign take = i_forward & i_sgm.valid;

  // The pop leaves a flop one cycle after the last group, so no path runs
  // from the sums in to the record buffer. The lane's next pixel comes at
  // least four cycles after its last group (cnk_dsi slot schedule).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pop_r <= '0;
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        pop_r[lane] <= take & (i_sgm.lane == lane[0]) & (i_sgm.group == i_last_group);
      end
    end
  end

  assign o_pop = pop_r;

  // Winner position within the group, shifted by the fine reach
  assign relative = REL_W'(head.kb) + REL_W'(FINE_REACH) - REL_W'({i_sgm.group, {INDEX_W{1'b0}}});

  always_comb begin
    for (int unsigned position = 0; position < SPAN; position++) begin
      hit[position] = relative == REL_W'(position);
    end
    codes = '0;
    for (int unsigned group = 0; group < MAX_GROUPS; group++) begin
      if (i_sgm.group == GROUP_W'(group)) begin
        codes = head.code[group*GROUP_BINS+:GROUP_BINS];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid1_r <= 1'b0;
      use_r    <= 1'b0;
    end else begin
      valid1_r <= i_sgm.valid & ~i_reverse;
      use_r    <= take & (i_sgm.group == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    sgm1_r    <= i_sgm;
    expand1_r <= i_forward;
    hit1_r    <= hit;
    sb1_r     <= head.sb;
    fine1_r   <= head.fine;
    codes1_r  <= codes;
    if (take && i_sgm.group == '0) begin
      use_data_r <= i_head[i_sgm.lane];
      use_col_r  <= i_sgm.col;
      use_row_r  <= i_sgm.row;
    end
  end

  assign o_use_valid = use_r;
  assign o_use_data  = use_data_r;
  assign o_use_col   = use_col_r;
  assign o_use_row   = use_row_r;

  // Stage 2, expansion. Position p of hit means kb = 64 g + p - 2, so
  // disparity i of the group lies i + 2 - p from the winner.
  always_comb begin
    logic     [SUM_W:0] widened;
    rev_sum_t           delta;
    for (int unsigned index = 0; index < GROUP_DISP; index++) begin
      delta = REC_BIN_TABLE[codes1_r[index/REC_BIN_DISP]];
      if (hit1_r[index+2*FINE_REACH]) delta = SUM_W'(fine1_r[0]);
      if (hit1_r[index+FINE_REACH+1]) delta = SUM_W'(fine1_r[1]);
      if (hit1_r[index+FINE_REACH]) delta = '0;
      if (hit1_r[index+1]) delta = SUM_W'(fine1_r[2]);
      if (hit1_r[index]) delta = SUM_W'(fine1_r[3]);
      widened = {1'b0, sb1_r} + {1'b0, delta};
      if (!expand1_r) begin
        reverse[index] = '0;
      end else if (widened > (SUM_W + 1)'(SUM_MAX)) begin
        reverse[index] = rev_sum_t'(SUM_MAX);
      end else begin
        reverse[index] = widened[SUM_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid2_r <= 1'b0;
    end else begin
      valid2_r <= valid1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sgm2_r     <= sgm1_r;
    reverse2_r <= reverse;
  end

  // Stage 3, total sum
  assign forward_sums = sgm2_r.sum;

  always_comb begin
    for (int unsigned index = 0; index < GROUP_DISP; index++) begin
      added[index] = TSUM_W'(forward_sums[index]) + TSUM_W'(reverse2_r[index]);
    end
  end

  always_comb begin
    total.valid     = valid2_r;
    total.lane      = sgm2_r.lane;
    total.row       = sgm2_r.row;
    total.col       = sgm2_r.col;
    total.group     = sgm2_r.group;
    total.start     = sgm2_r.start;
    total.left_flag = sgm2_r.left_flag;
    total.invalid   = sgm2_r.invalid;
    total.sum       = added;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid3_r <= 1'b0;
    end else begin
      valid3_r <= valid2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sum3_r <= total;
  end

  always_comb begin
    o_sum       = sum3_r;
    o_sum.valid = valid3_r;
  end

  // Assertions
`ifndef SYNTHESIS
  a_record_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   take |-> i_head_valid[i_sgm.lane]);

  a_popped_before_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) take |-> !pop_r[i_sgm.lane]);

  a_one_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_forward && i_reverse));
`endif

endmodule
