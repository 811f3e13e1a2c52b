// Guide buffer of one lane as cnk_dsi drives it. The scheduler issues only
// while it runs, from a start to the next clear, and only when o_ready is
// high, and cnk_dsi reads o_start only on an issue. cnk_rdma is reset with
// cnk_dsi and sends no beat before the first start, so beats are masked until
// then.
module cnk_dsi_guide_issue_gate
  import cnk_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_start,
    input logic                  i_clear,
    input logic                  i_enable,
    input logic     [WORD_W-1:0] i_row_beats,
    input cnk_row_t              i_height,

    input  cnk_beat_t                       i_beat,
    output logic      [REC_BURST_CNT_W-1:0] o_allowed,

    input  cnk_row_t   i_row,
    input  cnk_col_t   i_col,
    input  logic       i_want,
    output logic       o_issue,
    output cnk_start_t o_start
);

  logic       running_r;
  logic       started_r;
  cnk_beat_t  beat;
  logic       issue;
  logic       ready;
  cnk_start_t start;

  // Scheduler run flag, as in cnk_dsi_sched
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      running_r <= 1'b0;
    end else if (i_start) begin
      running_r <= 1'b1;
    end
  end

  // First start since reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
    end else if (i_start) begin
      started_r <= 1'b1;
    end
  end

  always_comb begin
    beat = i_beat;
    beat.valid = i_beat.valid && started_r;
  end

  assign issue = running_r && i_want && ready;

  cnk_dsi_guide u_guide (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (i_start),
      .i_clear    (i_clear),
      .i_enable   (i_enable),
      .i_row_beats(i_row_beats),
      .i_height   (i_height),
      .i_beat     (beat),
      .o_allowed  (o_allowed),
      .i_row      (i_row),
      .i_col      (i_col),
      .i_issue    (issue),
      .o_ready    (ready),
      .o_start    (start)
  );

  assign o_issue = issue;
  assign o_start = issue ? start : '0;

endmodule
