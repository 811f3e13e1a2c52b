// Proof harness of the left-right wait of one lane (cnk_post_lr): a pixel at
// the head of the pending queue is decided in the cycle after its right-view
// winner has arrived, or at once when it needs no check. The pending queue sits
// on a RAM and shows a head that comes from the RAM up to three cycles after
// the pixel before it was decided, so the wait counts from the later of the
// two.
module cnk_post_lr_formal
  import cnk_pkg::*;
  import cnk_post_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_start,
    input logic                        i_clear,
    input logic                        i_push,
    input logic                        i_pix_valid,
    input logic      [WIDE_DINT_W-1:0] i_dint,
    input cnk_rwin_t                   i_rwin,
    input logic                        i_verdict_pop,
    input logic                        i_pick
);

  localparam logic LANE = 1'b0;
  localparam int unsigned CREDIT_W = $clog2(INBUF_DEPTH + 1);
  localparam int unsigned PTR_W = $clog2(INBUF_DEPTH);
  localparam int unsigned PEND_W = 1 + WIDE_DINT_W;
  localparam int unsigned HEAD_DEPTH = 4;
  localparam int unsigned HEAD_PTR_W = $clog2(HEAD_DEPTH);
  localparam int unsigned SHOW_LIMIT = 3;

  // Job settings that hold for the whole run
  cnk_col_t width;
  logic lr_en;
  logic [1:0] lr_thresh;
  always_ff @(posedge i_clk) begin
    width <= width;
    lr_en <= lr_en;
    lr_thresh <= lr_thresh;
  end

  // Pixel and winner positions in the order the lane receives them
  cnk_row_t push_row_r;
  cnk_col_t push_col_r;
  cnk_row_t win_row_r;
  cnk_col_t win_col_r;
  logic verdict_valid;
  logic fail;
  // ECC events need no proof here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] corr;
  logic [1:0] uncorr;
  /* verilator lint_on UNUSEDSIGNAL */

  cnk_post_lr #(
      .LANE(LANE)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_start),
      .i_clear        (i_clear),
      .i_width        (width),
      .i_lr_en        (lr_en),
      .i_lr_thresh    (lr_thresh),
      .i_push         (i_push),
      .i_pix_valid    (i_pix_valid),
      .i_dint         (i_dint),
      .i_row          (push_row_r),
      .i_col          (push_col_r),
      .i_rwin         (i_rwin),
      .o_verdict_valid(verdict_valid),
      .o_fail         (fail),
      .i_verdict_pop  (i_verdict_pop),
      .o_corr         (corr),
      .o_uncorr       (uncorr)
  );

  // Reset in the first cycle, free afterwards
  logic first_cycle = 1'b1;
  always_ff @(posedge i_clk) first_cycle <= 1'b0;

  logic restart;
  logic [CREDIT_W-1:0] held_r;
  assign restart = !i_rst_n || i_clear || i_start;

  always_ff @(posedge i_clk) begin
    if (restart) begin
      push_row_r <= cnk_row_t'(LANE);
      push_col_r <= '0;
      win_row_r <= cnk_row_t'(LANE);
      win_col_r <= '0;
      held_r <= '0;
    end else begin
      if (i_push) begin
        if (push_col_r == width - cnk_col_t'(1)) begin
          push_row_r <= push_row_r + cnk_row_t'(LANES);
          push_col_r <= '0;
        end else begin
          push_col_r <= push_col_r + cnk_col_t'(1);
        end
      end
      if (i_rwin.valid) begin
        if (win_col_r == width - cnk_col_t'(1)) begin
          win_row_r <= win_row_r + cnk_row_t'(LANES);
          win_col_r <= '0;
        end else begin
          win_col_r <= win_col_r + cnk_col_t'(1);
        end
      end
      held_r <= held_r + CREDIT_W'(i_push) - CREDIT_W'(i_verdict_pop);
    end
  end

  // Contract of cnk_sel and of the fill side: pixels and winners in column
  // order, a checked pixel's match inside the row, one place per credit
  always_comb begin
    if (first_cycle) begin
      assume (!i_rst_n);
    end
    assume (width >= cnk_col_t'(MIN_WIDTH) && width <= cnk_col_t'(20));
    assume (!i_rwin.valid || (i_rwin.row == win_row_r && i_rwin.col == win_col_r));
    assume (!i_push || !(lr_en && i_pix_valid) || cnk_col_t'(i_dint) <= push_col_r);
    assume (!i_push || 32'(held_r) < INBUF_DEPTH);
    // A job of at most eight rows, four of them in this lane
    assume (!i_push || push_row_r < cnk_row_t'(8));
    assume (!i_rwin.valid || win_row_r < cnk_row_t'(8));
    assume (!i_verdict_pop || verdict_valid);
  end

  // One tracked pixel, followed to its decision
  logic tracked_r;
  logic [CREDIT_W-1:0] ahead_r;
  cnk_row_t row_r;
  cnk_col_t col_r;
  logic check_r;
  logic [WIDE_DINT_W-1:0] dint_r;
  logic decide;
  logic pick;
  cnk_col_t need_col;
  logic winner_in;
  logic [2:0] hidden_r;

  assign decide = u_dut.decide;
  assign pick = i_push && i_pick && !tracked_r && !restart;
  assign need_col = col_r - cnk_col_t'(dint_r);
  assign winner_in = (win_row_r > row_r) || (win_row_r == row_r && win_col_r > need_col);

  always_ff @(posedge i_clk) begin
    if (restart) begin
      tracked_r <= 1'b0;
      ahead_r   <= '0;
    end else if (pick) begin
      tracked_r <= 1'b1;
      ahead_r <= CREDIT_W'(u_dut.pend_count) - CREDIT_W'(decide);
      row_r <= push_row_r;
      col_r <= push_col_r;
      check_r <= lr_en && i_pix_valid;
      dint_r <= i_dint;
    end else if (tracked_r && decide) begin
      if (ahead_r == '0) begin
        tracked_r <= 1'b0;
      end else begin
        ahead_r <= ahead_r - CREDIT_W'(1'b1);
      end
    end
  end

  // Cycles that the tracked pixel has been first in the queue without showing
  always_ff @(posedge i_clk) begin
    if (restart || !tracked_r || ahead_r != '0 || !u_dut.pend_empty) begin
      hidden_r <= '0;
    end else begin
      hidden_r <= hidden_r + 3'd1;
    end
  end

  always_comb begin
    if (i_rst_n && !first_cycle && tracked_r && ahead_r == '0) begin
      a_head_position : assert (u_dut.dec_row_r == row_r && u_dut.dec_col_r == col_r);
      a_head_shows : assert (!u_dut.pend_empty || hidden_r < 3'(SHOW_LIMIT));
      a_wait_only_for_winner :
      assert (decide || u_dut.pend_empty || (check_r && !winner_in));
    end
  end

  // Induction helpers
  function automatic logic [31:0] raster(cnk_row_t row, cnk_col_t col);
    return 32'(row[3:1]) * 32'(width[4:0]) + 32'(col);
  endfunction

  // Where the tracked entry is in the pending queue: in the head queue, in one
  // of the two read stages (the older at the wrapper's decoded register, the
  // newer at the RAM's read register) or in the RAM
  logic [PEND_W-1:0] tracked_entry;
  logic [PEND_W + cnk_secded_pkg::secded_check_width(PEND_W)-1:0] tracked_code;
  logic [CREDIT_W-1:0] head_count;
  logic [CREDIT_W-1:0] in_flight;
  logic [CREDIT_W-1:0] in_ram;

  assign tracked_entry = {check_r, dint_r};
  assign head_count = CREDIT_W'(u_dut.u_pending.u_head.count_r);
  assign in_flight = CREDIT_W'(u_dut.u_pending.reading_r[0]) + CREDIT_W'(u_dut.u_pending.reading_r[1]);
  assign in_ram = ahead_r - head_count - in_flight;

  cnk_secded_enc #(
      .DATA_W(PEND_W)
  ) u_tracked_code (
      .i_data(tracked_entry),
      .o_code(tracked_code)
  );

  always_comb begin
    if (i_rst_n && !first_cycle) begin
      h_winners : assert (u_dut.win_row_r == win_row_r && u_dut.win_col_r == win_col_r);
      h_held :
      assert (32'(held_r) == 32'(u_dut.pend_count) + 32'(u_dut.verdict_count)
                       + 32'(u_dut.deciding_r) + 32'(u_dut.decided_r) && 32'(held_r) <= INBUF_DEPTH);
      h_tracked : assert (!tracked_r || ahead_r < u_dut.pend_count);
      h_pending :
      assert (32'(u_dut.u_pending.count_r) <= INBUF_DEPTH
              && 32'(u_dut.u_pending.count_r) == 32'(u_dut.u_pending.stored_r) + 32'(head_count)
                 + 32'(in_flight)
              && PTR_W'(u_dut.u_pending.read_addr_r + u_dut.u_pending.stored_r[PTR_W-1:0])
                 == u_dut.u_pending.write_addr_r);
      h_head :
      assert (32'(head_count) + 32'(in_flight) <= HEAD_DEPTH
              && HEAD_PTR_W'(u_dut.u_pending.u_head.rd_ptr_r
                             + u_dut.u_pending.u_head.count_r[HEAD_PTR_W-1:0])
                 == u_dut.u_pending.u_head.wr_ptr_r);
      h_reads :
      assert ((!u_dut.u_pending.reading_r[0] || u_dut.u_pending.u_ram.read_r)
              && (!u_dut.u_pending.reading_r[1] || u_dut.u_pending.u_ram.rvalid_r));
      h_decision_rows :
      assert (u_dut.dec_row_r[0] == LANE && u_dut.dec_col_r < width
                                && u_dut.dec_row_r <= cnk_row_t'(8));
      h_push_rows :
      assert (push_row_r[0] == LANE && push_col_r < width && push_row_r <= cnk_row_t'(8)
                            && win_row_r[0] == LANE && win_col_r < width && win_row_r <= cnk_row_t'(8));
      h_push_order :
      assert (raster(
          push_row_r, push_col_r
      ) == raster(
          u_dut.dec_row_r, u_dut.dec_col_r
      ) + 32'(u_dut.pend_count));
      h_tracked_position :
      assert (!tracked_r || (row_r[0] == LANE && col_r < width && row_r < cnk_row_t'(8)));
      // The tracked pixel first in the queue and not showing is in a read
      // stage, or in the RAM with no read ahead of it
      h_hidden :
      assert (!tracked_r || ahead_r != '0 || !u_dut.u_pending.o_empty
              || (u_dut.u_pending.reading_r[1] && hidden_r <= 3'(SHOW_LIMIT - 1))
              || (u_dut.u_pending.reading_r[0] && hidden_r <= 3'(SHOW_LIMIT - 2))
              || hidden_r <= 3'(SHOW_LIMIT - 3));
      if (tracked_r) begin
        h_order :
        assert (raster(u_dut.dec_row_r, u_dut.dec_col_r) + 32'(ahead_r) == raster(row_r, col_r));
        if (ahead_r < head_count) begin
          for (int unsigned slot = 0; slot < HEAD_DEPTH; slot++) begin
            if (HEAD_PTR_W'(u_dut.u_pending.u_head.rd_ptr_r + ahead_r[HEAD_PTR_W-1:0])
                == HEAD_PTR_W'(slot)) begin
              assert (u_dut.u_pending.u_head.entry_r[slot] == tracked_entry);
            end
          end
        end else if (ahead_r == head_count && u_dut.u_pending.reading_r[1]) begin
          h_decoded_entry :
          assert (u_dut.u_pending.u_ram.rdata_r == tracked_entry
                  && !u_dut.u_pending.u_ram.uncorr_r);
        end else if (ahead_r < head_count + in_flight) begin
          h_read_entry : assert (u_dut.u_pending.u_ram.u_ram.rdata_r == tracked_code);
        end else begin
          for (int unsigned slot = 0; slot < INBUF_DEPTH; slot++) begin
            if (PTR_W'(u_dut.u_pending.read_addr_r + in_ram[PTR_W-1:0]) == PTR_W'(slot)) begin
              assert (u_dut.u_pending.u_ram.u_ram.mem_r[slot] == tracked_code);
            end
          end
        end
      end
    end
  end

endmodule
