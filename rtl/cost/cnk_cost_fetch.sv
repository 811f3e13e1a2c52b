// Word fetcher of one lane for one image. It walks the lane's rows (every
// second row) word by word from the first word the emitter needs, reads the
// seven clamped census rows of a word in one line-buffer access once the
// lowest of them is written, and queues the returned stacks for the column
// emitter.
module cnk_cost_fetch
  import cnk_pkg::*;
  import cnk_cost_pkg::*;
#(
    parameter int unsigned FIRST_ROW = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input logic i_clear,

    input cnk_row_t     i_height,
    input cnk_lb_addr_t i_first_word,
    input cnk_lb_addr_t i_last_word,

    // Line buffer
    input  logic          i_grant,
    output cnk_lb_read_t  o_read,
    input  logic          i_read_valid,
    input  cnk_lb_stack_t i_read_data,
    input  cnk_rowcnt_t   i_written_row,
    input  cnk_lb_addr_t  i_written_words,

    // Rows still needed, for slot release
    output logic        o_active,
    output cnk_rowcnt_t o_row,

    // Fetched stacks
    output logic          o_word_valid,
    output cnk_lb_addr_t  o_word_index,
    output cnk_lb_stack_t o_word_data,
    input  logic          i_word_pop
);

  localparam int unsigned READ_DELAY = 2;
  localparam int unsigned QUEUE_W = LB_ADDR_W + $bits(cnk_lb_stack_t);
  localparam int unsigned QUEUE_COUNT_W = $clog2(WORD_FIFO_DEPTH + 1);
  localparam int unsigned INFLIGHT_W = $clog2(READ_DELAY + 1);

  logic                             active_r;
  cnk_rowcnt_t                      row_r;
  cnk_lb_slot_t                     slot_r;
  cnk_lb_addr_t                     word_r;
  logic         [   INFLIGHT_W-1:0] inflight_r;
  cnk_lb_addr_t [   READ_DELAY-1:0] index_pipe_r;

  cnk_rowcnt_t                      last_row;
  cnk_rowcnt_t                      need_row;
  logic                             available;
  logic                             room;
  logic                             request;
  logic                             row_end;
  cnk_rowcnt_t                      next_row;
  cnk_rowcnt_t                      rows_below;
  logic         [              2:0] up_reach;
  logic         [              2:0] down_reach;
  cnk_lb_slot_t [  CENSUS_ROWS-1:0] row_slot;

  logic                             queue_full;
  logic                             queue_empty;
  logic         [      QUEUE_W-1:0] queue_rdata;
  logic         [QUEUE_COUNT_W-1:0] queue_count;

  assign last_row = ROWCNT_W'(i_height) - 1'b1;
  assign need_row = (row_r + ROWCNT_W'(HALF_ROWS) > last_row) ? last_row
      : row_r + ROWCNT_W'(HALF_ROWS);

  // The lowest census row of this word must be in the buffer
  assign available = (i_written_row > need_row)
      || ((i_written_row == need_row) && (i_written_words > word_r));
  assign room = 32'(queue_count) + 32'(inflight_r) < WORD_FIFO_DEPTH;
  assign request = active_r && i_grant && available && room;
  assign row_end = word_r == i_last_word;
  assign next_row = row_r + ROWCNT_W'(LANES);

  // Clamped row offsets and their slots
  always_comb begin
    rows_below = last_row - row_r;
    up_reach   = (row_r < ROWCNT_W'(HALF_ROWS)) ? 3'(row_r) : 3'(HALF_ROWS);
    down_reach = (rows_below < ROWCNT_W'(HALF_ROWS)) ? 3'(rows_below) : 3'(HALF_ROWS);
    for (int row = 0; row < CENSUS_ROWS; row++) begin
      int signed offset;
      offset = row - int'(HALF_ROWS);
      if (offset < -int'(up_reach)) begin
        offset = -int'(up_reach);
      end
      if (offset > int'(down_reach)) begin
        offset = int'(down_reach);
      end
      row_slot[row] = slot_offset(slot_r, offset);
    end
  end

  assign o_read.req  = request;
  assign o_read.word = word_r;
  assign o_read.slot = row_slot;

  // Walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r   <= 1'b0;
      row_r      <= '0;
      slot_r     <= '0;
      word_r     <= '0;
      inflight_r <= '0;
    end else if (i_clear) begin
      active_r   <= 1'b0;
      inflight_r <= '0;
    end else if (i_start) begin
      active_r   <= FIRST_ROW < 32'(i_height);
      row_r      <= ROWCNT_W'(FIRST_ROW);
      slot_r     <= LB_SLOT_W'(FIRST_ROW);
      word_r     <= i_first_word;
      inflight_r <= '0;
    end else begin
      if (request) begin
        if (row_end) begin
          word_r   <= i_first_word;
          row_r    <= next_row;
          slot_r   <= slot_offset(slot_r, LANES);
          active_r <= next_row < ROWCNT_W'(i_height);
        end else begin
          word_r <= word_r + 1'b1;
        end
      end
      inflight_r <= inflight_r + INFLIGHT_W'(request) - INFLIGHT_W'(i_read_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    index_pipe_r <= {index_pipe_r[READ_DELAY-2:0], word_r};
  end

  // Stacks waiting for the emitter
  cnk_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(WORD_FIFO_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear | i_start),
      .i_push (i_read_valid),
      .i_wdata({index_pipe_r[READ_DELAY-1], i_read_data}),
      .o_full (queue_full),
      .i_pop  (i_word_pop),
      .o_rdata(queue_rdata),
      .o_empty(queue_empty),
      .o_count(queue_count)
  );

  assign o_word_valid = ~queue_empty;
  assign o_word_index = queue_rdata[QUEUE_W-1-:LB_ADDR_W];
  assign o_word_data  = queue_rdata[QUEUE_W-LB_ADDR_W-1:0];
  assign o_active     = active_r;
  assign o_row        = row_r;

  // Assertions
`ifndef SYNTHESIS
  a_no_queue_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_valid |-> !queue_full);

  a_inflight_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(inflight_r) <= READ_DELAY);

  a_return_after_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || i_start)
                   request |-> ##2 i_read_valid);

  a_row_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> row_r[0] == FIRST_ROW[0]);
`endif

endmodule
