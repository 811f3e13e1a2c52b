// Window base, row admission and source-row credits of cnk_rect. A row is
// admitted when its bounds arrive and the previous row has been taken in full.
// The credit base follows the admitted row's base only once no read of an older
// row is still waiting to issue, so a refill can never land on a row in use.
// In the reverse pass source rows arrive from the bottom, and the window runs
// on mirrored rows H - 1 - r, with the row bounds mirrored as they come in.
module cnk_rect_window
  import cnk_pkg::*;
  import cnk_rect_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic     i_running,
    input logic     i_rev,
    input cnk_row_t i_height,

    // Bounds from cnk_mesh
    input  logic        i_bounds_valid,
    output logic        o_bounds_ready,
    input  cnk_bounds_t i_bounds,

    // Sampler side
    input  logic        i_row_end,
    input  logic        i_old_pending,
    input  cnk_rowcnt_t i_rows_written,
    output logic        o_row_ready,
    output logic        o_row_tag,
    output cnk_edge_t   o_window_low,
    output cnk_edge_t   o_window_high,

    output cnk_rowcnt_t o_rows_allowed
);

  localparam int unsigned BOUNDS_DEPTH = 2;
  localparam int unsigned BOUNDS_COUNT_W = $clog2(BOUNDS_DEPTH + 1);

  logic                             queue_full;
  logic                             queue_empty;
  logic        [BOUNDS_COUNT_W-1:0] queue_count;
  cnk_bounds_t                      head;
  cnk_bounds_t                      mirrored;
  logic                             admit;

  logic                             row_active_r;
  logic                             row_wait_r;
  logic                             row_tag_r;
  cnk_row_t                         base_r;
  cnk_row_t                         base_nxt;
  cnk_rowcnt_t                      need_r;
  cnk_rowcnt_t                      need_nxt;
  cnk_rowcnt_t                      rows_admitted_r;
  cnk_row_t                         credit_base_r;
  cnk_rowcnt_t                      rows_allowed_r;
  cnk_rowcnt_t                      rows_allowed_nxt;
  cnk_rowcnt_t                      window_top;
  cnk_edge_t                        window_low_r;
  cnk_edge_t                        window_high_r;
  cnk_edge_t                        last_row;

  // Bounds queue, in mirrored rows in the reverse pass
  assign last_row = cnk_edge_t'(i_height) - cnk_edge_t'(1);

  always_comb begin
    mirrored = i_bounds;
    if (i_rev) begin
      mirrored.lo = ROW_W'(last_row - cnk_edge_t'(i_bounds.hi));
      mirrored.hi = ROW_W'(last_row - cnk_edge_t'(i_bounds.lo));
    end
  end

  cnk_fifo #(
      .WIDTH($bits(cnk_bounds_t)),
      .DEPTH(BOUNDS_DEPTH)
  ) u_bounds (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push (i_bounds_valid && o_bounds_ready),
      .i_wdata(mirrored),
      .o_full (queue_full),
      .i_pop  (admit),
      .o_rdata(head),
      .o_empty(queue_empty),
      .o_count(queue_count)
  );

  assign o_bounds_ready = i_running && !queue_full;

  // Row admission
  assign admit = i_running && !row_active_r && !queue_empty
      && (rows_admitted_r < ROWCNT_W'(i_height));

  always_comb begin
    base_nxt = base_r;
    if (head.any && head.lo > base_r) begin
      base_nxt = head.lo;
    end
    window_top = ROWCNT_W'(base_nxt) + ROWCNT_W'(CACHE_ROWS - 1);
    need_nxt   = ROWCNT_W'(head.hi);
    if (window_top < need_nxt) begin
      need_nxt = window_top;
    end
    if (ROWCNT_W'(i_height) - ROWCNT_W'(1'b1) < need_nxt) begin
      need_nxt = ROWCNT_W'(i_height) - ROWCNT_W'(1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      row_active_r    <= 1'b0;
      row_wait_r      <= 1'b0;
      row_tag_r       <= 1'b0;
      base_r          <= '0;
      need_r          <= '0;
      rows_admitted_r <= '0;
    end else if (admit) begin
      row_active_r    <= 1'b1;
      row_wait_r      <= head.any;
      row_tag_r       <= !row_tag_r;
      base_r          <= base_nxt;
      need_r          <= need_nxt;
      rows_admitted_r <= rows_admitted_r + ROWCNT_W'(1'b1);
    end else if (i_row_end) begin
      row_active_r <= 1'b0;
    end
  end

  assign o_row_ready = row_active_r && (!row_wait_r || i_rows_written > need_r);
  assign o_row_tag   = row_tag_r;

  // Window in image rows for the sampler
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      window_low_r  <= '0;
      window_high_r <= '0;
    end else if (admit) begin
      if (i_rev) begin
        window_low_r  <= last_row - cnk_edge_t'(base_nxt) - cnk_edge_t'(CACHE_ROWS - 1);
        window_high_r <= last_row - cnk_edge_t'(base_nxt);
      end else begin
        window_low_r  <= cnk_edge_t'(base_nxt);
        window_high_r <= cnk_edge_t'(base_nxt) + cnk_edge_t'(CACHE_ROWS - 1);
      end
    end
  end

  assign o_window_low  = window_low_r;
  assign o_window_high = window_high_r;

  // Credits
  always_comb begin
    rows_allowed_nxt = ROWCNT_W'(credit_base_r) + ROWCNT_W'(CACHE_ROWS);
    if (rows_allowed_nxt > ROWCNT_W'(i_height)) begin
      rows_allowed_nxt = ROWCNT_W'(i_height);
    end
    if (!i_running) begin
      rows_allowed_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      credit_base_r  <= '0;
      rows_allowed_r <= '0;
    end else begin
      if (!i_old_pending) begin
        credit_base_r <= base_r;
      end
      rows_allowed_r <= rows_allowed_nxt;
    end
  end

  assign o_rows_allowed = rows_allowed_r;

  // Assertions
`ifndef SYNTHESIS
  a_base_never_falls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) admit |-> base_nxt >= base_r);

  a_credit_base_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_base_r <= base_r);

  a_credit_never_falls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_running && !i_clear |=> o_rows_allowed >= $past(
      o_rows_allowed
  ));

  a_credit_zero_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_running |=> o_rows_allowed == '0);

  a_row_end_when_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_end |-> row_active_r);

  a_ready_rows_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_row_ready && row_wait_r |-> i_rows_written > need_r);

  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queue_count) <= BOUNDS_DEPTH);
`endif

endmodule
