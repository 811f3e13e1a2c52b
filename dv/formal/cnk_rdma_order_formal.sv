// Proof harness of cnk_rdma: each image and mesh stream's beats come back in
// the order of its walk, forward or reverse, each with the data of its own R
// beat and the real row, and only for granted rows. The record streams are
// held without credit here.
module cnk_rdma_order_formal
  import cnk_pkg::*;
  import cnk_rdma_pkg::*;
#(
    parameter int unsigned OUTSTANDING  = 8,
    parameter int unsigned STREAM_DEPTH = 2
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input cnk_desc_t                    i_desc,
    input logic                         i_start,
    input logic                         i_clear,
    input logic                         i_stop_issue,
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
    input logic                         i_rev
);

  localparam int unsigned COUNT_W = $clog2(OUTSTANDING + 1);

  logic                          arvalid;
  logic         [  AXI_ID_W-1:0] arid;
  logic         [AXI_ADDR_W-1:0] araddr;
  logic         [ AXI_LEN_W-1:0] arlen;
  logic         [           2:0] arsize;
  logic         [           1:0] arburst;
  logic                          rready;
  cnk_beat_t                     left_beat;
  cnk_beat_t                     right_beat;
  cnk_beat_t                     lmesh_beat;
  cnk_beat_t                     rmesh_beat;
  cnk_beat_t    [     LANES-1:0] rec_beat;
  logic                          idle;
  cnk_axi_err_t                  err;

  cnk_rdma #(
      .OUTSTANDING (OUTSTANDING),
      .STREAM_DEPTH(STREAM_DEPTH),
      .MESH_DEPTH  (STREAM_DEPTH)
  ) u_dut (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_desc              (i_desc),
      .i_start             (i_start),
      .i_clear             (i_clear),
      .i_stop_issue        (i_stop_issue),
      .i_rev               (i_rev),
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
      .o_rec_beat          (rec_beat),
      .i_rec_allowed       ('0),
      .i_guide_allowed     ('0),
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

  assign ar_fire  = arvalid && i_arready;
  assign r_fire   = i_rvalid && rready;
  assign r_stream = i_rid[STREAM_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_count_r <= '0;
      open_beat_r  <= '0;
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
  cnk_rowcnt_t [ROW_STREAMS-1:0] allowed;
  cnk_rowcnt_t [ROW_STREAMS-1:0] allowed_r;

  assign allowed[STREAM_LEFT]  = i_left_rows_allowed;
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
    // Sizes that pass the descriptor check
    assume (i_desc.width[3:0] == '0 && i_desc.width >= cnk_col_t'(MIN_WIDTH));
    assume (i_desc.width <= cnk_col_t'(MAX_WIDTH) && i_desc.height <= cnk_row_t'(MAX_HEIGHT));
    assume (i_desc.height != '0);
    for (int unsigned s = 0; s < ROW_STREAMS; s++) begin
      assume (i_start || allowed[s] >= allowed_r[s]);
    end
    assume (!i_rvalid || (i_rid < AXI_ID_W'(STREAMS) && open_count_r[r_stream] != '0));
    assume (!i_rvalid || i_rlast == (open_beat_r[r_stream] == open_len_r[r_stream][0]));
  end

  // Expected position of each stream's next beat, and the R beats two cycles back
  // Rows are counted in fetch order. The real row of fetch row k is k in the
  // forward pass and the stream's last row less k in the reverse pass.
  cnk_beat_t [ROW_STREAMS-1:0] beat;
  cnk_row_t [ROW_STREAMS-1:0] expect_row_r;
  logic [ROW_STREAMS-1:0][WORD_W-1:0] expect_word_r;
  logic [1:0][STREAMS-1:0] r_seen_r;
  logic [1:0][AXI_DATA_W-1:0] r_data_r;
  logic rev_r;
  cnk_row_t [ROW_STREAMS-1:0] last_row_r;

  function automatic cnk_row_t real_row(int unsigned s, cnk_row_t fetch_row);
    return rev_r ? last_row_r[s] - fetch_row : fetch_row;
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      rev_r <= i_rev;
      last_row_r[STREAM_LEFT] <= i_desc.height - cnk_row_t'(1);
      last_row_r[STREAM_RIGHT] <= i_desc.height - cnk_row_t'(1);
      last_row_r[STREAM_LMESH] <= ((i_desc.height - cnk_row_t'(1)) >> 5) + cnk_row_t'(1);
      last_row_r[STREAM_RMESH] <= ((i_desc.height - cnk_row_t'(1)) >> 5) + cnk_row_t'(1);
    end
  end

  logic [ROW_STREAMS-1:0][WORD_W-1:0] row_beats;
  for (genvar s = 0; s < ROW_STREAMS; s++) begin : g_row_beats
    assign row_beats[s] = u_dut.g_stream[s].u_stream.row_beats_r;
  end

  assign beat[STREAM_LEFT]  = left_beat;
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
      expect_row_r  <= '0;
      expect_word_r <= '0;
    end else begin
      for (int unsigned s = 0; s < ROW_STREAMS; s++) begin
        if (beat[s].valid) begin
          if (expect_word_r[s] + WORD_W'(1'b1) == row_beats[s]) begin
            expect_row_r[s]  <= expect_row_r[s] + cnk_row_t'(1'b1);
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
      for (int unsigned s = 0; s < ROW_STREAMS; s++) begin
        assert (beat[s].valid == r_seen_r[1][s]);
        if (beat[s].valid) begin
          assert (beat[s].row == real_row(s, expect_row_r[s]) && beat[s].word == expect_word_r[s]);
          assert (beat[s].data == r_data_r[1]);
          assert (cnk_rowcnt_t'(expect_row_r[s]) < allowed[s]);
        end
      end
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        assert (!rec_beat[lane].valid && !r_seen_r[1][ROW_STREAMS+lane]);
      end
    end
  end

  // Induction helpers. Per stream, the bursts issued and not yet retired are
  // the tracker entries in order and the one written next cycle. The oldest
  // may have its last beat in the R input stage, the next ones are open at the
  // memory, and the newest may still wait in the AR queue.
  typedef struct packed {
    cnk_row_t row;
    logic [WORD_W-1:0] word;
  } position_t;

  function automatic position_t after(position_t at, logic [WORD_W-1:0] beats,
                                      logic [WORD_W-1:0] row_words);
    position_t next;
    next = at;
    if (at.word + beats == row_words) begin
      next.row  = at.row + cnk_row_t'(1'b1);
      next.word = '0;
    end else begin
      next.word = at.word + beats;
    end
    return next;
  endfunction

  logic [AXI_ID_W-1:0] out_id;
  logic [AXI_ID_W-1:0] skid_id;
  logic [BURST_LEN_W-1:0] out_len;
  logic [BURST_LEN_W-1:0] skid_len;

  assign out_id   = AXI_ID_W'(u_dut.u_ar.out_data_r[u_dut.AR_W-1-:STREAM_W]);
  assign skid_id  = AXI_ID_W'(u_dut.u_ar.skid_data_r[u_dut.AR_W-1-:STREAM_W]);
  assign out_len  = u_dut.u_ar.out_data_r[BURST_LEN_W-1:0];
  assign skid_len = u_dut.u_ar.skid_data_r[BURST_LEN_W-1:0];

  always_comb begin
    if (i_rst_n && !first_cycle) begin
      h_outstanding :
      assert (32'(u_dut.outstanding_r) <= OUTSTANDING
                              && 32'(u_dut.outstanding_r) == 32'(g_helper[0].issued_count)
                              + 32'(g_helper[1].issued_count) + 32'(g_helper[2].issued_count)
                              + 32'(g_helper[3].issued_count));
      h_stage_known : assert (!u_dut.in_valid_r || u_dut.in_id_r < AXI_ID_W'(ROW_STREAMS));
      h_queue_ids :
      assert ((!u_dut.u_ar.out_valid_r || out_id < AXI_ID_W'(ROW_STREAMS))
              && (!u_dut.u_ar.skid_valid_r || skid_id < AXI_ID_W'(ROW_STREAMS)));
      h_queue_order : assert (!u_dut.u_ar.skid_valid_r || u_dut.u_ar.out_valid_r);
      h_queue_ready : assert (!u_dut.u_ar.ready_r || !u_dut.u_ar.skid_valid_r);
      h_push_one : assert ((u_dut.push_r & (u_dut.push_r - STREAMS'(1'b1))) == '0);
      h_push_queued : assert (!(|u_dut.push_r) || u_dut.u_ar.out_valid_r);
      h_seen :
      assert (r_seen_r[1] == u_dut.beat_valid_r && r_seen_r[0] == (u_dut.in_valid_r
                       ? STREAMS'(1'b1) << u_dut.in_id_r[STREAM_W-1:0] : '0));
      h_data :
      assert ((!u_dut.in_valid_r || r_data_r[0] == u_dut.in_data_r)
                       && (u_dut.beat_valid_r == '0 || r_data_r[1] == u_dut.beat_data_r));
      h_beat_one : assert ((u_dut.beat_valid_r & (u_dut.beat_valid_r - STREAMS'(1'b1))) == '0);
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_record
    always_comb begin
      if (i_rst_n && !first_cycle) begin
        h_record_idle :
        assert (u_dut.g_rec[lane].u_stream.allowed_r == '0
                && u_dut.g_rec[lane].u_tracker.count_r == '0
                && !u_dut.push_r[ROW_STREAMS+lane] && open_count_r[ROW_STREAMS+lane] == '0
                && u_dut.beat_count_r[ROW_STREAMS+lane] == '0);
      end
    end
  end

  for (genvar s = 0; s < ROW_STREAMS; s++) begin : g_helper
    logic [1:0] count;
    logic rd;
    cnk_rdma_burst_t first;
    cnk_rdma_burst_t second;
    cnk_rdma_burst_t pushed;
    logic pending;
    logic stage;
    logic stage_last;
    logic [1:0] open;
    logic out_here;
    logic skid_here;
    logic active;
    position_t walk;
    position_t expect_at;
    position_t output_next;
    position_t first_next;
    logic [WORD_W-1:0] row_words;
    logic [BURST_LEN_W-1:0] beat_index;
    cnk_rdma_burst_t issued[3];
    logic [1:0] issued_count;
    logic placed;
    cnk_row_t [2:0] issued_fetch;

    assign count = 2'(u_dut.g_stream[s].u_tracker.count_r);
    assign rd = u_dut.g_stream[s].u_tracker.rd_ptr_r;
    assign first = rd ? u_dut.g_stream[s].u_tracker.entry_r[1] : u_dut.g_stream[s].u_tracker.entry_r[0];
    assign second = rd ? u_dut.g_stream[s].u_tracker.entry_r[0] : u_dut.g_stream[s].u_tracker.entry_r[1];
    assign pushed = u_dut.push_burst_r;
    assign pending = u_dut.push_r[s];
    assign stage = u_dut.in_valid_r && u_dut.in_id_r == AXI_ID_W'(s);
    assign stage_last = stage && u_dut.in_last_r;
    assign open = 2'(open_count_r[s]);
    assign out_here = u_dut.u_ar.out_valid_r && out_id == AXI_ID_W'(s);
    assign skid_here = u_dut.u_ar.skid_valid_r && skid_id == AXI_ID_W'(s);
    assign active = u_dut.g_stream[s].u_stream.active_r;
    assign walk = '{
            row: cnk_row_t'(u_dut.g_stream[s].u_stream.row_r),
            word: u_dut.g_stream[s].u_stream.word_r
        };
    assign row_words = u_dut.g_stream[s].u_stream.row_beats_r;
    assign beat_index = u_dut.beat_count_r[s];
    assign expect_at = '{row: expect_row_r[s], word: expect_word_r[s]};
    assign output_next = beat[s].valid ? after(expect_at, WORD_W'(1), row_words) : expect_at;
    assign first_next = '{row: issued_fetch[0], word: issued[0].word + WORD_W'(beat_index)};
    assign placed = u_dut.g_stream[s].u_stream.times_r == '0;
    for (genvar k = 0; k < 3; k++) begin : g_fetch
      assign issued_fetch[k] = real_row(s, issued[k].row);
    end

    // Issued bursts, oldest first
    always_comb begin
      issued[0] = first;
      issued[1] = second;
      issued[2] = pushed;
      issued_count = count + 2'(pending);
      if (count == 2'd0) begin
        issued[0] = pushed;
      end else if (count == 2'd1) begin
        issued[1] = pushed;
      end
    end

    always_comb begin
      if (i_rst_n && !first_cycle) begin
        h_tracker_range : assert (count <= 2'd2 && issued_count <= 2'd2);
        h_tracker_pointers :
        assert (1'(u_dut.g_stream[s].u_tracker.rd_ptr_r + count[0])
                                     == u_dut.g_stream[s].u_tracker.wr_ptr_r);
        h_split :
        assert (32'(issued_count) == 32'(stage_last) + 32'(open) + 32'(out_here) + 32'(skid_here));
        h_open_range : assert (open <= 2'd2);
        h_allowed : assert (u_dut.g_stream[s].u_stream.allowed_r == allowed_r[s]);
        h_stream :
        assert (!active || (row_words != '0 && row_words <= WORD_W'(MAX_WIDTH / 16)
                           && walk.word < row_words));
        h_cleared : assert (!cleared_r || !active);
        h_inactive : assert (active || (issued_count == '0 && !stage && !beat[s].valid));
        h_direction :
        assert (!active || (u_dut.g_stream[s].u_stream.real_step_r == (rev_r ? '1 : cnk_row_t'(1))
                && u_dut.g_stream[s].u_stream.real_row_r == real_row(
            s, walk.row
        )));
        h_setup :
        assert (!active || placed || (rev_r && walk.row == '0 && walk.word == '0
                && issued_count == '0 && !stage && !beat[s].valid
                && expect_row_r[s] == '0 && expect_word_r[s] == '0));

        // Lengths at the memory and in the AR queue
        for (int unsigned k = 0; k < 2; k++) begin
          if (k < 32'(open)) begin
            assert (open_len_r[s][k] == AXI_LEN_W'(issued[k+32'(stage_last)].len));
          end
        end
        if (out_here) begin
          h_out_len : assert (out_len == issued[32'(stage_last)+32'(open)].len);
        end
        if (skid_here) begin
          h_skid_len : assert (skid_len == issued[32'(stage_last)+32'(open)+32'(out_here)].len);
        end

        // Beats of the oldest burst
        if (stage_last) begin
          h_stage_last : assert (open_beat_r[s] == '0 && beat_index == first.len && count != '0);
        end else begin
          h_beat_count :
          assert (open_beat_r[s] == AXI_LEN_W'(beat_index) + AXI_LEN_W'(stage)
                                 && (issued_count != '0 || (beat_index == '0 && !stage)));
          h_beat_in_burst :
          assert (issued_count == '0 || 32'(beat_index) + 32'(stage) <= 32'(issued[0].len));
        end

        // Walk order from the output register back to the stream
        if (issued_count != '0) begin
          h_first :
          assert (first_next == output_next && cnk_rowcnt_t'(issued_fetch[0]) < allowed_r[s]);
          h_first_row : assert (32'(issued[0].word) + 32'(issued[0].len) + 1 <= 32'(row_words));
        end else if (active) begin
          h_walk : assert (walk == output_next);
        end
        if (issued_count == 2'd2) begin
          h_second :
          assert (after(
              position_t
'{row: issued_fetch[0], word: issued[0].word},
              WORD_W'(issued[0].len) + WORD_W'(1),
              row_words
          ) == position_t
'{row: issued_fetch[1], word: issued[1].word}
          && cnk_rowcnt_t'(issued_fetch[1]) < allowed_r[s] &&
              32'(issued[1].word) + 32'(issued[1].len) + 1 <= 32'(row_words));
        end
        if (issued_count != '0 && active) begin
          h_last :
          assert (after(
              position_t
'{row: issued_fetch[issued_count-1], word: issued[issued_count-1].word},
              WORD_W'(issued[issued_count-1].len) + WORD_W'(1),
              row_words
          ) == walk);
        end
        if (beat[s].valid) begin
          h_beat_allowed :
          assert (cnk_rowcnt_t'(expect_row_r[s]) < allowed_r[s]
                                   || cnk_rowcnt_t'(expect_row_r[s]) < allowed[s]);
        end
      end
    end
  end

endmodule
