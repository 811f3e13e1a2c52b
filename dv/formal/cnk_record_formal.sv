// Proof harness of the record order of eight-path jobs: the sequencer of
// cnk_safe with both DMA units and its pass flag. With GUIDE set, 384-level
// jobs are taken too, with the coarse flag fed back and the guide credits
// free, and the guide reads of the fine pass are checked against the guide
// writes of the coarse pass.
module cnk_record_formal
  import cnk_pkg::*;
#(
    parameter int unsigned OUTSTANDING  = 8,
    parameter int unsigned STREAM_DEPTH = 2,
    parameter bit          GUIDE        = 1'b0
) (
    input logic                                              i_clk,
    input logic                                              i_rst_n,
    input logic                                              i_head_valid,
    input cnk_desc_t                                         i_head_desc,
    input logic                                              i_head_ok,
    input logic                                              i_stop,
    input logic                                              i_abort_req,
    input logic        [           7:0]                      i_abort_tag,
    input logic                                              i_stat_room,
    input logic                                              i_arready,
    input logic                                              i_rvalid,
    input logic        [  AXI_ID_W-1:0]                      i_rid,
    input logic        [AXI_DATA_W-1:0]                      i_rdata,
    input logic        [           1:0]                      i_rresp,
    input logic                                              i_rlast,
    input cnk_rowcnt_t                                       i_left_rows_allowed,
    input cnk_rowcnt_t                                       i_right_rows_allowed,
    input cnk_rowcnt_t                                       i_lmesh_rows_allowed,
    input cnk_rowcnt_t                                       i_rmesh_rows_allowed,
    input logic        [     LANES-1:0][REC_BURST_CNT_W-1:0] i_rec_allowed,
    input logic        [     LANES-1:0][REC_BURST_CNT_W-1:0] i_guide_allowed,
    input logic                                              i_opix_valid,
    input cnk_opix_t                                         i_opix,
    input logic        [     LANES-1:0]                      i_burst_valid,
    input cnk_row_t    [     LANES-1:0]                      i_burst_row,
    input cnk_col_t    [     LANES-1:0]                      i_burst_col,
    input logic        [     LANES-1:0]                      i_beat_valid,
    input logic        [     LANES-1:0][          REC_W-1:0] i_beat,
    input logic                                              i_awready,
    input logic                                              i_wready,
    input logic                                              i_bvalid,
    input logic        [  AXI_ID_W-1:0]                      i_bid,
    input logic        [           1:0]                      i_bresp
);

  localparam int unsigned COUNT_W = $clog2(OUTSTANDING + 1);
  localparam int unsigned STREAMS = 6;
  localparam int unsigned WRITE_IDS = 2;

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_RUN    = 3'd1,
    ST_DRAIN  = 3'd2,
    ST_CLEAR  = 3'd3,
    ST_HALT   = 3'd4,
    ST_SWITCH = 3'd5,
    ST_TURN   = 3'd6
  } state_e;

  // Sequencer
  logic head_pop;
  logic stat_push;
  cnk_status_t stat_entry;
  logic busy;
  logic idle;
  logic halted;
  logic [7:0] run_tag;
  cnk_desc_t desc;
  cnk_desc_t core_desc;
  logic start;
  logic clear;
  logic stop_issue;
  logic rev;
  logic coarse;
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
      .o_rev             (rev),
      .o_core_desc       (core_desc),
      .o_coarse          (coarse),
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
  cnk_beat_t [     LANES-1:0] rec_beat;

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
      .i_rev               (rev),
      .i_coarse            (coarse),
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
      .o_rec_beat          (rec_beat),
      .i_rec_allowed       (i_rec_allowed),
      .i_guide_allowed     (GUIDE ? i_guide_allowed : '0),
      .o_idle              (rd_idle),
      .o_err               (rd_err)
  );

  // Write DMA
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
  cnk_ecc_evt_t                  hist_ecc;

  cnk_wdma #(
      .OUTSTANDING(OUTSTANDING)
  ) u_wdma (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_desc       (GUIDE ? core_desc : desc),
      .i_start      (start),
      .i_clear      (clear),
      .i_stop_issue (stop_issue),
      .i_rev        (rev),
      .i_coarse     (GUIDE && coarse),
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
      .o_idle       (wr_idle),
      .o_done       (map_done),
      .o_err        (wr_err),
      .o_ecc        (hist_ecc)
  );

  // Reset in the first cycle, free afterwards
  logic first_cycle = 1'b1;
  always_ff @(posedge i_clk) first_cycle <= 1'b0;

  // Bursts open at the ports, reads per ID and writes per ID
  logic [STREAMS-1:0][COUNT_W-1:0] reads_open_r;
  logic [WRITE_IDS-1:0][COUNT_W-1:0] address_open_r;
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
      for (int unsigned id = 0; id < WRITE_IDS; id++) begin
        address_open_r[id] <= address_open_r[id] + COUNT_W'(aw_fire && awid == AXI_ID_W'(id))
            - COUNT_W'(b_fire && i_bid == AXI_ID_W'(id));
      end
      data_open_r <= data_open_r + COUNT_W'(last_fire) - COUNT_W'(b_fire);
    end
  end

  // Contract of the memory, which answers only an ID with an open burst. The
  // descriptor and its check result, the output pixels, the records and the
  // credits are free.
  always_comb begin
    if (first_cycle) begin
      assume (!i_rst_n);
    end
    assume (!i_rvalid || (i_rid < AXI_ID_W'(STREAMS) && reads_open_r[i_rid[2:0]] != '0));
    assume (!i_bvalid || (i_bid < AXI_ID_W'(WRITE_IDS) && address_open_r[i_bid[0]] != '0
                          && data_open_r != '0));
    // The descriptor check refuses a 384-level job with eight paths
    if (GUIDE) begin
      assume (!i_head_ok || !(i_head_desc.coarse_fine && i_head_desc.eight_path));
    end else begin
      assume (!i_head_desc.coarse_fine);
    end
  end

  // Record traffic at the ports. A record write is open from its AW until
  // its response.
  logic record_read;
  logic [COUNT_W:0] record_writes_open;
  logic aw_stalled_r;
  logic new_record_write;

  assign record_read = arvalid && (arid == RID_REC_A || arid == RID_REC_B);
  assign record_writes_open = (COUNT_W + 1)'(address_open_r[1])
      + (COUNT_W + 1)'(awvalid && awid == WID_REC);
  assign new_record_write = awvalid && !aw_stalled_r && awid == WID_REC;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_stalled_r <= 1'b0;
    end else begin
      aw_stalled_r <= awvalid && !i_awready;
    end
  end

  always_comb begin
    if (i_rst_n && !first_cycle) begin
      a_record_read_after_writes : assert (!record_read || record_writes_open == '0);
      a_no_record_read_in_reverse : assert (!record_read || !rev);
      a_record_write_in_reverse : assert (!new_record_write || rev);
    end
  end

  // Guide traffic of 384-level jobs. A guide write is a map write first
  // presented in the coarse pass, open until its response. Responses of one
  // ID come in order, so while guide writes are open the next map response
  // is one of theirs.
  logic guide_read;
  logic aw_guide;
  logic aw_guide_r;
  logic [COUNT_W-1:0] guide_open_r;
  logic [COUNT_W:0] guide_writes_open;
  logic guide_done_r;

  assign guide_read = record_read && desc.coarse_fine;
  assign aw_guide = aw_stalled_r ? aw_guide_r : coarse;
  assign guide_writes_open = (COUNT_W + 1)'(guide_open_r)
      + (COUNT_W + 1)'(awvalid && awid == WID_MAP && aw_guide);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_guide_r   <= 1'b0;
      guide_open_r <= '0;
    end else begin
      aw_guide_r <= aw_guide;
      guide_open_r <= guide_open_r + COUNT_W'(aw_fire && awid == WID_MAP && aw_guide)
          - COUNT_W'(b_fire && i_bid == WID_MAP && guide_open_r != '0);
    end
  end

  // The coarse pass of the job has seen done from cnk_wdma
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (start && coarse)) begin
      guide_done_r <= 1'b0;
    end else if (coarse && map_done) begin
      guide_done_r <= 1'b1;
    end
  end

  if (GUIDE) begin : g_guide_order
    always_comb begin
      if (i_rst_n && !first_cycle) begin
        a_guide_read_after_writes : assert (!guide_read || guide_writes_open == '0);
        a_guide_read_after_done : assert (!guide_read || guide_done_r);
        a_no_guide_read_in_coarse : assert (!guide_read || !coarse);
      end
    end
  end

  // Record traffic reached by the cover task
  logic record_answered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_answered_r <= 1'b0;
    end else if (b_fire && i_bid == WID_REC) begin
      record_answered_r <= 1'b1;
    end
  end

  always_comb begin
    if (i_rst_n && !first_cycle) begin
      c_record_write : cover (aw_fire && awid == WID_REC);
      c_record_read_after_answer : cover (ar_fire && arid == RID_REC_A && record_answered_r);
    end
  end

  // The cover task runs one eight-path job of one 16-pixel row without
  // events or stalls, whose only record burst is offered on lane A until it
  // is taken, to keep the search short
`ifdef RECORD_REACH
  logic record_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_taken_r <= 1'b0;
    end else if (burst_take[0]) begin
      record_taken_r <= 1'b1;
    end
  end

  always_comb begin
    assume (i_rst_n || first_cycle);
    assume (i_head_valid && i_head_ok && i_head_desc.eight_path);
    assume (i_head_desc.width == cnk_col_t'(16) && i_head_desc.height == cnk_row_t'(1));
    assume (i_head_desc.watchdog == '0);
    assume (!i_stop && !i_abort_req && i_stat_room);
    assume (i_arready && i_awready && i_wready);
    assume (i_rresp == AXI_RESP_OKAY && i_bresp == AXI_RESP_OKAY);
    assume (i_burst_valid == {1'b0, !record_taken_r && rev});
    assume (i_burst_row[0] == '0 && i_burst_col[0] == '0);
    assume (i_beat_valid == 2'b01);
  end
`endif

  // Induction helpers
  logic [LANES-1:0] rec_active;
  logic [3:0] row_active;
  logic records_empty;
  logic [2:0] ar_out_id;
  logic [2:0] ar_skid_id;

  assign rec_active = {u_rdma.g_rec[1].u_stream.active_r, u_rdma.g_rec[0].u_stream.active_r};
  assign row_active = {
    u_rdma.g_stream[3].u_stream.active_r,
    u_rdma.g_stream[2].u_stream.active_r,
    u_rdma.g_stream[1].u_stream.active_r,
    u_rdma.g_stream[0].u_stream.active_r
  };
  assign records_empty = !(u_wdma.awvalid_r && u_wdma.aw_rec_r) && address_open_r[1] == '0
      && !(u_wdma.w_busy_r && u_wdma.w_rec_r)
      && !u_wdma.g_rec[0].u_rec.held_r && !u_wdma.g_rec[0].u_rec.product_valid_r
      && !u_wdma.g_rec[0].u_rec.addr_valid_r
      && !u_wdma.g_rec[1].u_rec.held_r && !u_wdma.g_rec[1].u_rec.product_valid_r
      && !u_wdma.g_rec[1].u_rec.addr_valid_r;
  assign ar_out_id = u_rdma.u_ar.out_data_r[u_rdma.AR_W-1-:3];
  assign ar_skid_id = u_rdma.u_ar.skid_data_r[u_rdma.AR_W-1-:3];

  always_comb begin
    if (i_rst_n && !first_cycle) begin
      h_read_total :
      assert (32'(u_rdma.outstanding_r) == 32'(reads_open_r[0]) + 32'(reads_open_r[1])
                             + 32'(reads_open_r[2]) + 32'(reads_open_r[3])
                             + 32'(reads_open_r[4]) + 32'(reads_open_r[5])
                             + 32'(u_rdma.u_ar.out_valid_r) + 32'(u_rdma.u_ar.skid_valid_r)
                             + 32'(u_rdma.in_valid_r && u_rdma.in_last_r));
      h_read_limit : assert (32'(u_rdma.outstanding_r) <= OUTSTANDING);
      h_read_stage : assert (!u_rdma.in_valid_r || u_rdma.in_id_r < AXI_ID_W'(STREAMS));
      h_read_queue_ids :
      assert ((!u_rdma.u_ar.out_valid_r || 32'(ar_out_id) < STREAMS)
              && (!u_rdma.u_ar.skid_valid_r || 32'(ar_skid_id) < STREAMS));
      h_write_address :
      assert (32'(u_wdma.outstanding_r) == 32'(address_open_r[0]) + 32'(address_open_r[1])
                             + 32'(u_wdma.awvalid_r));
      h_write_data :
      assert (32'(u_wdma.outstanding_r) == 32'(data_open_r) + 32'(u_wdma.w_busy_r)
                             + 32'(u_wdma.wvalid_r && u_wdma.wlast_r));
      h_write_limit : assert (32'(u_wdma.outstanding_r) <= OUTSTANDING);
      h_state : assert (u_safe.state_r <= ST_TURN);
      h_clear_idle : assert (!clear || (rd_idle && wr_idle));
      h_ar_order : assert (!u_rdma.u_ar.skid_valid_r || u_rdma.u_ar.out_valid_r);
      h_ar_ready : assert (!u_rdma.u_ar.ready_r || !u_rdma.u_ar.skid_valid_r);
      h_aw_stall : assert (!aw_stalled_r || awvalid);

      // Record reads queue only for an active record stream, which runs only
      // in a forward pass and with every record write answered
      h_ar_out_record :
      assert (!u_rdma.u_ar.out_valid_r || ar_out_id < 3'd4 || rec_active[ar_out_id[0]]);
      h_ar_skid_record :
      assert (!u_rdma.u_ar.skid_valid_r || ar_skid_id < 3'd4 || rec_active[ar_skid_id[0]]);
      h_active_forward : assert (rec_active == '0 || (!rev && records_empty));
      h_active_state :
      assert (rec_active == '0 || u_safe.state_r == ST_RUN || u_safe.state_r == ST_DRAIN
              || u_safe.state_r == ST_CLEAR || u_safe.state_r == ST_HALT);
      h_idle :
      assert (!(u_safe.state_r == ST_IDLE) || (!rev && rd_idle && wr_idle && records_empty
              && !u_wdma.active_r && rec_active == '0 && row_active == '0));
      h_rev_state :
      assert (!rev || u_safe.state_r == ST_RUN || u_safe.state_r == ST_DRAIN
              || u_safe.state_r == ST_CLEAR || u_safe.state_r == ST_HALT
              || u_safe.state_r == ST_SWITCH || u_safe.state_r == ST_TURN);
      h_start_run : assert (!start || u_safe.state_r == ST_RUN);
      h_start_inactive : assert (!start || rec_active == '0);
      h_forward_empty : assert (rev || halted || records_empty);
      h_passes :
      assert (!(u_safe.state_r == ST_SWITCH || u_safe.state_r == ST_TURN) || rev || (GUIDE && coarse));
      h_record_aw_reverse : assert (!(u_wdma.awvalid_r && u_wdma.aw_rec_r) || rev || halted);
      if (!GUIDE) begin
        h_no_coarse_pass : assert (!coarse && (u_safe.state_r == ST_IDLE || !desc.coarse_fine));
        h_no_guide_walk :
        assert (!u_rdma.g_rec[0].u_stream.guide_r && !u_rdma.g_rec[1].u_stream.guide_r);
      end
    end
  end

  // Guide reads queue only for an active guide walk, which starts in the fine
  // pass once the coarse pass is done and its writes are answered
  if (GUIDE) begin : g_guide_helpers
    logic guide_clean;

    assign guide_clean = guide_open_r == '0 && !(aw_stalled_r && aw_guide_r) && guide_done_r;

    always_comb begin
      if (i_rst_n && !first_cycle) begin
        h_guide_ids : assert (guide_open_r <= address_open_r[0]);
        h_guide_active :
        assert (rec_active == '0 || (!coarse && (!desc.coarse_fine || guide_clean)));
        h_guide_start :
        assert (!(start && !coarse && desc.coarse_fine) || (guide_clean && !awvalid));
        h_guide_switch :
        assert (!((u_safe.state_r == ST_SWITCH || u_safe.state_r == ST_TURN) && coarse) || guide_done_r);
        h_idle_flags :
        assert (!(u_safe.state_r == ST_IDLE) || (!coarse && !map_done && !u_wdma.hist_phase_r));
        h_job_kind : assert (u_safe.state_r == ST_IDLE || !(desc.coarse_fine && desc.eight_path));
        h_coarse_job : assert (!coarse || desc.coarse_fine);
        h_rev_job : assert (!rev || desc.eight_path);
      end
    end
  end

endmodule
