// Slot scheduler. Slots are three cycles on a phase counter restarted by
// i_start, even slots belong to lane A and odd slots to lane B. On phase 0 the
// slot's lane issues its next pixel when the entry is queued, the row above is
// written back far enough, the lane holds an issue credit and, in the fine
// pass of a 384-level job, the pixel's guide is in the lane's buffer. Post credits
// come from cnk_post and record credits from cnk_rev. The reverse pass issues
// on record credits alone, and the forward pass of an eight-path job needs
// both. Priming entries of the reverse pass are taken in any cycle that the
// lane window can accept them.
module cnk_dsi_sched
  import cnk_pkg::*;
  import cnk_dsi_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input cnk_col_t i_width,
    input logic     i_start,
    input logic     i_clear,
    input logic     i_rev,
    input logic     i_eight,

    input  logic      [LANES-1:0] i_feat_valid,
    // Only the row and column of the queued entries are looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input  cnk_feat_t [LANES-1:0] i_feat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cnk_wb_t   [LANES-1:0] i_wb,
    input  logic      [LANES-1:0] i_post_credit,
    input  logic      [LANES-1:0] i_rev_credit,
    input  logic      [LANES-1:0] i_guide_ready,
    output logic      [LANES-1:0] o_issue,

    // Priming entries
    input  logic [LANES-1:0] i_priming_room,
    input  logic [LANES-1:0] i_priming_held,
    output logic [LANES-1:0] o_priming_pop,

    output logic [PHASE_W-1:0] o_phase,
    output logic               o_slot_lane
);

  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(SLOT_CYCLES - 1);

  logic               running_r;
  logic [PHASE_W-1:0] phase_r;
  logic               slot_lane_r;
  localparam int unsigned REC_CREDIT_W = $clog2(REV_CREDITS + 1);

  logic [LANES-1:0][POST_CREDIT_W-1:0] credit_r;
  logic [LANES-1:0][ REC_CREDIT_W-1:0] rec_credit_r;
  logic                                use_post;
  logic                                use_rec;
  logic [LANES-1:0]                    row_ready;
  logic [LANES-1:0]                    credit_ok;

  // Row-above check, row r column x needs the other lane at row r - 1 with
  // min(x + 2, W) columns written back, or past row r - 1
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      cnk_wb_t other;
      cnk_row_t above;
      logic [COL_W:0] needed;
      other  = i_wb[lane^1];
      above  = i_feat[lane].row - 1'b1;
      needed = {1'b0, i_feat[lane].col} + (COL_W + 1)'(2);
      if (needed > {1'b0, i_width}) begin
        needed = {1'b0, i_width};
      end
      row_ready[lane] = (i_feat[lane].row == '0)
          || (other.valid && (((other.row == above) && (other.cols >= needed))
                              || (other.row > above)));
    end
  end

  // Credits in use
  assign use_post = !i_rev;
  assign use_rec  = i_rev || i_eight;

  // Issue
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      credit_ok[lane] = (!use_post || (credit_r[lane] != '0))
          && (!use_rec || (rec_credit_r[lane] != '0));
      o_issue[lane] = running_r && (phase_r == '0) && (slot_lane_r == lane[0])
          && i_feat_valid[lane] && !i_feat[lane].priming && !i_priming_held[lane]
          && row_ready[lane] && credit_ok[lane] && i_guide_ready[lane];
      o_priming_pop[lane] = running_r && i_feat_valid[lane] && i_feat[lane].priming
          && i_priming_room[lane];
    end
  end

  // Phase and slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r   <= 1'b0;
      phase_r     <= '0;
      slot_lane_r <= 1'(LANE_A);
    end else if (i_clear) begin
      running_r   <= 1'b0;
      phase_r     <= '0;
      slot_lane_r <= 1'(LANE_A);
    end else if (i_start) begin
      running_r   <= 1'b1;
      phase_r     <= '0;
      slot_lane_r <= 1'(LANE_A);
    end else if (phase_r == LAST_PHASE) begin
      phase_r     <= '0;
      slot_lane_r <= ~slot_lane_r;
    end else begin
      phase_r <= phase_r + 1'b1;
    end
  end

  // Post credits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
    end else if (i_start || i_clear) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        credit_r[lane] <= POST_CREDIT_W'(POST_CREDITS);
      end
    end else if (use_post) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        credit_r[lane] <= credit_r[lane] + POST_CREDIT_W'(i_post_credit[lane])
            - POST_CREDIT_W'(o_issue[lane]);
      end
    end
  end

  // Record credits, the free slots of cnk_rev's output queue in the reverse
  // pass and the records it holds in the forward pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_credit_r <= '0;
    end else if (i_clear) begin
      rec_credit_r <= '0;
    end else if (i_start) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        rec_credit_r[lane] <= i_rev ? REC_CREDIT_W'(REV_CREDITS) : '0;
      end
    end else if (use_rec) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        rec_credit_r[lane] <= rec_credit_r[lane] + REC_CREDIT_W'(i_rev_credit[lane])
            - REC_CREDIT_W'(o_issue[lane]);
      end
    end
  end

  assign o_phase     = phase_r;
  assign o_slot_lane = slot_lane_r;

  // Assertions
`ifndef SYNTHESIS
  a_phase_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r <= LAST_PHASE);

  a_one_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&o_issue));

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_checks
    a_issue_on_own_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_issue[lane] |-> phase_r == '0 && slot_lane_r == lane[0]);

    a_issue_with_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_issue[lane] |-> i_feat_valid[lane] && i_feat[lane].row[0] == lane[0]);

    a_credit_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(credit_r[lane]) <= POST_CREDITS);

    a_credit_return_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_clear)
                     use_post && i_post_credit[lane] |->
                     32'(credit_r[lane]) < POST_CREDITS || o_issue[lane]);

    a_rec_credit_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     32'(rec_credit_r[lane]) <= REV_CREDITS);

    a_rec_credit_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_clear)
                     use_rec && i_rev_credit[lane] |->
                     32'(rec_credit_r[lane]) < REV_CREDITS || o_issue[lane]);

    a_priming_only_reverse :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                     i_feat_valid[lane] && i_feat[lane].priming |-> i_rev);

    a_feat_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || i_start)
                     i_feat_valid[lane] && !o_issue[lane] && !o_priming_pop[lane]
                     |=> i_feat_valid[lane]
                     && $stable(
        i_feat[lane]
    ));

    a_wb_row_forward :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || i_start) $past(
        i_rst_n && i_wb[lane].valid
    ) && i_wb[lane].valid |-> i_wb[lane].row >= $past(
        i_wb[lane].row
    ));
  end
`endif

endmodule
