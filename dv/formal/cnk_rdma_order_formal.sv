// Proof harness of cnk_rdma: each stream's beats come back in the order of its
// walk, each with the data of its own R beat, and only for granted rows
module cnk_rdma_order_formal
  import cnk_pkg::*;
  import cnk_rdma_pkg::*;
#(
    parameter int unsigned OUTSTANDING  = 8,
    parameter int unsigned STREAM_DEPTH = 2
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input cnk_desc_t             i_desc,
    input logic                  i_start,
    input logic                  i_clear,
    input logic                  i_stop_issue,
    input logic                  i_arready,
    input logic                  i_rvalid,
    input logic [  AXI_ID_W-1:0] i_rid,
    input logic [AXI_DATA_W-1:0] i_rdata,
    input logic [           1:0] i_rresp,
    input logic                  i_rlast,
    input cnk_rowcnt_t           i_left_rows_allowed,
    input cnk_rowcnt_t           i_right_rows_allowed,
    input cnk_rowcnt_t           i_lmesh_rows_allowed,
    input cnk_rowcnt_t           i_rmesh_rows_allowed
);

  localparam int unsigned COUNT_W = $clog2(OUTSTANDING + 1);

  logic                  arvalid;
  logic [  AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [ AXI_LEN_W-1:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic                  rready;
  cnk_beat_t             left_beat;
  cnk_beat_t             right_beat;
  cnk_beat_t             lmesh_beat;
  cnk_beat_t             rmesh_beat;
  logic                  idle;
  cnk_axi_err_t          err;

  cnk_rdma #(
      .OUTSTANDING (OUTSTANDING),
      .STREAM_DEPTH(STREAM_DEPTH)
  ) u_dut (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_desc              (i_desc),
      .i_start             (i_start),
      .i_clear             (i_clear),
      .i_stop_issue        (i_stop_issue),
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
      .o_idle              (idle),
      .o_err               (err)
  );

  // Reset in the first cycle, free afterwards
  logic first_cycle = 1'b1;
  always_ff @(posedge i_clk) first_cycle <= 1'b0;

  // Memory model: per ID the lengths of the open bursts, answered in order
  localparam int unsigned OPEN_DEPTH = STREAM_DEPTH;
  localparam int unsigned OPEN_W = $clog2(OPEN_DEPTH + 1);

  logic ar_fire;
  logic r_fire;
  logic [STREAMS-1:0][OPEN_DEPTH-1:0][AXI_LEN_W-1:0] open_len_r;
  logic [STREAMS-1:0][OPEN_W-1:0] open_count_r;
  logic [STREAMS-1:0][AXI_LEN_W-1:0] open_beat_r;
  logic [STREAM_W-1:0] r_stream;

  assign ar_fire = arvalid && i_arready;
  assign r_fire = i_rvalid && rready;
  assign r_stream = i_rid[STREAM_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_count_r <= '0;
      open_beat_r <= '0;
    end else begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        logic [OPEN_W-1:0] count;
        count = open_count_r[s];
        if (r_fire && r_stream == STREAM_W'(s)) begin
          if (i_rlast) begin
            open_beat_r[s] <= '0;
            for (int unsigned k = 0; k + 1 < OPEN_DEPTH; k++) begin
              open_len_r[s][k] <= open_len_r[s][k+1];
            end
            count = count - OPEN_W'(1'b1);
          end else begin
            open_beat_r[s] <= open_beat_r[s] + AXI_LEN_W'(1'b1);
          end
        end
        if (ar_fire && arid == AXI_ID_W'(s)) begin
          for (int unsigned k = 0; k < OPEN_DEPTH; k++) begin
            if (OPEN_W'(k) == count) begin
              open_len_r[s][k] <= arlen;
            end
          end
          count = count + OPEN_W'(1'b1);
        end
        open_count_r[s] <= count;
      end
    end
  end

  // Contract of cnk_safe, of the consumers and of the memory
  logic cleared_r;
  cnk_rowcnt_t [STREAMS-1:0] allowed;
  cnk_rowcnt_t [STREAMS-1:0] allowed_r;

  assign allowed[STREAM_LEFT] = i_left_rows_allowed;
  assign allowed[STREAM_RIGHT] = i_right_rows_allowed;
  assign allowed[STREAM_LMESH] = i_lmesh_rows_allowed;
  assign allowed[STREAM_RMESH] = i_rmesh_rows_allowed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      cleared_r <= 1'b1;
      allowed_r <= '0;
    end else begin
      if (i_start) begin
        cleared_r <= 1'b0;
      end
      allowed_r <= allowed;
    end
  end

  always_comb begin
    if (first_cycle) begin
      assume (!i_rst_n);
    end
    assume (!i_start || (idle && cleared_r));
    assume (!i_clear || idle);
    assume (!(i_start && i_clear));
    assume (i_desc.width <= cnk_col_t'(64) && i_desc.height <= cnk_row_t'(4));
    // Narrow data and low addresses keep the unrolled model small
    assume (i_rdata[AXI_DATA_W-1:8] == '0);
    assume (i_desc.left_base < 32'h1000 && i_desc.right_base < 32'h1000);
    assume (i_desc.lmesh_base < 32'h1000 && i_desc.rmesh_base < 32'h1000);
    assume (i_desc.left_stride < 32'h1000 && i_desc.right_stride < 32'h1000);
    assume (i_desc.lmesh_stride < 32'h1000 && i_desc.rmesh_stride < 32'h1000);
    for (int unsigned s = 0; s < STREAMS; s++) begin
      assume (i_start || allowed[s] >= allowed_r[s]);
      assume (allowed[s] <= cnk_rowcnt_t'(6));
    end
    assume (!i_rvalid || (i_rid < AXI_ID_W'(STREAMS) && open_count_r[r_stream] != '0));
    assume (!i_rvalid || i_rlast == (open_beat_r[r_stream] == open_len_r[r_stream][0]));
  end

  // Expected position of each stream's next beat, and the R beats two cycles back
  cnk_beat_t [STREAMS-1:0] beat;
  cnk_row_t [STREAMS-1:0] expect_row_r;
  logic [STREAMS-1:0][WORD_W-1:0] expect_word_r;
  logic [1:0][STREAMS-1:0] r_seen_r;
  logic [1:0][AXI_DATA_W-1:0] r_data_r;

  logic [STREAMS-1:0][WORD_W-1:0] row_beats;
  for (genvar s = 0; s < STREAMS; s++) begin : g_row_beats
    assign row_beats[s] = u_dut.g_stream[s].u_stream.row_beats_r;
  end

  assign beat[STREAM_LEFT] = left_beat;
  assign beat[STREAM_RIGHT] = right_beat;
  assign beat[STREAM_LMESH] = lmesh_beat;
  assign beat[STREAM_RMESH] = rmesh_beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_seen_r <= '0;
    end else begin
      r_seen_r[0] <= '0;
      if (r_fire) begin
        r_seen_r[0][r_stream] <= 1'b1;
      end
      r_seen_r[1] <= r_seen_r[0];
    end
    r_data_r[0] <= i_rdata;
    r_data_r[1] <= r_data_r[0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      expect_row_r <= '0;
      expect_word_r <= '0;
    end else begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        if (beat[s].valid) begin
          if (expect_word_r[s] + WORD_W'(1'b1) == row_beats[s]) begin
            expect_row_r[s] <= expect_row_r[s] + cnk_row_t'(1'b1);
            expect_word_r[s] <= '0;
          end else begin
            expect_word_r[s] <= expect_word_r[s] + WORD_W'(1'b1);
          end
        end
      end
    end
  end

  always_comb begin
    if (i_rst_n && !first_cycle) begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        assert (beat[s].valid == r_seen_r[1][s]);
        if (beat[s].valid) begin
          assert (beat[s].row == expect_row_r[s] && beat[s].word == expect_word_r[s]);
          assert (beat[s].data == r_data_r[1]);
          assert (cnk_rowcnt_t'(beat[s].row) < allowed[s]);
        end
      end
    end
  end

endmodule
