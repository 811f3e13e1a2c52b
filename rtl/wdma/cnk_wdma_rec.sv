// Record burst offer of one lane in the reverse pass. The complete burst
// stays in the record RAM of cnk_rev, and only its row and first column come
// here. A short multiply pipeline turns them into the scratch address, and the
// burst is pending for launch until cnk_wdma takes it.
module cnk_wdma_rec
  import cnk_pkg::*;
  import cnk_wdma_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_clear,
    input logic                   i_enable,
    input logic [BEAT_ADDR_W-1:0] i_scratch_base,
    input logic [BEAT_ADDR_W-1:0] i_scratch_stride,

    // Offered burst
    input logic     i_burst_valid,
    input cnk_row_t i_burst_row,
    input cnk_col_t i_burst_col,

    // Launch
    output logic                   o_pending,
    output logic [BEAT_ADDR_W-1:0] o_addr,
    input  logic                   i_launch
);

  localparam int unsigned BURST_W = COL_W - BURST_LEN_W;

  typedef logic [BURST_W-1:0] burst_t;

  logic                       capture;
  logic                       held_r;
  logic                       product_valid_r;
  logic                       addr_valid_r;
  cnk_row_t                   row_r;
  burst_t                     burst_r;
  logic     [BEAT_ADDR_W-1:0] product_r;
  logic     [BEAT_ADDR_W-1:0] addr_r;

  // Offer capture
  assign capture = i_enable && i_burst_valid && !held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_launch) begin
      held_r          <= 1'b0;
      product_valid_r <= 1'b0;
      addr_valid_r    <= 1'b0;
    end else begin
      held_r          <= held_r || capture;
      product_valid_r <= held_r;
      addr_valid_r    <= product_valid_r;
    end
  end

  // Scratch address, base + row x stride + 16 beats per burst
  always_ff @(posedge i_clk) begin
    if (capture) begin
      row_r   <= i_burst_row;
      burst_r <= i_burst_col[COL_W-1:BURST_LEN_W];
    end
    if (held_r && !product_valid_r) begin
      product_r <= BEAT_ADDR_W'(row_r) * i_scratch_stride;
    end
    if (product_valid_r && !addr_valid_r) begin
      addr_r <= i_scratch_base + product_r + BEAT_ADDR_W'({burst_r, BURST_LEN_W'(1'b0)});
    end
  end

  assign o_pending = addr_valid_r;
  assign o_addr    = addr_r;

  // Assertions
`ifndef SYNTHESIS
  a_offer_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_burst_valid |-> i_enable);

  a_offer_on_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_burst_valid |-> i_burst_col[BURST_LEN_W-1:0] == '0);

  a_offer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_burst_valid && !i_launch |=> i_burst_valid && $stable(
      i_burst_row
  ) && $stable(
      i_burst_col
  ));

  a_offer_captured :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   held_r |-> i_burst_valid && i_burst_row == row_r &&
                   i_burst_col[COL_W-1:BURST_LEN_W] == burst_r);

  a_pipeline_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (!addr_valid_r || product_valid_r) && (!product_valid_r || held_r));

  a_launch_only_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_launch |-> o_pending && i_burst_valid);
`endif

endmodule
