// Row bank ownership in cnk_post
module cnk_post_sva
  import cnk_pkg::*;
  import cnk_post_pkg::*;
(
    input logic                                                i_clk,
    input logic                                                i_rst_n,
    input logic                                                i_clear,
    input logic                                                i_start,
    input cnk_row_t                                            height,
    input logic                                                window_en,
    input logic           [BANK_COUNT_W-1:0]                   words,
    input logic           [       BANKS-1:0]                   bank_busy,
    input cnk_row_t       [       BANKS-1:0]                   bank_row,
    input logic           [       BANKS-1:0][BANK_COUNT_W-1:0] bank_written,
    input logic           [       BANKS-1:0]                   bank_claim,
    input logic           [       BANKS-1:0]                   bank_write,
    input logic           [       BANKS-1:0]                   bank_release,
    input cnk_post_addr_t [       LANES-1:0]                   fill_write_addr,
    input logic           [       LANES-1:0]                   fill_grant,
    input logic           [       LANES-1:0]                   emit_grant,
    input logic           [       LANES-1:0][  BANK_SEL_W-1:0] emit_read_bank,
    input cnk_post_addr_t [       LANES-1:0]                   emit_read_addr,
    input cnk_row_t       [       LANES-1:0]                   fetch_row
);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    localparam int unsigned OWNER = bank % LANES;
    localparam int unsigned OTHER = 1 - OWNER;

    a_claim_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || i_start)
                     bank_claim[bank] |-> !bank_busy[bank]);

    a_write_owned_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || i_start)
                     bank_write[bank] |-> bank_busy[bank] && bank_written[bank] < words
                     && BANK_COUNT_W'(fill_write_addr[OWNER]) == bank_written[bank]);

    a_release_unread :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || i_start)
                     bank_release[bank] |-> fetch_row[OWNER] > bank_row[bank]
                     && (!window_en || bank_row[bank] + cnk_row_t'(1) >= height
                     || fetch_row[OTHER] > bank_row[bank] + cnk_row_t'(1)));

    for (genvar lane = 0; lane < LANES; lane++) begin : g_reader
      a_read_written :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || i_start)
                       emit_grant[lane] && emit_read_bank[lane] == BANK_SEL_W'(bank)
                       |-> bank_busy[bank]
                       && BANK_COUNT_W'(emit_read_addr[lane]) < bank_written[bank]);
    end
  end

  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(fill_grant[0]) + 32'(fill_grant[1]) + 32'(emit_grant[0])
                   + 32'(emit_grant[1]) <= 1);

endmodule

bind cnk_post cnk_post_sva u_post_sva (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_clear        (i_clear),
    .i_start        (i_start),
    .height         (i_desc.height),
    .window_en      (window_en),
    .words          (words),
    .bank_busy      (bank_busy),
    .bank_row       (bank_row),
    .bank_written   (bank_written),
    .bank_claim     (bank_claim),
    .bank_write     (bank_write),
    .bank_release   (bank_release),
    .fill_write_addr(fill_write_addr),
    .fill_grant     (fill_grant),
    .emit_grant     (emit_grant),
    .emit_read_bank (emit_read_bank),
    .emit_read_addr (emit_read_addr),
    .fetch_row      (fetch_row)
);
