// Input side of one lane. Pixels from cnk_sel wait in a buffer with one place
// per credit, a queue on the two-port SECDED RAM, until the left-right check
// has decided them, and leave it in column order once their row owns its bank.
// Four pixels make a word, which waits in a register for the shared row array.
// The credit of a pixel goes back to cnk_dsi as the pixel leaves the buffer.
module cnk_post_fill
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
    input cnk_row_t       i_height,
    input logic           i_lr_en,
    input logic     [1:0] i_lr_thresh,

    input  logic                            i_push,
    input  cnk_post_pix_t                   i_pix,
    input  logic          [WIDE_DINT_W-1:0] i_dint,
    // Position of the pushed pixel, checked against the lane order
    /* verilator lint_off UNUSEDSIGNAL */
    input  cnk_row_t                        i_row,
    input  cnk_col_t                        i_col,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cnk_rwin_t                       i_rwin,
    output logic                            o_credit,

    output logic     o_claim,
    output cnk_row_t o_row,
    input  logic     i_claim_ok,

    output logic                            o_write,
    input  logic                            i_write_grant,
    output logic           [BANK_SEL_W-1:0] o_write_bank,
    output cnk_post_addr_t                  o_write_addr,
    output cnk_post_word_t                  o_write_data,

    // ECC events of the lane's RAMs (LANE_RAM_INPUT, LANE_RAM_PENDING, LANE_RAM_RING)
    output logic           [ LANE_RAMS-1:0] o_corr,
    output logic           [ LANE_RAMS-1:0] o_uncorr
);

  cnk_post_pix_t                                  head;
  logic                                           empty;
  logic                                           full;
  logic           [INBUF_COUNT_W-1:0]             count;
  logic                                           pop;
  logic                                           active;
  logic                                           row_end;
  logic                                           word_end;
  logic                                           verdict_valid;
  logic                                           fail;
  cnk_post_pix_t                                  checked;

  logic                                           running_r;
  cnk_row_t                                       row_r;
  cnk_col_t                                       col_r;
  logic                                           claimed_r;
  logic           [  WORD_PIXELS-2:0][OPIX_W-1:0] held_r;
  logic                                           write_r;
  logic           [   BANK_SEL_W-1:0]             write_bank_r;
  cnk_post_addr_t                                 write_addr_r;
  cnk_post_word_t                                 write_data_r;

  // Input buffer
  cnk_post_queue #(
      .WIDTH(OPIX_W),
      .DEPTH(INBUF_DEPTH)
  ) u_buffer (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (i_clear || i_start),
      .i_push  (i_push),
      .i_wdata (i_pix),
      .o_full  (full),
      .i_pop   (pop),
      .o_rdata (head),
      .o_empty (empty),
      .o_count (count),
      .o_corr  (o_corr[LANE_RAM_INPUT]),
      .o_uncorr(o_uncorr[LANE_RAM_INPUT])
  );

  // Left-right check
  cnk_post_lr #(
      .LANE(LANE)
  ) u_lr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_start),
      .i_clear        (i_clear),
      .i_width        (i_width),
      .i_lr_en        (i_lr_en),
      .i_lr_thresh    (i_lr_thresh),
      .i_push         (i_push),
      .i_pix_valid    (i_pix[OPIX_W-1:DISP16_W] < CODE_NO_MATCH),
      .i_dint         (i_dint),
      .i_row          (i_row),
      .i_col          (i_col),
      .i_rwin         (i_rwin),
      .o_verdict_valid(verdict_valid),
      .o_fail         (fail),
      .i_verdict_pop  (pop),
      .o_corr         (o_corr[LANE_RAM_RING:LANE_RAM_PENDING]),
      .o_uncorr       (o_uncorr[LANE_RAM_RING:LANE_RAM_PENDING])
  );

  assign checked = fail ? {CODE_LR, DISP16_W'(0)} : head;

  // Bank ownership and pixel release. The last pixel of a word waits while the
  // previous word has not been taken by the row array.
  assign active = running_r && (row_r < i_height);
  assign o_claim = active && !claimed_r && i_claim_ok;
  assign o_row = row_r;
  assign word_end = col_r[SLOT_W-1:0] == SLOT_W'(WORD_PIXELS - 1);
  assign pop      = active && claimed_r && !empty && verdict_valid
      && (!word_end || !write_r || i_write_grant);
  assign row_end = col_r == i_width - cnk_col_t'(1);
  assign o_credit = pop;

  // Row and column
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      running_r <= 1'b0;
      row_r     <= cnk_row_t'(LANE);
      col_r     <= '0;
      claimed_r <= 1'b0;
    end else if (i_start) begin
      running_r <= 1'b1;
      row_r     <= cnk_row_t'(LANE);
      col_r     <= '0;
      claimed_r <= 1'b0;
    end else begin
      if (o_claim) begin
        claimed_r <= 1'b1;
      end
      if (pop) begin
        if (row_end) begin
          row_r     <= row_r + cnk_row_t'(LANES);
          col_r     <= '0;
          claimed_r <= 1'b0;
        end else begin
          col_r <= col_r + cnk_col_t'(1);
        end
      end
    end
  end

  // Word assembly
  always_ff @(posedge i_clk) begin
    if (pop && !word_end) begin
      held_r[col_r[SLOT_W-1:0]] <= checked;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      write_r <= 1'b0;
    end else if (pop && word_end) begin
      write_r <= 1'b1;
    end else if (i_write_grant) begin
      write_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop && word_end) begin
      write_bank_r <= row_r[BANK_SEL_W-1:0];
      write_addr_r <= BANK_ADDR_W'(col_r >> SLOT_W);
      write_data_r[WORD_PIXELS-1] <= checked;
      write_data_r[WORD_PIXELS-2:0] <= held_r;
    end
  end

  assign o_write      = write_r;
  assign o_write_bank = write_bank_r;
  assign o_write_addr = write_addr_r;
  assign o_write_data = write_data_r;

  // Assertions
`ifndef SYNTHESIS
  cnk_row_t sva_row_r;
  cnk_col_t sva_col_r;
  logic [INBUF_COUNT_W:0] sva_held_r;
  // The block SDC gives the paths from i_height to the credit and the claim two cycles
  cnk_held_job_check #(
      .HELD_W($bits(i_height))
  ) u_held_job_check (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (i_start),
      .i_clear (i_clear),
      .i_held  (i_height),
      .i_active(o_credit || o_claim)
  );

  // Expected input order and pixels held against credits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      sva_row_r  <= cnk_row_t'(LANE);
      sva_col_r  <= '0;
      sva_held_r <= '0;
    end else begin
      if (i_push) begin
        if (sva_col_r == i_width - cnk_col_t'(1)) begin
          sva_row_r <= sva_row_r + cnk_row_t'(LANES);
          sva_col_r <= '0;
        end else begin
          sva_col_r <= sva_col_r + cnk_col_t'(1);
        end
      end
      sva_held_r <= sva_held_r + (INBUF_COUNT_W + 1)'(i_push) - (INBUF_COUNT_W + 1)'(o_credit);
    end
  end

  a_input_finds_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_push |-> !full || pop);

  a_input_in_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_push |-> running_r && i_row == sva_row_r && i_col == sva_col_r
                   && i_row < i_height);

  a_credits_within_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(sva_held_r) <= POST_CREDITS && sva_held_r == (INBUF_COUNT_W + 1)'(count));

  a_credit_for_a_pixel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_credit |-> !empty);

  a_pop_needs_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> claimed_r && verdict_valid);

  a_grant_only_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write_grant |-> write_r);
`endif

endmodule
