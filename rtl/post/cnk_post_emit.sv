// Row emitter of one lane. It reads the lane's rows in order from their banks,
// a word as soon as the row has written it, keeps up to four words in a small
// queue and hands them out one pixel at a time. The bank is released with the
// read of the row's last word, so a stalled output holds the bank and the input
// buffer fills up behind it.
module cnk_post_emit
  import cnk_pkg::*;
  import cnk_post_pkg::*;
#(
    parameter logic LANE = 1'b0
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_start,
    input logic     i_clear,
    input cnk_col_t i_width,
    input cnk_row_t i_height,

    input logic     [BANKS-1:0]                   i_bank_busy,
    input cnk_row_t [BANKS-1:0]                   i_bank_row,
    input logic     [BANKS-1:0][BANK_COUNT_W-1:0] i_bank_written,
    input logic     [BANKS-1:0]                   i_read_grant,

    output logic                            o_read,
    output logic           [BANK_SEL_W-1:0] o_read_bank,
    output cnk_post_addr_t                  o_read_addr,
    output logic                            o_release,

    input logic           i_rvalid,
    input cnk_post_word_t i_rdata,

    output logic      o_valid,
    input  logic      i_ready,
    output cnk_opix_t o_opix
);

  localparam int unsigned PENDING_W = $clog2(READ_LATENCY + 1);

  logic                              running_r;
  cnk_row_t                          read_row_r;
  cnk_post_addr_t                    read_word_r;
  logic           [   PENDING_W-1:0] pending_r;
  cnk_row_t                          out_row_r;
  cnk_col_t                          out_col_r;

  logic           [  BANK_SEL_W-1:0] read_bank;
  logic           [BANK_COUNT_W-1:0] words;
  logic           [BANK_COUNT_W-1:0] row_limit;
  logic                              read_active;
  logic                              room;
  logic                              want;
  logic                              last_word;
  cnk_post_word_t                    head;
  cnk_post_bits_t                    head_bits;
  logic                              empty;
  // The queue cannot overflow because reads reserve their place
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [EMIT_COUNT_W-1:0] count;
  logic                              accept;
  logic                              fire;
  logic                              pop;
  logic                              out_last;

  // Read limit of the row being read
  // The limit is the row's own written words. The emitter sees every bank so
  // that a row can also be held back until its neighbour rows are written.
  assign read_bank = read_row_r[BANK_SEL_W-1:0];
  assign words = BANK_COUNT_W'(i_width[COL_W-1:SLOT_W]);
  assign row_limit = (i_bank_busy[read_bank] && (i_bank_row[read_bank] == read_row_r))
      ? i_bank_written[read_bank] : '0;

  // Word reads
  assign read_active = running_r && (read_row_r < i_height);
  assign room = (32'(count) + 32'(pending_r)) < EMIT_DEPTH;
  assign want = read_active && room && (BANK_COUNT_W'(read_word_r) < row_limit);
  assign last_word = BANK_COUNT_W'(read_word_r) == words - BANK_COUNT_W'(1'b1);
  assign o_read = want && i_read_grant[read_bank];
  assign o_read_bank = read_bank;
  assign o_read_addr = read_word_r;
  assign o_release = o_read && last_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      running_r   <= 1'b0;
      read_row_r  <= cnk_row_t'(LANE);
      read_word_r <= '0;
      pending_r   <= '0;
    end else if (i_start) begin
      running_r   <= 1'b1;
      read_row_r  <= cnk_row_t'(LANE);
      read_word_r <= '0;
      pending_r   <= '0;
    end else begin
      if (o_read) begin
        if (last_word) begin
          read_row_r  <= read_row_r + cnk_row_t'(LANES);
          read_word_r <= '0;
        end else begin
          read_word_r <= read_word_r + BANK_ADDR_W'(1'b1);
        end
      end
      pending_r <= pending_r + PENDING_W'(o_read) - PENDING_W'(accept);
    end
  end

  // Word queue
  // Returns are taken only against a read of this job, because a read issued
  // just before a clear still comes back two cycles later.
  assign accept = i_rvalid && (pending_r != '0);

  cnk_fifo #(
      .WIDTH(BANK_DATA_W),
      .DEPTH(EMIT_DEPTH)
  ) u_words (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear || i_start),
      .i_push (accept),
      .i_wdata(cnk_post_bits_t'(i_rdata)),
      .o_full (full),
      .i_pop  (pop),
      .o_rdata(head_bits),
      .o_empty(empty),
      .o_count(count)
  );

  // Pixel output
  assign head = cnk_post_word_t'(head_bits);
  assign out_last = out_col_r == i_width - cnk_col_t'(1);
  assign o_valid = !empty;
  assign fire = o_valid && i_ready;
  assign pop = fire && (out_col_r[SLOT_W-1:0] == SLOT_W'(WORD_PIXELS - 1));

  always_comb begin
    o_opix.row  = out_row_r;
    o_opix.col  = out_col_r;
    o_opix.last = out_last;
    o_opix.data = head[out_col_r[SLOT_W-1:0]];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      out_row_r <= cnk_row_t'(LANE);
      out_col_r <= '0;
    end else if (fire) begin
      if (out_last) begin
        out_row_r <= out_row_r + cnk_row_t'(LANES);
        out_col_r <= '0;
      end else begin
        out_col_r <= out_col_r + cnk_col_t'(1);
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_reads_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(pending_r) <= READ_LATENCY && (32'(count) + 32'(pending_r)) <= EMIT_DEPTH);

  a_output_row_in_image :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_valid |-> out_row_r < i_height && out_row_r[0] == LANE
                   && (out_row_r < read_row_r || (out_row_r == read_row_r
                   && 32'(out_col_r[COL_W-1:SLOT_W]) < 32'(read_word_r))));

  a_bank_of_own_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_read |-> read_bank[0] == LANE);
`endif

endmodule
