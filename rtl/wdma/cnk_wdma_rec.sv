// Record burst assembly of one lane in the reverse pass. Records pass a skid
// buffer and go to the slot that holds their 16-record burst, or open a free
// slot, in any order within the burst. A slot whose 16 records are in is
// offered for launch with its scratch address, which a short multiply
// pipeline forms while the slot fills, and is freed after its last W beat.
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

    // Records
    input  logic     i_rec_valid,
    output logic     o_rec_ready,
    input  cnk_rec_t i_rec,

    // Complete bursts
    output logic [  REC_SLOTS-1:0]                  o_pending,
    output logic [  REC_SLOTS-1:0][BEAT_ADDR_W-1:0] o_addr,
    input  logic                                    i_launch,
    input  logic [ REC_SLOT_W-1:0]                  i_launch_slot,
    input  logic                                    i_release,
    input  logic [ REC_SLOT_W-1:0]                  i_release_slot,
    input  logic [ REC_SLOT_W-1:0]                  i_read_slot,
    input  logic [BURST_LEN_W-1:0]                  i_read_beat,
    output logic [ AXI_DATA_W-1:0]                  o_read_data
);

  localparam int unsigned BURST_W = COL_W - BURST_LEN_W;
  localparam logic [MAX_BURST_BEATS-1:0] ALL_IN = '1;

  typedef logic [BURST_W-1:0] burst_t;

  // Input skid
  logic                                                                 skid_in_valid;
  logic                                                                 skid_in_ready;
  logic                                                                 head_valid;
  logic                                                                 head_take;
  logic     [$bits(cnk_rec_t)-1:0]                                      head_bits;
  cnk_rec_t                                                             head;
  burst_t                                                               head_burst;
  logic     [     BURST_LEN_W-1:0]                                      head_beat;

  // Slots
  logic     [       REC_SLOTS-1:0]                                      fill_r;
  logic     [       REC_SLOTS-1:0]                                      owned_r;
  logic     [       REC_SLOTS-1:0]                                      pending_r;
  logic     [       REC_SLOTS-1:0][MAX_BURST_BEATS-1:0]                 mask_r;
  cnk_row_t [       REC_SLOTS-1:0]                                      row_r;
  burst_t   [       REC_SLOTS-1:0]                                      burst_r;
  logic     [       REC_SLOTS-1:0]                                      addr_valid_r;
  logic     [       REC_SLOTS-1:0][    BEAT_ADDR_W-1:0]                 addr_r;
  logic     [       REC_SLOTS-1:0][MAX_BURST_BEATS-1:0][AXI_DATA_W-1:0] data_r;

  // Placement
  logic     [       REC_SLOTS-1:0]                                      match;
  logic     [       REC_SLOTS-1:0]                                      free;
  logic                                                                 room;
  logic                                                                 opens;
  logic     [      REC_SLOT_W-1:0]                                      target;
  logic     [ MAX_BURST_BEATS-1:0]                                      mask_new;
  logic                                                                 completes;

  // Address pipeline
  logic                                                                 open_r;
  logic     [      REC_SLOT_W-1:0]                                      open_slot_r;
  cnk_row_t                                                             open_row_r;
  burst_t                                                               open_burst_r;
  logic                                                                 product_valid_r;
  logic     [      REC_SLOT_W-1:0]                                      product_slot_r;
  burst_t                                                               product_burst_r;
  logic     [     BEAT_ADDR_W-1:0]                                      product_r;

  // Input skid
  assign skid_in_valid = i_rec_valid && i_enable && i_rst_n;
  assign o_rec_ready   = skid_in_ready && i_enable && i_rst_n;

  cnk_skid #(
      .WIDTH($bits(cnk_rec_t))
  ) u_input (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_valid(skid_in_valid),
      .o_ready(skid_in_ready),
      .i_data (i_rec),
      .o_valid(head_valid),
      .i_ready(head_take),
      .o_data (head_bits)
  );

  assign head = cnk_rec_t'(head_bits);
  assign head_burst = head.col[COL_W-1:BURST_LEN_W];
  assign head_beat = head.col[BURST_LEN_W-1:0];

  // Slot of the record, an open burst first, else the lowest free slot
  always_comb begin
    for (int unsigned slot = 0; slot < REC_SLOTS; slot++) begin
      match[slot] = fill_r[slot] && (row_r[slot] == head.row) && (burst_r[slot] == head_burst);
      free[slot]  = !fill_r[slot] && !owned_r[slot];
    end
    target = '0;
    for (int slot = REC_SLOTS - 1; slot >= 0; slot--) begin
      if (free[slot]) begin
        target = REC_SLOT_W'(slot);
      end
    end
    for (int slot = REC_SLOTS - 1; slot >= 0; slot--) begin
      if (match[slot]) begin
        target = REC_SLOT_W'(slot);
      end
    end
    room = (|match) || (|free);
    opens = !(|match);
    mask_new = (opens ? '0 : mask_r[target]) | (MAX_BURST_BEATS'(1) << head_beat);
    completes = mask_new == ALL_IN;
  end

  assign head_take = head_valid && room;

  // Slot state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      fill_r    <= '0;
      owned_r   <= '0;
      pending_r <= '0;
      mask_r    <= '0;
      row_r     <= '0;
      burst_r   <= '0;
    end else begin
      if (head_take) begin
        fill_r[target] <= !completes;
        owned_r[target] <= completes;
        pending_r[target] <= completes;
        mask_r[target] <= completes ? '0 : mask_new;
        if (opens) begin
          row_r[target]   <= head.row;
          burst_r[target] <= head_burst;
        end
      end
      if (i_launch) begin
        pending_r[i_launch_slot] <= 1'b0;
      end
      if (i_release) begin
        owned_r[i_release_slot] <= 1'b0;
      end
    end
  end

  // Record storage
  always_ff @(posedge i_clk) begin
    if (head_take) begin
      data_r[target][head_beat] <= head.data;
    end
  end

  // Scratch address, base + row x stride + 16 beats per burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      open_r          <= 1'b0;
      product_valid_r <= 1'b0;
      addr_valid_r    <= '0;
    end else begin
      open_r          <= head_take && opens;
      product_valid_r <= open_r;
      if (head_take && opens) begin
        addr_valid_r[target] <= 1'b0;
      end
      if (product_valid_r) begin
        addr_valid_r[product_slot_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_take && opens) begin
      open_slot_r  <= target;
      open_row_r   <= head.row;
      open_burst_r <= head_burst;
    end
    if (open_r) begin
      product_slot_r  <= open_slot_r;
      product_burst_r <= open_burst_r;
      product_r       <= BEAT_ADDR_W'(open_row_r) * i_scratch_stride;
    end
    if (product_valid_r) begin
      addr_r[product_slot_r] <= i_scratch_base + product_r + BEAT_ADDR_W'({product_burst_r, BURST_LEN_W'(1'b0)});
    end
  end

  assign o_pending   = pending_r & addr_valid_r;
  assign o_addr      = addr_r;
  assign o_read_data = data_r[i_read_slot][i_read_beat];

  // Assertions
`ifndef SYNTHESIS
  a_record_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   head_take && !opens |-> !mask_r[target][head_beat]);

  a_one_open_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match));

  a_slot_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (fill_r & owned_r) == '0 && (pending_r & ~owned_r) == '0);

  // Sixteen records take at least 16 cycles, so the address of a burst is
  // always known before its last record arrives
  for (genvar slot = 0; slot < REC_SLOTS; slot++) begin : g_slot_check
    a_address_before_complete :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     pending_r[slot] |-> addr_valid_r[slot]);
  end

  a_launch_only_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_launch |-> o_pending[i_launch_slot]);

  a_release_only_launched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_release |-> owned_r[i_release_slot] && !pending_r[i_release_slot]);

  a_record_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || !i_enable)
                   i_rec_valid && !o_rec_ready |=> i_rec_valid && $stable(
      i_rec
  ));
`endif

endmodule
