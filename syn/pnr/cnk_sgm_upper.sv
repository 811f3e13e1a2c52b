// Layout block of one upper aggregation path of cnk_sgm: its path buffer, its
// recurrence and its minimum tree, wired as the up path is inside cnk_sgm. The
// ports are the signals that cnk_sgm shares between its paths, so the block
// is cut where the rest of cnk_sgm would sit next to it.
module cnk_sgm_upper
  import cnk_pkg::*;
  import cnk_sgm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Path buffer requests
    input logic                  i_rd_req,
    input logic [   GROUP_W-1:0] i_rd_bank,
    input logic [BUF_ADDR_W-1:0] i_rd_addr,
    input logic                  i_wr_req,
    input logic [   GROUP_W-1:0] i_wr_bank,
    input logic [BUF_ADDR_W-1:0] i_wr_addr,
    input logic                  i_wr_capture,
    input logic                  i_min_rd_req,
    input logic                  i_min_wr_req,
    input logic [BUF_ADDR_W-1:0] i_min_wr_addr,
    input logic                  i_min_wr_lane,

    // Recurrence
    input logic                        i_valid,
    input logic                        i_has_prev,
    input logic                        i_has_next,
    input logic          [GROUP_W-1:0] i_group,
    input logic          [GROUP_W-1:0] i_group_next,
    input logic          [ COST_W-1:0] i_p1,
    input logic                        i_first,
    input cnk_sgm_cost_t               i_cost,
    input logic          [ COST_W-1:0] i_p2,
    input logic          [ PATH_W-1:0] i_min,
    input logic                        i_bound_check,

    // Minimum tree
    input logic i_sum_valid,
    input logic i_sum_lane,
    input logic i_sum_first_group,
    input logic i_sum_last_group,

    output cnk_sgm_vec_t                             o_cost,
    output logic         [    LANES-1:0][PATH_W-1:0] o_lane_min,
    output logic         [   PATH_W-1:0]             o_min_data,
    output logic         [BUF_EVT_W-1:0]             o_corr_count,
    output logic         [BUF_EVT_W-1:0]             o_uncorr_count
);

  cnk_sgm_vec_t [MAX_GROUPS-1:0]             bank_data;
  cnk_sgm_vec_t                              wr_data_r;
  cnk_sgm_vec_t                              path_cost;
  logic         [     LANES-1:0][PATH_W-1:0] lane_min;

  // Write-back register
  always_ff @(posedge i_clk) begin
    if (i_wr_capture) begin
      wr_data_r <= path_cost;
    end
  end

  cnk_sgm_pbuf u_pbuf (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_rd_req      (i_rd_req),
      .i_rd_bank     (i_rd_bank),
      .i_rd_addr     (i_rd_addr),
      .i_wr_req      (i_wr_req),
      .i_wr_bank     (i_wr_bank),
      .i_wr_addr     (i_wr_addr),
      .i_wr_data     (wr_data_r),
      .o_bank_data   (bank_data),
      .i_min_rd_req  (i_min_rd_req),
      .i_min_rd_addr (i_rd_addr),
      .i_min_wr_req  (i_min_wr_req),
      .i_min_wr_addr (i_min_wr_addr),
      .i_min_wr_data (lane_min[i_min_wr_lane]),
      .o_min_data    (o_min_data),
      .o_corr_count  (o_corr_count),
      .o_uncorr_count(o_uncorr_count)
  );

  cnk_sgm_path u_path (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_valid),
      .i_has_prev   (i_has_prev),
      .i_has_next   (i_has_next),
      .i_pred       (bank_data[i_group]),
      .i_next_first (bank_data[i_group_next][0]),
      .i_p1         (i_p1),
      .i_first      (i_first),
      .i_cost       (i_cost),
      .i_p2         (i_p2),
      .i_min        (i_min),
      .i_bound_check(i_bound_check),
      .o_cost       (path_cost)
  );

  cnk_sgm_min u_min (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_valid      (i_sum_valid),
      .i_lane       (i_sum_lane),
      .i_first_group(i_sum_first_group),
      .i_last_group (i_sum_last_group),
      .i_cost       (path_cost),
      .o_min        (lane_min)
  );

  assign o_cost = path_cost;
  assign o_lane_min = lane_min;

endmodule
