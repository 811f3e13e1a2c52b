// Write DMA for the map, the histogram and the records of the reverse pass.
// Output pixels pass a skid buffer and are steered to the assembler that owns
// their row, and each complete burst joins one queue in completion order.
// Record bursts stay in the record RAMs of cnk_rev until they are complete and
// offered here. We take them with the two lanes taking turns and stream their
// beats from the lane's head FIFO. A burst is launched only when the AW
// register and the W sender are both free, so its address and first data beat
// are raised together and every launched burst is finished even after a stop.
// The histogram bursts follow once every map burst has been launched. In the
// coarse pass of a 384-level job the map path carries the guide rows and no
// histogram is counted or written.
module cnk_wdma
  import cnk_pkg::*;
  import cnk_wdma_pkg::*;
#(
    parameter int unsigned OUTSTANDING = WR_OUTSTANDING
) (
    input logic      i_clk,
    input logic      i_rst_n,
    // The unit reads only the size, the mode and its write regions.
    /* verilator lint_off UNUSEDSIGNAL */
    input cnk_desc_t i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      i_start,
    input logic      i_clear,
    input logic      i_stop_issue,
    input logic      i_rev,
    input logic      i_coarse,

    // Output pixels
    input  logic      i_opix_valid,
    output logic      o_opix_ready,
    input  cnk_opix_t i_opix,

    // Complete record bursts of the reverse pass, one port per lane
    input  logic     [LANES-1:0]            i_burst_valid,
    input  cnk_row_t [LANES-1:0]            i_burst_row,
    input  cnk_col_t [LANES-1:0]            i_burst_col,
    output logic     [LANES-1:0]            o_burst_take,
    input  logic     [LANES-1:0]            i_beat_valid,
    input  logic     [LANES-1:0][REC_W-1:0] i_beat,
    output logic     [LANES-1:0]            o_beat_pop,

    // AXI4 write address
    output logic                  o_awvalid,
    input  logic                  i_awready,
    output logic [  AXI_ID_W-1:0] o_awid,
    output logic [AXI_ADDR_W-1:0] o_awaddr,
    output logic [ AXI_LEN_W-1:0] o_awlen,
    output logic [           2:0] o_awsize,
    output logic [           1:0] o_awburst,

    // AXI4 write data
    output logic                  o_wvalid,
    input  logic                  i_wready,
    output logic [AXI_DATA_W-1:0] o_wdata,
    output logic [AXI_STRB_W-1:0] o_wstrb,
    output logic                  o_wlast,

    // AXI4 write response
    input  logic                i_bvalid,
    output logic                o_bready,
    input  logic [AXI_ID_W-1:0] i_bid,
    input  logic [         1:0] i_bresp,

    output logic         o_idle,
    output logic         o_done,
    output cnk_axi_err_t o_err,

    // Histogram RAM errors
    output cnk_ecc_evt_t o_ecc
);

  localparam int unsigned OUTSTANDING_W = $clog2(OUTSTANDING + 1);
  localparam int unsigned READY_DEPTH = ASSEMBLERS * HALVES;
  localparam int unsigned READY_W = $bits(cnk_wdma_burst_t);
  localparam int unsigned RESPONSE_W = BEAT_ADDR_W + 1;
  localparam int unsigned REC_BURSTS_W = ROW_W + COL_W - BURST_LEN_W;
  localparam logic [BURST_LEN_W-1:0] REC_LEN = BURST_LEN_W'(MAX_BURST_BEATS - 1);
  localparam logic [2:0] AXI_SIZE_16B = 3'd4;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  if (OUTSTANDING < 8) begin : g_outstanding_check
    $error("cnk_wdma needs OUTSTANDING >= 8");
  end

  logic                                                         active_r;
  logic            [          BEAT_ADDR_W-1:0]                  map_base_r;
  logic            [          BEAT_ADDR_W-1:0]                  map_stride_r;
  logic            [          BEAT_ADDR_W-1:0]                  scratch_base_r;
  logic            [          BEAT_ADDR_W-1:0]                  scratch_stride_r;

  // Input skid
  logic                                                         pix_valid;
  logic                                                         pix_ready;
  cnk_opix_t                                                    pix;
  logic            [    $bits(cnk_opix_t)-1:0]                  pix_bits;
  logic                                                         input_valid;
  logic                                                         input_ready;

  // Steering
  logic            [           ASSEMBLERS-1:0]                  row_busy;
  cnk_row_t        [           ASSEMBLERS-1:0]                  row_number;
  logic            [           ASSEMBLERS-1:0]                  row_ready;
  logic            [           ASSEMBLERS-1:0]                  row_owned;
  logic            [           ASSEMBLERS-1:0]                  row_push;
  logic            [          ASSEMBLER_W-1:0]                  target;
  logic                                                         target_usable;
  logic                                                         pix_fire;
  cnk_rowcnt_t                                                  rows_done_r;

  // Bursts from the assemblers
  logic            [           ASSEMBLERS-1:0]                  burst_valid;
  logic            [           ASSEMBLERS-1:0]                  burst_half;
  logic            [           ASSEMBLERS-1:0][BURST_LEN_W-1:0] burst_len;
  logic            [           ASSEMBLERS-1:0][BEAT_ADDR_W-1:0] burst_addr;
  logic            [           ASSEMBLERS-1:0][ AXI_DATA_W-1:0] row_read_data;
  logic            [           ASSEMBLERS-1:0]                  row_release;
  cnk_wdma_burst_t                                              ready_in;
  logic            [              READY_W-1:0]                  ready_head_bits;
  cnk_wdma_burst_t                                              ready_head;
  logic                                                         ready_full;
  logic                                                         ready_empty;
  logic            [$clog2(READY_DEPTH+1)-1:0]                  ready_count;

  // Histogram
  logic                                                         hist_count;
  logic                                                         hist_busy;
  logic                                                         hist_beat_valid;
  logic            [           AXI_DATA_W-1:0]                  hist_beat_data;
  logic                                                         hist_take;
  logic                                                         hist_phase_r;
  logic            [          HIST_LEFT_W-1:0]                  hist_left_r;
  logic            [          BEAT_ADDR_W-1:0]                  hist_addr_r;
  logic            [        BURST_BEATS_W-1:0]                  hist_to_boundary;
  logic            [        BURST_BEATS_W-1:0]                  hist_beats;
  logic                                                         map_flushed;

  // Record bursts
  logic                                                         rec_enable;
  logic            [                LANES-1:0]                  rec_lane_pending;
  logic            [                LANES-1:0][BEAT_ADDR_W-1:0] rec_addr;
  logic                                                         rec_turn_r;
  logic                                                         rec_lane;
  logic            [                LANES-1:0]                  rec_launch;
  logic            [                LANES-1:0]                  rec_sending;
  logic            [                LANES-1:0]                  rec_pop;
  logic            [         REC_BURSTS_W-1:0]                  rec_bursts_r;
  logic            [         REC_BURSTS_W-1:0]                  rec_answered_r;

  // Launch
  logic                                                         aw_free;
  logic                                                         w_free;
  logic                                                         launch_ok;
  logic                                                         launch_map;
  logic                                                         launch_hist;
  logic                                                         launch_rec;
  logic                                                         launch;
  logic            [          BEAT_ADDR_W-1:0]                  launch_addr;
  logic            [          BURST_LEN_W-1:0]                  launch_len;
  logic            [          ASSEMBLER_W-1:0]                  launch_assembler;
  logic                                                         launch_half;

  // AW register
  logic                                                         awvalid_r;
  logic                                                         aw_rec_r;
  logic            [          BEAT_ADDR_W-1:0]                  aw_beat_addr_r;
  logic            [          BURST_LEN_W-1:0]                  awlen_r;

  // W sender
  logic                                                         w_busy_r;
  logic                                                         w_hist_r;
  logic                                                         w_rec_r;
  logic            [          ASSEMBLER_W-1:0]                  w_assembler_r;
  logic                                                         w_half_r;
  logic            [          BURST_LEN_W-1:0]                  w_beat_r;
  logic            [          BURST_LEN_W-1:0]                  w_len_r;
  logic                                                         w_load;
  logic                                                         w_load_last;
  logic                                                         wvalid_r;
  logic                                                         wlast_r;
  logic            [           AXI_DATA_W-1:0]                  wdata_r;

  // Responses
  logic                                                         bready_r;
  logic                                                         b_fire;
  logic            [        OUTSTANDING_W-1:0]                  outstanding_r;
  logic            [        OUTSTANDING_W-1:0]                  outstanding_nxt;
  logic            [           RESPONSE_W-1:0]                  b_head_bits;
  logic            [          BEAT_ADDR_W-1:0]                  b_addr_head;
  logic                                                         b_rec_head;
  logic                                                         b_addr_full;
  logic                                                         b_addr_empty;
  logic            [        OUTSTANDING_W-1:0]                  b_addr_count;
  logic                                                         err_valid_r;
  logic            [                      1:0]                  err_resp_r;
  cnk_addr_t                                                    err_addr_r;
  logic                                                         done_r;

  // Job window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      active_r <= 1'b0;
    end else if (i_start) begin
      active_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_base_r       <= '0;
      map_stride_r     <= '0;
      scratch_base_r   <= '0;
      scratch_stride_r <= '0;
      rec_bursts_r     <= '0;
    end else if (i_start) begin
      map_base_r <= i_desc.map_base[AXI_ADDR_W-1:BEAT_SHIFT];
      map_stride_r <= i_desc.map_stride[AXI_ADDR_W-1:BEAT_SHIFT];
      scratch_base_r <= i_desc.scratch_base[AXI_ADDR_W-1:BEAT_SHIFT];
      scratch_stride_r <= i_desc.scratch_stride[AXI_ADDR_W-1:BEAT_SHIFT];
      rec_bursts_r     <= REC_BURSTS_W'(i_desc.height) *
          REC_BURSTS_W'(i_desc.width[COL_W-1:BURST_LEN_W]);
    end
  end

  // Input skid
  assign input_valid  = i_opix_valid && i_rst_n;
  assign o_opix_ready = input_ready && i_rst_n;

  cnk_skid #(
      .WIDTH($bits(cnk_opix_t))
  ) u_input (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_valid(input_valid),
      .o_ready(input_ready),
      .i_data (i_opix),
      .o_valid(pix_valid),
      .i_ready(pix_ready),
      .o_data (pix_bits)
  );

  assign pix = cnk_opix_t'(pix_bits);

  // Row steering
  always_comb begin
    for (int unsigned k = 0; k < ASSEMBLERS; k++) begin
      row_owned[k] = row_busy[k] && (row_number[k] == pix.row);
    end
    if (row_owned[1]) begin
      target = 1'b1;
    end else if (row_owned[0]) begin
      target = 1'b0;
    end else begin
      target = row_busy[0];
    end
    target_usable = (|row_owned) || !row_busy[target];
  end

  assign pix_ready = active_r && target_usable && row_ready[target];
  assign pix_fire  = pix_valid && pix_ready;

  for (genvar k = 0; k < ASSEMBLERS; k++) begin : g_row
    assign row_push[k] = pix_fire && (target == ASSEMBLER_W'(unsigned'(k)));
    assign row_release[k] = w_load_last && !w_hist_r && !w_rec_r &&
        (w_assembler_r == ASSEMBLER_W'(unsigned'(k)));

    cnk_wdma_row u_row (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_clear       (i_clear),
        .i_map_base    (map_base_r),
        .i_map_stride  (map_stride_r),
        .i_push        (row_push[k]),
        .i_pix         (pix),
        .o_busy        (row_busy[k]),
        .o_row         (row_number[k]),
        .o_ready       (row_ready[k]),
        .o_burst_valid (burst_valid[k]),
        .o_burst_half  (burst_half[k]),
        .o_burst_len   (burst_len[k]),
        .o_burst_addr  (burst_addr[k]),
        .i_release     (row_release[k]),
        .i_release_half(w_half_r),
        .i_read_half   (w_half_r),
        .i_read_beat   (w_beat_r),
        .o_read_data   (row_read_data[k])
    );
  end

  // Rows received
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      rows_done_r <= '0;
    end else if (pix_fire && pix.last) begin
      rows_done_r <= rows_done_r + ROWCNT_W'(1'b1);
    end
  end

  // Complete bursts in order
  always_comb begin
    ready_in.assembler = burst_valid[1] ? 1'b1 : 1'b0;
    ready_in.half = burst_half[ready_in.assembler];
    ready_in.len = burst_len[ready_in.assembler];
    ready_in.beat_addr = burst_addr[ready_in.assembler];
  end

  cnk_fifo #(
      .WIDTH(READY_W),
      .DEPTH(READY_DEPTH)
  ) u_ready (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push (|burst_valid),
      .i_wdata(ready_in),
      .o_full (ready_full),
      .i_pop  (launch_map),
      .o_rdata(ready_head_bits),
      .o_empty(ready_empty),
      .o_count(ready_count)
  );

  assign ready_head = cnk_wdma_burst_t'(ready_head_bits);

  // Record bursts, one offer per lane
  assign rec_enable = active_r && i_rev;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_rec
    assign rec_launch[lane] = launch_rec && (rec_lane == lane[0]);
    assign rec_sending[lane] = w_busy_r && w_rec_r && (w_assembler_r == ASSEMBLER_W'(lane));
    assign rec_pop[lane] = w_load && rec_sending[lane];

    cnk_wdma_rec u_rec (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_clear         (i_clear),
        .i_enable        (rec_enable),
        .i_scratch_base  (scratch_base_r),
        .i_scratch_stride(scratch_stride_r),
        .i_burst_valid   (i_burst_valid[lane]),
        .i_burst_row     (i_burst_row[lane]),
        .i_burst_col     (i_burst_col[lane]),
        .o_pending       (rec_lane_pending[lane]),
        .o_addr          (rec_addr[lane]),
        .i_launch        (rec_launch[lane])
    );
  end

  assign o_burst_take = rec_launch & {LANES{i_rst_n}};
  assign o_beat_pop = rec_pop & {LANES{i_rst_n}};

  // Lanes take turns, the lane that did not launch last goes first
  assign rec_lane = rec_lane_pending[rec_turn_r] ? rec_turn_r : !rec_turn_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      rec_turn_r <= 1'b0;
    end else if (launch_rec) begin
      rec_turn_r <= !rec_lane;
    end
  end

  // Histogram
  assign hist_count = pix_fire && !pix.data[CODE_INVALID_BIT] && !i_coarse;

  cnk_wdma_hist u_hist (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_zero      (i_start),
      .i_valid     (hist_count),
      .i_bin       (pix.data[DISP_INT_LSB+:HIST_INDEX_W]),
      .o_busy      (hist_busy),
      .i_drain     (hist_phase_r),
      .o_beat_valid(hist_beat_valid),
      .o_beat_data (hist_beat_data),
      .i_beat_take (hist_take),
      .o_ecc       (o_ecc)
  );

  assign map_flushed = active_r && (rows_done_r == ROWCNT_W'(i_desc.height)) &&
      !(|burst_valid) && ready_empty && !hist_busy;
  assign hist_to_boundary = BURST_BEATS_W'(MAX_BURST_BEATS) -
      BURST_BEATS_W'(hist_addr_r[BLOCK_SLOT_W-1:0]);
  assign hist_beats = (HIST_LEFT_W'(hist_to_boundary) < hist_left_r) ? hist_to_boundary :
      BURST_BEATS_W'(hist_left_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      hist_phase_r <= 1'b0;
      hist_left_r  <= i_coarse ? '0 : HIST_LEFT_W'(HIST_BEATS);
      hist_addr_r  <= i_desc.hist_base[AXI_ADDR_W-1:BEAT_SHIFT];
    end else begin
      if (map_flushed) begin
        hist_phase_r <= 1'b1;
      end
      if (launch_hist) begin
        hist_left_r <= hist_left_r - HIST_LEFT_W'(hist_beats);
        hist_addr_r <= hist_addr_r + BEAT_ADDR_W'(hist_beats);
      end
    end
  end

  // Launch
  assign aw_free = !awvalid_r || i_awready;
  assign w_free = !w_busy_r || w_load_last;
  assign launch_ok = active_r && !i_stop_issue && !i_clear && aw_free && w_free &&
      (outstanding_r < OUTSTANDING_W'(OUTSTANDING));
  assign launch_map = launch_ok && !ready_empty;
  assign launch_hist = launch_ok && ready_empty && hist_phase_r && (hist_left_r != '0);
  assign launch_rec = launch_ok && ready_empty && !hist_phase_r && (|rec_lane_pending);
  assign launch = launch_map || launch_hist || launch_rec;

  always_comb begin
    if (launch_map) begin
      launch_addr = ready_head.beat_addr;
      launch_len  = ready_head.len;
    end else if (launch_rec) begin
      launch_addr = rec_addr[rec_lane];
      launch_len  = REC_LEN;
    end else begin
      launch_addr = hist_addr_r;
      launch_len  = BURST_LEN_W'(hist_beats - BURST_BEATS_W'(1'b1));
    end
  end

  // AW register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r      <= 1'b0;
      aw_rec_r       <= 1'b0;
      aw_beat_addr_r <= '0;
      awlen_r        <= '0;
    end else if (launch) begin
      awvalid_r      <= 1'b1;
      aw_rec_r       <= launch_rec;
      aw_beat_addr_r <= launch_addr;
      awlen_r        <= launch_len;
    end else if (i_awready) begin
      awvalid_r <= 1'b0;
    end
  end

  // VALID and READY are gated with the reset so that no transfer can happen in
  // the first cycle of a reset, before the flops have seen it.
  assign o_awvalid = awvalid_r && i_rst_n;
  assign o_awid = aw_rec_r ? WID_REC : WID_MAP;
  assign o_awaddr = {aw_beat_addr_r, BEAT_SHIFT'(1'b0)};
  assign o_awlen = AXI_LEN_W'(awlen_r);
  assign o_awsize = AXI_SIZE_16B;
  assign o_awburst = AXI_BURST_INCR;

  // Record bursts name their lane in the assembler field
  assign launch_assembler = launch_rec ? rec_lane : ready_head.assembler;
  assign launch_half = launch_rec ? 1'b0 : ready_head.half;

  // W sender, histogram beats come from the queue in beat order
  assign w_load = w_busy_r && (!wvalid_r || i_wready) && (!w_hist_r || hist_beat_valid);
  assign w_load_last = w_load && (w_beat_r == w_len_r);
  assign hist_take = w_load && w_hist_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_busy_r      <= 1'b0;
      w_hist_r      <= 1'b0;
      w_rec_r       <= 1'b0;
      w_assembler_r <= '0;
      w_half_r      <= 1'b0;
      w_beat_r      <= '0;
      w_len_r       <= '0;
    end else if (launch) begin
      w_busy_r      <= 1'b1;
      w_hist_r      <= launch_hist;
      w_rec_r       <= launch_rec;
      w_assembler_r <= launch_assembler;
      w_half_r      <= launch_half;
      w_beat_r      <= '0;
      w_len_r       <= launch_len;
    end else if (w_load) begin
      w_busy_r <= !w_load_last;
      w_beat_r <= w_beat_r + BURST_LEN_W'(1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wvalid_r <= 1'b0;
      wlast_r  <= 1'b0;
    end else if (w_load) begin
      wvalid_r <= 1'b1;
      wlast_r  <= w_load_last;
    end else if (i_wready) begin
      wvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_load) begin
      if (w_hist_r) begin
        wdata_r <= hist_beat_data;
      end else if (w_rec_r) begin
        wdata_r <= i_beat[w_assembler_r];
      end else begin
        wdata_r <= row_read_data[w_assembler_r];
      end
    end
  end

  assign o_wvalid = wvalid_r && i_rst_n;
  assign o_wdata  = wdata_r;
  assign o_wstrb  = '1;
  assign o_wlast  = wlast_r;

  // Responses
  assign b_fire   = i_bvalid && o_bready;

  always_comb begin
    outstanding_nxt = outstanding_r;
    if (launch) begin
      outstanding_nxt = outstanding_nxt + OUTSTANDING_W'(1'b1);
    end
    if (b_fire) begin
      outstanding_nxt = outstanding_nxt - OUTSTANDING_W'(1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bready_r      <= 1'b0;
      outstanding_r <= '0;
    end else begin
      bready_r      <= 1'b1;
      outstanding_r <= outstanding_nxt;
    end
  end

  // Responses of one pass all carry the same ID, so they come back in
  // launch order.
  cnk_fifo #(
      .WIDTH(RESPONSE_W),
      .DEPTH(OUTSTANDING)
  ) u_response_addr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (launch),
      .i_wdata({launch_rec, launch_addr}),
      .o_full (b_addr_full),
      .i_pop  (b_fire),
      .o_rdata(b_head_bits),
      .o_empty(b_addr_empty),
      .o_count(b_addr_count)
  );

  assign {b_rec_head, b_addr_head} = b_head_bits;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      rec_answered_r <= '0;
    end else if (b_fire && b_rec_head) begin
      rec_answered_r <= rec_answered_r + REC_BURSTS_W'(1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      err_resp_r  <= AXI_RESP_OKAY;
      err_addr_r  <= '0;
    end else begin
      err_valid_r <= b_fire && i_bresp[1];
      if (b_fire) begin
        err_resp_r <= i_bresp;
        err_addr_r <= {b_addr_head, BEAT_SHIFT'(1'b0)};
      end
    end
  end

  assign o_bready = bready_r && i_rst_n;
  assign o_err = '{valid: err_valid_r, resp: err_resp_r, addr: err_addr_r};

  // Completion
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      done_r <= 1'b0;
    end else if (i_rev ? (rec_answered_r == rec_bursts_r) && active_r :
                 hist_phase_r && (hist_left_r == '0) && (outstanding_r == '0)) begin
      done_r <= 1'b1;
    end
  end

  assign o_done = done_r;
  assign o_idle = (outstanding_r == '0) && !awvalid_r && !wvalid_r && !w_busy_r;

  // Assertions
`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_awvalid && !i_awready |=> o_awvalid && $stable(
      o_awaddr
  ) && $stable(
      o_awlen
  ));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wvalid && !i_wready |=> o_wvalid && $stable(
      o_wdata
  ) && $stable(
      o_wlast
  ));

  a_aw_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_awvalid |-> {1'b0, o_awaddr[7:4]} + {1'b0, o_awlen[3:0]} < 5'd16 &&
                   o_awlen < AXI_LEN_W'(MAX_BURST_BEATS));

  a_no_launch_when_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch |-> !i_stop_issue);

  a_outstanding_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   outstanding_r <= OUTSTANDING_W'(OUTSTANDING) && outstanding_r == b_addr_count);

  a_no_response_unasked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_fire |-> !b_addr_empty);

  a_response_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   b_fire |-> i_bid == (b_rec_head ? WID_REC : WID_MAP));

  a_records_in_reverse_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   launch |-> launch_rec == (i_rev && !launch_map && !launch_hist));

  a_record_launch_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   launch_rec |-> launch_addr[BLOCK_SLOT_W-1:0] == '0);

  a_no_histogram_in_coarse_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_coarse && active_r |-> !hist_count && !launch_hist);

  a_coarse_pass_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && active_r && !i_start && !i_clear |-> $stable(
      i_coarse
  ));

  a_record_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rec_answered_r <= rec_bursts_r || !i_rev);

  // A lane offers no burst while its taken burst still has beats to send, and
  // has the next beat ready in every one of those cycles, so W has no gaps
  for (genvar lane = 0; lane < LANES; lane++) begin : g_rec_check
    a_no_offer_while_sending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     rec_sending[lane] |-> !i_burst_valid[lane]);

    a_beat_ready_while_sending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     rec_sending[lane] |-> i_beat_valid[lane]);

    a_take_after_last_pop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     rec_launch[lane] |-> !rec_sending[lane]);
  end

  a_pop_only_record_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (|o_beat_pop) |-> w_load && w_rec_r && $onehot(
      o_beat_pop
  ));

  c_both_lanes_offer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (&rec_lane_pending) && launch_rec);

  // A new row may arrive while the assemblers still hold finished rows, and it
  // then waits for one of them to drain
  c_third_row_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  pix_valid && active_r && !(|row_owned) && !pix_ready);

  a_row_in_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pix_fire |-> pix.row < i_desc.height &&
                   pix.last == (pix.col == i_desc.width - cnk_col_t'(1'b1)));

  a_one_burst_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&burst_valid));

  a_ready_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (|burst_valid) |-> !ready_full && 32'(ready_count) < READY_DEPTH);

  a_response_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch |-> !b_addr_full);

  a_clear_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> o_idle);

  // W beat count of every burst against its launched length
  localparam int unsigned CHECK_DEPTH = 4;
  localparam int unsigned CHECK_PTR_W = 2;
  logic [BURST_LEN_W-1:0] check_len_r[CHECK_DEPTH];
  logic [CHECK_PTR_W-1:0] check_wr_r;
  logic [CHECK_PTR_W-1:0] check_rd_r;
  logic [CHECK_PTR_W:0] check_count_r;
  logic [BURST_LEN_W-1:0] check_beats_r;
  logic w_fire;

  assign w_fire = o_wvalid && i_wready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_wr_r    <= '0;
      check_rd_r    <= '0;
      check_count_r <= '0;
      check_beats_r <= '0;
    end else begin
      if (launch) begin
        check_len_r[check_wr_r] <= launch_len;
        check_wr_r <= check_wr_r + CHECK_PTR_W'(1'b1);
      end
      if (w_fire) begin
        check_beats_r <= o_wlast ? '0 : check_beats_r + BURST_LEN_W'(1'b1);
      end
      if (w_fire && o_wlast) begin
        check_rd_r <= check_rd_r + CHECK_PTR_W'(1'b1);
      end
      check_count_r <= check_count_r + (CHECK_PTR_W + 1)'(launch) -
          (CHECK_PTR_W + 1)'(w_fire && o_wlast);
    end
  end

  a_w_bursts_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(check_count_r) < CHECK_DEPTH && (!o_wvalid || check_count_r != '0));

  a_wlast_matches_awlen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wvalid |-> o_wlast == (check_beats_r == check_len_r[check_rd_r]));
`endif

endmodule
