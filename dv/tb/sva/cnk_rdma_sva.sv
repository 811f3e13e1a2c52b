// Drain, order and credits of cnk_rdma at its ports
module cnk_rdma_sva
  import cnk_pkg::*;
#(
    parameter int unsigned OUTSTANDING = RD_OUTSTANDING
) (
    input logic                                              i_clk,
    input logic                                              i_rst_n,
    input cnk_desc_t                                         i_desc,
    input logic                                              i_start,
    input logic                                              i_clear,
    input logic                                              i_rev,
    input logic                                              i_coarse,
    input logic                                              o_arvalid,
    input logic                                              i_arready,
    input logic        [  AXI_ID_W-1:0]                      o_arid,
    input logic                                              i_rvalid,
    input logic                                              o_rready,
    input logic        [  AXI_ID_W-1:0]                      i_rid,
    input logic        [AXI_DATA_W-1:0]                      i_rdata,
    input logic                                              i_rlast,
    input cnk_beat_t                                         o_left_beat,
    input cnk_rowcnt_t                                       i_left_rows_allowed,
    input cnk_beat_t                                         o_right_beat,
    input cnk_rowcnt_t                                       i_right_rows_allowed,
    input cnk_beat_t                                         o_lmesh_beat,
    input cnk_rowcnt_t                                       i_lmesh_rows_allowed,
    input cnk_beat_t                                         o_rmesh_beat,
    input cnk_rowcnt_t                                       i_rmesh_rows_allowed,
    input cnk_beat_t   [     LANES-1:0]                      o_rec_beat,
    input logic        [     LANES-1:0][REC_BURST_CNT_W-1:0] i_rec_allowed,
    input logic        [     LANES-1:0][REC_BURST_CNT_W-1:0] i_guide_allowed,
    input logic                                              o_idle
);

  localparam int unsigned ROW_STREAMS = 4;
  localparam int unsigned STREAMS = ROW_STREAMS + LANES;
  localparam int unsigned COUNT_W = $clog2(OUTSTANDING + 1);

  // Bursts open per ID: AR handshakes less last R beats
  logic [STREAMS-1:0][COUNT_W-1:0] open_r;
  logic [31:0] open_total;
  logic ar_fire;
  logic r_fire;

  assign ar_fire = o_arvalid && i_arready;
  assign r_fire  = i_rvalid && o_rready;

  always_comb begin
    open_total = '0;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      open_total = open_total + 32'(open_r[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
    end else begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        open_r[s] <= open_r[s] + COUNT_W'(ar_fire && o_arid == AXI_ID_W'(s))
            - COUNT_W'(r_fire && i_rlast && i_rid == AXI_ID_W'(s));
      end
    end
  end

  a_idle_all_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle |-> open_total == 0);

  a_read_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_total <= OUTSTANDING);

  a_read_ids :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_arvalid |-> o_arid < AXI_ID_W'(STREAMS));

  // Pass state taken at the start: the direction, and whether the record or
  // guide streams run. The direction must hold until the clear.
  logic pass_r;
  logic rev_r;
  logic records_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pass_r    <= 1'b0;
      records_r <= 1'b0;
    end else if (i_start) begin
      pass_r    <= 1'b1;
      records_r <= (i_desc.eight_path && !i_rev) || (i_desc.coarse_fine && !i_coarse);
    end
    if (i_start) begin
      rev_r <= i_rev;
    end
  end

  a_rev_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_r && !i_start |-> i_rev == rev_r);

  a_records_only_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_arvalid && o_arid >= AXI_ID_W'(RID_REC_A) |-> records_r);

  // Words per row of each stream from the descriptor: 16 pixels per image beat,
  // a mesh node every 32 pixels plus one, four nodes per mesh beat, and one
  // 16-beat record burst per 16 pixels
  logic [WORD_W-1:0] image_beats;
  logic [WORD_W-1:0] mesh_beats;
  cnk_rowcnt_t mesh_rows;
  logic [STREAMS-1:0][WORD_W-1:0] row_beats_r;
  cnk_rowcnt_t [ROW_STREAMS-1:0] rows_r;
  cnk_beat_t [STREAMS-1:0] beat;
  logic [STREAMS-1:0][REC_BURST_CNT_W-1:0] allowed;

  assign image_beats = WORD_W'(i_desc.width >> 4);
  assign mesh_beats = WORD_W'((((i_desc.width + cnk_col_t'(31)) >> 5) + cnk_col_t'(4)) >> 2);
  assign mesh_rows = ROWCNT_W'((i_desc.height - cnk_row_t'(1)) >> 5) + ROWCNT_W'(2);
  assign beat = {
    o_rec_beat[1], o_rec_beat[0], o_rmesh_beat, o_lmesh_beat, o_right_beat, o_left_beat
  };
  assign allowed = {
    i_desc.coarse_fine ? i_guide_allowed[1] : i_rec_allowed[1],
    i_desc.coarse_fine ? i_guide_allowed[0] : i_rec_allowed[0],
    REC_BURST_CNT_W'(i_rmesh_rows_allowed),
    REC_BURST_CNT_W'(i_lmesh_rows_allowed),
    REC_BURST_CNT_W'(i_right_rows_allowed),
    REC_BURST_CNT_W'(i_left_rows_allowed)
  };

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      row_beats_r <= {image_beats, image_beats, mesh_beats, mesh_beats, image_beats, image_beats};
      rows_r <= {mesh_rows, mesh_rows, ROWCNT_W'(i_desc.height), ROWCNT_W'(i_desc.height)};
    end
  end

  // Each stream's beats follow its walk and carry the data of the R beat of
  // their ID two cycles earlier. Image and mesh rows run down from the last
  // one in the reverse pass. A record stream walks the rows of its lane's
  // parity, and every beat of a burst carries the burst's index as its word.
  // A guide stream walks every guide row from row 0, and a beat carries its
  // index in the row. A guide row ends with a short burst when W / 16 is not
  // a multiple of 16.
  cnk_row_t [STREAMS-1:0] expect_row_r;
  logic [STREAMS-1:0][WORD_W-1:0] expect_word_r;
  logic [LANES-1:0][3:0] expect_beat_r;
  logic [STREAMS-1:0][REC_BURST_CNT_W-1:0] expect_credit_r;
  logic [1:0][STREAMS-1:0] r_seen_r;
  logic [1:0][AXI_DATA_W-1:0] r_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_seen_r <= '0;
    end else begin
      r_seen_r[0] <= '0;
      if (r_fire && i_rid < AXI_ID_W'(STREAMS)) begin
        r_seen_r[0][i_rid[2:0]] <= 1'b1;
      end
      r_seen_r[1] <= r_seen_r[0];
    end
    r_data_r[0] <= i_rdata;
    r_data_r[1] <= r_data_r[0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      expect_word_r   <= '0;
      expect_beat_r   <= '0;
      expect_credit_r <= '0;
      for (int unsigned s = 0; s < ROW_STREAMS; s++) begin
        expect_row_r[s] <= '0;
      end
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        expect_row_r[ROW_STREAMS+lane] <= i_desc.coarse_fine ? '0 : cnk_row_t'(lane);
      end
      if (i_rst_n && i_rev) begin
        expect_row_r[0] <= i_desc.height - cnk_row_t'(1);
        expect_row_r[1] <= i_desc.height - cnk_row_t'(1);
        expect_row_r[2] <= cnk_row_t'(mesh_rows - ROWCNT_W'(1));
        expect_row_r[3] <= cnk_row_t'(mesh_rows - ROWCNT_W'(1));
      end
    end else begin
      for (int unsigned s = 0; s < ROW_STREAMS; s++) begin
        if (beat[s].valid) begin
          if (expect_word_r[s] + WORD_W'(1'b1) == row_beats_r[s]) begin
            expect_row_r[s] <= rev_r ? expect_row_r[s] - cnk_row_t'(1) :
                expect_row_r[s] + cnk_row_t'(1);
            expect_word_r[s] <= '0;
            expect_credit_r[s] <= expect_credit_r[s] + REC_BURST_CNT_W'(1);
          end else begin
            expect_word_r[s] <= expect_word_r[s] + WORD_W'(1'b1);
          end
        end
      end
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (beat[ROW_STREAMS+lane].valid && i_desc.coarse_fine) begin
          if (expect_word_r[ROW_STREAMS+lane] + WORD_W'(1'b1) == row_beats_r[ROW_STREAMS+lane]) begin
            expect_row_r[ROW_STREAMS+lane] <= expect_row_r[ROW_STREAMS+lane] + cnk_row_t'(1);
            expect_word_r[ROW_STREAMS+lane] <= '0;
            expect_credit_r[ROW_STREAMS+lane] <= expect_credit_r[ROW_STREAMS+lane] +
                REC_BURST_CNT_W'(1);
          end else begin
            expect_word_r[ROW_STREAMS+lane] <= expect_word_r[ROW_STREAMS+lane] + WORD_W'(1'b1);
            if (expect_word_r[ROW_STREAMS+lane][3:0] == 4'd15) begin
              expect_credit_r[ROW_STREAMS+lane] <= expect_credit_r[ROW_STREAMS+lane] +
                  REC_BURST_CNT_W'(1);
            end
          end
        end else if (beat[ROW_STREAMS+lane].valid) begin
          expect_beat_r[lane] <= expect_beat_r[lane] + 4'd1;
          if (expect_beat_r[lane] == 4'd15) begin
            expect_credit_r[ROW_STREAMS+lane] <= expect_credit_r[ROW_STREAMS+lane] +
                REC_BURST_CNT_W'(1);
            if (expect_word_r[ROW_STREAMS+lane] + WORD_W'(1'b1) == row_beats_r[ROW_STREAMS+lane])
            begin
              expect_row_r[ROW_STREAMS+lane]  <= expect_row_r[ROW_STREAMS+lane] + cnk_row_t'(2);
              expect_word_r[ROW_STREAMS+lane] <= '0;
            end else begin
              expect_word_r[ROW_STREAMS+lane] <= expect_word_r[ROW_STREAMS+lane] + WORD_W'(1'b1);
            end
          end
        end
      end
    end
  end

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    a_beat_per_r_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) beat[s].valid == r_seen_r[1][s]);

    a_beat_in_walk_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     beat[s].valid |-> beat[s].row == expect_row_r[s]
                     && beat[s].word == expect_word_r[s]);

    a_beat_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     beat[s].valid |-> beat[s].data == r_data_r[1]);

    a_beat_within_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     beat[s].valid |-> expect_credit_r[s] < allowed[s]);
  end

  for (genvar s = 0; s < ROW_STREAMS; s++) begin : g_row_stream
    a_rows_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     beat[s].valid |-> ROWCNT_W'(expect_credit_r[s]) < rows_r[s]);
  end

endmodule

bind cnk_rdma cnk_rdma_sva #(
    .OUTSTANDING(OUTSTANDING)
) u_rdma_sva (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_desc              (i_desc),
    .i_start             (i_start),
    .i_clear             (i_clear),
    .i_rev               (i_rev),
    .i_coarse            (i_coarse),
    .o_arvalid           (o_arvalid),
    .i_arready           (i_arready),
    .o_arid              (o_arid),
    .i_rvalid            (i_rvalid),
    .o_rready            (o_rready),
    .i_rid               (i_rid),
    .i_rdata             (i_rdata),
    .i_rlast             (i_rlast),
    .o_left_beat         (o_left_beat),
    .i_left_rows_allowed (i_left_rows_allowed),
    .o_right_beat        (o_right_beat),
    .i_right_rows_allowed(i_right_rows_allowed),
    .o_lmesh_beat        (o_lmesh_beat),
    .i_lmesh_rows_allowed(i_lmesh_rows_allowed),
    .o_rmesh_beat        (o_rmesh_beat),
    .i_rmesh_rows_allowed(i_rmesh_rows_allowed),
    .o_rec_beat          (o_rec_beat),
    .i_rec_allowed       (i_rec_allowed),
    .i_guide_allowed     (i_guide_allowed),
    .o_idle              (o_idle)
);
