// Proof harness of cnk_wdma: every launched write burst has its W beats and
// its response before the unit reports idle. The script names the row
// assemblers, the record offers and the histogram as cut points, but
// read_slang elaborates flat, so they stay in the proof.
module cnk_wdma_formal
  import cnk_pkg::*;
#(
    parameter int unsigned OUTSTANDING = 8
) (
    input logic                                i_clk,
    input logic                                i_rst_n,
    input cnk_desc_t                           i_desc,
    input logic                                i_start,
    input logic                                i_clear,
    input logic                                i_stop_issue,
    input logic                                i_rev,
    input logic                                i_opix_valid,
    input cnk_opix_t                           i_opix,
    input logic      [   LANES-1:0]            i_burst_valid,
    input cnk_row_t  [   LANES-1:0]            i_burst_row,
    input cnk_col_t  [   LANES-1:0]            i_burst_col,
    input logic      [   LANES-1:0]            i_beat_valid,
    input logic      [   LANES-1:0][REC_W-1:0] i_beat,
    input logic                                i_awready,
    input logic                                i_wready,
    input logic                                i_bvalid,
    input logic      [AXI_ID_W-1:0]            i_bid,
    input logic      [         1:0]            i_bresp
);

  localparam int unsigned COUNT_W = $clog2(OUTSTANDING + 1);

  logic                          opix_ready;
  logic         [     LANES-1:0] burst_take;
  logic         [     LANES-1:0] beat_pop;
  logic                          awvalid;
  logic         [  AXI_ID_W-1:0] awid;
  logic         [AXI_ADDR_W-1:0] awaddr;
  logic         [ AXI_LEN_W-1:0] awlen;
  logic         [           2:0] awsize;
  logic         [           1:0] awburst;
  logic                          wvalid;
  logic         [AXI_DATA_W-1:0] wdata;
  logic         [AXI_STRB_W-1:0] wstrb;
  logic                          wlast;
  logic                          bready;
  logic                          idle;
  logic                          done;
  cnk_axi_err_t                  err;

  cnk_wdma #(
      .OUTSTANDING(OUTSTANDING)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_desc       (i_desc),
      .i_start      (i_start),
      .i_clear      (i_clear),
      .i_stop_issue (i_stop_issue),
      .i_rev        (i_rev),
      .i_coarse     (1'b0),
      .i_opix_valid (i_opix_valid),
      .o_opix_ready (opix_ready),
      .i_opix       (i_opix),
      .i_burst_valid(i_burst_valid),
      .i_burst_row  (i_burst_row),
      .i_burst_col  (i_burst_col),
      .o_burst_take (burst_take),
      .i_beat_valid (i_beat_valid),
      .i_beat       (i_beat),
      .o_beat_pop   (beat_pop),
      .o_awvalid    (awvalid),
      .i_awready    (i_awready),
      .o_awid       (awid),
      .o_awaddr     (awaddr),
      .o_awlen      (awlen),
      .o_awsize     (awsize),
      .o_awburst    (awburst),
      .o_wvalid     (wvalid),
      .i_wready     (i_wready),
      .o_wdata      (wdata),
      .o_wstrb      (wstrb),
      .o_wlast      (wlast),
      .i_bvalid     (i_bvalid),
      .o_bready     (bready),
      .i_bid        (i_bid),
      .i_bresp      (i_bresp),
      .o_idle       (idle),
      .o_done       (done),
      .o_err        (err)
  );

  // Reset in the first cycle, free afterwards
  logic first_cycle = 1'b1;
  always_ff @(posedge i_clk) first_cycle <= 1'b0;

  // Bursts seen at the ports: addresses and last data beats not yet answered
  logic [COUNT_W-1:0] address_open_r;
  logic [COUNT_W-1:0] data_open_r;
  logic aw_fire;
  logic last_fire;
  logic b_fire;

  assign aw_fire = awvalid && i_awready;
  assign last_fire = wvalid && i_wready && wlast;
  assign b_fire = i_bvalid && bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      address_open_r <= '0;
      data_open_r <= '0;
    end else begin
      address_open_r <= address_open_r + COUNT_W'(aw_fire) - COUNT_W'(b_fire);
      data_open_r <= data_open_r + COUNT_W'(last_fire) - COUNT_W'(b_fire);
    end
  end

  // Contract of cnk_safe and of the memory, which answers a burst only after
  // its address and its last data beat
  always_comb begin
    if (first_cycle) begin
      assume (!i_rst_n);
    end
    assume (!i_start || idle);
    assume (!i_clear || idle);
    assume (!(i_start && i_clear));
    assume (!i_bvalid || (address_open_r != '0 && data_open_r != '0));
    assume (!i_bvalid || i_bid == (u_dut.b_rec_head ? WID_REC : WID_MAP));
  end

  // Every launched burst is finished and answered once the unit is idle
  always_comb begin
    if (i_rst_n && !first_cycle) begin
      a_idle_all_answered : assert (!idle || (address_open_r == '0 && data_open_r == '0));
      a_outstanding_limit : assert (32'(address_open_r) <= OUTSTANDING);
      a_write_id : assert (!awvalid || awid == WID_MAP || awid == WID_REC);
    end
  end

  // Induction helpers
  logic [31:0] data_pending;
  assign data_pending = 32'(u_dut.w_busy_r) + 32'(u_dut.wvalid_r && u_dut.wlast_r);

  always_comb begin
    if (i_rst_n && !first_cycle) begin
      h_address : assert (32'(u_dut.outstanding_r) == 32'(address_open_r) + 32'(u_dut.awvalid_r));
      h_data : assert (32'(u_dut.outstanding_r) == 32'(data_open_r) + data_pending);
      h_limit : assert (32'(u_dut.outstanding_r) <= OUTSTANDING);
      h_response_queue : assert (u_dut.u_response_addr.count_r == u_dut.outstanding_r);
      h_sender : assert (!u_dut.w_busy_r || u_dut.w_beat_r <= u_dut.w_len_r);
    end
  end

endmodule
