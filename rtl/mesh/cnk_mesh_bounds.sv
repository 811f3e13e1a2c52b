// Source-row bounds of one output row over its positions inside the image
module cnk_mesh_bounds
  import cnk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input cnk_col_t i_width,
    input cnk_row_t i_height,

    input logic     i_valid,
    input cnk_pos_t i_pos,

    output logic        o_valid,
    output cnk_bounds_t o_bounds
);

  localparam int unsigned INT_W = COORD_W - COORD_FRAC;
  localparam int unsigned EDGE_W = INT_W + 1;

  typedef struct packed {
    logic     in_image;
    cnk_row_t low;
    cnk_row_t high;
  } sample_t;

  sample_t     sample        [2];
  sample_t     class_r       [2];
  logic        class_valid_r;
  logic        class_last_r;

  logic        acc_any_r;
  cnk_row_t    acc_lo_r;
  cnk_row_t    acc_hi_r;
  logic        row_any;
  cnk_row_t    row_lo;
  cnk_row_t    row_hi;

  logic        out_valid_r;
  cnk_bounds_t out_bounds_r;

  // Inside test and the rows one position touches
  function automatic sample_t classify(cnk_coord_t qu, cnk_coord_t qv, cnk_col_t width,
                                       cnk_row_t height);
    logic signed [EDGE_W-1:0] u_int;
    logic signed [EDGE_W-1:0] v_int;
    logic signed [EDGE_W-1:0] u_far;
    logic signed [EDGE_W-1:0] v_far;
    sample_t result;
    u_int = EDGE_W'(qu >>> COORD_FRAC);
    v_int = EDGE_W'(qv >>> COORD_FRAC);
    u_far = u_int + $signed(EDGE_W'(qu[COORD_FRAC-1:0] != '0));
    v_far = v_int + $signed(EDGE_W'(qv[COORD_FRAC-1:0] != '0));
    result.in_image = (u_int >= 0) && (v_int >= 0) && (u_far < $signed({2'b00, width})) &&
        (v_far < $signed({2'b00, height}));
    result.low = ROW_W'($unsigned(v_int));
    result.high = ROW_W'($unsigned(v_far));
    return result;
  endfunction

  assign sample[0] = classify(i_pos.u0, i_pos.v0, i_width, i_height);
  assign sample[1] = classify(i_pos.u1, i_pos.v1, i_width, i_height);

  // Classify
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      class_valid_r <= 1'b0;
    end else begin
      class_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      class_r[0]   <= sample[0];
      class_r[1]   <= sample[1];
      class_last_r <= i_pos.last;
    end
  end

  // Merge the pair into the running bounds
  always_comb begin
    row_any = acc_any_r;
    row_lo  = acc_lo_r;
    row_hi  = acc_hi_r;
    for (int k = 0; k < 2; k++) begin
      if (class_r[k].in_image) begin
        if (!row_any || class_r[k].low < row_lo) begin
          row_lo = class_r[k].low;
        end
        if (!row_any || class_r[k].high > row_hi) begin
          row_hi = class_r[k].high;
        end
        row_any = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      acc_any_r   <= 1'b0;
      acc_lo_r    <= '0;
      acc_hi_r    <= '0;
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= class_valid_r && class_last_r;
      if (class_valid_r) begin
        acc_any_r <= row_any && !class_last_r;
        acc_lo_r  <= row_lo;
        acc_hi_r  <= row_hi;
      end
    end
  end

  // A row with no position inside the image reports zero bounds
  always_ff @(posedge i_clk) begin
    if (class_valid_r && class_last_r) begin
      out_bounds_r.any <= row_any;
      out_bounds_r.lo  <= row_any ? row_lo : '0;
      out_bounds_r.hi  <= row_any ? row_hi : '0;
    end
  end

  assign o_valid  = out_valid_r;
  assign o_bounds = out_bounds_r;

`ifndef SYNTHESIS
  a_bounds_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && o_bounds.any |->
                   o_bounds.lo <= o_bounds.hi && o_bounds.hi < i_height);
`endif

endmodule
