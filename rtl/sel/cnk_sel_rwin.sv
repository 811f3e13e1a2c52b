// Right-view winners of one lane. Entry j of the window holds right column
// x - DMIN - j while left pixel x is in flight, so absolute group G always
// updates entries 64G to 64G + 63, and after the pixel's last group the top
// entry (R - 1, or 383 in the fine pass of a 384-level job) is final and given
// out as the window moves by one. At a row end the window is copied into the
// drain window, which gives the remaining columns at one per cycle while the
// lane's next row starts in the cleared window.
//
// A column is given 2 cycles after the last group of its last left pixel
// entered cnk_sel. At a row end the first drained column follows the row's
// last group by 3 cycles and the others come on the cycles after it. Both
// assume, as the slot schedule gives, that a lane's pixels are at least two
// cycles apart, and the assertions below check it.
module cnk_sel_rwin
  import cnk_pkg::*;
  import cnk_sel_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_start,
    input logic                   i_clear,
    input cnk_col_t               i_width,
    input logic     [ DINT_W-1:0] i_dmin,
    input logic     [GROUP_W-1:0] i_groups,
    input logic                   i_fine,

    input  logic           i_valid,
    input  cnk_sel_group_t i_group,
    output cnk_rwin_t      o_rwin
);

  typedef logic signed [POINTER_W-1:0] pointer_t;

  logic      [    WINDOW-1:0]              found_r;
  logic      [    WINDOW-1:0][ TSUM_W-1:0] cost_r;
  logic      [    WINDOW-1:0][LEVEL_W-1:0] level_r;
  logic      [GROUP_DISP-1:0][ TSUM_W-1:0] group_sum;
  logic      [    WINDOW-1:0]              take;
  logic      [    WINDOW-1:0]              found_new;
  logic      [    WINDOW-1:0][ TSUM_W-1:0] cost_new;
  logic      [    WINDOW-1:0][LEVEL_W-1:0] level_new;
  logic      [   LEVEL_W-1:0]              top;
  logic                                    top_found;
  logic      [   LEVEL_W-1:0]              top_level;
  logic                                    last_group;
  logic                                    row_end;
  logic                                    advance;
  pointer_t                                column;
  pointer_t                                first_final;
  logic                                    give;

  logic      [    WINDOW-1:0]              drain_found_r;
  logic      [    WINDOW-1:0][LEVEL_W-1:0] drain_level_r;
  logic                                    drain_active_r;
  cnk_row_t                                drain_row_r;
  cnk_col_t                                drain_col_r;
  pointer_t                                drain_pointer_r;
  pointer_t                                drain_first;
  logic      [   LEVEL_W-1:0]              drain_index;
  logic                                    drain_hit;
  logic                                    drain_last;
  cnk_rwin_t                               rwin_r;

  // Pixel position
  assign top = i_fine ? LEVEL_W'(WINDOW - 1) : LEVEL_W'({i_groups, INDEX_W'(0)} - 1);
  assign last_group = i_group.ctrl.group == i_groups - GROUP_W'(1'b1);
  assign row_end = i_valid && last_group && (i_group.ctrl.col == i_width - COL_W'(1));
  assign advance = i_valid && last_group && !row_end;

  // The sums are renamed because Verible reads .sum[] as the array method
  assign group_sum = i_group.sum;

  // Compare and update along the diagonal, later candidates win only when lower
  always_comb begin
    for (int unsigned j = 0; j < WINDOW; j++) begin
      take[j] = i_valid && (i_group.ctrl.agroup == AGROUP_W'(j / GROUP_DISP))
          && !i_group.invalid[j%GROUP_DISP]
          && (!found_r[j] || (group_sum[j%GROUP_DISP] < cost_r[j]));
      found_new[j] = found_r[j] || take[j];
      cost_new[j] = take[j] ? group_sum[j%GROUP_DISP] : cost_r[j];
      level_new[j] = take[j] ? LEVEL_W'(j) : level_r[j];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_clear || row_end) begin
      found_r <= '0;
    end else if (advance) begin
      found_r <= {found_new[WINDOW-2:0], 1'b0};
    end else begin
      found_r <= found_new;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      cost_r  <= {cost_new[WINDOW-2:0], TSUM_W'(0)};
      level_r <= {level_new[WINDOW-2:0], LEVEL_W'(0)};
    end else begin
      cost_r  <= cost_new;
      level_r <= level_new;
    end
  end

  // Top entry, picked from the four possible ends
  always_comb begin
    if (i_fine) begin
      top_found = found_new[WINDOW-1];
      top_level = level_new[WINDOW-1];
    end else begin
      case (i_groups)
        GROUP_W'(1): begin
          top_found = found_new[GROUP_DISP-1];
          top_level = level_new[GROUP_DISP-1];
        end
        GROUP_W'(2): begin
          top_found = found_new[2*GROUP_DISP-1];
          top_level = level_new[2*GROUP_DISP-1];
        end
        default: begin
          top_found = found_new[MAX_DISP-1];
          top_level = level_new[MAX_DISP-1];
        end
      endcase
    end
  end

  // Column whose last candidate was this pixel
  assign column = pointer_t'(i_group.ctrl.col) - pointer_t'(i_dmin) - pointer_t'(top);
  assign give = advance && (column >= 0);

  // Drain of a finished row, from the first column not yet given
  assign first_final = pointer_t'(i_width) - pointer_t'(i_dmin) - pointer_t'(top) - pointer_t'(1);
  assign drain_first = (first_final < 0) ? '0 : first_final;
  assign drain_hit = drain_pointer_r >= 0;
  assign drain_last = drain_col_r == i_width - COL_W'(1);

  // Yosys' slang front end takes a part-select of the signed pointer as a
  // signed index and loses the upper entries, so the index gets its own net
  assign drain_index = drain_pointer_r[LEVEL_W-1:0];

  always_ff @(posedge i_clk) begin
    if (row_end) begin
      drain_found_r <= found_new;
      drain_level_r <= level_new;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_clear) begin
      drain_active_r  <= 1'b0;
      drain_row_r     <= '0;
      drain_col_r     <= '0;
      drain_pointer_r <= '0;
    end else if (row_end) begin
      drain_active_r  <= 1'b1;
      drain_row_r     <= i_group.ctrl.row;
      drain_col_r     <= COL_W'(drain_first);
      drain_pointer_r <= pointer_t'(i_width) - pointer_t'(1) - pointer_t'(i_dmin) - drain_first;
    end else if (drain_active_r) begin
      drain_active_r  <= !drain_last;
      drain_col_r     <= drain_col_r + COL_W'(1);
      drain_pointer_r <= drain_pointer_r - pointer_t'(1);
    end
  end

  // Output, a given column or the drain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_clear) begin
      rwin_r <= '0;
    end else if (give) begin
      rwin_r.valid <= 1'b1;
      rwin_r.row   <= i_group.ctrl.row;
      rwin_r.col   <= COL_W'(column);
      rwin_r.found <= top_found;
      rwin_r.dint  <= top_found ? WIDE_DINT_W'(i_dmin) + top_level : '0;
    end else if (drain_active_r) begin
      rwin_r.valid <= 1'b1;
      rwin_r.row <= drain_row_r;
      rwin_r.col <= drain_col_r;
      rwin_r.found <= drain_hit && drain_found_r[drain_index];
      rwin_r.dint  <= (drain_hit && drain_found_r[drain_index])
          ? WIDE_DINT_W'(i_dmin) + drain_level_r[drain_index] : '0;
    end else begin
      rwin_r.valid <= 1'b0;
    end
  end

  assign o_rwin = rwin_r;

  // Assertions
`ifndef SYNTHESIS
  a_no_give_while_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_clear)
                   !(give && drain_active_r));

  a_drain_done_before_row_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_clear)
                   row_end |-> !drain_active_r);

  a_drain_pointer_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_clear)
                   drain_active_r |-> drain_pointer_r <= pointer_t'(top));

  a_columns_increase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_clear)
                   rwin_r.valid && $past(
      i_rst_n && rwin_r.valid
  ) && rwin_r.row == $past(
      rwin_r.row
  ) |-> rwin_r.col == $past(
      rwin_r.col
  ) + COL_W'(1));

  a_column_in_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_clear)
                   rwin_r.valid |-> rwin_r.col < i_width);

  a_winner_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_clear)
                   rwin_r.valid && rwin_r.found |->
                   rwin_r.dint >= WIDE_DINT_W'(i_dmin) && 32'(rwin_r.dint) <= 32'(i_dmin) + 32'(top));
`endif

endmodule
