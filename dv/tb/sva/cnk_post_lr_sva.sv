// The left-right wait of cnk_post_lr ends in the cycle after the head pixel's
// winner has arrived
module cnk_post_lr_sva
  import cnk_pkg::*;
#(
    parameter logic LANE = 1'b0
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_start,
    input logic                        i_clear,
    input cnk_col_t                    i_width,
    input cnk_rwin_t                   i_rwin,
    input logic                        pend_empty,
    input logic                        pend_check,
    input logic      [WIDE_DINT_W-1:0] pend_dint,
    input cnk_row_t                    dec_row,
    input cnk_col_t                    dec_col,
    input logic                        decide
);

  // Winner position seen at the port
  cnk_row_t win_row_r;
  cnk_col_t win_col_r;
  cnk_col_t need_col;
  logic winner_in;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      win_row_r <= cnk_row_t'(LANE);
      win_col_r <= '0;
    end else if (i_rwin.valid) begin
      if (i_rwin.col == i_width - cnk_col_t'(1)) begin
        win_row_r <= i_rwin.row + cnk_row_t'(2);
        win_col_r <= '0;
      end else begin
        win_row_r <= i_rwin.row;
        win_col_r <= i_rwin.col + cnk_col_t'(1);
      end
    end
  end

  assign need_col  = dec_col - cnk_col_t'(pend_dint);
  assign winner_in = (win_row_r > dec_row) || (win_row_r == dec_row && win_col_r > need_col);

  a_wait_only_for_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || i_start)
                   !pend_empty && (!pend_check || winner_in) |-> decide);

endmodule

bind cnk_post_lr cnk_post_lr_sva #(
    .LANE(LANE)
) u_lr_sva (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_start   (i_start),
    .i_clear   (i_clear),
    .i_width   (i_width),
    .i_rwin    (i_rwin),
    .pend_empty(pend_empty),
    .pend_check(pend_check),
    .pend_dint (pend_dint),
    .dec_row   (dec_row_r),
    .dec_col   (dec_col_r),
    .decide    (decide)
);
