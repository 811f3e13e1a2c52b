// Drain, order and credits of cnk_rdma at its ports
module cnk_rdma_sva
  import cnk_pkg::*;
#(
    parameter int unsigned OUTSTANDING = 16
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input cnk_desc_t                    i_desc,
    input logic                         i_start,
    input logic                         o_arvalid,
    input logic                         i_arready,
    input logic        [  AXI_ID_W-1:0] o_arid,
    input logic                         i_rvalid,
    input logic                         o_rready,
    input logic        [  AXI_ID_W-1:0] i_rid,
    input logic        [AXI_DATA_W-1:0] i_rdata,
    input logic                         i_rlast,
    input cnk_beat_t                    o_left_beat,
    input cnk_rowcnt_t                  i_left_rows_allowed,
    input cnk_beat_t                    o_right_beat,
    input cnk_rowcnt_t                  i_right_rows_allowed,
    input cnk_beat_t                    o_lmesh_beat,
    input cnk_rowcnt_t                  i_lmesh_rows_allowed,
    input cnk_beat_t                    o_rmesh_beat,
    input cnk_rowcnt_t                  i_rmesh_rows_allowed,
    input logic                         o_idle
);

  localparam int unsigned STREAMS = 4;
  localparam int unsigned COUNT_W = $clog2(OUTSTANDING + 1);

  // Bursts open per ID: AR handshakes less last R beats
  logic [STREAMS-1:0][COUNT_W-1:0] open_r;
  logic [31:0] open_total;
  logic ar_fire;
  logic r_fire;

  assign ar_fire = o_arvalid && i_arready;
  assign r_fire = i_rvalid && o_rready;
  assign open_total = 32'(open_r[0]) + 32'(open_r[1]) + 32'(open_r[2]) + 32'(open_r[3]);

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

  // Words per row of each stream from the descriptor: 16 pixels per image beat,
  // a mesh node every 32 pixels plus one, and four nodes per mesh beat
  logic [WORD_W-1:0] image_beats;
  logic [WORD_W-1:0] mesh_beats;
  logic [STREAMS-1:0][WORD_W-1:0] row_beats_r;
  cnk_beat_t [STREAMS-1:0] beat;
  cnk_rowcnt_t [STREAMS-1:0] allowed;

  assign image_beats = WORD_W'(i_desc.width >> 4);
  assign mesh_beats = WORD_W'((((i_desc.width + cnk_col_t'(31)) >> 5) + cnk_col_t'(4)) >> 2);
  assign beat = {o_rmesh_beat, o_lmesh_beat, o_right_beat, o_left_beat};
  assign allowed = {
    i_rmesh_rows_allowed, i_lmesh_rows_allowed, i_right_rows_allowed, i_left_rows_allowed
  };

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      row_beats_r <= {mesh_beats, mesh_beats, image_beats, image_beats};
    end
  end

  // Each stream's beats follow its walk, row by row, and carry the data of the
  // R beat of their ID two cycles earlier
  cnk_row_t [STREAMS-1:0] expect_row_r;
  logic [STREAMS-1:0][WORD_W-1:0] expect_word_r;
  logic [1:0][STREAMS-1:0] r_seen_r;
  logic [1:0][AXI_DATA_W-1:0] r_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_seen_r <= '0;
    end else begin
      r_seen_r[0] <= '0;
      if (r_fire && i_rid < AXI_ID_W'(STREAMS)) begin
        r_seen_r[0][i_rid[1:0]] <= 1'b1;
      end
      r_seen_r[1] <= r_seen_r[0];
    end
    r_data_r[0] <= i_rdata;
    r_data_r[1] <= r_data_r[0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      expect_row_r  <= '0;
      expect_word_r <= '0;
    end else begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        if (beat[s].valid) begin
          if (expect_word_r[s] + WORD_W'(1'b1) == row_beats_r[s]) begin
            expect_row_r[s]  <= expect_row_r[s] + cnk_row_t'(1'b1);
            expect_word_r[s] <= '0;
          end else begin
            expect_word_r[s] <= expect_word_r[s] + WORD_W'(1'b1);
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
                     beat[s].valid |-> cnk_rowcnt_t'(beat[s].row) < allowed[s]);
  end

endmodule

bind cnk_rdma cnk_rdma_sva #(
    .OUTSTANDING(OUTSTANDING)
) u_rdma_sva (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_desc              (i_desc),
    .i_start             (i_start),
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
    .o_idle              (o_idle)
);
