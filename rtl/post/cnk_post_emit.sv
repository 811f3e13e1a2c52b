// Row emitter of one lane. It fetches the words of its row and, with the
// median on or in the coarse pass, of the rows above and below (clamped to the
// image), each as soon as that row has written it, into one small queue per
// window row. A column walk turns the words into 3x3 windows with clamped ends,
// one pixel per cycle, for the median or the guide pipeline, and the results
// leave through an output queue that reserves a place for every pixel in the
// pipeline.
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
    input logic     i_median_en,
    input logic     i_coarse,

    input logic       [DINT_W-1:0] i_dmin,
    input cnk_start_t              i_default_start,

    input logic     [BANKS-1:0]                   i_bank_busy,
    input cnk_row_t [BANKS-1:0]                   i_bank_row,
    input logic     [BANKS-1:0][BANK_COUNT_W-1:0] i_bank_written,

    output logic                            o_read,
    output logic           [BANK_SEL_W-1:0] o_read_bank,
    output cnk_post_addr_t                  o_read_addr,
    input  logic                            i_read_grant,
    input  cnk_post_word_t                  i_rdata,
    output cnk_row_t                        o_fetch_row,

    output logic      o_valid,
    input  logic      i_ready,
    output cnk_opix_t o_opix
);

  localparam int unsigned FLIGHT_W = $clog2(MEDIAN_STAGES + 1);

  logic                                                  window_en;

  // Fetch
  logic                                                  running_r;
  cnk_row_t                                              read_row_r;
  cnk_post_addr_t                                        read_word_r;
  logic             [      PART_W-1:0]                   read_part_r;
  logic             [READ_LATENCY-1:0]                   pipe_valid_r;
  logic             [READ_LATENCY-1:0][      PART_W-1:0] pipe_part_r;
  logic             [      PART_W-1:0]                   part;
  logic                                                  last_part;
  logic                                                  last_word;
  cnk_row_t                                              up_row;
  cnk_row_t                                              down_row;
  cnk_row_t                                              part_row;
  logic             [  BANK_SEL_W-1:0]                   part_bank;
  logic             [BANK_COUNT_W-1:0]                   words;
  logic                                                  read_active;
  logic                                                  written;
  logic             [       PARTS-1:0]                   room;
  logic             [       PARTS-1:0][EMIT_COUNT_W-1:0] in_flight;

  // Word queues, one per window row
  logic             [       PARTS-1:0]                   queue_push;
  logic             [       PARTS-1:0]                   queue_pop;
  logic             [       PARTS-1:0]                   queue_empty;
  cnk_post_bits_t   [       PARTS-1:0]                   queue_head;
  logic             [       PARTS-1:0][EMIT_COUNT_W-1:0] queue_count;
  // Reads reserve their place, so the queues never overflow
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [       PARTS-1:0]                   queue_full;
  logic                                                  out_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // Column walk
  cnk_row_t                                              step_row_r;
  cnk_col_t                                              step_col_r;
  cnk_post_column_t                                      left_r;
  cnk_post_column_t                                      centre_r;
  cnk_post_column_t                                      column;
  cnk_post_column_t                                      right;
  logic             [      SLOT_W-1:0]                   slot;
  logic                                                  column_ready;
  logic                                                  flush;
  logic                                                  step;
  logic                                                  take;
  logic                                                  launch;
  cnk_post_pix_t    [        TAPS-1:0]                   window;

  // Median and output
  logic                                                  median_valid;
  cnk_post_pix_t                                         median_pix;
  logic             [    FLIGHT_W-1:0]                   median_flight;
  cnk_post_pix_t                                         guide_pix;
  cnk_post_pix_t                                         result_pix;
  logic                                                  out_room;
  logic                                                  out_empty;
  cnk_post_pix_t                                         out_head;
  logic             [ OUT_COUNT_W-1:0]                   out_count;
  cnk_row_t                                              out_row_r;
  cnk_col_t                                              out_col_r;
  logic                                                  out_last;
  logic                                                  fire;

  // Both the median and the guide rule read the rows above and below
  assign window_en = i_median_en || i_coarse;

  // Window rows of the row being fetched
  assign words = BANK_COUNT_W'(i_width[COL_W-1:SLOT_W]);
  assign up_row = (read_row_r == '0) ? read_row_r : read_row_r - cnk_row_t'(1);
  assign down_row = (read_row_r + cnk_row_t'(1) < i_height) ? read_row_r + cnk_row_t'(1)
      : read_row_r;
  assign part = window_en ? read_part_r : PART_W'(PART_MID);
  assign last_part = !window_en || (read_part_r == PART_W'(PART_DOWN));
  assign last_word = BANK_COUNT_W'(read_word_r) == words - BANK_COUNT_W'(1'b1);

  always_comb begin
    case (part)
      PART_W'(PART_UP): part_row = up_row;
      PART_W'(PART_DOWN): part_row = down_row;
      default: part_row = read_row_r;
    endcase
  end

  // Word reads, only of words the row has written
  assign part_bank = part_row[BANK_SEL_W-1:0];
  assign written = i_bank_busy[part_bank] && (i_bank_row[part_bank] == part_row)
      && (i_bank_written[part_bank] > BANK_COUNT_W'(read_word_r));
  assign read_active = running_r && (read_row_r < i_height);
  assign o_read = read_active && written && room[part];
  assign o_read_bank = part_bank;
  assign o_read_addr = read_word_r;
  assign o_fetch_row = read_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      running_r   <= 1'b0;
      read_row_r  <= cnk_row_t'(LANE);
      read_word_r <= '0;
      read_part_r <= PART_W'(PART_UP);
    end else if (i_start) begin
      running_r   <= 1'b1;
      read_row_r  <= cnk_row_t'(LANE);
      read_word_r <= '0;
      read_part_r <= PART_W'(PART_UP);
    end else if (i_read_grant) begin
      if (last_part) begin
        read_part_r <= PART_W'(PART_UP);
        if (last_word) begin
          read_row_r  <= read_row_r + cnk_row_t'(LANES);
          read_word_r <= '0;
        end else begin
          read_word_r <= read_word_r + BANK_ADDR_W'(1'b1);
        end
      end else begin
        read_part_r <= read_part_r + PART_W'(1'b1);
      end
    end
  end

  // Returns are taken only against a read of this job, because a read granted
  // just before a clear still comes back later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[READ_LATENCY-2:0], i_read_grant};
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_part_r <= {pipe_part_r[READ_LATENCY-2:0], part};
  end

  for (genvar queue = 0; queue < PARTS; queue++) begin : g_queue
    always_comb begin
      in_flight[queue] = '0;
      for (int unsigned stage = 0; stage < READ_LATENCY; stage++) begin
        in_flight[queue] += EMIT_COUNT_W'(pipe_valid_r[stage]
            && (pipe_part_r[stage] == PART_W'(queue)));
      end
    end

    assign room[queue] = (32'(queue_count[queue]) + 32'(in_flight[queue])) < EMIT_DEPTH;
    assign queue_push[queue] = pipe_valid_r[READ_LATENCY-1]
        && (pipe_part_r[READ_LATENCY-1] == PART_W'(queue));
    assign queue_pop[queue] = take && (slot == SLOT_W'(WORD_PIXELS - 1))
        && (window_en || (queue == PART_MID));

    cnk_fifo #(
        .WIDTH(BANK_DATA_W),
        .DEPTH(EMIT_DEPTH)
    ) u_words (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear || i_start),
        .i_push (queue_push[queue]),
        .i_wdata(cnk_post_bits_t'(i_rdata)),
        .o_full (queue_full[queue]),
        .i_pop  (queue_pop[queue]),
        .o_rdata(queue_head[queue]),
        .o_empty(queue_empty[queue]),
        .o_count(queue_count[queue])
    );
  end

  // Column of the walk, rows above and below repeat the row without a window
  assign slot = step_col_r[SLOT_W-1:0];
  assign column_ready = !queue_empty[PART_MID]
      && (!window_en || (!queue_empty[PART_UP] && !queue_empty[PART_DOWN]));

  always_comb begin
    column[PART_MID]  = queue_head[PART_MID][slot*OPIX_W+:OPIX_W];
    column[PART_UP]   = queue_head[PART_UP][slot*OPIX_W+:OPIX_W];
    column[PART_DOWN] = queue_head[PART_DOWN][slot*OPIX_W+:OPIX_W];
    if (!window_en) begin
      column[PART_UP]   = column[PART_MID];
      column[PART_DOWN] = column[PART_MID];
    end
  end

  // Column walk. Step x takes column x and launches pixel x - 1, and a last
  // step W launches pixel W - 1 with its own column repeated on the right.
  assign flush = step_col_r == i_width;
  assign out_room = (32'(out_count) + 32'(median_flight)) < OUT_DEPTH;
  assign step = running_r && (step_row_r < i_height) && (flush || column_ready)
      && ((step_col_r == '0) || out_room);
  assign take = step && !flush;
  assign launch = step && (step_col_r != '0);
  assign right = flush ? centre_r : column;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      step_row_r <= cnk_row_t'(LANE);
      step_col_r <= '0;
    end else if (step) begin
      if (flush) begin
        step_row_r <= step_row_r + cnk_row_t'(LANES);
        step_col_r <= '0;
      end else begin
        step_col_r <= step_col_r + cnk_col_t'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      if (step_col_r == '0) begin
        left_r <= column;
      end else begin
        left_r <= centre_r;
      end
      centre_r <= column;
    end
  end

  // Window in row-major order, the centre at tap 4
  for (genvar part_index = 0; part_index < PARTS; part_index++) begin : g_window
    assign window[3*part_index]   = left_r[part_index];
    assign window[3*part_index+1] = centre_r[part_index];
    assign window[3*part_index+2] = right[part_index];
  end

  cnk_post_median u_median (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_clear || i_start),
      .i_enable   (i_median_en),
      .i_valid    (launch),
      .i_window   (window),
      .o_valid    (median_valid),
      .o_pix      (median_pix),
      .o_in_flight(median_flight)
  );

  cnk_post_guide u_guide (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_clear || i_start),
      .i_dmin         (i_dmin),
      .i_default_start(i_default_start),
      .i_valid        (launch && i_coarse),
      .i_window       (window),
      .o_pix          (guide_pix)
  );

  assign result_pix = i_coarse ? guide_pix : median_pix;

  // Output queue and position
  cnk_fifo #(
      .WIDTH(OPIX_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear || i_start),
      .i_push (median_valid),
      .i_wdata(result_pix),
      .o_full (out_full),
      .i_pop  (fire),
      .o_rdata(out_head),
      .o_empty(out_empty),
      .o_count(out_count)
  );

  assign out_last = out_col_r == i_width - cnk_col_t'(1);
  assign o_valid = !out_empty;
  assign fire = o_valid && i_ready;

  always_comb begin
    o_opix.row  = out_row_r;
    o_opix.col  = out_col_r;
    o_opix.last = out_last;
    o_opix.data = out_head;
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
  // The block SDC gives the paths from i_height, i_median_en and i_coarse to
  // the row array read two cycles. The guide settings hold still as well.
  cnk_held_job_check #(
      .HELD_W($bits({i_height, i_median_en, i_coarse, i_dmin, i_default_start}))
  ) u_held_job_check (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (i_start),
      .i_clear (i_clear),
      .i_held  ({i_height, i_median_en, i_coarse, i_dmin, i_default_start}),
      .i_active(o_read)
  );

  for (genvar queue = 0; queue < PARTS; queue++) begin : g_queue_sva
    a_queue_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (32'(queue_count[queue]) + 32'(in_flight[queue])) <= EMIT_DEPTH);
  end

  a_read_only_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_read |-> i_bank_busy[part_bank] && i_bank_row[part_bank] == part_row
                   && 32'(read_word_r) < 32'(i_bank_written[part_bank]) && part_row < i_height);

  a_output_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   (32'(out_count) + 32'(median_flight)) <= OUT_DEPTH);

  a_walk_behind_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   take |-> step_row_r < read_row_r || (step_row_r == read_row_r
                   && 32'(step_col_r[COL_W-1:SLOT_W]) < 32'(read_word_r)));

  a_output_row_in_image :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_valid |-> out_row_r < i_height && out_row_r[0] == LANE
                   && (out_row_r < step_row_r || (out_row_r == step_row_r
                   && out_col_r < step_col_r)));

  a_grant_only_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_grant |-> o_read);
`endif

endmodule
