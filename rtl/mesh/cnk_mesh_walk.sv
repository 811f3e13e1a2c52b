// One row walker of cnk_mesh. It requests node pairs of the two node rows of an
// output row from the node store, interpolates them vertically, turns each pair of neighbouring
// interpolated nodes into a span of 32 pixels, and walks each span with an
// accumulator at two positions per cycle. The next row's fetch overlaps the
// current row's walk, so rows follow each other without a gap. In the reverse
// pass the node columns are fetched from the right and every span is walked
// from its right end, so positions come out right to left.
module cnk_mesh_walk
  import cnk_pkg::*;
  import cnk_mesh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic              i_rev,
    input logic [NODE_W-1:0] i_node_cols,
    input logic [PAIR_W-1:0] i_tail_pairs_minus1,

    // Row commands
    input  logic              i_cmd_valid,
    output logic              o_cmd_ready,
    input  logic [SLOT_W-1:0] i_cmd_slot,
    input  logic [FRAC_W-1:0] i_cmd_frac,
    output logic              o_fetch_done,

    // Node store requests and node pairs
    output logic                       o_req_valid,
    input  logic                       i_req_ready,
    output logic          [SLOT_W-1:0] o_req_slot,
    output logic          [NODE_W-1:0] o_req_index,
    output cnk_node_tag_t              o_req_tag,
    input  logic                       i_rsp_valid,
    input  cnk_node_t                  i_rsp_top,
    input  cnk_node_t                  i_rsp_bottom,
    input  cnk_node_tag_t              i_rsp_tag,

    // Positions
    output logic     o_valid,
    input  logic     i_ready,
    output cnk_pos_t o_pos
);

  localparam int unsigned SPAN_DEPTH = 4;
  localparam int unsigned SPAN_COUNT_W = $clog2(SPAN_DEPTH + 1);
  localparam int unsigned ROUND_BIAS = 512;
  localparam int unsigned POS_SHIFT = 10;

  typedef logic signed [VERT_W-1:0] vert_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // Fetch state
  logic                         fetch_active_r;
  logic      [      NODE_W-1:0] fetch_index_r;
  logic      [      FRAC_W-1:0] fetch_frac_r;
  logic      [      SLOT_W-1:0] fetch_slot_r;
  logic                         fetch_go;
  logic                         fetch_last;
  logic      [      NODE_W-1:0] last_index;
  logic      [      NODE_W-1:0] tail_index;
  logic                         half_tail;
  logic      [SPAN_COUNT_W-1:0] inflight_r;

  // Node and vertical stages
  logic                         node_valid_r;
  cnk_node_t                    node_top_r;
  cnk_node_t                    node_bottom_r;
  logic      [      FRAC_W-1:0] node_frac_r;
  logic                         node_first_r;
  logic                         node_last_r;
  logic                         node_tail_r;
  logic                         vert_valid_r;
  vert_t                        vert_u_r;
  vert_t                        vert_v_r;
  logic                         vert_first_r;
  logic                         vert_last_r;
  logic                         vert_tail_r;
  vert_t                        prev_u_r;
  vert_t                        prev_v_r;

  // Span set-up stage
  logic                         setup_valid_r;
  acc_t                         setup_base_u_r;
  acc_t                         setup_base_v_r;
  diff_t                        setup_step_u_r;
  diff_t                        setup_step_v_r;
  logic                         setup_last_r;
  logic      [      PAIR_W-1:0] setup_pairs_minus1_r;
  logic                         setup_lead_one_r;
  logic                         setup_lead_sixteen_r;

  // Span queue
  cnk_span_t                    span_in;
  cnk_span_t                    span_head;
  logic                         span_push;
  logic                         span_pop;
  logic                         span_full;
  logic                         span_empty;
  logic      [SPAN_COUNT_W-1:0] span_count;
  logic      [SPAN_COUNT_W-1:0] span_claimed;

  // Walk state
  logic                         walk_active_r;
  acc_t                         acc_u_r;
  acc_t                         acc_v_r;
  diff_t                        step_u_r;
  diff_t                        step_v_r;
  logic      [      PAIR_W-1:0] pair_r;
  logic      [      PAIR_W-1:0] pairs_minus1_r;
  logic                         span_last_r;
  logic                         walk_fire;
  logic                         span_end;
  logic                         out_free;
  acc_t                         odd_u;
  acc_t                         odd_v;

  logic                         out_valid_r;
  cnk_pos_t                     out_pos_r;

  // Fetch
  // Every pair in flight holds a place in the span queue, so the store never
  // has to wait for the walker.
  assign span_claimed = span_count + inflight_r + SPAN_COUNT_W'(node_valid_r)
      + SPAN_COUNT_W'(vert_valid_r) + SPAN_COUNT_W'(setup_valid_r);
  assign o_req_valid = fetch_active_r && (span_claimed < SPAN_COUNT_W'(SPAN_DEPTH));
  assign fetch_go = o_req_valid && i_req_ready;
  assign last_index = i_node_cols - NODE_W'(1'b1);

  // The tail span is the narrow one at the right edge, last in a forward row
  // and first in a reverse row
  assign tail_index = i_rev ? last_index - NODE_W'(1'b1) : last_index;
  assign half_tail = i_tail_pairs_minus1 != PAIR_W'(SPAN_PAIRS - 1);
  assign fetch_last = fetch_index_r == (i_rev ? '0 : last_index);
  assign o_cmd_ready = !fetch_active_r;
  assign o_fetch_done = fetch_go && fetch_last;
  assign o_req_slot = fetch_slot_r;
  assign o_req_index = fetch_index_r;
  assign o_req_tag.frac = fetch_frac_r;
  assign o_req_tag.first = fetch_index_r == (i_rev ? last_index : '0);
  assign o_req_tag.last = fetch_last;
  assign o_req_tag.tail = fetch_index_r == tail_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      inflight_r <= '0;
    end else if (fetch_go && !i_rsp_valid) begin
      inflight_r <= inflight_r + SPAN_COUNT_W'(1'b1);
    end else if (!fetch_go && i_rsp_valid) begin
      inflight_r <= inflight_r - SPAN_COUNT_W'(1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      fetch_active_r <= 1'b0;
      fetch_index_r  <= '0;
      fetch_frac_r   <= '0;
      fetch_slot_r   <= '0;
    end else if (!fetch_active_r) begin
      if (i_cmd_valid) begin
        fetch_active_r <= 1'b1;
        fetch_index_r  <= i_rev ? last_index : '0;
        fetch_frac_r   <= i_cmd_frac;
        fetch_slot_r   <= i_cmd_slot;
      end
    end else if (fetch_go) begin
      if (fetch_last) begin
        fetch_active_r <= 1'b0;
        fetch_index_r  <= '0;
      end else if (i_rev) begin
        fetch_index_r <= fetch_index_r - NODE_W'(1'b1);
      end else begin
        fetch_index_r <= fetch_index_r + NODE_W'(1'b1);
      end
    end
  end

  // Node registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      node_valid_r <= 1'b0;
    end else begin
      node_valid_r <= i_rsp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rsp_valid) begin
      node_top_r    <= i_rsp_top;
      node_bottom_r <= i_rsp_bottom;
      node_frac_r   <= i_rsp_tag.frac;
      node_first_r  <= i_rsp_tag.first;
      node_last_r   <= i_rsp_tag.last;
      node_tail_r   <= i_rsp_tag.tail;
    end
  end

  // Vertical interpolation, A = 32 top + f (bottom - top)
  function automatic vert_t vertical(cnk_coord_t top, cnk_coord_t bottom, logic [FRAC_W-1:0] frac);
    logic signed [COORD_W:0] delta;
    logic signed [ VERT_W:0] product;
    delta   = (COORD_W + 1)'(bottom) - (COORD_W + 1)'(top);
    product = (VERT_W + 1)'(delta) * (VERT_W + 1)'($signed({1'b0, frac}));
    return VERT_W'(product + ((VERT_W + 1)'(top) <<< FRAC_W));
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      vert_valid_r <= 1'b0;
    end else begin
      vert_valid_r <= node_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (node_valid_r) begin
      vert_u_r     <= vertical(node_top_r.u, node_bottom_r.u, node_frac_r);
      vert_v_r     <= vertical(node_top_r.v, node_bottom_r.v, node_frac_r);
      vert_first_r <= node_first_r;
      vert_last_r  <= node_last_r;
      vert_tail_r  <= node_tail_r;
    end
    if (vert_valid_r) begin
      prev_u_r <= vert_u_r;
      prev_v_r <= vert_v_r;
    end
  end

  // Span set-up from two neighbouring interpolated nodes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      setup_valid_r <= 1'b0;
    end else begin
      setup_valid_r <= vert_valid_r && !vert_first_r;
    end
  end

  // Pixel g of a span lies g steps from its left node and 32 - g steps from
  // its right node. A reverse span starts at the right node and walks towards
  // the left one, so its first pixel is one step in, or 17 steps in for a
  // 16-pixel tail span.
  always_ff @(posedge i_clk) begin
    if (vert_valid_r) begin
      setup_base_u_r       <= (ACC_W'(prev_u_r) <<< FRAC_W) + $signed(ACC_W'(ROUND_BIAS));
      setup_base_v_r       <= (ACC_W'(prev_v_r) <<< FRAC_W) + $signed(ACC_W'(ROUND_BIAS));
      setup_step_u_r       <= DIFF_W'(vert_u_r) - DIFF_W'(prev_u_r);
      setup_step_v_r       <= DIFF_W'(vert_v_r) - DIFF_W'(prev_v_r);
      setup_last_r         <= vert_last_r;
      setup_pairs_minus1_r <= vert_tail_r ? i_tail_pairs_minus1 : PAIR_W'(SPAN_PAIRS - 1);
      setup_lead_one_r     <= i_rev;
      setup_lead_sixteen_r <= i_rev && vert_tail_r && half_tail;
    end
  end

  function automatic acc_t lead(acc_t base, diff_t step, logic one, logic sixteen);
    acc_t one_step;
    acc_t sixteen_steps;
    one_step = one ? ACC_W'(step) : '0;
    sixteen_steps = sixteen ? (ACC_W'(step) <<< 4) : '0;
    return base + one_step + sixteen_steps;
  endfunction

  assign span_push = setup_valid_r;
  always_comb begin
    span_in.start_u = lead(setup_base_u_r, setup_step_u_r, setup_lead_one_r, setup_lead_sixteen_r);
    span_in.start_v = lead(setup_base_v_r, setup_step_v_r, setup_lead_one_r, setup_lead_sixteen_r);
    span_in.step_u = setup_step_u_r;
    span_in.step_v = setup_step_v_r;
    span_in.last = setup_last_r;
    span_in.pairs_minus1 = setup_pairs_minus1_r;
  end

  cnk_fifo #(
      .WIDTH($bits(cnk_span_t)),
      .DEPTH(SPAN_DEPTH)
  ) u_spans (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push (span_push),
      .i_wdata(span_in),
      .o_full (span_full),
      .i_pop  (span_pop),
      .o_rdata(span_head),
      .o_empty(span_empty),
      .o_count(span_count)
  );

  // Span walk, two positions per cycle
  assign out_free = !out_valid_r || i_ready;
  assign walk_fire = walk_active_r && out_free;
  assign span_end = walk_fire && (pair_r == pairs_minus1_r);
  assign span_pop = (!walk_active_r || span_end) && !span_empty;
  assign odd_u = acc_u_r + ACC_W'(step_u_r);
  assign odd_v = acc_v_r + ACC_W'(step_v_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      walk_active_r <= 1'b0;
    end else if (span_pop) begin
      walk_active_r <= 1'b1;
    end else if (span_end) begin
      walk_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (span_pop) begin
      acc_u_r        <= span_head.start_u;
      acc_v_r        <= span_head.start_v;
      step_u_r       <= span_head.step_u;
      step_v_r       <= span_head.step_v;
      pair_r         <= '0;
      pairs_minus1_r <= span_head.pairs_minus1;
      span_last_r    <= span_head.last;
    end else if (walk_fire) begin
      acc_u_r <= acc_u_r + (ACC_W'(step_u_r) <<< 1);
      acc_v_r <= acc_v_r + (ACC_W'(step_v_r) <<< 1);
      pair_r  <= pair_r + PAIR_W'(1'b1);
    end
  end

  // Output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      out_valid_r <= 1'b0;
    end else if (out_free) begin
      out_valid_r <= walk_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_fire) begin
      out_pos_r.last <= span_last_r && (pair_r == pairs_minus1_r);
      out_pos_r.u0   <= COORD_W'(acc_u_r >>> POS_SHIFT);
      out_pos_r.v0   <= COORD_W'(acc_v_r >>> POS_SHIFT);
      out_pos_r.u1   <= COORD_W'(odd_u >>> POS_SHIFT);
      out_pos_r.v1   <= COORD_W'(odd_v >>> POS_SHIFT);
    end
  end

  assign o_valid = out_valid_r;
  assign o_pos   = out_pos_r;

  // Assertions
`ifndef SYNTHESIS
  a_span_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) span_push |-> !span_full);

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_valid && !i_ready |=> o_valid && $stable(
      o_pos
  ));

  a_pair_was_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_rsp_valid |-> inflight_r != '0);

  a_claims_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) span_claimed <= SPAN_COUNT_W'(SPAN_DEPTH));

  a_command_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> o_cmd_ready);
`endif

endmodule
