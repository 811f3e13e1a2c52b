// Record encoder of the reverse pass. A group's minimum and its eight bin
// minimums come out of a three-stage argmin tree and fold into the lane's
// running winner, while the raw sums wait in a per-lane store. Once the last
// group is folded in, four stages cut the two bin_sums around the winner out of
// the store, take the fine deltas and the bin_sums without the winner's
// neighbours, and pack the record in image coordinates.
module cnk_rev_encode
  import cnk_pkg::*;
  import cnk_rev_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_clear,
    input logic                   i_enable,
    input cnk_col_t               i_col_last,
    input cnk_row_t               i_row_last,
    input logic     [GROUP_W-1:0] i_last_group,

    // Only the sums and the pixel position are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cnk_sgm_out_t i_sgm,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic     o_valid,
    output logic     o_lane,
    output cnk_rec_t o_rec
);

  localparam int unsigned STAGE1_NODES = GROUP_DISP / TREE_RADIX;
  localparam int unsigned STAGE2_NODES = STAGE1_NODES / TREE_RADIX;
  localparam logic [KB_W-1:0] FINE_FIRST = KB_W'(FINE_REACH);
  localparam int unsigned QUARTERS = BLOCK_SUMS / TREE_RADIX;

  typedef logic [GROUP_DISP-1:0][SUM_W-1:0] group_sums_t;
  typedef logic [MAX_GROUPS-1:0][GROUP_DISP-1:0][SUM_W-1:0] pixel_sums_t;

  // Input stage
  rev_enc_ctrl_t                                 in_ctrl;
  rev_enc_ctrl_t                                 in_ctrl_r;
  group_sums_t                                   in_sum_r;

  // Argmin tree
  rev_cand_t       [  GROUP_DISP-1:0]            leaf;
  rev_cand_t       [STAGE1_NODES-1:0]            stage1;
  rev_cand_t       [STAGE1_NODES-1:0]            stage1_r;
  rev_enc_ctrl_t                                 stage1_ctrl_r;
  rev_cand_t       [STAGE2_NODES-1:0]            stage2;
  rev_cand_t       [STAGE2_NODES-1:0]            stage2_r;
  logic            [  GROUP_BINS-1:0][SUM_W-1:0] bin_sums;
  logic            [  GROUP_BINS-1:0][SUM_W-1:0] bin_sums_r;
  rev_enc_ctrl_t                                 stage2_ctrl_r;
  rev_cand_t                                     stage3;
  rev_cand_t                                     stage3_r;
  logic            [  GROUP_BINS-1:0][SUM_W-1:0] stage3_bins_r;
  rev_enc_ctrl_t                                 stage3_ctrl_r;

  // Per-lane pixel state
  pixel_sums_t     [       LANES-1:0]            raw_r;
  rev_bins_t       [       LANES-1:0]            bin_min_r;
  rev_sum_t        [       LANES-1:0]            best_sum_r;
  rev_kb_t         [       LANES-1:0]            best_kb_r;
  logic            [       LANES-1:0]            pending_r;
  rev_kb_t                                       group_kb;
  logic                                          take_group;

  // Winner known
  logic                                          done_r;
  logic                                          done_lane_r;
  cnk_col_t                                      done_col_r;
  cnk_row_t                                      done_row_r;

  // Block around the winner
  rev_kb_t                                       done_kb;
  rev_sum_t                                      done_sb;
  logic            [ BIN_INDEX_W-1:0]            block_bin;
  logic            [    OFFSET_W-1:0]            block_offset;
  logic            [  BLOCK_SUMS-1:0][SUM_W-1:0] block;
  pixel_sums_t                                   done_raw;
  logic                                          block_valid_r;
  logic                                          block_lane_r;
  cnk_col_t                                      block_col_r;
  cnk_row_t                                      block_row_r;
  rev_kb_t                                       block_kb_r;
  rev_sum_t                                      block_sb_r;
  logic            [ BIN_INDEX_W-1:0]            block_bin_r;
  logic            [    OFFSET_W-1:0]            block_offset_r;
  logic            [  BLOCK_SUMS-1:0][SUM_W-1:0] block_r;
  rev_bins_t                                     block_bins_r;

  // Masked bin_sums and fine sums
  logic            [  BLOCK_SUMS-1:0][SUM_W-1:0] masked;
  logic            [    QUARTERS-1:0][SUM_W-1:0] partial;
  logic            [    REC_FINE-1:0][SUM_W-1:0] fine_sum;
  logic            [    REC_FINE-1:0]            fine_ok;
  logic                                          mask_valid_r;
  logic                                          mask_lane_r;
  cnk_col_t                                      mask_col_r;
  cnk_row_t                                      mask_row_r;
  rev_kb_t                                       mask_kb_r;
  rev_sum_t                                      mask_sb_r;
  logic            [ BIN_INDEX_W-1:0]            mask_bin_r;
  logic            [    QUARTERS-1:0][SUM_W-1:0] partial_r;
  logic            [    REC_FINE-1:0][SUM_W-1:0] fine_sum_r;
  logic            [    REC_FINE-1:0]            fine_ok_r;
  rev_bins_t                                     mask_bins_r;

  // Final bin_sums and fine deltas
  rev_bins_t                                     final_bins;
  rev_fine_t                                     fine;
  logic                                          final_valid_r;
  logic                                          final_lane_r;
  cnk_col_t                                      final_col_r;
  cnk_row_t                                      final_row_r;
  rev_kb_t                                       final_kb_r;
  rev_sum_t                                      final_sb_r;
  rev_bins_t                                     final_bins_r;
  rev_fine_t                                     fine_r;

  // Record
  logic                                          below_winner;
  rev_rec_fields_t                               fields;
  logic                                          rec_valid_r;
  logic                                          rec_lane_r;
  cnk_rec_t                                      rec_r;

  function automatic rev_cand_t pick(input rev_cand_t low, input rev_cand_t high);
    return (high.sum < low.sum) ? high : low;
  endfunction

  function automatic rev_cand_t fold(input rev_cand_t [TREE_RADIX-1:0] quad);
    return pick(pick(quad[0], quad[1]), pick(quad[2], quad[3]));
  endfunction

  function automatic rev_sum_t smaller(input rev_sum_t first, input rev_sum_t second);
    return (second < first) ? second : first;
  endfunction

  // Code of the nearest table value, the lower one on a tie: the number of
  // midpoints between neighbouring entries that lie below the difference
  function automatic logic [REC_BIN_W-1:0] bin_code(input rev_sum_t difference);
    logic [REC_BIN_W-1:0] code;
    code = '0;
    for (int unsigned index = 1; index < REC_CODES; index++) begin
      if (difference > (REC_BIN_TABLE[index-1] + REC_BIN_TABLE[index]) >> 1) begin
        code = REC_BIN_W'(index);
      end
    end
    return code;
  endfunction

  // Input stage, in image coordinates
  always_comb begin
    in_ctrl.valid = i_enable & i_sgm.valid;
    in_ctrl.lane  = i_sgm.lane;
    in_ctrl.group = i_sgm.group;
    in_ctrl.last  = i_sgm.group == i_last_group;
    in_ctrl.col   = i_col_last - i_sgm.col;
    in_ctrl.row   = i_row_last - i_sgm.row;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      in_ctrl_r.valid     <= 1'b0;
      stage1_ctrl_r.valid <= 1'b0;
      stage2_ctrl_r.valid <= 1'b0;
      stage3_ctrl_r.valid <= 1'b0;
    end else begin
      in_ctrl_r.valid     <= in_ctrl.valid;
      stage1_ctrl_r.valid <= in_ctrl_r.valid;
      stage2_ctrl_r.valid <= stage1_ctrl_r.valid;
      stage3_ctrl_r.valid <= stage2_ctrl_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    {in_ctrl_r.lane, in_ctrl_r.group, in_ctrl_r.last, in_ctrl_r.col, in_ctrl_r.row} <= {
      in_ctrl.lane, in_ctrl.group, in_ctrl.last, in_ctrl.col, in_ctrl.row
    };
    {stage1_ctrl_r.lane, stage1_ctrl_r.group, stage1_ctrl_r.last, stage1_ctrl_r.col,
     stage1_ctrl_r.row} <= {
      in_ctrl_r.lane, in_ctrl_r.group, in_ctrl_r.last, in_ctrl_r.col, in_ctrl_r.row
    };
    {stage2_ctrl_r.lane, stage2_ctrl_r.group, stage2_ctrl_r.last, stage2_ctrl_r.col,
     stage2_ctrl_r.row} <= {
      stage1_ctrl_r.lane,
      stage1_ctrl_r.group,
      stage1_ctrl_r.last,
      stage1_ctrl_r.col,
      stage1_ctrl_r.row
    };
    {stage3_ctrl_r.lane, stage3_ctrl_r.group, stage3_ctrl_r.last, stage3_ctrl_r.col,
     stage3_ctrl_r.row} <= {
      stage2_ctrl_r.lane,
      stage2_ctrl_r.group,
      stage2_ctrl_r.last,
      stage2_ctrl_r.col,
      stage2_ctrl_r.row
    };
    if (in_ctrl.valid) begin
      in_sum_r <= i_sgm.sum;
    end
  end

  // Tree stage 1, minimum of four
  always_comb begin
    for (int unsigned k = 0; k < GROUP_DISP; k++) begin
      leaf[k].sum   = in_sum_r[k];
      leaf[k].index = INDEX_W'(k);
    end
    for (int unsigned node = 0; node < STAGE1_NODES; node++) begin
      stage1[node] = fold(leaf[node*TREE_RADIX+:TREE_RADIX]);
    end
  end

  // Tree stage 2, the bin_sums of eight on the way to sixteen
  always_comb begin
    for (int unsigned bin = 0; bin < GROUP_BINS; bin++) begin
      bin_sums[bin] = pick(stage1_r[2*bin], stage1_r[2*bin+1]).sum;
    end
    for (int unsigned node = 0; node < STAGE2_NODES; node++) begin
      stage2[node] = fold(stage1_r[node*TREE_RADIX+:TREE_RADIX]);
    end
  end

  // Tree stage 3
  assign stage3 = fold(stage2_r);

  always_ff @(posedge i_clk) begin
    stage1_r      <= stage1;
    stage2_r      <= stage2;
    bin_sums_r    <= bin_sums;
    stage3_r      <= stage3;
    stage3_bins_r <= bin_sums_r;
  end

  // Raw sums of the lane's pixel. The next pixel of a lane writes group 0 at
  // the earliest in the cycle in which the block stage reads this one.
  always_ff @(posedge i_clk) begin
    if (in_ctrl_r.valid) begin
      raw_r[in_ctrl_r.lane][in_ctrl_r.group] <= in_sum_r;
    end
  end

  // Running winner, a later group wins only with a strictly smaller sum
  assign group_kb = {stage3_ctrl_r.group, stage3_r.index};
  assign take_group = (stage3_ctrl_r.group == '0) || (stage3_r.sum < best_sum_r[stage3_ctrl_r.lane]);

  always_ff @(posedge i_clk) begin
    if (stage3_ctrl_r.valid) begin
      bin_min_r[stage3_ctrl_r.lane][GROUP_BINS*stage3_ctrl_r.group+:GROUP_BINS] <= stage3_bins_r;
      if (take_group) begin
        best_sum_r[stage3_ctrl_r.lane] <= stage3_r.sum;
        best_kb_r[stage3_ctrl_r.lane]  <= group_kb;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      done_r <= 1'b0;
    end else begin
      done_r <= stage3_ctrl_r.valid & stage3_ctrl_r.last;
    end
  end

  always_ff @(posedge i_clk) begin
    done_lane_r <= stage3_ctrl_r.lane;
    done_col_r  <= stage3_ctrl_r.col;
    done_row_r  <= stage3_ctrl_r.row;
  end

  // Block of two bin_sums holding kb - 2 to kb + 2, the upper one may lie past
  // the last bin and is then never used
  assign done_kb  = best_kb_r[done_lane_r];
  assign done_sb  = best_sum_r[done_lane_r];
  assign done_raw = raw_r[done_lane_r];

  always_comb begin
    rev_kb_t first;
    first = (done_kb < FINE_FIRST) ? '0 : done_kb - FINE_FIRST;
    block_bin = BIN_INDEX_W'(first >> $clog2(REC_BIN_DISP));
    block_offset = OFFSET_W'(done_kb - {block_bin, {($clog2(REC_BIN_DISP)) {1'b0}}});
    block = '0;
    for (int unsigned bin = 0; bin < REC_BINS; bin++) begin
      if (BIN_INDEX_W'(bin) == block_bin) begin
        block[REC_BIN_DISP-1:0] = done_raw[bin/GROUP_BINS][(bin%GROUP_BINS)*REC_BIN_DISP+:REC_BIN_DISP];
      end
      if (BIN_INDEX_W'(bin) == block_bin + 1'b1) begin
        block[BLOCK_SUMS-1:REC_BIN_DISP] =
            done_raw[bin/GROUP_BINS][(bin%GROUP_BINS)*REC_BIN_DISP+:REC_BIN_DISP];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      block_valid_r <= 1'b0;
    end else begin
      block_valid_r <= done_r;
    end
  end

  always_ff @(posedge i_clk) begin
    block_lane_r   <= done_lane_r;
    block_col_r    <= done_col_r;
    block_row_r    <= done_row_r;
    block_kb_r     <= done_kb;
    block_sb_r     <= done_sb;
    block_bin_r    <= block_bin;
    block_offset_r <= block_offset;
    block_r        <= block;
    block_bins_r   <= bin_min_r[done_lane_r];
  end

  // Winner's neighbours left out, first half of the bin minimums, and the
  // fine sums
  always_comb begin
    int signed distance;
    int signed position;
    for (int unsigned index = 0; index < BLOCK_SUMS; index++) begin
      distance = int'(index) - int'(block_offset_r);
      masked[index] = (distance >= -int'(FINE_REACH) && distance <= int'(FINE_REACH)) ?
          rev_sum_t'(SUM_MAX) : block_r[index];
    end
    for (int unsigned half = 0; half < QUARTERS; half++) begin
      partial[half] = smaller(smaller(masked[4*half], masked[4*half+1]),
                              smaller(masked[4*half+2], masked[4*half+3]));
    end
    for (int unsigned fine_index = 0; fine_index < REC_FINE; fine_index++) begin
      int signed step;
      step = (fine_index < REC_FINE / 2) ? int'(fine_index) - int'(FINE_REACH) :
          int'(fine_index) - int'(FINE_REACH) + 1;
      position = int'(block_offset_r) + step;
      fine_sum[fine_index] = rev_sum_t'(SUM_MAX);
      for (int unsigned index = 0; index < BLOCK_SUMS; index++) begin
        if (position == int'(index)) begin
          fine_sum[fine_index] = block_r[index];
        end
      end
      fine_ok[fine_index] = (int'(block_kb_r) + step >= 0) &&
          (int'(block_kb_r) + step < int'(GROUP_DISP) * (int'(i_last_group) + 1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      mask_valid_r <= 1'b0;
    end else begin
      mask_valid_r <= block_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    mask_lane_r <= block_lane_r;
    mask_col_r  <= block_col_r;
    mask_row_r  <= block_row_r;
    mask_kb_r   <= block_kb_r;
    mask_sb_r   <= block_sb_r;
    mask_bin_r  <= block_bin_r;
    partial_r   <= partial;
    fine_sum_r  <= fine_sum;
    fine_ok_r   <= fine_ok;
    mask_bins_r <= block_bins_r;
  end

  // Bin minimums with the two block bin_sums replaced, fine deltas saturated
  always_comb begin
    rev_sum_t lower;
    rev_sum_t upper;
    rev_sum_t difference;
    lower = smaller(partial_r[0], partial_r[1]);
    upper = smaller(partial_r[2], partial_r[3]);
    final_bins = mask_bins_r;
    for (int unsigned bin = 0; bin < REC_BINS; bin++) begin
      if (BIN_INDEX_W'(bin) == mask_bin_r) begin
        final_bins[bin] = lower;
      end
      if (BIN_INDEX_W'(bin) == mask_bin_r + 1'b1) begin
        final_bins[bin] = upper;
      end
    end
    for (int unsigned fine_index = 0; fine_index < REC_FINE; fine_index++) begin
      difference = fine_sum_r[fine_index] - mask_sb_r;
      fine[fine_index] = (fine_ok_r[fine_index] && difference < rev_sum_t'(FINE_MAX)) ?
          REC_FINE_W'(difference) : REC_FINE_W'(FINE_MAX);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      final_valid_r <= 1'b0;
    end else begin
      final_valid_r <= mask_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    final_lane_r <= mask_lane_r;
    final_col_r  <= mask_col_r;
    final_row_r  <= mask_row_r;
    final_kb_r   <= mask_kb_r;
    final_sb_r   <= mask_sb_r;
    final_bins_r <= final_bins;
    fine_r       <= fine;
  end

  // Bin codes and packing, bin_sums past the range hold code 0
  always_comb begin
    fields       = '0;
    fields.kb    = final_kb_r;
    fields.sb    = final_sb_r;
    fields.fine  = fine_r;
    below_winner = 1'b0;
    for (int unsigned bin = 0; bin < REC_BINS; bin++) begin
      if (bin / GROUP_BINS <= 32'(i_last_group)) begin
        fields.code[bin] = bin_code(final_bins_r[bin] - final_sb_r);
        below_winner = below_winner | (final_bins_r[bin] < final_sb_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rec_valid_r <= 1'b0;
    end else begin
      rec_valid_r <= final_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rec_lane_r <= final_lane_r;
    rec_r.col  <= final_col_r;
    rec_r.row  <= final_row_r;
    rec_r.data <= fields;
  end

  assign o_valid = rec_valid_r;
  assign o_lane  = rec_lane_r;
  assign o_rec   = rec_r;

  // Raw store ownership, set by group 0 of a pixel and given up when the
  // block stage has read the lane
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pending_r <= '0;
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (done_r && done_lane_r == lane[0]) begin
          pending_r[lane] <= 1'b0;
        end
        if (in_ctrl_r.valid && in_ctrl_r.group == '0 && in_ctrl_r.lane == lane[0]) begin
          pending_r[lane] <= 1'b1;
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_raw_not_overwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   in_ctrl_r.valid && in_ctrl_r.group == '0 |->
                   !pending_r[in_ctrl_r.lane] || (done_r && done_lane_r == in_ctrl_r.lane));

  a_groups_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   in_ctrl_r.valid && in_ctrl_r.group != '0 |-> pending_r[in_ctrl_r.lane]);

  a_group_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   in_ctrl.valid |-> i_sgm.group <= i_last_group);

  a_winner_is_minimum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   final_valid_r |-> !below_winner);
`endif

endmodule
