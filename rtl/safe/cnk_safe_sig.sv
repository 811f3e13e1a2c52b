// CRC-32 signatures of both rectified images and of the output map. The map
// signature is a CRC of each row's bytes, folded into a CRC over the row values
// in row order. Two rows can be emitted at once and the later one may finish
// first, so we keep a running CRC and one finished value per row parity and
// fold a finished row only when every row before it has been folded.
module cnk_safe_sig
  import cnk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_restart,

    input logic      i_left_fire,
    input cnk_rpix_t i_left_pix,
    input logic      i_right_fire,
    input cnk_rpix_t i_right_pix,
    input logic      i_opix_fire,
    input cnk_opix_t i_opix,

    output logic [31:0] o_crc_left,
    output logic [31:0] o_crc_right,
    output logic [31:0] o_crc_map
);

  localparam int unsigned CRC_W = 32;
  localparam logic [CRC_W-1:0] CRC_INIT = '1;
  localparam int unsigned PARITIES = 2;
  localparam int unsigned PIX_COUNT_W = 2;
  localparam int unsigned OPIX_BYTES = 2;
  localparam int unsigned ROW_VALUE_BYTES = 4;

  logic [CRC_W-1:0] left_r;
  logic [CRC_W-1:0] right_r;
  logic [CRC_W-1:0] left_step;
  logic [CRC_W-1:0] right_step;

  // Map rows
  logic [PARITIES-1:0][CRC_W-1:0] row_crc_r;
  logic [PARITIES-1:0][CRC_W-1:0] finished_r;
  logic [PARITIES-1:0] finished_valid_r;
  logic fold_parity_r;
  logic [CRC_W-1:0] map_r;
  logic [CRC_W-1:0] map_step;
  logic [CRC_W-1:0] row_step;
  logic opix_parity;
  logic fold;

  // Rectified pixels, pix0 first
  cnk_crc32_step #(
      .MAX_BYTES(2)
  ) u_left_step (
      .i_crc  (left_r),
      .i_data ({i_left_pix.pix1, i_left_pix.pix0}),
      .i_count(i_left_pix.two ? PIX_COUNT_W'(2) : PIX_COUNT_W'(1)),
      .o_crc  (left_step)
  );

  cnk_crc32_step #(
      .MAX_BYTES(2)
  ) u_right_step (
      .i_crc  (right_r),
      .i_data ({i_right_pix.pix1, i_right_pix.pix0}),
      .i_count(i_right_pix.two ? PIX_COUNT_W'(2) : PIX_COUNT_W'(1)),
      .o_crc  (right_step)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      left_r  <= CRC_INIT;
      right_r <= CRC_INIT;
    end else begin
      if (i_left_fire) begin
        left_r <= left_step;
      end
      if (i_right_fire) begin
        right_r <= right_step;
      end
    end
  end

  // Output pixel into its row's running CRC, low byte first
  assign opix_parity = i_opix.row[0];

  cnk_crc32_step #(
      .MAX_BYTES(OPIX_BYTES)
  ) u_row_step (
      .i_crc  (row_crc_r[opix_parity]),
      .i_data (i_opix.data),
      .i_count(PIX_COUNT_W'(OPIX_BYTES)),
      .o_crc  (row_step)
  );

  // Fold of the next finished row in row order
  assign fold = finished_valid_r[fold_parity_r];

  cnk_crc32_step #(
      .MAX_BYTES(ROW_VALUE_BYTES)
  ) u_map_step (
      .i_crc  (map_r),
      .i_data (finished_r[fold_parity_r]),
      .i_count(3'(ROW_VALUE_BYTES)),
      .o_crc  (map_step)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      row_crc_r <= {PARITIES{CRC_INIT}};
      finished_valid_r <= '0;
      fold_parity_r <= 1'b0;
      map_r <= CRC_INIT;
    end else begin
      if (fold) begin
        map_r <= map_step;
        finished_valid_r[fold_parity_r] <= 1'b0;
        fold_parity_r <= ~fold_parity_r;
      end
      if (i_opix_fire) begin
        if (i_opix.last) begin
          row_crc_r[opix_parity] <= CRC_INIT;
          finished_valid_r[opix_parity] <= 1'b1;
        end else begin
          row_crc_r[opix_parity] <= row_step;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_opix_fire && i_opix.last) begin
      finished_r[opix_parity] <= ~row_step;
    end
  end

  assign o_crc_left  = ~left_r;
  assign o_crc_right = ~right_r;
  assign o_crc_map   = ~map_r;

  // Not used by the signatures
  logic unused_taps;
  assign unused_taps = ^{
    i_left_pix.flag0,
    i_left_pix.flag1,
    i_right_pix.flag0,
    i_right_pix.flag1,
    i_opix.row[ROW_W-1:1],
    i_opix.col
  };

  // Assertions
`ifndef SYNTHESIS
  // A row may finish only after the previous row of its parity was folded
  a_finished_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
                   i_opix_fire && i_opix.last |->
                   !finished_valid_r[opix_parity] || (fold && fold_parity_r == opix_parity));
`endif

endmodule
