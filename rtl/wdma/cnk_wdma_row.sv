// Burst assembler for one map row in flight. Pixels are packed straight into
// one of two 16-beat halves, and a half is handed over as a burst when it
// reaches a 256-byte boundary or the end of the row. The row address is
// computed by a short multiply pipeline while the first beat fills.
module cnk_wdma_row
  import cnk_pkg::*;
  import cnk_wdma_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_clear,
    input  logic      [BEAT_ADDR_W-1:0] i_map_base,
    input  logic      [BEAT_ADDR_W-1:0] i_map_stride,
    input  logic                        i_push,
    input  cnk_opix_t                   i_pix,
    output logic                        o_busy,
    output cnk_row_t                    o_row,
    output logic                        o_ready,
    output logic                        o_burst_valid,
    output logic                        o_burst_half,
    output logic      [BURST_LEN_W-1:0] o_burst_len,
    output logic      [BEAT_ADDR_W-1:0] o_burst_addr,
    input  logic                        i_release,
    input  logic                        i_release_half,
    input  logic                        i_read_half,
    input  logic      [BURST_LEN_W-1:0] i_read_beat,
    output logic      [ AXI_DATA_W-1:0] o_read_data
);

  localparam int unsigned HALF_BEATS = MAX_BURST_BEATS;

  // Row and address pipeline
  logic busy_r;
  cnk_row_t row_r;
  logic product_pending_r;
  logic address_pending_r;
  logic address_valid_r;
  logic [BEAT_ADDR_W-1:0] product_r;

  // Current burst
  logic [BEAT_ADDR_W-1:0] burst_addr_r;
  logic [BLOCK_SLOT_W-1:0] block_slot_r;
  logic [BURST_LEN_W-1:0] beat_index_r;
  logic half_r;
  logic [HALVES-1:0] full_r;
  cnk_col_t next_col_r;

  // Handover register
  logic burst_valid_r;
  logic burst_half_r;
  logic [BURST_LEN_W-1:0] burst_len_r;
  logic [BEAT_ADDR_W-1:0] burst_out_addr_r;

  // Storage
  logic [HALVES-1:0][HALF_BEATS-1:0][PIXELS_PER_BEAT-1:0][OPIX_W-1:0] buffer_r;

  logic first_pixel;
  logic [LANE_W-1:0] lane;
  logic beat_done;
  logic burst_done;

  assign first_pixel = i_push && !busy_r;
  assign lane = i_pix.col[LANE_W-1:0];
  assign beat_done = i_push && (lane == LANE_W'(PIXELS_PER_BEAT - 1));
  assign burst_done = beat_done && (i_pix.last || (block_slot_r == '1));

  // Row ownership and address pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      busy_r            <= 1'b0;
      row_r             <= '0;
      product_pending_r <= 1'b0;
      address_pending_r <= 1'b0;
      address_valid_r   <= 1'b0;
    end else begin
      if (first_pixel) begin
        row_r <= i_pix.row;
      end
      if (i_push) begin
        busy_r <= !i_pix.last;
      end
      product_pending_r <= first_pixel;
      address_pending_r <= product_pending_r;
      if (address_pending_r) begin
        address_valid_r <= 1'b1;
      end else if (i_push && i_pix.last) begin
        address_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (product_pending_r) begin
      product_r <= BEAT_ADDR_W'(row_r) * i_map_stride;
    end
  end

  // Burst boundaries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      burst_addr_r <= '0;
      block_slot_r <= '0;
      beat_index_r <= '0;
      half_r       <= 1'b0;
      next_col_r   <= '0;
    end else begin
      if (address_pending_r) begin
        burst_addr_r <= i_map_base + product_r;
        block_slot_r <= BLOCK_SLOT_W'(i_map_base + product_r);
      end else if (burst_done) begin
        burst_addr_r <= {
          burst_addr_r[BEAT_ADDR_W-1:BLOCK_SLOT_W] + (BEAT_ADDR_W - BLOCK_SLOT_W)'(1'b1),
          BLOCK_SLOT_W'(1'b0)
        };
        block_slot_r <= '0;
      end else if (beat_done) begin
        block_slot_r <= block_slot_r + BLOCK_SLOT_W'(1'b1);
      end
      if (burst_done) begin
        beat_index_r <= '0;
        half_r       <= !half_r;
      end else if (beat_done) begin
        beat_index_r <= beat_index_r + BURST_LEN_W'(1'b1);
      end
      if (i_push) begin
        next_col_r <= i_pix.last ? '0 : i_pix.col + cnk_col_t'(1'b1);
      end
    end
  end

  // Half ownership
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      full_r <= '0;
    end else begin
      for (int unsigned half = 0; half < HALVES; half++) begin
        if (burst_done && (half_r == half[0])) begin
          full_r[half] <= 1'b1;
        end else if (i_release && (i_release_half == half[0])) begin
          full_r[half] <= 1'b0;
        end
      end
    end
  end

  // Handover
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      burst_valid_r    <= 1'b0;
      burst_half_r     <= 1'b0;
      burst_len_r      <= '0;
      burst_out_addr_r <= '0;
    end else begin
      burst_valid_r <= burst_done;
      if (burst_done) begin
        burst_half_r     <= half_r;
        burst_len_r      <= beat_index_r;
        burst_out_addr_r <= burst_addr_r;
      end
    end
  end

  // Pixel packing
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      buffer_r[half_r][beat_index_r][lane] <= i_pix.data;
    end
  end

  assign o_busy = busy_r;
  assign o_row = row_r;
  assign o_ready = !full_r[half_r];
  assign o_burst_valid = burst_valid_r;
  assign o_burst_half = burst_half_r;
  assign o_burst_len = burst_len_r;
  assign o_burst_addr = burst_out_addr_r;
  assign o_read_data = AXI_DATA_W'(buffer_r[i_read_half][i_read_beat]);

  // Assertions
`ifndef SYNTHESIS
  a_push_needs_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_ready);

  a_columns_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_push |-> i_pix.col == next_col_r && (busy_r || i_pix.col == '0));

  a_same_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push && busy_r |-> i_pix.row == row_r);

  a_row_ends_on_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_push && i_pix.last |-> lane == LANE_W'(PIXELS_PER_BEAT - 1));

  // A beat takes eight pixels at one per cycle, so the three-cycle address
  // pipeline always ends before the first beat of a row is complete.
  a_address_before_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_done |-> address_valid_r);

  a_release_only_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> full_r[i_release_half]);
`endif

endmodule
