// Left-path link of cnk_sgm at the minimum input of the left path
module cnk_sgm_sva
  import cnk_pkg::*;
  import cnk_sgm_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_clear,
    input cnk_sgm_ctrl_t              ctrl_p,
    input cnk_sgm_ctrl_t              ctrl_l,
    input logic                       pred_present,
    input logic                       lower_present,
    input logic                       upper_present,
    input cnk_sgm_vec_t               pred,
    input logic          [PATH_W-1:0] next_first,
    input logic          [PATH_W-1:0] wrap_last,
    input logic          [PATH_W-1:0] min_l
);

  localparam int unsigned CARRY = STAGE_L - STAGE_PRED;
  localparam logic [PATH_W-1:0] PATH_MAX = '1;
  localparam logic [GROUP_W-1:0] LAST_PHASE = GROUP_W'(MAX_GROUPS - 1);

  function automatic logic [PATH_W-1:0] min_of(logic [PATH_W-1:0] left_value,
                                               logic [PATH_W-1:0] right_value);
    return (right_value < left_value) ? right_value : left_value;
  endfunction

  // Predecessor costs of each group
  // A group uses L(k-1), L(k) and L(k+1) of the previous pixel at every
  // disparity k, so we keep the smallest of all of them, including the last
  // cost of the group below and the first cost of the group above. Only the
  // terms of levels the previous pixel searched count.
  logic [PATH_W-1:0] last_pred_r;
  logic [PATH_W-1:0] first_pred_r;
  logic [PATH_W-1:0] floor_p;
  logic [CARRY:1][PATH_W-1:0] floor_r;

  always_comb begin
    floor_p = PATH_MAX;
    if (lower_present) begin
      floor_p = (ctrl_p.group == '0) ? wrap_last : last_pred_r;
    end
    if (upper_present) begin
      floor_p = min_of(floor_p, (ctrl_p.group == LAST_PHASE) ? first_pred_r : next_first);
    end
    if (pred_present) begin
      for (int unsigned k = 0; k < GROUP_DISP; k++) begin
        floor_p = min_of(floor_p, pred[k]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctrl_p.valid) begin
      last_pred_r <= pred[GROUP_DISP-1];
    end
    if (ctrl_p.valid && ctrl_p.group == '0) begin
      first_pred_r <= pred[0];
    end
    floor_r[1] <= floor_p;
    for (int unsigned stage = 2; stage <= CARRY; stage++) begin
      floor_r[stage] <= floor_r[stage-1];
    end
  end

  // The link
  a_min_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   ctrl_l.valid && ctrl_l.col != '0 |-> min_l <= floor_r[CARRY])
  else
    $error(
        "row %0d column %0d group %0d: left-path minimum %0d above predecessor cost %0d",
        ctrl_l.row,
        ctrl_l.col,
        ctrl_l.group,
        min_l,
        floor_r[CARRY]
    );

endmodule

bind cnk_sgm cnk_sgm_sva u_sgm_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_clear      (i_clear),
    .ctrl_p       (ctrl_p),
    .ctrl_l       (ctrl_r[STAGE_L]),
    .pred_present (pred_present[PATH_LEFT]),
    .lower_present(lower_present[PATH_LEFT]),
    .upper_present(upper_present[PATH_LEFT]),
    .pred         (pred_p[PATH_LEFT]),
    .next_first   (next_first_p[PATH_LEFT]),
    .wrap_last    (wrap_last_p[PATH_LEFT]),
    .min_l        (min_l[PATH_LEFT])
);
