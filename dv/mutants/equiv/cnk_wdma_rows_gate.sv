// cnk_wdma fed the way cnk_post and cnk_csr feed it: a descriptor held for the
// job, with a width that is a multiple of 16, and each row's pixels in column
// order with at most two neighbouring rows interleaved, up to the last row. A
// free input picks the row of each pixel. A new start waits until every pixel
// has left the input skid. The map is written in a forward pass, so i_rev is
// held low and no record burst is offered.
module cnk_wdma_rows_gate
  import cnk_pkg::*;
#(
    parameter int unsigned OPIX_DATA_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input cnk_desc_t i_desc,
    input logic      i_start,
    input logic      i_clear,
    input logic      i_stop_issue,

    input  logic                   i_opix_valid,
    input  logic                   i_opix_upper,
    input  logic [OPIX_DATA_W-1:0] i_opix_data,
    output logic                   o_opix_ready,

    output logic                  o_awvalid,
    input  logic                  i_awready,
    output logic [  AXI_ID_W-1:0] o_awid,
    output logic [AXI_ADDR_W-1:0] o_awaddr,
    output logic [ AXI_LEN_W-1:0] o_awlen,
    output logic [           2:0] o_awsize,
    output logic [           1:0] o_awburst,

    output logic                  o_wvalid,
    input  logic                  i_wready,
    output logic [AXI_DATA_W-1:0] o_wdata,
    output logic [AXI_STRB_W-1:0] o_wstrb,
    output logic                  o_wlast,

    input  logic                i_bvalid,
    output logic                o_bready,
    input  logic [AXI_ID_W-1:0] i_bid,
    input  logic [         1:0] i_bresp,

    output logic         o_idle,
    output logic         o_done,
    output cnk_axi_err_t o_err,
    output cnk_ecc_evt_t o_ecc
);

  localparam int unsigned WIDTH_STEP_W = 4;

  cnk_desc_t             start_desc;
  cnk_desc_t             desc_r;
  cnk_desc_t             desc;
  logic                  start;
  logic                  job_r;
  cnk_rowcnt_t           lower_row_r;
  cnk_col_t              lower_col_r;
  logic        [COL_W:0] upper_col_r;
  cnk_rowcnt_t           height;
  logic                  lower_open;
  logic                  upper_open;
  logic                  take_upper;
  cnk_rowcnt_t           pixel_row;
  cnk_col_t              pixel_col;
  logic                  pixel_last;
  logic                  pixel_valid;
  logic                  accept;
  cnk_opix_t             pixel;
  logic      [LANES-1:0] burst_take;
  logic      [LANES-1:0] beat_pop;

  // Legal descriptor at a start
  always_comb begin
    start_desc = i_desc;
    start_desc.width = {i_desc.width[COL_W-1:WIDTH_STEP_W], WIDTH_STEP_W'(0)};
    if (start_desc.width == '0) begin
      start_desc.width = COL_W'(16);
    end
    if (i_desc.height == '0) begin
      start_desc.height = ROW_W'(1);
    end
  end

  assign height = ROWCNT_W'(desc_r.height);
  assign start  = i_start && !i_clear && (!job_r || (lower_row_r == height && !u_wdma.pix_valid));
  assign desc   = start ? start_desc : desc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_r        <= '0;
      desc_r.width  <= COL_W'(16);
      desc_r.height <= ROW_W'(1);
    end else if (start) begin
      desc_r <= start_desc;
    end
  end

  // Two rows in flight, the upper one marked finished with a column of W
  assign lower_open = job_r && (lower_row_r < height);
  assign upper_open = job_r && (lower_row_r + ROWCNT_W'(1) < height)
      && (upper_col_r != (COL_W + 1)'(desc_r.width));
  assign take_upper = upper_open && (i_opix_upper || !lower_open);
  assign pixel_row = take_upper ? lower_row_r + ROWCNT_W'(1) : lower_row_r;
  assign pixel_col = take_upper ? COL_W'(upper_col_r) : lower_col_r;
  assign pixel_last = pixel_col == desc_r.width - COL_W'(1);
  assign pixel_valid = i_opix_valid && (lower_open || upper_open);
  assign accept = pixel_valid && o_opix_ready;

  always_comb begin
    pixel      = '0;
    pixel.row  = ROW_W'(pixel_row);
    pixel.col  = pixel_col;
    pixel.last = pixel_last;
    pixel.data = i_opix_data;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      job_r       <= 1'b0;
      lower_row_r <= '0;
      lower_col_r <= '0;
      upper_col_r <= '0;
    end else if (start) begin
      job_r       <= 1'b1;
      lower_row_r <= '0;
      lower_col_r <= '0;
      upper_col_r <= '0;
    end else if (accept) begin
      if (take_upper) begin
        upper_col_r <= upper_col_r + (COL_W + 1)'(1);
      end else if (!pixel_last) begin
        lower_col_r <= lower_col_r + COL_W'(1);
      end else if (upper_col_r == (COL_W + 1)'(desc_r.width)) begin
        lower_row_r <= lower_row_r + ROWCNT_W'(2);
        lower_col_r <= '0;
        upper_col_r <= '0;
      end else begin
        lower_row_r <= lower_row_r + ROWCNT_W'(1);
        lower_col_r <= COL_W'(upper_col_r);
        upper_col_r <= '0;
      end
    end
  end

  cnk_wdma u_wdma (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_desc      (desc),
      .i_start     (start),
      .i_clear     (i_clear),
      .i_stop_issue(i_stop_issue),
      .i_rev       (1'b0),
      .i_coarse    (1'b0),
      .i_opix_valid(pixel_valid),
      .o_opix_ready(o_opix_ready),
      .i_opix      (pixel),
      .i_burst_valid('0),
      .i_burst_row  ('0),
      .i_burst_col  ('0),
      .o_burst_take (burst_take),
      .i_beat_valid ('0),
      .i_beat       ('0),
      .o_beat_pop   (beat_pop),
      .o_awvalid   (o_awvalid),
      .i_awready   (i_awready),
      .o_awid      (o_awid),
      .o_awaddr    (o_awaddr),
      .o_awlen     (o_awlen),
      .o_awsize    (o_awsize),
      .o_awburst   (o_awburst),
      .o_wvalid    (o_wvalid),
      .i_wready    (i_wready),
      .o_wdata     (o_wdata),
      .o_wstrb     (o_wstrb),
      .o_wlast     (o_wlast),
      .i_bvalid    (i_bvalid),
      .o_bready    (o_bready),
      .i_bid       (i_bid),
      .i_bresp     (i_bresp),
      .o_idle      (o_idle),
      .o_done      (o_done),
      .o_err       (o_err),
      .o_ecc       (o_ecc)
  );

endmodule
