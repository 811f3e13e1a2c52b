// Read DMA for the two images, the two warp meshes and two scratch streams,
// which read the records in the forward pass of an eight-path job and the
// guide rows in the fine pass of a 384-level job. Each stream offers its next burst
// once its consumer has granted it, and a round-robin arbiter passes one burst
// per cycle into a two-entry AR queue. Every issued burst is kept in its
// stream's tracker until its last beat, which gives each returning beat its
// row, word and address two cycles after it arrives, so RREADY never has to
// wait for anyone.
module cnk_rdma
  import cnk_pkg::*;
  import cnk_rdma_pkg::*;
#(
    parameter int unsigned OUTSTANDING  = RD_OUTSTANDING,
    parameter int unsigned STREAM_DEPTH = 16,
    parameter int unsigned MESH_DEPTH   = 8
) (
    input logic      i_clk,
    input logic      i_rst_n,
    // The unit reads only the geometry, the mode and the read regions.
    /* verilator lint_off UNUSEDSIGNAL */
    input cnk_desc_t i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      i_start,
    input logic      i_clear,
    input logic      i_stop_issue,
    input logic      i_rev,
    input logic      i_coarse,

    // AXI4 read address
    output logic                  o_arvalid,
    input  logic                  i_arready,
    output logic [  AXI_ID_W-1:0] o_arid,
    output logic [AXI_ADDR_W-1:0] o_araddr,
    output logic [ AXI_LEN_W-1:0] o_arlen,
    output logic [           2:0] o_arsize,
    output logic [           1:0] o_arburst,

    // AXI4 read data
    input  logic                  i_rvalid,
    output logic                  o_rready,
    input  logic [  AXI_ID_W-1:0] i_rid,
    input  logic [AXI_DATA_W-1:0] i_rdata,
    input  logic [           1:0] i_rresp,
    input  logic                  i_rlast,

    // Streams to their consumers
    output cnk_beat_t                                    o_left_beat,
    input  cnk_rowcnt_t                                  i_left_rows_allowed,
    output cnk_beat_t                                    o_right_beat,
    input  cnk_rowcnt_t                                  i_right_rows_allowed,
    output cnk_beat_t                                    o_lmesh_beat,
    input  cnk_rowcnt_t                                  i_lmesh_rows_allowed,
    output cnk_beat_t                                    o_rmesh_beat,
    input  cnk_rowcnt_t                                  i_rmesh_rows_allowed,
    output cnk_beat_t   [LANES-1:0]                      o_rec_beat,
    input  logic        [LANES-1:0][REC_BURST_CNT_W-1:0] i_rec_allowed,
    input  logic        [LANES-1:0][REC_BURST_CNT_W-1:0] i_guide_allowed,

    output logic         o_idle,
    output cnk_axi_err_t o_err
);

  localparam int unsigned OUTSTANDING_W = $clog2(OUTSTANDING + 1);
  localparam int unsigned TRACKER_W = $bits(cnk_rdma_burst_t);
  localparam int unsigned MAX_DEPTH = (STREAM_DEPTH > MESH_DEPTH) ? STREAM_DEPTH : MESH_DEPTH;
  localparam int unsigned TRACKER_COUNT_W = $clog2(MAX_DEPTH + 1);
  localparam int unsigned AR_W = STREAM_W + BEAT_ADDR_W + BURST_LEN_W;
  localparam logic [2:0] AXI_SIZE_16B = 3'd4;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // Proofs run the unit with smaller limits than the product's
  if (OUTSTANDING < 8) begin : g_outstanding_check
    $error("cnk_rdma needs OUTSTANDING >= 8");
  end

  if (STREAM_REC_A != 32'(RID_REC_A) || STREAM_REC_B != 32'(RID_REC_B)) begin : g_id_check
    $error("cnk_rdma record streams must sit at their read IDs");
  end

  // Stream geometry
  cnk_col_t                                                 mesh_cols;
  cnk_rowcnt_t                                              mesh_rows;
  logic            [       WORD_W-1:0]                      image_beats;
  logic            [       WORD_W-1:0]                      mesh_beats;
  cnk_addr_t       [  ROW_STREAMS-1:0]                      stream_base;
  cnk_addr_t       [  ROW_STREAMS-1:0]                      stream_stride;
  cnk_rowcnt_t     [  ROW_STREAMS-1:0]                      stream_rows;
  logic            [  ROW_STREAMS-1:0][         WORD_W-1:0] stream_row_beats;
  cnk_rowcnt_t     [  ROW_STREAMS-1:0]                      stream_allowed;
  logic                                                     rec_enable;
  logic                                                     guide_mode;
  cnk_row_t                                                 scratch_rows;
  logic            [       WORD_W-1:0]                      scratch_row_bursts;
  logic            [  BURST_LEN_W-1:0]                      guide_last_len;
  logic            [        LANES-1:0][REC_BURST_CNT_W-1:0] scratch_allowed;

  // Issue
  logic            [      STREAMS-1:0]                      stream_valid;
  cnk_rdma_burst_t [      STREAMS-1:0]                      stream_burst;
  logic            [      STREAMS-1:0]                      stream_grant;
  logic            [      STREAMS-1:0]                      eligible;
  logic            [      STREAMS-1:0]                      eligible_after;
  logic                                                     can_issue;
  logic                                                     grant_any;
  logic            [     STREAM_W-1:0]                      grant_stream;
  logic            [      STREAMS-1:0]                      rr_after_r;
  logic            [OUTSTANDING_W-1:0]                      outstanding_r;
  logic            [OUTSTANDING_W-1:0]                      outstanding_nxt;

  // AR queue
  logic                                                     ar_room;
  logic                                                     ar_valid;
  logic            [         AR_W-1:0]                      ar_in;
  logic            [         AR_W-1:0]                      ar_out;
  logic            [     STREAM_W-1:0]                      arid_q;
  logic            [  BEAT_ADDR_W-1:0]                      ar_beat_addr_q;
  logic            [  BURST_LEN_W-1:0]                      arlen_q;

  // Tracker writes, one cycle after the grant
  logic            [      STREAMS-1:0]                      push_r;
  cnk_rdma_burst_t                                          push_burst_r;

  // Trackers
  logic            [      STREAMS-1:0][      TRACKER_W-1:0] tracker_head_bits;
  cnk_rdma_burst_t [      STREAMS-1:0]                      tracker_head;
  logic            [      STREAMS-1:0]                      tracker_full;
  logic            [      STREAMS-1:0]                      tracker_empty;
  logic            [      STREAMS-1:0]                      tracker_pop;
  logic            [      STREAMS-1:0][TRACKER_COUNT_W-1:0] tracker_count;

  // Read data
  logic                                                     rready_r;
  logic                                                     in_valid_r;
  logic            [     AXI_ID_W-1:0]                      in_id_r;
  logic            [   AXI_DATA_W-1:0]                      in_data_r;
  logic            [              1:0]                      in_resp_r;
  logic                                                     in_last_r;
  logic                                                     r_fire;
  logic                                                     r_known;
  logic                                                     r_record;
  logic            [     STREAM_W-1:0]                      r_stream;
  cnk_rdma_burst_t                                          r_head;
  logic            [      STREAMS-1:0][    BURST_LEN_W-1:0] beat_count_r;
  logic            [  BURST_LEN_W-1:0]                      r_index;
  logic            [      STREAMS-1:0]                      beat_valid_r;
  cnk_row_t                                                 beat_row_r;
  logic            [       WORD_W-1:0]                      beat_word_r;
  logic            [   AXI_DATA_W-1:0]                      beat_data_r;
  logic                                                     err_valid_r;
  logic            [              1:0]                      err_resp_r;
  cnk_addr_t                                                err_addr_r;

  // Geometry from the descriptor
  assign image_beats = WORD_W'(i_desc.width >> BEAT_SHIFT);
  assign mesh_cols = ((i_desc.width + cnk_col_t'(MESH_SPACING - 1)) >> MESH_SHIFT) +
      cnk_col_t'(1'b1);
  assign mesh_beats = WORD_W'((mesh_cols + cnk_col_t'(NODES_PER_BEAT - 1)) >> NODES_PER_BEAT_SHIFT);
  assign mesh_rows = ROWCNT_W'((i_desc.height + cnk_row_t'(MESH_SPACING - 1)) >> MESH_SHIFT) +
      ROWCNT_W'(1'b1);
  assign guide_mode = i_desc.coarse_fine;
  assign rec_enable = (i_desc.eight_path && !i_rev) || (guide_mode && !i_coarse);

  // A guide row is W bytes, so W / 16 beats in bursts of up to 16
  assign scratch_rows = guide_mode ? (i_desc.height >> 1) : i_desc.height;
  assign scratch_row_bursts = guide_mode ?
      WORD_W'(({1'b0, image_beats} + (WORD_W + 1)'(MAX_BURST_BEATS - 1)) >> BURST_LEN_W) :
      image_beats;
  assign guide_last_len = image_beats[BURST_LEN_W-1:0] - BURST_LEN_W'(1);
  assign scratch_allowed = guide_mode ? i_guide_allowed : i_rec_allowed;

  assign stream_base[STREAM_LEFT] = i_desc.left_base;
  assign stream_base[STREAM_RIGHT] = i_desc.right_base;
  assign stream_base[STREAM_LMESH] = i_desc.lmesh_base;
  assign stream_base[STREAM_RMESH] = i_desc.rmesh_base;
  assign stream_stride[STREAM_LEFT] = i_desc.left_stride;
  assign stream_stride[STREAM_RIGHT] = i_desc.right_stride;
  assign stream_stride[STREAM_LMESH] = i_desc.lmesh_stride;
  assign stream_stride[STREAM_RMESH] = i_desc.rmesh_stride;
  assign stream_rows[STREAM_LEFT] = ROWCNT_W'(i_desc.height);
  assign stream_rows[STREAM_RIGHT] = ROWCNT_W'(i_desc.height);
  assign stream_rows[STREAM_LMESH] = mesh_rows;
  assign stream_rows[STREAM_RMESH] = mesh_rows;
  assign stream_row_beats[STREAM_LEFT] = image_beats;
  assign stream_row_beats[STREAM_RIGHT] = image_beats;
  assign stream_row_beats[STREAM_LMESH] = mesh_beats;
  assign stream_row_beats[STREAM_RMESH] = mesh_beats;
  assign stream_allowed[STREAM_LEFT] = i_left_rows_allowed;
  assign stream_allowed[STREAM_RIGHT] = i_right_rows_allowed;
  assign stream_allowed[STREAM_LMESH] = i_lmesh_rows_allowed;
  assign stream_allowed[STREAM_RMESH] = i_rmesh_rows_allowed;

  // Image and mesh streams
  for (genvar s = 0; s < ROW_STREAMS; s++) begin : g_stream
    localparam int unsigned DEPTH = (s == STREAM_LMESH || s == STREAM_RMESH) ?
        MESH_DEPTH : STREAM_DEPTH;
    logic [$clog2(DEPTH+1)-1:0] count;

    cnk_rdma_stream u_stream (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_start       (i_start),
        .i_clear       (i_clear),
        .i_rev         (i_rev),
        .i_base        (stream_base[s][AXI_ADDR_W-1:BEAT_SHIFT]),
        .i_stride      (stream_stride[s][AXI_ADDR_W-1:BEAT_SHIFT]),
        .i_rows        (stream_rows[s]),
        .i_row_beats   (stream_row_beats[s]),
        .i_rows_allowed(stream_allowed[s]),
        .o_valid       (stream_valid[s]),
        .o_burst       (stream_burst[s]),
        .i_grant       (stream_grant[s])
    );

    cnk_fifo #(
        .WIDTH(TRACKER_W),
        .DEPTH(DEPTH)
    ) u_tracker (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_push (push_r[s]),
        .i_wdata(push_burst_r),
        .o_full (tracker_full[s]),
        .i_pop  (tracker_pop[s]),
        .o_rdata(tracker_head_bits[s]),
        .o_empty(tracker_empty[s]),
        .o_count(count)
    );

    assign tracker_count[s] = TRACKER_COUNT_W'(32'(count));
    assign eligible[s] = stream_valid[s] && (32'(count) + 32'(push_r[s]) < DEPTH);
  end

  // Record streams, one per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_rec
    localparam int unsigned S = STREAM_REC_A + lane;
    logic [$clog2(STREAM_DEPTH+1)-1:0] count;

    cnk_rdma_rec_stream #(
        .LANE(lane)
    ) u_stream (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_start     (i_start),
        .i_clear     (i_clear),
        .i_enable    (rec_enable),
        .i_guide     (guide_mode),
        .i_base      (i_desc.scratch_base[AXI_ADDR_W-1:BEAT_SHIFT]),
        .i_stride    (i_desc.scratch_stride[AXI_ADDR_W-1:BEAT_SHIFT]),
        .i_height    (scratch_rows),
        .i_row_bursts(scratch_row_bursts),
        .i_last_len  (guide_last_len),
        .i_allowed   (scratch_allowed[lane]),
        .o_valid     (stream_valid[S]),
        .o_burst     (stream_burst[S]),
        .i_grant     (stream_grant[S])
    );

    cnk_fifo #(
        .WIDTH(TRACKER_W),
        .DEPTH(STREAM_DEPTH)
    ) u_tracker (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_push (push_r[S]),
        .i_wdata(push_burst_r),
        .o_full (tracker_full[S]),
        .i_pop  (tracker_pop[S]),
        .o_rdata(tracker_head_bits[S]),
        .o_empty(tracker_empty[S]),
        .o_count(count)
    );

    assign tracker_count[S] = TRACKER_COUNT_W'(32'(count));
    assign eligible[S] = stream_valid[S] && (32'(count) + 32'(push_r[S]) < STREAM_DEPTH);
  end

  for (genvar s = 0; s < STREAMS; s++) begin : g_port
    assign tracker_head[s] = cnk_rdma_burst_t'(tracker_head_bits[s]);
    assign stream_grant[s] = grant_any && (grant_stream == STREAM_W'(unsigned'(s)));
    assign tracker_pop[s] = r_fire && r_known && in_last_r && (r_stream == STREAM_W'(unsigned'(s)));
  end

  // Round-robin arbitration. The mask holds the streams after the last grant,
  // which are searched before the wrap to the lowest eligible stream.
  assign can_issue = !i_stop_issue && !i_clear && ar_room &&
      (outstanding_r < OUTSTANDING_W'(OUTSTANDING));
  assign eligible_after = eligible & rr_after_r;

  always_comb begin
    grant_stream = '0;
    for (int s = STREAMS - 1; s >= 0; s--) begin
      if (eligible[s]) begin
        grant_stream = STREAM_W'(s);
      end
    end
    for (int s = STREAMS - 1; s >= 0; s--) begin
      if (eligible_after[s]) begin
        grant_stream = STREAM_W'(s);
      end
    end
  end

  assign grant_any = (|eligible) && can_issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rr_after_r <= '1;
    end else if (grant_any) begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        rr_after_r[s] <= STREAM_W'(s) > grant_stream;
      end
    end
  end

  // The tracker is written a cycle after the grant to keep its write enables
  // off the arbiter path. Its R beats come at least two cycles later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      push_r <= '0;
    end else begin
      push_r <= stream_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant_any) begin
      push_burst_r <= stream_burst[grant_stream];
    end
  end

  // AR queue
  assign ar_in = {
    grant_stream, stream_burst[grant_stream].beat_addr, stream_burst[grant_stream].len
  };

  cnk_skid #(
      .WIDTH(AR_W)
  ) u_ar (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_valid(grant_any),
      .o_ready(ar_room),
      .i_data (ar_in),
      .o_valid(ar_valid),
      .i_ready(i_arready),
      .o_data (ar_out)
  );

  assign {arid_q, ar_beat_addr_q, arlen_q} = ar_out;

  // VALID and READY are gated with the reset so that no transfer can happen in
  // the first cycle of a reset, before the flops have seen it.
  assign o_arvalid = ar_valid && i_rst_n;
  assign o_arid = AXI_ID_W'(arid_q);
  assign o_araddr = {ar_beat_addr_q, BEAT_SHIFT'(1'b0)};
  assign o_arlen = AXI_LEN_W'(arlen_q);
  assign o_arsize = AXI_SIZE_16B;
  assign o_arburst = AXI_BURST_INCR;

  // Bursts issued and not yet answered
  always_comb begin
    outstanding_nxt = outstanding_r;
    if (grant_any) begin
      outstanding_nxt = outstanding_nxt + OUTSTANDING_W'(1'b1);
    end
    if (r_fire && r_known && in_last_r) begin
      outstanding_nxt = outstanding_nxt - OUTSTANDING_W'(1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else if (i_clear) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_nxt;
    end
  end

  // R input stage, loaded every cycle because RREADY never drops out of reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r   <= 1'b0;
      in_valid_r <= 1'b0;
    end else begin
      rready_r   <= 1'b1;
      in_valid_r <= i_rvalid && o_rready;
    end
  end

  always_ff @(posedge i_clk) begin
    in_id_r   <= i_rid;
    in_data_r <= i_rdata;
    in_resp_r <= i_rresp;
    in_last_r <= i_rlast;
  end

  assign o_rready = rready_r && i_rst_n;

  // Beat lookup in the trackers
  assign r_fire   = in_valid_r;
  assign r_known  = in_id_r < AXI_ID_W'(STREAMS);
  assign r_stream = in_id_r[STREAM_W-1:0];
  assign r_record = r_stream >= STREAM_W'(STREAM_REC_A);
  // An ID past the streams would index past the arrays, so its lookup is zero
  assign r_head   = r_known ? tracker_head[r_stream] : '0;
  assign r_index  = r_known ? beat_count_r[r_stream] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      beat_count_r <= '0;
    end else if (r_fire && r_known) begin
      beat_count_r[r_stream] <= in_last_r ? '0 : r_index + BURST_LEN_W'(1'b1);
    end
  end

  // Beat and error outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= '0;
      err_valid_r  <= 1'b0;
      err_resp_r   <= AXI_RESP_OKAY;
      err_addr_r   <= '0;
    end else begin
      beat_valid_r <= '0;
      err_valid_r  <= 1'b0;
      if (r_fire && r_known) begin
        beat_valid_r[r_stream] <= 1'b1;
        err_valid_r <= in_resp_r[1];
        err_resp_r <= in_resp_r;
        err_addr_r <= {
          r_head.beat_addr[BEAT_ADDR_W-1:BLOCK_SLOT_W],
          r_head.beat_addr[BLOCK_SLOT_W-1:0] + r_index,
          BEAT_SHIFT'(1'b0)
        };
      end
    end
  end

  // A record beat keeps the burst index of its tracker entry as its word, a
  // guide beat gets its index in the guide row like an image beat
  always_ff @(posedge i_clk) begin
    beat_row_r  <= r_head.row;
    beat_word_r <= (r_record && !guide_mode) ? r_head.word : r_head.word + WORD_W'(r_index);
    beat_data_r <= in_data_r;
  end

  assign o_left_beat = '{
          valid: beat_valid_r[STREAM_LEFT],
          row: beat_row_r,
          word: beat_word_r,
          data: beat_data_r
      };
  assign o_right_beat = '{
          valid: beat_valid_r[STREAM_RIGHT],
          row: beat_row_r,
          word: beat_word_r,
          data: beat_data_r
      };
  assign o_lmesh_beat = '{
          valid: beat_valid_r[STREAM_LMESH],
          row: beat_row_r,
          word: beat_word_r,
          data: beat_data_r
      };
  assign o_rmesh_beat = '{
          valid: beat_valid_r[STREAM_RMESH],
          row: beat_row_r,
          word: beat_word_r,
          data: beat_data_r
      };

  for (genvar lane = 0; lane < LANES; lane++) begin : g_rec_beat
    assign o_rec_beat[lane] = '{
            valid: beat_valid_r[STREAM_REC_A+lane],
            row: beat_row_r,
            word: beat_word_r,
            data: beat_data_r
        };
  end

  assign o_err  = '{valid: err_valid_r, resp: err_resp_r, addr: err_addr_r};
  assign o_idle = !ar_valid && (outstanding_r == '0);

  // Assertions
`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_arvalid && !i_arready |=> o_arvalid && $stable(
      o_arid
  ) && $stable(
      o_araddr
  ) && $stable(
      o_arlen
  ));

  a_ar_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_arvalid |-> {1'b0, o_araddr[7:4]} + {1'b0, o_arlen[3:0]} < 5'd16 &&
                   o_arlen < AXI_LEN_W'(MAX_BURST_BEATS));

  a_no_issue_when_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_any |-> !i_stop_issue);

  a_outstanding_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   outstanding_r <= OUTSTANDING_W'(OUTSTANDING));

  logic [31:0] sva_tracked;
  always_comb begin
    sva_tracked = 32'(|push_r);
    for (int unsigned s = 0; s < STREAMS; s++) begin
      sva_tracked = sva_tracked + 32'(tracker_count[s]);
    end
  end

  a_outstanding_matches_trackers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(outstanding_r) == sva_tracked);

  a_tracker_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (push_r & tracker_full) == '0);

  a_beat_has_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   r_fire |-> r_known && !tracker_empty[r_stream]);

  a_rlast_on_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   r_fire && r_known |-> in_last_r == (r_index == r_head.len));

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(stream_grant));

  a_grant_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_any |-> eligible[grant_stream]);

  // Round robin: a waiting stream sees at most STREAMS - 1 other grants before its own
  logic [STREAMS-1:0][STREAM_W:0] sva_passed_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sva_passed_r <= '0;
    end else begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        if (stream_grant[s] || !eligible[s]) begin
          sva_passed_r[s] <= '0;
        end else if (grant_any) begin
          sva_passed_r[s] <= sva_passed_r[s] + (STREAM_W + 1)'(1'b1);
        end
      end
    end
  end

  for (genvar s = 0; s < STREAMS; s++) begin : g_fairness
    a_round_robin :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(sva_passed_r[s]) < STREAMS);
  end

  a_clear_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> o_idle);

  // Guide rows are read only in the fine pass, after the coarse pass ended
  a_no_guide_read_in_coarse_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   guide_mode && i_coarse |-> !stream_valid[STREAM_REC_A] &&
                   !stream_valid[STREAM_REC_B]);

  a_start_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_idle);
`endif

endmodule
