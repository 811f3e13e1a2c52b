// Bilinear blend of cnk_rect. Bank data comes back two cycles after issue, each
// position takes its four pixels from it, and a pair leaves once both halves
// are in. The blend is horizontal first, which is exact in integers.
module cnk_rect_blend
  import cnk_pkg::*;
  import cnk_rect_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input cnk_rect_issue_t                             i_issue,
    input logic            [BANKS-1:0][AXI_DATA_W-1:0] i_rdata,

    output logic      o_valid,
    output cnk_rpix_t o_pix
);

  localparam int unsigned READ_LATENCY = 2;
  localparam int unsigned FACTOR_W = FRAC_W + 1;
  localparam int unsigned ROW_SUM_W = PIX_W + FRAC_W;
  localparam int unsigned BLEND_W = ROW_SUM_W + FRAC_W + 1;
  localparam int unsigned ROUND_BIAS = 128;
  localparam int unsigned BLEND_SHIFT = 2 * FRAC_W;

  typedef struct packed {
    logic                  flag;
    logic [FRAC_W-1:0]     au;
    logic [FRAC_W-1:0]     av;
    logic [3:0][PIX_W-1:0] pixel;
  } gathered_t;

  typedef struct packed {
    logic                 flag;
    logic [FRAC_W-1:0]    av;
    logic [ROW_SUM_W-1:0] top;
    logic [ROW_SUM_W-1:0] bottom;
  } row_blend_t;

  cnk_rect_issue_t       issue_r        [READ_LATENCY];
  cnk_rect_issue_t       arrived;
  gathered_t       [1:0] gathered;
  logic                  gather_valid_r;
  gathered_t       [1:0] gather_r;
  logic                  row_valid_r;
  row_blend_t      [1:0] row_r;
  logic                  out_valid_r;
  cnk_rpix_t             out_pix_r;

  // Issue record delayed to the bank data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int unsigned stage = 0; stage < READ_LATENCY; stage++) begin
        issue_r[stage].valid <= 1'b0;
      end
    end else begin
      issue_r[0].valid <= i_issue.valid;
      for (int unsigned stage = 1; stage < READ_LATENCY; stage++) begin
        issue_r[stage].valid <= issue_r[stage-1].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    issue_r[0].serves <= i_issue.serves;
    issue_r[0].tap    <= i_issue.tap;
    for (int unsigned stage = 1; stage < READ_LATENCY; stage++) begin
      issue_r[stage].serves <= issue_r[stage-1].serves;
      issue_r[stage].tap    <= issue_r[stage-1].tap;
    end
  end

  assign arrived = issue_r[READ_LATENCY-1];

  // Pixel pick, terms with a zero weight read nothing and count as 0
  function automatic gathered_t gather(cnk_rect_tap_t tap, logic [BANKS-1:0][AXI_DATA_W-1:0] rdata);
    logic      [BYTE_SEL_W-1:0] right_sel;
    logic                       right_parity;
    logic                       bottom_parity;
    logic                       use_right;
    logic                       use_bottom;
    gathered_t                  result;
    right_sel = tap.byte_sel + BYTE_SEL_W'(1'b1);
    right_parity = (tap.byte_sel == '1) ? !tap.word_parity : tap.word_parity;
    bottom_parity = !tap.row_parity;
    use_right = !tap.flag && (tap.au != '0);
    use_bottom = !tap.flag && (tap.av != '0);
    result.flag = tap.flag;
    result.au = tap.au;
    result.av = tap.av;
    result.pixel[0] = tap.flag ? '0 :
        rdata[bank_of(tap.row_parity, tap.word_parity)][PIX_W*tap.byte_sel+:PIX_W];
    result.pixel[1] = !use_right ? '0 :
        rdata[bank_of(tap.row_parity, right_parity)][PIX_W*right_sel+:PIX_W];
    result.pixel[2] = !use_bottom ? '0 :
        rdata[bank_of(bottom_parity, tap.word_parity)][PIX_W*tap.byte_sel+:PIX_W];
    result.pixel[3] = !(use_right && use_bottom) ? '0 :
        rdata[bank_of(bottom_parity, right_parity)][PIX_W*right_sel+:PIX_W];
    return result;
  endfunction

  assign gathered[0] = gather(arrived.tap[0], i_rdata);
  assign gathered[1] = gather(arrived.tap[1], i_rdata);

  // Gather, a split pair fills its two halves in consecutive cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      gather_valid_r <= 1'b0;
    end else begin
      gather_valid_r <= arrived.valid && arrived.serves[1];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      if (arrived.valid && arrived.serves[k]) begin
        gather_r[k] <= gathered[k];
      end
    end
  end

  // Horizontal blend
  function automatic logic [ROW_SUM_W-1:0] mix(logic [FRAC_W-1:0] frac, logic [PIX_W-1:0] near,
                                               logic [PIX_W-1:0] far);
    logic [FACTOR_W-1:0] near_weight;
    near_weight = FACTOR_W'(WEIGHT_ONE) - FACTOR_W'(frac);
    return ROW_SUM_W'(near_weight) * ROW_SUM_W'(near) + ROW_SUM_W'(frac) * ROW_SUM_W'(far);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      row_valid_r <= 1'b0;
    end else begin
      row_valid_r <= gather_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      row_r[k].flag   <= gather_r[k].flag;
      row_r[k].av     <= gather_r[k].av;
      row_r[k].top    <= mix(gather_r[k].au, gather_r[k].pixel[0], gather_r[k].pixel[1]);
      row_r[k].bottom <= mix(gather_r[k].au, gather_r[k].pixel[2], gather_r[k].pixel[3]);
    end
  end

  // Vertical blend and rounding
  function automatic logic [PIX_W-1:0] finish(row_blend_t row);
    logic [FACTOR_W-1:0] top_weight;
    logic [ BLEND_W-1:0] total;
    top_weight = FACTOR_W'(WEIGHT_ONE) - FACTOR_W'(row.av);
    total = BLEND_W'(top_weight) * BLEND_W'(row.top) + BLEND_W'(row.av) * BLEND_W'(row.bottom)
        + BLEND_W'(ROUND_BIAS);
    return row.flag ? '0 : PIX_W'(total >> BLEND_SHIFT);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= row_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    out_pix_r.two   <= 1'b1;
    out_pix_r.flag0 <= row_r[0].flag;
    out_pix_r.pix0  <= finish(row_r[0]);
    out_pix_r.flag1 <= row_r[1].flag;
    out_pix_r.pix1  <= finish(row_r[1]);
  end

  assign o_valid = out_valid_r;
  assign o_pix   = out_pix_r;

`ifndef SYNTHESIS
  // The second half of a split pair may wait for the beat buffer, but nothing
  // else may arrive between the two halves
  logic half_open_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      half_open_r <= 1'b0;
    end else if (arrived.valid) begin
      half_open_r <= !arrived.serves[1];
    end
  end

  a_halves_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   arrived.valid |-> (half_open_r ? arrived.serves == 2'b10 : arrived.serves[0]));
`endif

endmodule
