// Guide signature of a 384-level job. In the coarse pass we gather the guide
// pixels of each row into 8-pixel beats, one gather per row parity because two
// rows can be emitted at once, and sign every beat into the write sum. In the
// fine pass each lane signs the guide beats that cnk_rdma delivers to it into
// its own read sum. Both sums restart at the job start, and the mismatch flag
// compares each read sum with the write sum.
module cnk_safe_guide
  import cnk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_restart,

    input logic      i_write_fire,
    // The row end flag is not needed, each beat ends at its eighth pixel
    /* verilator lint_off UNUSEDSIGNAL */
    input cnk_opix_t i_opix,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                  i_read_enable,
    input cnk_beat_t [LANES-1:0] i_beat,

    output logic o_mismatch,
    output logic o_busy
);

  localparam int unsigned PARITIES = 2;
  localparam int unsigned BEAT_PIX = GUIDE_PER_BEAT;
  localparam int unsigned PIX_INDEX_W = $clog2(BEAT_PIX);
  localparam int unsigned HELD_PIX = BEAT_PIX - 1;
  // Input stage, CRC, square, two halves of the sum, compare
  localparam int unsigned SETTLE_CYCLES = 8;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  typedef logic [GUIDE_W-1:0] guide_pix_t;

  // Beat gather
  guide_pix_t [   PARITIES-1:0][  HELD_PIX-1:0] held_r;
  logic                                         beat_end;
  logic                                         parity;
  logic       [PIX_INDEX_W-1:0]                 pix_index;

  // Registered taps
  logic                                         write_valid_r;
  logic       [ AXI_DATA_W-1:0]                 write_data_r;
  cnk_col_t                                     write_col_r;
  cnk_row_t                                     write_row_r;
  logic       [      LANES-1:0]                 read_valid_r;
  logic       [      LANES-1:0][AXI_DATA_W-1:0] read_data_r;
  logic       [      LANES-1:0][    WORD_W-1:0] read_word_r;
  cnk_row_t   [      LANES-1:0]                 read_row_r;

  // Sums
  logic       [  REC_SUM_W-1:0]                 write_sum;
  logic       [      LANES-1:0][ REC_SUM_W-1:0] read_sum;
  logic                                         mismatch_r;
  logic       [   SETTLE_W-1:0]                 settle_r;

  assign parity = i_opix.row[0];
  assign pix_index = i_opix.col[PIX_INDEX_W-1:0];
  assign beat_end = i_write_fire && (pix_index == PIX_INDEX_W'(BEAT_PIX - 1));

  // Pixel 8n + k of a row sits in bits 16k + 15 : 16k of beat n
  always_ff @(posedge i_clk) begin
    if (i_write_fire && !beat_end) begin
      held_r[parity][pix_index] <= i_opix.data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      write_valid_r <= 1'b0;
      read_valid_r  <= '0;
    end else begin
      write_valid_r <= beat_end;
      for (int lane = 0; lane < LANES; lane++) begin
        read_valid_r[lane] <= i_read_enable && i_beat[lane].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_end) begin
      write_data_r <= {i_opix.data, held_r[parity]};
      write_col_r  <= {i_opix.col[COL_W-1:PIX_INDEX_W], PIX_INDEX_W'(0)};
      write_row_r  <= i_opix.row;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_beat[lane].valid) begin
        read_data_r[lane] <= i_beat[lane].data;
        read_word_r[lane] <= i_beat[lane].word;
        read_row_r[lane]  <= i_beat[lane].row;
      end
    end
  end

  // Write sum
  cnk_beat_sig u_write_sig (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_restart(i_restart),
      .i_flush  (1'b0),
      .i_valid  (write_valid_r),
      .i_data   (write_data_r),
      .i_col    (write_col_r),
      .i_row    (write_row_r),
      .o_sum    (write_sum)
  );

  // Read sums, the x coordinate of beat n is 8n
  for (genvar lane = 0; lane < LANES; lane++) begin : g_read
    cnk_beat_sig u_read_sig (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_restart(i_restart),
        .i_flush  (1'b0),
        .i_valid  (read_valid_r[lane]),
        .i_data   (read_data_r[lane]),
        .i_col    (cnk_col_t'({read_word_r[lane], PIX_INDEX_W'(0)})),
        .i_row    (read_row_r[lane]),
        .o_sum    (read_sum[lane])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      mismatch_r <= 1'b0;
    end else begin
      mismatch_r <= (read_sum[LANE_A] != write_sum) || (read_sum[LANE_B] != write_sum);
    end
  end

  // Cycles until the last beat taken has reached the flag
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      settle_r <= '0;
    end else if (beat_end || (i_read_enable && (i_beat[LANE_A].valid || i_beat[LANE_B].valid))) begin
      settle_r <= SETTLE_W'(SETTLE_CYCLES);
    end else if (settle_r != '0) begin
      settle_r <= settle_r - SETTLE_W'(1);
    end
  end

  assign o_mismatch = mismatch_r;
  assign o_busy = settle_r != '0;

  // Assertions
`ifndef SYNTHESIS
  // Guide rows are whole beats and each row is emitted in column order
  logic [PARITIES-1:0][PIX_INDEX_W-1:0] sva_next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      sva_next_r <= '0;
    end else if (i_write_fire) begin
      sva_next_r[parity] <= pix_index + PIX_INDEX_W'(1);
    end
  end

  a_pixels_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_write_fire && !i_restart |-> pix_index == sva_next_r[parity]);

  a_write_and_read_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_write_fire && i_read_enable));
`endif

endmodule
