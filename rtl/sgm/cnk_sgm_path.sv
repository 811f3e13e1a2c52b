// One aggregation path for one group of 64 disparities, in three stages. The
// first stage takes the predecessor costs and forms min(L(k), L(k-1) + P1,
// L(k+1) + P1) over the levels the predecessor searched. The second prepares
// everything that is compared with or subtracted from the predecessor minimum
// m. The third applies m with one compare and one subtract, which keeps the
// left-path loop short. A path that starts at this pixel (predecessor outside
// the image) gets L = C.
module cnk_sgm_path
  import cnk_pkg::*;
  import cnk_sgm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Neighbour stage
    input logic                       i_valid,
    input logic         [GROUP_W-1:0] i_phase,
    input logic                       i_pred_present,
    input logic                       i_lower_present,
    input logic                       i_upper_present,
    input cnk_sgm_vec_t               i_pred,
    input logic         [ PATH_W-1:0] i_next_first,
    input logic         [ PATH_W-1:0] i_wrap_last,
    input logic         [ COST_W-1:0] i_p1,

    // Penalty stage, one cycle later
    input logic                       i_first,
    input cnk_sgm_cost_t              i_cost,
    input logic          [COST_W-1:0] i_p2,

    // Minimum stage, two cycles later
    input logic [PATH_W-1:0] i_min,

    // Clear after an uncorrectable read in this job, for the bound check only
    input logic i_bound_check,

    output cnk_sgm_vec_t o_cost
);

  localparam logic [AP_W-1:0] AP_NEVER = AP_W'((1 << PATH_W) - 1);
  localparam logic [BEST_W-1:0] BEST_NONE = '1;
  localparam logic [GROUP_W-1:0] LAST_PHASE = GROUP_W'(MAX_GROUPS - 1);

  logic [PATH_W-1:0] prev_last_r;
  logic [PATH_W-1:0] phase0_first_r;
  logic [PATH_W-1:0] lower_value;
  logic [PATH_W-1:0] upper_value;
  cnk_sgm_best_t best_nxt;
  logic best_valid_r;
  cnk_sgm_best_t best_r;

  logic [GROUP_DISP-1:0][AP_W-1:0] ap_nxt;
  logic [GROUP_DISP-1:0][AC_W-1:0] ac_nxt;
  logic [GROUP_DISP-1:0][PATH_W-1:0] pc_nxt;
  logic a_valid_r;
  logic [GROUP_DISP-1:0][AP_W-1:0] ap_r;
  logic [GROUP_DISP-1:0][AC_W-1:0] ac_r;
  logic [GROUP_DISP-1:0][PATH_W-1:0] pc_r;
  logic [COST_W-1:0] p2_r;

  cnk_sgm_vec_t cost_nxt;
  logic l_valid_r;
  cnk_sgm_vec_t cost_r;
  logic [COST_W-1:0] l_p2_r;

  // Neighbour terms
  // The boundary levels of group G sit in the neighbour's words of the other
  // two phases. Level 64G - 1 of phase 0 and level 64G + 64 of phase 2 wrap
  // around the slot, the first from the caller and the second from the
  // phase-0 word seen two groups earlier.
  assign lower_value = (i_phase == '0) ? i_wrap_last : prev_last_r;
  assign upper_value = (i_phase == LAST_PHASE) ? phase0_first_r : i_next_first;

  // Absent terms are left out. BEST_NONE is above every m + P2, so a level
  // with no present term takes C + P2 in the last stage.
  always_comb begin
    for (int unsigned k = 0; k < GROUP_DISP; k++) begin
      logic [PATH_W-1:0] lower;
      logic [PATH_W-1:0] upper;
      logic              lower_ok;
      logic              upper_ok;
      logic [PATH_W-1:0] side;
      logic [SIDE_W-1:0] side_p1;

      if (k == 0) begin
        lower    = lower_value;
        lower_ok = i_lower_present;
      end else begin
        lower    = i_pred[k-1];
        lower_ok = i_pred_present;
      end
      if (k == GROUP_DISP - 1) begin
        upper    = upper_value;
        upper_ok = i_upper_present;
      end else begin
        upper    = i_pred[k+1];
        upper_ok = i_pred_present;
      end

      if (lower_ok && (!upper_ok || lower < upper)) begin
        side = lower;
      end else begin
        side = upper;
      end
      side_p1 = SIDE_W'(side) + SIDE_W'(i_p1);

      if (!lower_ok && !upper_ok) begin
        best_nxt[k] = i_pred_present ? BEST_W'(i_pred[k]) : BEST_NONE;
      end else if (!i_pred_present || side_p1 < SIDE_W'(i_pred[k])) begin
        best_nxt[k] = side_p1;
      end else begin
        best_nxt[k] = BEST_W'(i_pred[k]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      best_valid_r <= 1'b0;
    end else begin
      best_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      prev_last_r <= i_pred[GROUP_DISP-1];
      best_r      <= best_nxt;
    end
    if (i_valid && (i_phase == '0)) begin
      phase0_first_r <= i_pred[0];
    end
  end

  // Penalty terms
  always_comb begin
    for (int unsigned k = 0; k < GROUP_DISP; k++) begin
      if (i_first) begin
        ap_nxt[k] = AP_NEVER;
        pc_nxt[k] = PATH_W'(i_cost[k]);
      end else begin
        ap_nxt[k] = AP_W'(best_r[k]) - AP_W'(i_p2);
        pc_nxt[k] = PATH_W'(i_cost[k]) + PATH_W'(i_p2);
      end
      ac_nxt[k] = best_r[k] + AC_W'(i_cost[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= best_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (best_valid_r) begin
      ap_r <= ap_nxt;
      ac_r <= ac_nxt;
      pc_r <= pc_nxt;
      p2_r <= i_p2;
    end
  end

  // Apply the predecessor minimum
  always_comb begin
    for (int unsigned k = 0; k < GROUP_DISP; k++) begin
      if ($signed(ap_r[k]) < $signed(AP_W'(i_min))) begin
        cost_nxt[k] = PATH_W'(ac_r[k] - AC_W'(i_min));
      end else begin
        cost_nxt[k] = pc_r[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      l_valid_r <= 1'b0;
    end else begin
      l_valid_r <= a_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_valid_r) begin
      cost_r <= cost_nxt;
      l_p2_r <= p2_r;
    end
  end

  assign o_cost = cost_r;

  // Assertions
`ifndef SYNTHESIS
  function automatic logic within_bound(cnk_sgm_vec_t costs, logic [COST_W-1:0] p2);
    for (int unsigned k = 0; k < GROUP_DISP; k++) begin
      if (32'(costs[k]) > COST_MAX + 32'(p2)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // A group still in these stages at a clear belongs to the ended job. Once
  // the control pipeline of cnk_sgm is cleared, its left-path minimum would
  // be taken from lane 0 whatever its own lane was.
  a_empty_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear |=> !best_valid_r && !a_valid_r && !l_valid_r);

  a_cost_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) l_valid_r && i_bound_check |-> within_bound(
      cost_r, l_p2_r
  ))
  else $error("path cost above 255 + P2 (P2 %0d)", l_p2_r);
`endif

endmodule
