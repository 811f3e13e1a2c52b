// Signature of coordinate-tagged beats: the CRC-32 of each beat with its x and
// y, squared and added into a 64-bit sum. The square takes two stages (three
// 16x16 products, then their shifted sum), and the running sum is split into
// two 32-bit halves whose carry reaches the high half one cycle later, to keep
// a 64-bit add out of one cycle.
module cnk_beat_sig
  import cnk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_restart,
    input logic i_flush,

    input logic                 i_valid,
    input logic     [REC_W-1:0] i_data,
    input cnk_col_t             i_col,
    input cnk_row_t             i_row,

    output logic [REC_SUM_W-1:0] o_sum
);

  localparam int unsigned CRC_W = 32;
  localparam int unsigned COORD_BYTES_W = 16;
  localparam int unsigned CRC_BYTES = (REC_W + 2 * COORD_BYTES_W) / 8;
  localparam int unsigned HALF_W = REC_SUM_W / 2;
  localparam int unsigned PART_W = CRC_W / 2;
  localparam int unsigned CROSS_SHIFT = PART_W + 1;
  localparam int unsigned COUNT_W = $clog2(CRC_BYTES + 1);
  localparam logic [CRC_W-1:0] CRC_INIT = '1;

  logic [8*CRC_BYTES-1:0] message;
  logic [      CRC_W-1:0] crc;
  logic                   crc_valid_r;
  logic [      CRC_W-1:0] crc_r;
  logic                   part_valid_r;
  logic [     HALF_W-1:0] low_part_r;
  logic [     HALF_W-1:0] cross_part_r;
  logic [     HALF_W-1:0] high_part_r;
  logic                   term_valid_r;
  logic [     HALF_W-1:0] term_low_r;
  logic [     HALF_W-1:0] term_high_r;
  logic                   term_carry_r;
  logic [     HALF_W-1:0] term_high_d_r;
  logic                   term_carry_d_r;
  logic [       HALF_W:0] term_low;
  logic [     HALF_W-1:0] low_r;
  logic                   carry_r;
  logic [     HALF_W-1:0] high_r;

  // Beat bytes, then x and y as 16-bit little-endian numbers
  assign message = {COORD_BYTES_W'(i_row), COORD_BYTES_W'(i_col), i_data};

  cnk_crc32_step #(
      .MAX_BYTES(CRC_BYTES)
  ) u_crc (
      .i_crc  (CRC_INIT),
      .i_data (message),
      .i_count(COUNT_W'(CRC_BYTES)),
      .o_crc  (crc)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart || i_flush) begin
      crc_valid_r  <= 1'b0;
      part_valid_r <= 1'b0;
      term_valid_r <= 1'b0;
    end else begin
      crc_valid_r  <= i_valid;
      part_valid_r <= crc_valid_r;
      term_valid_r <= part_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      crc_r <= ~crc;
    end
  end

  // Square, partial products
  always_ff @(posedge i_clk) begin
    low_part_r   <= HALF_W'(crc_r[PART_W-1:0]) * HALF_W'(crc_r[PART_W-1:0]);
    cross_part_r <= HALF_W'(crc_r[CRC_W-1:PART_W]) * HALF_W'(crc_r[PART_W-1:0]);
    high_part_r  <= HALF_W'(crc_r[CRC_W-1:PART_W]) * HALF_W'(crc_r[CRC_W-1:PART_W]);
  end

  // Square, halves of the 64-bit term. The high half cannot overflow because
  // the whole square is below 2^64.
  assign term_low = {1'b0, low_part_r} + {1'b0, cross_part_r[HALF_W-CROSS_SHIFT-1:0], CROSS_SHIFT'(0)};

  always_ff @(posedge i_clk) begin
    term_low_r   <= term_low[HALF_W-1:0];
    term_carry_r <= term_low[HALF_W];
    term_high_r  <= high_part_r + HALF_W'(cross_part_r[HALF_W-1:HALF_W-CROSS_SHIFT]);
  end

  // Split sum
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      low_r          <= '0;
      carry_r        <= 1'b0;
      high_r         <= '0;
      term_high_d_r  <= '0;
      term_carry_d_r <= 1'b0;
    end else begin
      if (term_valid_r) begin
        {carry_r, low_r} <= {1'b0, low_r} + {1'b0, term_low_r};
        term_high_d_r    <= term_high_r;
        term_carry_d_r   <= term_carry_r;
      end else begin
        carry_r        <= 1'b0;
        term_high_d_r  <= '0;
        term_carry_d_r <= 1'b0;
      end
      high_r <= high_r + term_high_d_r + HALF_W'(term_carry_d_r) + HALF_W'(carry_r);
    end
  end

  assign o_sum = {high_r, low_r};

endmodule
