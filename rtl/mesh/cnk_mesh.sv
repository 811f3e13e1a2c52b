// Expands one camera's warp mesh into a source position per output pixel. Node
// rows arrive from cnk_rdma into a four-row SECDED RAM, which each walker reads
// once per 32-pixel span for a top and bottom node pair. A scan walker runs
// ahead of the send walker and reports each row's source-row bounds, so
// cnk_rect gets bounds(y) before the positions of row y, which the send walker
// produces at two per cycle. The reverse pass takes the output rows from the
// bottom and the node rows as cnk_rdma delivers them, last node row first.
module cnk_mesh
  import cnk_pkg::*;
  import cnk_mesh_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    // Only the image size is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cnk_desc_t i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      i_start,
    input logic      i_clear,
    // Pass of an eight-path job, set in the reverse pass
    input logic      i_rev,

    // Mesh nodes from cnk_rdma
    input  cnk_beat_t   i_beat,
    output cnk_rowcnt_t o_rows_allowed,

    // Row bounds and positions to cnk_rect
    output logic        o_bounds_valid,
    input  logic        i_bounds_ready,
    output cnk_bounds_t o_bounds,
    output logic        o_pos_valid,
    input  logic        i_pos_ready,
    output cnk_pos_t    o_pos,

    // Node row RAM errors
    output cnk_ecc_evt_t o_ecc
);

  localparam int unsigned NODE_ROW_CNT_W = MESH_ROW_W + 1;
  localparam int unsigned BOUNDS_COUNT_W = $clog2(BOUNDS_DEPTH + 1);
  localparam int unsigned ROW_SHIFT = $clog2(MESH_SPACING);
  localparam int unsigned SCAN = 0;
  localparam int unsigned SEND = 1;

  // Job set-up
  logic                                           running_r;
  logic                                           rev_r;
  cnk_col_t                                       width_r;
  cnk_row_t                                       height_r;
  logic          [        NODE_W-1:0]             node_cols_r;
  logic          [NODE_ROW_CNT_W-1:0]             node_rows_r;
  logic          [        WORD_W-1:0]             last_word_r;
  logic          [        PAIR_W-1:0]             tail_pairs_minus1_r;
  logic          [        NODE_W-1:0]             node_cols;
  logic          [NODE_ROW_CNT_W-1:0]             node_rows;

  // Row progress
  logic          [NODE_ROW_CNT_W-1:0]             node_rows_in_r;
  cnk_rowcnt_t                                    scan_row_r;
  cnk_rowcnt_t                                    send_row_r;
  cnk_rowcnt_t                                    send_fetched_r;
  cnk_rowcnt_t                                    bounds_sent_r;
  cnk_rowcnt_t                                    rows_allowed_r;
  cnk_rowcnt_t                                    rows_allowed_nxt;
  cnk_row_t                                       scan_y_r;
  cnk_row_t                                       send_y_r;
  cnk_row_t                                       fetch_y_r;
  cnk_row_t                                       first_y;
  logic          [NODE_ROW_CNT_W-1:0]             scan_node;
  logic          [NODE_ROW_CNT_W-1:0]             fetch_node;
  logic          [NODE_ROW_CNT_W-1:0]             scan_need;
  cnk_rowcnt_t                                    scan_pending;
  logic                                           scan_go;
  logic                                           send_go;

  // Walkers and node store
  logic          [               1:0]             cmd_ready;
  logic          [               1:0]             fetch_done;
  logic          [               1:0]             req_valid;
  logic          [               1:0]             req_ready;
  logic          [               1:0][SLOT_W-1:0] req_slot;
  logic          [               1:0][NODE_W-1:0] req_index;
  cnk_node_tag_t [               1:0]             req_tag;
  logic          [               1:0]             rsp_valid;
  cnk_node_t                                      rsp_top;
  cnk_node_t                                      rsp_bottom;
  cnk_node_tag_t                                  rsp_tag;
  logic                                           scan_valid;
  cnk_pos_t                                       scan_pos;
  logic                                           send_valid;
  logic                                           send_ready;
  cnk_pos_t                                       send_pos;

  // Bounds queue
  logic                                           bounds_push;
  cnk_bounds_t                                    bounds_in;
  logic                                           bounds_full;
  logic                                           bounds_empty;
  logic          [BOUNDS_COUNT_W-1:0]             bounds_count;
  logic                                           bounds_fire;

  // Job set-up
  assign node_cols = NODE_W'((32'(i_desc.width) + MESH_SPACING - 1) >> ROW_SHIFT) + NODE_W'(1'b1);
  assign node_rows = NODE_ROW_CNT_W'((32'(i_desc.height) + MESH_SPACING - 1) >> ROW_SHIFT)
      + NODE_ROW_CNT_W'(1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      running_r <= 1'b0;
      rev_r     <= 1'b0;
    end else if (i_start) begin
      running_r <= 1'b1;
      rev_r     <= i_rev;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      width_r             <= '0;
      height_r            <= '0;
      node_cols_r         <= '0;
      node_rows_r         <= '0;
      last_word_r         <= '0;
      tail_pairs_minus1_r <= '0;
    end else if (i_start) begin
      width_r <= i_desc.width;
      height_r <= i_desc.height;
      node_cols_r <= node_cols;
      node_rows_r <= node_rows;
      last_word_r <= WORD_W'((node_cols + NODE_W'(NODES_PER_BEAT - 1)) >> 2) - WORD_W'(1'b1);
      tail_pairs_minus1_r <= i_desc.width[4] ? PAIR_W'(SPAN_PAIRS / 2 - 1) : PAIR_W'(SPAN_PAIRS - 1);
    end
  end

  // Node rows in, in order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      node_rows_in_r <= '0;
    end else if (i_beat.valid && i_beat.word == last_word_r) begin
      node_rows_in_r <= node_rows_in_r + NODE_ROW_CNT_W'(1'b1);
    end
  end

  // Row sequencing
  // The counters count rows in walk order, and the y registers hold the image
  // row each walker takes next. Node rows are counted in arrival order, so in
  // the reverse pass row y needs node rows NR - 1 down to y / 32.
  // The scan walker stays within SCAN_AHEAD rows of the send walker's fetch, so
  // it never reads past the node row after next and the four slots suffice.
  assign first_y = i_rev ? i_desc.height - ROW_W'(1'b1) : '0;
  assign scan_node = NODE_ROW_CNT_W'(scan_y_r >> ROW_SHIFT);
  assign fetch_node = NODE_ROW_CNT_W'(fetch_y_r >> ROW_SHIFT);
  assign scan_need = rev_r ? node_rows_r - scan_node : scan_node + NODE_ROW_CNT_W'(2'd2);
  assign scan_pending = scan_row_r - bounds_sent_r;
  assign scan_go = running_r && cmd_ready[SCAN] && (scan_row_r < ROWCNT_W'(height_r))
      && (node_rows_in_r >= scan_need) && (scan_pending < ROWCNT_W'(BOUNDS_DEPTH))
      && (scan_row_r < send_fetched_r + ROWCNT_W'(SCAN_AHEAD));
  assign send_go = running_r && cmd_ready[SEND] && (send_row_r < ROWCNT_W'(height_r))
      && (bounds_sent_r > send_row_r);
  assign bounds_fire = o_bounds_valid && i_bounds_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      scan_row_r     <= '0;
      send_row_r     <= '0;
      send_fetched_r <= '0;
      bounds_sent_r  <= '0;
    end else begin
      if (scan_go) begin
        scan_row_r <= scan_row_r + ROWCNT_W'(1'b1);
      end
      if (send_go) begin
        send_row_r <= send_row_r + ROWCNT_W'(1'b1);
      end
      if (fetch_done[SEND]) begin
        send_fetched_r <= send_fetched_r + ROWCNT_W'(1'b1);
      end
      if (bounds_fire) begin
        bounds_sent_r <= bounds_sent_r + ROWCNT_W'(1'b1);
      end
    end
  end

  // Image rows of the walkers. The reverse fetch row stops at 0, which leaves
  // every node row allowed after the last fetch.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      scan_y_r  <= '0;
      send_y_r  <= '0;
      fetch_y_r <= '0;
    end else if (i_start) begin
      scan_y_r  <= first_y;
      send_y_r  <= first_y;
      fetch_y_r <= first_y;
    end else begin
      if (scan_go) begin
        scan_y_r <= rev_r ? scan_y_r - ROW_W'(1'b1) : scan_y_r + ROW_W'(1'b1);
      end
      if (send_go) begin
        send_y_r <= rev_r ? send_y_r - ROW_W'(1'b1) : send_y_r + ROW_W'(1'b1);
      end
      if (fetch_done[SEND] && !(rev_r && fetch_y_r == '0)) begin
        fetch_y_r <= rev_r ? fetch_y_r - ROW_W'(1'b1) : fetch_y_r + ROW_W'(1'b1);
      end
    end
  end

  // Node row credits, in arrival order. The oldest node row still needed is
  // the upper one of the send walker's next fetch.
  always_comb begin
    if (rev_r) begin
      rows_allowed_nxt = ROWCNT_W'(node_rows_r) - ROWCNT_W'(fetch_node) + ROWCNT_W'(NODE_SLOTS - 2);
    end else begin
      rows_allowed_nxt = ROWCNT_W'(fetch_node) + ROWCNT_W'(NODE_SLOTS);
    end
    if (rows_allowed_nxt > ROWCNT_W'(node_rows_r)) begin
      rows_allowed_nxt = ROWCNT_W'(node_rows_r);
    end
    if (!running_r) begin
      rows_allowed_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rows_allowed_r <= '0;
    end else begin
      rows_allowed_r <= rows_allowed_nxt;
    end
  end

  assign o_rows_allowed = rows_allowed_r;

  // Node store
  cnk_mesh_nodes #(
      .READS(2)
  ) u_nodes (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_beat      (i_beat),
      .i_req_valid (req_valid),
      .o_req_ready (req_ready),
      .i_req_slot  (req_slot),
      .i_req_index (req_index),
      .i_req_tag   (req_tag),
      .o_rsp_valid (rsp_valid),
      .o_rsp_top   (rsp_top),
      .o_rsp_bottom(rsp_bottom),
      .o_rsp_tag   (rsp_tag),
      .o_ecc       (o_ecc)
  );

  // Scan walker
  cnk_mesh_walk u_scan (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_clear            (i_clear),
      .i_rev              (rev_r),
      .i_node_cols        (node_cols_r),
      .i_tail_pairs_minus1(tail_pairs_minus1_r),
      .i_cmd_valid        (scan_go),
      .o_cmd_ready        (cmd_ready[SCAN]),
      .i_cmd_slot         (scan_y_r[FRAC_W+:SLOT_W]),
      .i_cmd_frac         (scan_y_r[FRAC_W-1:0]),
      .o_fetch_done       (fetch_done[SCAN]),
      .o_req_valid        (req_valid[SCAN]),
      .i_req_ready        (req_ready[SCAN]),
      .o_req_slot         (req_slot[SCAN]),
      .o_req_index        (req_index[SCAN]),
      .o_req_tag          (req_tag[SCAN]),
      .i_rsp_valid        (rsp_valid[SCAN]),
      .i_rsp_top          (rsp_top),
      .i_rsp_bottom       (rsp_bottom),
      .i_rsp_tag          (rsp_tag),
      .o_valid            (scan_valid),
      .i_ready            (1'b1),
      .o_pos              (scan_pos)
  );

  cnk_mesh_bounds u_bounds (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (i_clear),
      .i_width (width_r),
      .i_height(height_r),
      .i_valid (scan_valid),
      .i_pos   (scan_pos),
      .o_valid (bounds_push),
      .o_bounds(bounds_in)
  );

  cnk_fifo #(
      .WIDTH($bits(cnk_bounds_t)),
      .DEPTH(BOUNDS_DEPTH)
  ) u_bounds_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push (bounds_push),
      .i_wdata(bounds_in),
      .o_full (bounds_full),
      .i_pop  (bounds_fire),
      .o_rdata(o_bounds),
      .o_empty(bounds_empty),
      .o_count(bounds_count)
  );

  assign o_bounds_valid = !bounds_empty;

  // Send walker
  cnk_mesh_walk u_send (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_clear            (i_clear),
      .i_rev              (rev_r),
      .i_node_cols        (node_cols_r),
      .i_tail_pairs_minus1(tail_pairs_minus1_r),
      .i_cmd_valid        (send_go),
      .o_cmd_ready        (cmd_ready[SEND]),
      .i_cmd_slot         (send_y_r[FRAC_W+:SLOT_W]),
      .i_cmd_frac         (send_y_r[FRAC_W-1:0]),
      .o_fetch_done       (fetch_done[SEND]),
      .o_req_valid        (req_valid[SEND]),
      .i_req_ready        (req_ready[SEND]),
      .o_req_slot         (req_slot[SEND]),
      .o_req_index        (req_index[SEND]),
      .o_req_tag          (req_tag[SEND]),
      .i_rsp_valid        (rsp_valid[SEND]),
      .i_rsp_top          (rsp_top),
      .i_rsp_bottom       (rsp_bottom),
      .i_rsp_tag          (rsp_tag),
      .o_valid            (send_valid),
      .i_ready            (send_ready),
      .o_pos              (send_pos)
  );

  cnk_skid #(
      .WIDTH($bits(cnk_pos_t))
  ) u_pos_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_valid(send_valid),
      .o_ready(send_ready),
      .i_data (send_pos),
      .o_valid(o_pos_valid),
      .i_ready(i_pos_ready),
      .o_data (o_pos)
  );

  // Assertions
`ifndef SYNTHESIS
  // Arrival index of a beat's node row
  logic [NODE_ROW_CNT_W-1:0] beat_order;
  assign beat_order = rev_r ? node_rows_r - NODE_ROW_CNT_W'(1'b1) - NODE_ROW_CNT_W'(i_beat.row)
      : NODE_ROW_CNT_W'(i_beat.row);

  a_credit_never_falls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   running_r && !i_clear |=> o_rows_allowed >= $past(
      o_rows_allowed
  ));

  a_credit_zero_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !running_r |=> o_rows_allowed == '0);

  a_beat_within_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_beat.valid |-> running_r && ROWCNT_W'(beat_order) < o_rows_allowed);

  a_beat_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_beat.valid |-> beat_order == node_rows_in_r);

  a_rev_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) running_r && !i_clear |-> i_rev == rev_r);

  a_bounds_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bounds_push |-> !bounds_full);

  a_bounds_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ROWCNT_W'(bounds_count) <= scan_pending);

  a_bounds_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_bounds_valid && !i_bounds_ready |=> o_bounds_valid && $stable(
      o_bounds
  ));

  a_pos_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_pos_valid && !i_pos_ready |=> o_pos_valid && $stable(
      o_pos
  ));

  a_bounds_before_positions :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send_go |-> bounds_sent_r > send_row_r);

  a_scan_rows_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   scan_go |-> node_rows_in_r >= scan_need && scan_need <= node_rows_r);
`endif

endmodule
