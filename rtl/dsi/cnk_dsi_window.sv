// Windows of one lane. On every issued pixel the lane shifts in the new left
// SAD column and the new right SAD column, census and flag. The first pixel of
// a row loads the primed columns as well, because the windows of the lane still
// hold the end of its previous row. The P2 indices and the part of the invalid
// mask that does not depend on the right flags are computed here once and kept
// for all groups of the pixel. In the reverse pass the right windows shift
// down instead, with the new column entering at index R - 1 (census and flags)
// or R + 3 (SAD columns), so index k still belongs to disparity DMIN + k and
// the group multiplexers do not depend on the pass. The left SAD columns are
// then kept in the opposite order to match.
module cnk_dsi_window
  import cnk_pkg::*;
  import cnk_dsi_pkg::*;
(
    input logic                    i_clk,
    input cnk_col_t                i_width,
    input logic      [GROUP_W-1:0] i_groups,
    input logic                    i_rev,
    input logic                    i_shift,
    input cnk_dcol_t               i_reach,
    // The last flag of an entry is not needed once the entry is issued, and a
    // priming entry brings only its right features
    /* verilator lint_off UNUSEDSIGNAL */
    input cnk_feat_t               i_feat,
    input logic                    i_priming,
    input cnk_feat_t               i_priming_feat,
    /* verilator lint_on UNUSEDSIGNAL */

    output cnk_dsi_pixel_t                                       o_pixel,
    output cnk_sad_col_t   [   RIGHT_SAD_COLS-1:0]               o_right_columns,
    output logic           [RIGHT_CENTRE_COLS-1:0][CENSUS_W-1:0] o_right_census,
    output logic           [RIGHT_CENTRE_COLS-1:0]               o_right_flags,
    output logic           [RIGHT_CENTRE_COLS-1:0]               o_base_invalid
);

  cnk_dsi_pixel_t                                       pixel_r;
  cnk_sad_col_t   [   RIGHT_SAD_COLS-1:0]               right_columns_r;
  logic           [RIGHT_CENTRE_COLS-1:0][CENSUS_W-1:0] right_census_r;
  logic           [RIGHT_CENTRE_COLS-1:0]               right_flags_r;
  localparam int unsigned EDGE_SHIFT_W = $clog2(RIGHT_CENTRE_COLS);

  logic         [RIGHT_CENTRE_COLS-1:0]               base_invalid_r;
  logic         [RIGHT_CENTRE_COLS-1:0]               base_invalid;
  logic         [            PATHS-1:0][P2_IDX_W-1:0] p2_index;

  // New right column
  logic                                               right_shift;
  logic         [         CENSUS_W-1:0]               new_census;
  logic                                               new_flag;
  cnk_sad_col_t                                       new_column;

  function automatic logic [P2_IDX_W-1:0] step_index(input cnk_pix_t centre, input cnk_pix_t other);
    cnk_pix_t difference;
    difference = (centre > other) ? centre - other : other - centre;
    return P2_IDX_W'(difference >> (PIX_W - P2_IDX_W));
  endfunction

  // P2 indices, zero where the path has no predecessor
  always_comb begin
    logic first_col;
    logic last_col;
    logic first_row;
    first_col = i_feat.col == '0;
    last_col = i_feat.col == i_width - 1'b1;
    first_row = i_feat.row == '0;
    p2_index[PATH_LEFT] = first_col ? '0 :
        step_index(i_feat.p2_pixels[P2PIX_CENTRE], i_feat.p2_pixels[P2PIX_LEFT]);
    p2_index[PATH_UP_LEFT] = (first_col || first_row) ? '0 :
        step_index(i_feat.p2_pixels[P2PIX_CENTRE], i_feat.p2_pixels[P2PIX_UP_LEFT]);
    p2_index[PATH_UP] = first_row ? '0 :
        step_index(i_feat.p2_pixels[P2PIX_CENTRE], i_feat.p2_pixels[P2PIX_UP]);
    p2_index[PATH_UP_RIGHT] = (last_col || first_row) ? '0 :
        step_index(i_feat.p2_pixels[P2PIX_CENTRE], i_feat.p2_pixels[P2PIX_UP_RIGHT]);
  end

  // Disparity DMIN + k reaches past the left edge when k > x - DMIN, and
  // every disparity is invalid at a flagged left pixel. A shifted run of ones
  // keeps this a few mux levels deep, where 192 separate compares were built
  // as one long chain.
  always_comb begin
    logic [RIGHT_CENTRE_COLS-1:0] past_edge;
    if (i_reach < 0) begin
      past_edge = '1;
    end else if (i_reach >= cnk_dcol_t'(RIGHT_CENTRE_COLS - 1)) begin
      past_edge = '0;
    end else begin
      past_edge = {RIGHT_CENTRE_COLS{1'b1}} << (EDGE_SHIFT_W'(i_reach) + 1'b1);
    end
    base_invalid = past_edge | {RIGHT_CENTRE_COLS{i_feat.left_flag}};
  end

  assign right_shift = i_shift | i_priming;
  assign new_census  = i_priming ? i_priming_feat.right_census : i_feat.right_census;
  assign new_flag    = i_priming ? i_priming_feat.right_flag : i_feat.right_flag;
  assign new_column  = i_priming ? i_priming_feat.right_column : i_feat.right_column;

  // Left window and pixel on issue. The windows are data only, so they are
  // not reset.
  always_ff @(posedge i_clk) begin
    if (i_shift) begin
      pixel_r.row         <= i_feat.row;
      pixel_r.col         <= i_feat.col;
      pixel_r.left_flag   <= i_feat.left_flag;
      pixel_r.left_census <= i_feat.left_census;
      pixel_r.p2_index    <= p2_index;
      base_invalid_r      <= base_invalid;

      if (!i_rev) begin
        pixel_r.left_columns[0] <= i_feat.left_column;
        for (int unsigned col = 1; col < LEFT_COLS; col++) begin
          if (i_feat.first) begin
            pixel_r.left_columns[col] <= i_feat.left_prime[PRIME_COLS-col];
          end else begin
            pixel_r.left_columns[col] <= pixel_r.left_columns[col-1];
          end
        end
      end else begin
        pixel_r.left_columns[LEFT_COLS-1] <= i_feat.left_column;
        for (int unsigned col = 0; col < LEFT_COLS - 1; col++) begin
          if (i_feat.first) begin
            pixel_r.left_columns[col] <= i_feat.left_prime[col];
          end else begin
            pixel_r.left_columns[col] <= pixel_r.left_columns[col+1];
          end
        end
      end
    end
  end

  // Right window, forward pass
  always_ff @(posedge i_clk) begin
    if (right_shift && !i_rev) begin
      right_columns_r[0] <= new_column;
      for (int unsigned col = 1; col < LEFT_COLS; col++) begin
        if (i_feat.first) begin
          right_columns_r[col] <= i_feat.right_prime[PRIME_COLS-col];
        end else begin
          right_columns_r[col] <= right_columns_r[col-1];
        end
      end
      for (int unsigned col = LEFT_COLS; col < RIGHT_SAD_COLS; col++) begin
        right_columns_r[col] <= right_columns_r[col-1];
      end
      right_census_r <= {right_census_r[RIGHT_CENTRE_COLS-2:0], new_census};
      right_flags_r  <= {right_flags_r[RIGHT_CENTRE_COLS-2:0], new_flag};
    end

    // Right window, reverse pass. The entry point of each range is a fixed
    // index, so the range only selects between the shift and the new column
    // at three places.
    if (right_shift && i_rev) begin
      for (int unsigned col = 0; col < RIGHT_SAD_COLS; col++) begin
        if ((col % GROUP_DISP == SAD_SIZE - 2) && (col / GROUP_DISP == 32'(i_groups))) begin
          right_columns_r[col] <= new_column;
        end else if (col + 1 < RIGHT_SAD_COLS) begin
          right_columns_r[col] <= right_columns_r[col+1];
        end
      end
      for (int unsigned col = 0; col < RIGHT_CENTRE_COLS; col++) begin
        if ((col % GROUP_DISP == GROUP_DISP - 1) && (col / GROUP_DISP + 1 == 32'(i_groups))) begin
          right_census_r[col] <= new_census;
          right_flags_r[col]  <= new_flag;
        end else if (col + 1 < RIGHT_CENTRE_COLS) begin
          right_census_r[col] <= right_census_r[col+1];
          right_flags_r[col]  <= right_flags_r[col+1];
        end
      end
    end
  end

  assign o_pixel         = pixel_r;
  assign o_right_columns = right_columns_r;
  assign o_right_census  = right_census_r;
  assign o_right_flags   = right_flags_r;
  assign o_base_invalid  = base_invalid_r;

endmodule
