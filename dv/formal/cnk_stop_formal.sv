// Proof harness of the stop after an event: the sequencer of cnk_safe with
// both DMA units. The script names the ECC counters, the signatures, the
// write row assemblers and the histogram as cut points, but read_slang
// elaborates flat, so they stay in the proof.
module cnk_stop_formal
  import cnk_pkg::*;
#(
    parameter int unsigned OUTSTANDING  = 8,
    parameter int unsigned STREAM_DEPTH = 2
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_head_valid,
    input cnk_desc_t                    i_head_desc,
    input logic                         i_head_ok,
    input logic                         i_stop,
    input logic                         i_abort_req,
    input logic        [           7:0] i_abort_tag,
    input logic                         i_stat_room,
    input logic                         i_arready,
    input logic                         i_rvalid,
    input logic        [  AXI_ID_W-1:0] i_rid,
    input logic        [AXI_DATA_W-1:0] i_rdata,
    input logic        [           1:0] i_rresp,
    input logic                         i_rlast,
    input cnk_rowcnt_t                  i_left_rows_allowed,
    input cnk_rowcnt_t                  i_right_rows_allowed,
    input cnk_rowcnt_t                  i_lmesh_rows_allowed,
    input cnk_rowcnt_t                  i_rmesh_rows_allowed,
    input logic                         i_opix_valid,
    input cnk_opix_t                    i_opix,
    input logic                         i_awready,
    input logic                         i_wready,
    input logic                         i_bvalid,
    input logic        [  AXI_ID_W-1:0] i_bid,
    input logic        [           1:0] i_bresp
);

  localparam int unsigned COUNT_W = $clog2(OUTSTANDING + 1);
  localparam int unsigned STREAMS = 4;

  // Sequencer
  logic head_pop;
  logic stat_push;
  cnk_status_t stat_entry;
  logic busy;
  logic idle;
  logic halted;
  logic [7:0] run_tag;
  cnk_desc_t desc;
  logic start;
  logic clear;
  logic stop_issue;
  logic rd_idle;
  cnk_axi_err_t rd_err;
  logic wr_idle;
  cnk_axi_err_t wr_err;
  logic map_done;
  logic [ECC_SOURCES-1:0][ECC_COUNT_W-1:0] ecc_corr_count;
  logic [ECC_SOURCES-1:0][ECC_COUNT_W-1:0] ecc_uncorr_count;
  logic ecc_event;

  cnk_safe u_safe (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_head_valid      (i_head_valid),
      .i_head_desc       (i_head_desc),
      .i_head_ok         (i_head_ok),
      .o_head_pop        (head_pop),
      .i_stop            (i_stop),
      .i_abort_req       (i_abort_req),
      .i_abort_tag       (i_abort_tag),
      .i_stat_room       (i_stat_room),
      .o_stat_push       (stat_push),
      .o_stat_entry      (stat_entry),
      .o_busy            (busy),
      .o_idle            (idle),
      .o_halted          (halted),
      .o_run_tag         (run_tag),
      .o_desc            (desc),
      .o_start           (start),
      .o_clear           (clear),
      .o_stop_issue      (stop_issue),
      .o_rev             (),
      .i_rd_idle         (rd_idle),
      .i_rd_err          (rd_err),
      .i_wr_idle         (wr_idle),
      .i_wr_err          (wr_err),
      .i_map_done        (map_done),
      .i_ecc             ('0),
      .i_ecc_clear       (1'b0),
      .o_ecc_corr_count  (ecc_corr_count),
      .o_ecc_uncorr_count(ecc_uncorr_count),
      .o_ecc_event       (ecc_event),
      .i_rect_left_fire  (1'b0),
      .i_rect_left_pix   ('0),
      .i_rect_right_fire (1'b0),
      .i_rect_right_pix  ('0),
      .i_opix_fire       (1'b0),
      .i_opix            ('0),
      .i_rec_mismatch    (1'b0),
      .i_rec_beat        ('0)
  );

  // Read DMA
  logic                       arvalid;
  logic      [  AXI_ID_W-1:0] arid;
  logic      [AXI_ADDR_W-1:0] araddr;
  logic      [ AXI_LEN_W-1:0] arlen;
  logic      [           2:0] arsize;
  logic      [           1:0] arburst;
  logic                       rready;
  cnk_beat_t                  left_beat;
  cnk_beat_t                  right_beat;
  cnk_beat_t                  lmesh_beat;
  cnk_beat_t                  rmesh_beat;

  cnk_rdma #(
      .OUTSTANDING (OUTSTANDING),
      .STREAM_DEPTH(STREAM_DEPTH),
      .MESH_DEPTH  (STREAM_DEPTH)
  ) u_rdma (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_desc              (desc),
      .i_start             (start),
      .i_clear             (clear),
      .i_stop_issue        (stop_issue),
      .i_rev               (1'b0),
      .i_coarse            (1'b0),
      .o_arvalid           (arvalid),
      .i_arready           (i_arready),
      .o_arid              (arid),
      .o_araddr            (araddr),
      .o_arlen             (arlen),
      .o_arsize            (arsize),
      .o_arburst           (arburst),
      .i_rvalid            (i_rvalid),
      .o_rready            (rready),
      .i_rid               (i_rid),
      .i_rdata             (i_rdata),
      .i_rresp             (i_rresp),
      .i_rlast             (i_rlast),
      .o_left_beat         (left_beat),
      .i_left_rows_allowed (i_left_rows_allowed),
      .o_right_beat        (right_beat),
      .i_right_rows_allowed(i_right_rows_allowed),
      .o_lmesh_beat        (lmesh_beat),
      .i_lmesh_rows_allowed(i_lmesh_rows_allowed),
      .o_rmesh_beat        (rmesh_beat),
      .i_rmesh_rows_allowed(i_rmesh_rows_allowed),
      .o_rec_beat          (),
      .i_rec_allowed       ('0),
      .i_guide_allowed     ('0),
      .o_idle              (rd_idle),
      .o_err               (rd_err)
  );

  // Write DMA
  logic                  opix_ready;
  logic                  awvalid;
  logic [  AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [ AXI_LEN_W-1:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  wvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  bready;

  cnk_wdma #(
      .OUTSTANDING(OUTSTANDING)
  ) u_wdma (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_desc       (desc),
      .i_start      (start),
      .i_clear      (clear),
      .i_stop_issue (stop_issue),
      .i_rev        (1'b0),
      .i_coarse     (1'b0),
      .i_opix_valid (i_opix_valid),
      .o_opix_ready (opix_ready),
      .i_opix       (i_opix),
      .i_burst_valid('0),
      .i_burst_row  ('0),
      .i_burst_col  ('0),
      .o_burst_take (),
      .i_beat_valid ('0),
      .i_beat       ('0),
      .o_beat_pop   (),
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
      .o_idle       (wr_idle),
      .o_done       (map_done),
      .o_err        (wr_err)
  );

  // Reset in the first cycle, free afterwards
  logic first_cycle = 1'b1;
  always_ff @(posedge i_clk) first_cycle <= 1'b0;

  // Bursts open at the ports
  logic [STREAMS-1:0][COUNT_W-1:0] reads_open_r;
  logic [COUNT_W-1:0] address_open_r;
  logic [COUNT_W-1:0] data_open_r;
  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic last_fire;
  logic b_fire;

  assign ar_fire = arvalid && i_arready;
  assign r_fire = i_rvalid && rready;
  assign aw_fire = awvalid && i_awready;
  assign last_fire = wvalid && i_wready && wlast;
  assign b_fire = i_bvalid && bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_open_r <= '0;
      address_open_r <= '0;
      data_open_r <= '0;
    end else begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        reads_open_r[s] <= reads_open_r[s] + COUNT_W'(ar_fire && arid == AXI_ID_W'(s))
            - COUNT_W'(r_fire && i_rlast && i_rid == AXI_ID_W'(s));
      end
      address_open_r <= address_open_r + COUNT_W'(aw_fire) - COUNT_W'(b_fire);
      data_open_r <= data_open_r + COUNT_W'(last_fire) - COUNT_W'(b_fire);
    end
  end

  // Contract of the memory and of the status queue
  always_comb begin
    if (first_cycle) begin
      assume (!i_rst_n);
    end
    assume (!i_rvalid || (i_rid < AXI_ID_W'(STREAMS) && reads_open_r[i_rid[1:0]] != '0));
    assume (!i_bvalid || (address_open_r != '0 && data_open_r != '0 && i_bid == WID_MAP));
  end

  // Events of the running job at the ports, and the watchdog expiry and the
  // abort at the sequencer, which sees the ABORT write in its access phase
  logic event_now;
  logic armed_r;
  logic [2:0] since_r;
  logic late_read_r;
  logic new_ar;
  logic new_aw;
  logic ar_fire_r;

  assign event_now = busy && ((r_fire && i_rresp[1]) || (b_fire && i_bresp[1])
      || u_safe.watchdog_fault || u_safe.abort_match);
  logic ar_stalled_r;
  logic aw_stalled_r;

  // A raised valid stays up until its handshake, so a valid that did not
  // stall in the previous cycle is a new burst
  assign new_ar = arvalid && !ar_stalled_r;
  assign new_aw = awvalid && !aw_stalled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= 1'b0;
      since_r <= '0;
      late_read_r <= 1'b0;
      ar_stalled_r <= 1'b0;
      aw_stalled_r <= 1'b0;
      ar_fire_r <= 1'b0;
    end else begin
      ar_stalled_r <= arvalid && !i_arready;
      aw_stalled_r <= awvalid && !i_awready;
      ar_fire_r <= ar_fire;
      // An event in the clear between the two passes of an eight-path job
      // arms the check too
      if (event_now && !armed_r) begin
        armed_r <= 1'b1;
        since_r <= 3'd1;
      end else if (clear) begin
        armed_r <= 1'b0;
        since_r <= '0;
        late_read_r <= 1'b0;
      end else if (armed_r) begin
        if (since_r != 3'd7) begin
          since_r <= since_r + 3'd1;
        end
        if (since_r > 3'd3 && new_ar) begin
          late_read_r <= 1'b1;
        end
      end
    end
  end

  // No new AR or AW more than 3 cycles after the event, except the one read
  // burst that waited in the AR queue behind a stalled AR
  always_comb begin
    if (i_rst_n && !first_cycle) begin
      if (armed_r && since_r > 3'd3) begin
        a_no_late_write : assert (!new_aw);
        a_late_read_follows_handshake : assert (!new_ar || (ar_fire_r && !late_read_r));
      end
    end
  end

  // Induction helpers
  always_comb begin
    if (i_rst_n && !first_cycle) begin
      h_read_total :
      assert (32'(u_rdma.outstanding_r) == 32'(reads_open_r[0]) + 32'(reads_open_r[1])
                             + 32'(reads_open_r[2]) + 32'(reads_open_r[3])
                             + 32'(u_rdma.u_ar.out_valid_r) + 32'(u_rdma.u_ar.skid_valid_r)
                             + 32'(u_rdma.in_valid_r && u_rdma.in_last_r));
      h_read_limit : assert (32'(u_rdma.outstanding_r) <= OUTSTANDING);
      h_read_stage : assert (!u_rdma.in_valid_r || u_rdma.in_id_r < AXI_ID_W'(STREAMS));
      h_read_queue_ids :
      assert ((!u_rdma.u_ar.out_valid_r || 32'(u_rdma.u_ar.out_data_r[u_rdma.AR_W-1-:3]) < STREAMS)
              && (!u_rdma.u_ar.skid_valid_r
                  || 32'(u_rdma.u_ar.skid_data_r[u_rdma.AR_W-1-:3]) < STREAMS));
      h_records_idle :
      assert (u_rdma.push_r[STREAMS+:LANES] == '0 && u_rdma.beat_count_r[STREAMS] == '0
              && u_rdma.beat_count_r[STREAMS+1] == '0);
      h_record_credit_a : assert (u_rdma.g_rec[0].u_stream.allowed_r == '0);
      h_record_credit_b : assert (u_rdma.g_rec[1].u_stream.allowed_r == '0);
      h_write_address :
      assert (32'(u_wdma.outstanding_r) == 32'(address_open_r) + 32'(u_wdma.awvalid_r));
      h_write_data :
      assert (32'(u_wdma.outstanding_r) == 32'(data_open_r) + 32'(u_wdma.w_busy_r)
                             + 32'(u_wdma.wvalid_r && u_wdma.wlast_r));
      h_write_limit : assert (32'(u_wdma.outstanding_r) <= OUTSTANDING);
      h_stop_draining : assert (!(u_safe.state_r == 3'd3) || (rd_idle && wr_idle));
      h_state : assert (u_safe.state_r <= 3'd6);
      h_clear_idle : assert (!clear || (rd_idle && wr_idle));
      h_busy_armed : assert (!armed_r || busy || clear || halted);
      h_ar_order : assert (!u_rdma.u_ar.skid_valid_r || u_rdma.u_ar.out_valid_r);
      h_ar_ready : assert (!u_rdma.u_ar.ready_r || !u_rdma.u_ar.skid_valid_r);
      h_ar_stall : assert (!ar_stalled_r || arvalid || clear);
      h_aw_stall : assert (!aw_stalled_r || awvalid || clear);
      h_late_armed : assert (!late_read_r || (armed_r && since_r > 3'd3));
      h_since : assert (armed_r == (since_r != '0));
      h_late_last : assert (!late_read_r || !u_rdma.u_ar.skid_valid_r);
      if (armed_r && since_r >= 3'd3) begin
        h_stopped : assert (stop_issue || clear);
      end
      if (armed_r && since_r >= 3'd4) begin
        h_no_push : assert (u_rdma.push_r == '0);
        h_skid_behind_stall : assert (!u_rdma.u_ar.skid_valid_r || ar_stalled_r);
        h_ar_old : assert (!arvalid || ar_stalled_r || ar_fire_r);
        h_aw_old : assert (!awvalid || aw_stalled_r);
      end
    end
  end

endmodule
