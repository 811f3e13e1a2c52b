// Rectified-row buffer of one image. Pixels are packed eight to a word and
// written into ten row slots (row y in slot y mod 10), each slot its own SECDED
// RAM, so a lane reads the same word of its seven census rows in one access.
// Every RAM follows a four-phase schedule with one read phase per lane and two
// write phases, which keeps reads and writes apart on the single port.
module cnk_cost_linebuf
  import cnk_pkg::*;
  import cnk_cost_pkg::*;
#(
    parameter int unsigned READ_PHASE  = 0,
    parameter int unsigned WRITE_PHASE = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input logic i_clear,

    input cnk_col_t                  i_width,
    input cnk_row_t                  i_height,
    input logic     [LB_PHASE_W-1:0] i_phase,

    // Rectified pixels
    input  logic        i_pix_valid,
    output logic        o_pix_ready,
    input  cnk_rpix_t   i_pix,
    input  cnk_rowcnt_t i_row_limit,

    // Lane reads
    output logic          [LANES-1:0] o_read_grant,
    input  cnk_lb_read_t  [LANES-1:0] i_read,
    output logic          [LANES-1:0] o_read_valid,
    output cnk_lb_stack_t [LANES-1:0] o_read_data,

    // Write progress
    output cnk_rowcnt_t  o_written_row,
    output cnk_lb_addr_t o_written_words,

    output logic [ECC_EVT_W-1:0] o_corr,
    output logic [ECC_EVT_W-1:0] o_uncorr
);

  localparam int unsigned READ_DELAY = 2;
  localparam int unsigned EVT_SUM_W = $clog2(LB_SLOTS + 1);

  logic                                           running_r;

  // Word assembly
  cnk_col_t                                       asm_col_r;
  cnk_rowcnt_t                                    asm_row_r;
  cnk_lb_slot_t                                   asm_slot_r;
  logic         [  WORD_PIX-1:0][   LB_PIX_W-1:0] asm_pix_r;
  logic         [  WORD_PIX-1:0][   LB_PIX_W-1:0] asm_pix_nxt;
  logic         [WORD_PIX_W-1:0]                  asm_fill;
  logic                                           pix_fire;
  logic                                           word_done;
  logic                                           row_done;
  logic         [     COL_W-1:0]                  pix_count;

  // Write holding register
  logic                                           hold_valid_r;
  cnk_lb_word_t                                   hold_data_r;
  cnk_lb_addr_t                                   hold_word_r;
  cnk_lb_slot_t                                   hold_slot_r;
  logic                                           write_phase;
  logic                                           write_now;
  cnk_lb_addr_t                                   last_word;

  // Write progress
  cnk_rowcnt_t                                    written_row_r;
  cnk_lb_addr_t                                   written_words_r;

  // Read side
  logic         [     LANES-1:0]                  read_phase;
  logic                                           read_now;
  logic                                           read_lane;
  cnk_lb_read_t                                   read_sel;
  logic         [READ_DELAY-1:0]                  pipe_valid_r;
  logic         [READ_DELAY-1:0]                  pipe_lane_r;
  cnk_lb_slot_t [READ_DELAY-1:0][CENSUS_ROWS-1:0] pipe_slot_r;

  // RAM ports
  logic         [  LB_SLOTS-1:0]                  ram_req;
  logic         [  LB_SLOTS-1:0]                  ram_we;
  logic         [  LB_SLOTS-1:0]                  ram_read;
  cnk_lb_addr_t [  LB_SLOTS-1:0]                  ram_addr;
  logic         [  LB_SLOTS-1:0]                  ram_rvalid;
  cnk_lb_word_t [  LB_SLOTS-1:0]                  ram_rdata;
  logic         [  LB_SLOTS-1:0]                  ram_corr;
  logic         [  LB_SLOTS-1:0]                  ram_uncorr;
  // The cost unit reports event counts only, so the failing address is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  cnk_lb_addr_t [  LB_SLOTS-1:0]                  ram_err_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign last_word   = LB_ADDR_W'((i_width >> WORD_PIX_W) - 1'b1);

  // Schedule
  assign write_phase = (32'(i_phase) == WRITE_PHASE) || (32'(i_phase) == WRITE_PHASE + 1);
  assign write_now   = hold_valid_r & write_phase;
  for (genvar lane = 0; lane < LANES; lane++) begin : g_grant
    assign read_phase[lane] = 32'(i_phase) == READ_PHASE + lane;
  end
  assign o_read_grant = running_r ? read_phase : '0;
  assign read_lane = read_phase[LANE_B];
  assign read_sel = i_read[read_lane];
  assign read_now = running_r & (|read_phase) & read_sel.req;

  // Input acceptance. With two write phases in every four the holding register
  // is always empty again before the next word can complete, so the last term
  // never stalls today. It stays so that a change of the schedule cannot lose
  // a word.
  assign asm_fill = asm_col_r[WORD_PIX_W-1:0];
  assign o_pix_ready = running_r
      && (asm_row_r < ROWCNT_W'(i_height))
      && (asm_row_r < i_row_limit)
      && ((32'(asm_fill) + 2 < WORD_PIX) || !hold_valid_r || write_now);
  assign pix_fire = i_pix_valid & o_pix_ready;
  assign pix_count = i_pix.two ? COL_W'(2) : COL_W'(1);
  assign word_done = pix_fire && (32'(asm_fill) + 32'(pix_count) == WORD_PIX);
  assign row_done = pix_fire && (asm_col_r + pix_count == i_width);

  // Flagged pixels are stored as 0 whatever value arrives with them
  always_comb begin
    asm_pix_nxt = asm_pix_r;
    asm_pix_nxt[asm_fill] = {i_pix.flag0, i_pix.pix0 & {PIX_W{~i_pix.flag0}}};
    if (i_pix.two) begin
      asm_pix_nxt[asm_fill+1'b1] = {i_pix.flag1, i_pix.pix1 & {PIX_W{~i_pix.flag1}}};
    end
  end

  // Assembly and write control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r       <= 1'b0;
      asm_col_r       <= '0;
      asm_row_r       <= '0;
      asm_slot_r      <= '0;
      hold_valid_r    <= 1'b0;
      written_row_r   <= '0;
      written_words_r <= '0;
    end else if (i_clear) begin
      running_r    <= 1'b0;
      hold_valid_r <= 1'b0;
    end else if (i_start) begin
      running_r       <= 1'b1;
      asm_col_r       <= '0;
      asm_row_r       <= '0;
      asm_slot_r      <= '0;
      hold_valid_r    <= 1'b0;
      written_row_r   <= '0;
      written_words_r <= '0;
    end else begin
      if (pix_fire) begin
        if (row_done) begin
          asm_col_r  <= '0;
          asm_row_r  <= asm_row_r + 1'b1;
          asm_slot_r <= slot_offset(asm_slot_r, 1);
        end else begin
          asm_col_r <= asm_col_r + pix_count;
        end
      end

      if (word_done) begin
        hold_valid_r <= 1'b1;
      end else if (write_now) begin
        hold_valid_r <= 1'b0;
      end

      if (write_now) begin
        if (hold_word_r == last_word) begin
          written_row_r   <= written_row_r + 1'b1;
          written_words_r <= '0;
        end else begin
          written_words_r <= written_words_r + 1'b1;
        end
      end
    end
  end

  // Assembly data
  always_ff @(posedge i_clk) begin
    if (pix_fire) begin
      asm_pix_r <= asm_pix_nxt;
    end
    if (word_done) begin
      hold_data_r <= asm_pix_nxt;
      hold_word_r <= LB_ADDR_W'(asm_col_r >> WORD_PIX_W);
      hold_slot_r <= asm_slot_r;
    end
  end

  // RAM requests
  always_comb begin
    for (int unsigned slot = 0; slot < LB_SLOTS; slot++) begin
      ram_we[slot]   = write_now && (32'(hold_slot_r) == slot);
      ram_read[slot] = 1'b0;
      for (int unsigned row = 0; row < CENSUS_ROWS; row++) begin
        if (read_now && (32'(read_sel.slot[row]) == slot)) begin
          ram_read[slot] = 1'b1;
        end
      end
      ram_req[slot]  = ram_we[slot] | ram_read[slot];
      ram_addr[slot] = ram_we[slot] ? hold_word_r : read_sel.word;
    end
  end

  for (genvar slot = 0; slot < LB_SLOTS; slot++) begin : g_slot
    cnk_ecc_ram #(
        .DEPTH (LB_DEPTH),
        .DATA_W(LB_DATA_W)
    ) u_ram (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_req     (ram_req[slot]),
        .i_we      (ram_we[slot]),
        .i_addr    (ram_addr[slot]),
        .i_wdata   (hold_data_r),
        .o_rvalid  (ram_rvalid[slot]),
        .o_rdata   (ram_rdata[slot]),
        .o_corr    (ram_corr[slot]),
        .o_uncorr  (ram_uncorr[slot]),
        .o_err_addr(ram_err_addr[slot])
    );

`ifndef SYNTHESIS
    a_read_returns :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                     ram_read[slot] |-> ##2 ram_rvalid[slot]);
`endif
  end

  // Read return
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= '0;
    end else if (i_clear) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[READ_DELAY-2:0], read_now};
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_lane_r <= {pipe_lane_r[READ_DELAY-2:0], read_lane};
    pipe_slot_r <= {pipe_slot_r[READ_DELAY-2:0], read_sel.slot};
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      o_read_valid[lane] = pipe_valid_r[READ_DELAY-1] && (pipe_lane_r[READ_DELAY-1] == lane[0]);
      for (int unsigned row = 0; row < CENSUS_ROWS; row++) begin
        o_read_data[lane][row] = ram_rdata[pipe_slot_r[READ_DELAY-1][row]];
      end
    end
  end

  // ECC events
  always_comb begin
    logic [EVT_SUM_W-1:0] corr_sum;
    logic [EVT_SUM_W-1:0] uncorr_sum;
    corr_sum   = '0;
    uncorr_sum = '0;
    for (int unsigned slot = 0; slot < LB_SLOTS; slot++) begin
      corr_sum   = corr_sum + EVT_SUM_W'(ram_corr[slot]);
      uncorr_sum = uncorr_sum + EVT_SUM_W'(ram_uncorr[slot]);
    end
    o_corr   = ECC_EVT_W'(corr_sum);
    o_uncorr = ECC_EVT_W'(uncorr_sum);
  end

  assign o_written_row   = written_row_r;
  assign o_written_words = written_words_r;

  // Assertions
`ifndef SYNTHESIS
  // The block SDC gives the path from i_height to the pixel ready two cycles
  cnk_held_job_check #(
      .HELD_W($bits(i_height))
  ) u_held_job_check (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (i_start),
      .i_clear (i_clear),
      .i_held  (i_height),
      .i_active(o_pix_ready)
  );

  a_pix_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_pix_valid && !o_pix_ready |=> i_pix_valid && $stable(
      i_pix
  ));

  a_pair_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pix_fire && i_pix.two |-> !asm_fill[0]);

  a_hold_not_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_done |-> !hold_valid_r || write_now);

  a_words_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   write_now |-> hold_word_r == written_words_r);

  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pix_fire |-> asm_row_r < i_row_limit);

  a_read_granted_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_read[LANE_A].req |-> o_read_grant[LANE_A]);

  a_read_granted_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_read[LANE_B].req |-> o_read_grant[LANE_B]);

  a_port_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write_now && read_now));

  a_ecc_count_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      ram_corr
  ) < 8 && $countones(
      ram_uncorr
  ) < 8);
`endif

endmodule
