// Line cache of cnk_rect: four SECDED banks and the beat buffer that fills them.
// The oldest buffered beat is written in any cycle in which the sampler leaves
// its bank alone, and rows count as written in arrival order.
module cnk_rect_cache
  import cnk_pkg::*;
  import cnk_rect_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic [WORD_W-1:0] i_last_word,

    // Source rows from cnk_rdma
    input cnk_beat_t i_beat,

    // Sampler reads
    input  cnk_bank_mask_t                             i_req,
    input  cnk_bank_addr_t                             i_addr,
    output logic           [BANKS-1:0][AXI_DATA_W-1:0] o_rdata,

    // Fill state
    output cnk_bank_mask_t o_fill_bank,
    output logic           o_yield,
    output cnk_rowcnt_t    o_rows_written,

    output cnk_ecc_evt_t o_ecc
);

  cnk_fill_t                          fill_in;
  cnk_fill_t                          fill_head;
  logic                               fill_full;
  logic                               fill_empty;
  logic            [FILL_COUNT_W-1:0] fill_count;
  logic                               fill_write;
  logic            [ BANK_ADDR_W-1:0] fill_addr;
  logic            [  HALF_ROW_W-1:0] fill_half_row;
  cnk_bank_mask_t                     fill_bank;
  logic                               yield_r;
  cnk_rowcnt_t                        rows_written_r;

  cnk_bank_mask_t                     bank_req;
  cnk_bank_mask_t                     bank_we;
  cnk_bank_addr_t                     bank_addr;
  cnk_bank_mask_t                     bank_rvalid;
  cnk_bank_flags_t                    bank_corr;
  cnk_bank_flags_t                    bank_uncorr;

  // Beat buffer
  always_comb begin
    fill_in.slot = i_beat.row[SLOT_W-1:0];
    fill_in.word = i_beat.word;
    fill_in.row_end = i_beat.word == i_last_word;
    fill_in.data = i_beat.data;
  end

  cnk_fifo #(
      .WIDTH($bits(cnk_fill_t)),
      .DEPTH(FILL_DEPTH)
  ) u_fill (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push (i_beat.valid),
      .i_wdata(fill_in),
      .o_full (fill_full),
      .i_pop  (fill_write),
      .o_rdata(fill_head),
      .o_empty(fill_empty),
      .o_count(fill_count)
  );

  // Head beat placement
  assign fill_half_row = fill_head.slot[SLOT_W-1:1];
  assign fill_addr = bank_addr_of(fill_half_row, fill_head.word[WORD_W-1:1]);
  always_comb begin
    fill_bank = '0;
    if (!fill_empty) begin
      fill_bank[bank_of(fill_head.slot[0], fill_head.word[0])] = 1'b1;
    end
  end
  assign fill_write = (fill_bank & ~i_req) != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      yield_r        <= 1'b0;
      rows_written_r <= '0;
    end else begin
      yield_r <= fill_count >= FILL_COUNT_W'(YIELD_LEVEL);
      if (fill_write && fill_head.row_end) begin
        rows_written_r <= rows_written_r + ROWCNT_W'(1'b1);
      end
    end
  end

  assign o_fill_bank = fill_bank;
  assign o_yield = yield_r;
  assign o_rows_written = rows_written_r;

  // Banks, quiet during reset
  assign bank_we = (fill_write && i_rst_n) ? fill_bank : '0;
  assign bank_req = i_rst_n ? (i_req | bank_we) : '0;
  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      bank_addr[bank] = bank_we[bank] ? fill_addr : i_addr[bank];
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    // The event interface carries counts only, so the error address stays here
    /* verilator lint_off UNUSEDSIGNAL */
    logic [BANK_ADDR_W-1:0] err_addr;
    /* verilator lint_on UNUSEDSIGNAL */
    cnk_ecc_ram #(
        .DEPTH    (BANK_DEPTH),
        .DATA_W   (AXI_DATA_W),
        .GRANULE_W(GRANULE_W)
    ) u_bank (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_req     (bank_req[bank]),
        .i_we      (bank_we[bank]),
        .i_addr    (bank_addr[bank]),
        .i_wdata   (fill_head.data),
        .o_rvalid  (bank_rvalid[bank]),
        .o_rdata   (o_rdata[bank]),
        .o_corr    (bank_corr[bank]),
        .o_uncorr  (bank_uncorr[bank]),
        .o_err_addr(err_addr)
    );
  end

  // ECC events of this cycle
  always_comb begin
    o_ecc.corr   = '0;
    o_ecc.uncorr = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned granule = 0; granule < GRANULES; granule++) begin
        o_ecc.corr   = o_ecc.corr + ECC_EVT_W'(bank_corr[bank][granule]);
        o_ecc.uncorr = o_ecc.uncorr + ECC_EVT_W'(bank_uncorr[bank][granule]);
      end
    end
  end

  // Assertions
  if (HALF_ROW_GAP != 0 && HALF_ROW_GAP != (1 << HALF_ROW_GAP_SHIFT)) begin : g_stride_check
    $error("BANK_WORDS %0d is no power of two less another", BANK_WORDS);
  end

`ifndef SYNTHESIS
  a_no_beat_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat.valid |-> !fill_full || fill_write);

  a_fill_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fill_count) <= FILL_DEPTH);

  a_one_owner_per_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bank_we & i_req) == '0);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_event_check
    a_events_with_reads :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (bank_corr[bank] != '0 || bank_uncorr[bank] != '0) |-> bank_rvalid[bank]);
  end
`endif

endmodule
