// Per-frame disparity histogram in a SECDED two-port RAM, counted by a
// read-modify-write of one four-bin word per pixel at one pixel per cycle. A
// pixel whose word is still in the pipeline skips the read and takes the
// newer word from there. A job start clears only the 64 used flags, and a
// word whose flag is clear counts as zero, so the RAM needs no sweep.
module cnk_wdma_hist
  import cnk_pkg::*;
  import cnk_wdma_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_clear,
    input  logic                            i_zero,
    input  logic                            i_valid,
    input  logic         [HIST_INDEX_W-1:0] i_bin,
    output logic                            o_busy,
    input  logic                            i_drain,
    output logic                            o_beat_valid,
    output logic         [  AXI_DATA_W-1:0] o_beat_data,
    input  logic                            i_beat_take,
    output cnk_ecc_evt_t                    o_ecc
);

  localparam int unsigned BEAT_BIN_W = $clog2(BINS_PER_BEAT);
  localparam int unsigned BIN_WORD_W = HIST_BEAT_W;
  localparam int unsigned WORD_DATA_W = BINS_PER_BEAT * HIST_BIN_W;
  localparam int unsigned FORWARDS = 3;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef logic [BINS_PER_BEAT-1:0][HIST_BIN_W-1:0] word_t;

  logic         [   HIST_BEATS-1:0] used_r;

  // Take stage
  logic                             take_valid_r;
  logic         [ HIST_INDEX_W-1:0] take_bin_r;
  logic         [   BIN_WORD_W-1:0] take_word;
  logic         [     FORWARDS-1:0] near;
  logic         [     FORWARDS-1:0] take_pick;
  logic                             count_read;

  // Array stage
  logic                             array_valid_r;
  logic         [ HIST_INDEX_W-1:0] array_bin_r;
  logic         [     FORWARDS-1:0] array_pick_r;
  logic                             array_read_r;

  // Decode stage
  logic                             decode_valid_r;
  logic         [ HIST_INDEX_W-1:0] decode_bin_r;
  logic         [     FORWARDS-1:0] decode_pick_r;
  logic                             decode_read_r;
  logic         [   BEAT_BIN_W-1:0] decode_slot;
  word_t                            base_word;
  word_t                            next_word;

  // Write stage and the two words written before it
  logic                             write_valid_r;
  logic         [   BIN_WORD_W-1:0] write_word_r;
  word_t                            write_data_r;
  word_t                            held_data_r          [FORWARDS-1];

  // Read-out
  logic         [  HIST_LEFT_W-1:0] read_beat_r;
  logic                             drain_issue;
  logic                             drain_read;
  logic                             drain_array_valid_r;
  logic                             drain_array_used_r;
  logic                             drain_decode_valid_r;
  logic                             drain_decode_used_r;
  logic         [QUEUE_COUNT_W-1:0] drain_in_flight;
  word_t                            drain_word;
  logic                             queue_full;
  logic                             queue_empty;
  logic         [QUEUE_COUNT_W-1:0] queue_count;

  // RAM ports
  logic                             ram_re;
  logic         [   BIN_WORD_W-1:0] ram_raddr;
  logic                             ram_rvalid;
  logic         [  WORD_DATA_W-1:0] ram_rdata;
  logic         [BINS_PER_BEAT-1:0] ram_corr;
  logic         [BINS_PER_BEAT-1:0] ram_uncorr;
  logic                             read_checked;
  cnk_ecc_evt_t                     ecc_r;

  // Take stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      take_valid_r <= 1'b0;
      take_bin_r   <= '0;
    end else begin
      take_valid_r <= i_valid;
      take_bin_r   <= i_bin;
    end
  end

  // Words still in the pipeline, the nearest first. Their writes land at the
  // same edge as this read or later, so the RAM copy would be stale.
  assign take_word = take_bin_r[HIST_INDEX_W-1:BEAT_BIN_W];
  assign near[0] = array_valid_r && (array_bin_r[HIST_INDEX_W-1:BEAT_BIN_W] == take_word);
  assign near[1] = decode_valid_r && (decode_bin_r[HIST_INDEX_W-1:BEAT_BIN_W] == take_word);
  assign near[2] = write_valid_r && (write_word_r == take_word);

  assign take_pick[0] = near[0];
  assign take_pick[1] = near[1] && !near[0];
  assign take_pick[2] = near[2] && !near[1] && !near[0];
  assign count_read = take_valid_r && used_r[take_word] && (near == '0);

  // Array stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      array_valid_r <= 1'b0;
      array_bin_r   <= '0;
      array_pick_r  <= '0;
      array_read_r  <= 1'b0;
    end else begin
      array_valid_r <= take_valid_r;
      array_bin_r   <= take_bin_r;
      array_pick_r  <= take_valid_r ? take_pick : '0;
      array_read_r  <= count_read;
    end
  end

  // Decode stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      decode_valid_r <= 1'b0;
      decode_bin_r   <= '0;
      decode_pick_r  <= '0;
      decode_read_r  <= 1'b0;
    end else begin
      decode_valid_r <= array_valid_r;
      decode_bin_r   <= array_bin_r;
      decode_pick_r  <= array_pick_r;
      decode_read_r  <= array_read_r;
    end
  end

  // Count update, a word neither read nor forwarded starts from zero
  assign decode_slot = decode_bin_r[BEAT_BIN_W-1:0];

  always_comb begin
    base_word = '0;
    if (decode_read_r) begin
      base_word = word_t'(ram_rdata);
    end
    if (decode_pick_r[0]) begin
      base_word = write_data_r;
    end
    for (int unsigned distance = 1; distance < FORWARDS; distance++) begin
      if (decode_pick_r[distance]) begin
        base_word = held_data_r[distance-1];
      end
    end
    next_word = base_word;
    next_word[decode_slot] = base_word[decode_slot] + HIST_BIN_W'(1'b1);
  end

  // Write stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      write_valid_r <= 1'b0;
      write_word_r  <= '0;
    end else begin
      write_valid_r <= decode_valid_r;
      write_word_r  <= decode_bin_r[HIST_INDEX_W-1:BEAT_BIN_W];
    end
  end

  always_ff @(posedge i_clk) begin
    write_data_r   <= next_word;
    held_data_r[0] <= write_data_r;
    for (int unsigned distance = 1; distance < FORWARDS - 1; distance++) begin
      held_data_r[distance] <= held_data_r[distance-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_zero) begin
      used_r <= '0;
    end else if (write_valid_r) begin
      used_r[write_word_r] <= 1'b1;
    end
  end

  // Read-out in beat order. A read is issued only while the queue has room
  // for it and for the reads already in flight.
  assign drain_in_flight = QUEUE_COUNT_W'(drain_array_valid_r) +
      QUEUE_COUNT_W'(drain_decode_valid_r);
  assign drain_issue = i_drain && (read_beat_r != HIST_LEFT_W'(HIST_BEATS)) &&
      (32'(queue_count) + 32'(drain_in_flight) < QUEUE_DEPTH);
  assign drain_read = drain_issue && used_r[BIN_WORD_W'(read_beat_r)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_zero) begin
      read_beat_r          <= '0;
      drain_array_valid_r  <= 1'b0;
      drain_array_used_r   <= 1'b0;
      drain_decode_valid_r <= 1'b0;
      drain_decode_used_r  <= 1'b0;
    end else begin
      if (drain_issue) begin
        read_beat_r <= read_beat_r + HIST_LEFT_W'(1'b1);
      end
      drain_array_valid_r  <= drain_issue;
      drain_array_used_r   <= drain_read;
      drain_decode_valid_r <= drain_array_valid_r;
      drain_decode_used_r  <= drain_array_used_r;
    end
  end

  assign drain_word = drain_decode_used_r ? word_t'(ram_rdata) : '0;

  cnk_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear || i_zero),
      .i_push (drain_decode_valid_r),
      .i_wdata(AXI_DATA_W'(drain_word)),
      .o_full (queue_full),
      .i_pop  (i_beat_take),
      .o_rdata(o_beat_data),
      .o_empty(queue_empty),
      .o_count(queue_count)
  );

  assign o_beat_valid = !queue_empty;

  // Bins, four (39,32) granules a word
  assign ram_re = count_read || drain_read;
  assign ram_raddr = drain_issue ? BIN_WORD_W'(read_beat_r) : take_word;

  cnk_ecc_ram_2p #(
      .DEPTH    (HIST_BEATS),
      .DATA_W   (WORD_DATA_W),
      .GRANULE_W(HIST_BIN_W)
  ) u_ram (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_re    (ram_re),
      .i_raddr (ram_raddr),
      .o_rvalid(ram_rvalid),
      .o_rdata (ram_rdata),
      .o_corr  (ram_corr),
      .o_uncorr(ram_uncorr),
      .i_we    (write_valid_r),
      .i_waddr (write_word_r),
      .i_wdata (WORD_DATA_W'(write_data_r))
  );

  // ECC events of reads whose data is used. A read cut off by a clear is not
  // counted, so that it cannot mark the next job corrupt.
  assign read_checked = (decode_valid_r && decode_read_r) ||
      (drain_decode_valid_r && drain_decode_used_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_r <= '0;
    end else begin
      ecc_r.corr   <= read_checked ? ECC_EVT_W'($countones(ram_corr)) : '0;
      ecc_r.uncorr <= read_checked ? ECC_EVT_W'($countones(ram_uncorr)) : '0;
    end
  end

  assign o_busy = take_valid_r || array_valid_r || decode_valid_r || write_valid_r;
  assign o_ecc  = ecc_r;

  // Assertions
`ifndef SYNTHESIS
  a_no_count_during_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_zero |-> !o_busy && !i_valid);

  a_no_count_during_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drain |-> !o_busy && !i_valid);

  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decode_valid_r |-> $onehot0(
      {decode_pick_r, decode_read_r}
  ));

  a_read_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_checked |-> ram_rvalid);

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_decode_valid_r |-> !queue_full);

  a_take_from_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_take |-> o_beat_valid);

  a_beats_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(read_beat_r) <= HIST_BEATS);

  // Reference counts kept at the input, so the forwarding and the read-out are
  // checked on every write and every queued beat. A clear can drop pixels in
  // flight and a double-bit error leaves a wrong count, so the reference holds
  // again only from the next zeroing.
  logic [HIST_BINS-1:0][HIST_BIN_W-1:0] shadow_r;
  logic shadow_ok_r;
  logic [HIST_BIN_W-1:0] take_expect_r;
  logic [HIST_BIN_W-1:0] array_expect_r;
  logic [HIST_BIN_W-1:0] decode_expect_r;
  logic [HIST_BIN_W-1:0] write_expect_r;
  logic [BEAT_BIN_W-1:0] write_slot_r;
  logic [BIN_WORD_W-1:0] drain_array_beat_r;
  logic [BIN_WORD_W-1:0] drain_decode_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r    <= '0;
      shadow_ok_r <= 1'b1;
    end else if (i_zero) begin
      shadow_r    <= '0;
      shadow_ok_r <= 1'b1;
    end else begin
      if (i_valid) begin
        shadow_r[i_bin] <= shadow_r[i_bin] + HIST_BIN_W'(1'b1);
      end
      if (i_clear || (read_checked && ram_uncorr != '0)) begin
        shadow_ok_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    take_expect_r       <= shadow_r[i_bin] + HIST_BIN_W'(1'b1);
    array_expect_r      <= take_expect_r;
    decode_expect_r     <= array_expect_r;
    write_expect_r      <= decode_expect_r;
    write_slot_r        <= decode_slot;
    drain_array_beat_r  <= BIN_WORD_W'(read_beat_r);
    drain_decode_beat_r <= drain_array_beat_r;
  end

  a_write_matches_reference :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   write_valid_r && shadow_ok_r |-> write_data_r[write_slot_r] == write_expect_r);

  a_beat_matches_reference :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   drain_decode_valid_r && shadow_ok_r && !(read_checked && ram_uncorr != '0) |->
                   drain_word == shadow_r[{drain_decode_beat_r, BEAT_BIN_W'(0)}+:BINS_PER_BEAT]);
`endif

endmodule
