// Record signature: the CRC-32 of each record with its coordinates, added
// into a 64-bit sum. The sum is split into two 32-bit halves, and the carry
// of the low half reaches the high half one cycle later, to keep a 64-bit add
// out of one cycle.
module cnk_rev_sig
  import cnk_pkg::*;
  import cnk_rev_pkg::*;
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

  localparam int unsigned HALF_W = REC_SUM_W / 2;
  localparam int unsigned COUNT_W = $clog2(CRC_BYTES + 1);
  localparam logic [CRC_W-1:0] CRC_INIT = '1;

  logic [8*CRC_BYTES-1:0] message;
  logic [      CRC_W-1:0] crc;
  logic                   crc_valid_r;
  logic [      CRC_W-1:0] crc_r;
  logic [     HALF_W-1:0] low_r;
  logic                   carry_r;
  logic [     HALF_W-1:0] high_r;

  // Record bytes, then x and y as 16-bit little-endian numbers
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
      crc_valid_r <= 1'b0;
    end else begin
      crc_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      crc_r <= ~crc;
    end
  end

  // Split sum
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      low_r   <= '0;
      carry_r <= 1'b0;
      high_r  <= '0;
    end else begin
      if (crc_valid_r) begin
        {carry_r, low_r} <= {1'b0, low_r} + {1'b0, crc_r};
      end else begin
        carry_r <= 1'b0;
      end
      high_r <= high_r + HALF_W'(carry_r);
    end
  end

  assign o_sum = {high_r, low_r};

endmodule
