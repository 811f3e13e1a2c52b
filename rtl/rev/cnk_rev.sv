// Reverse-path records of eight-path mode. In the reverse pass the encoder
// turns each pixel's reverse sums into one record, which waits in its lane's
// output queue for cnk_wdma. In the forward pass each lane's record beats go
// through a one-burst fill queue into a SECDED record RAM and from there into
// a small register queue, and only then may cnk_dsi issue the pixel, so the
// decoder finds the record at a fixed cycle. In four-path jobs the sums pass
// through with the same latency.
module cnk_rev
  import cnk_pkg::*;
  import cnk_rev_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only size, range and mode are used here
    input cnk_desc_t i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      i_start,
    input logic      i_clear,
    input logic      i_rev,

    // Path sums in, total sums out, REV_LATENCY cycles later
    input  cnk_sgm_out_t  i_sgm,
    output cnk_tsum_out_t o_sum,

    // Per-lane issue credits to cnk_dsi
    output logic [LANES-1:0] o_credit,

    // Records to cnk_wdma in the reverse pass
    output logic     [LANES-1:0] o_rec_valid,
    input  logic     [LANES-1:0] i_rec_ready,
    output cnk_rec_t [LANES-1:0] o_rec,

    // Records from cnk_rdma in the forward pass, the row and word of a beat
    // are not needed because each lane's stream arrives in pixel order
    /* verilator lint_off UNUSEDSIGNAL */
    input  cnk_beat_t [LANES-1:0]                      i_rec_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [LANES-1:0][REC_BURST_CNT_W-1:0] o_rec_allowed,

    output logic         o_rec_mismatch,
    output cnk_ecc_evt_t o_ecc
);

  localparam int unsigned REC_BITS = $bits(cnk_rec_t);
  localparam int unsigned OUT_COUNT_W = $clog2(REV_CREDITS + 1);
  localparam int unsigned RAM_COUNT_W = RAM_ADDR_W + 1;
  localparam int unsigned GRANULES = REC_W / RAM_GRANULE_W;
  localparam int unsigned BEAT_INDEX_W = $clog2(MAX_BURST_BEATS);
  localparam logic [BEAT_INDEX_W-1:0] LAST_BEAT = '1;

  // Mode of the running pass
  logic                                              reverse_r;
  logic                                              forward_r;
  logic                                              restart_sums;
  logic                                              flush;
  logic         [  GROUP_W-1:0]                      last_group_r;
  cnk_col_t                                          col_last_r;
  cnk_row_t                                          row_last_r;

  // Encoder and output queues
  logic                                              enc_valid;
  logic                                              enc_lane;
  cnk_rec_t                                          enc_rec;
  logic         [    LANES-1:0]                      out_push;
  logic         [    LANES-1:0]                      out_full;
  logic         [    LANES-1:0]                      out_empty;
  logic         [    LANES-1:0]                      out_pop;
  logic         [    LANES-1:0][       REC_BITS-1:0] out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [    LANES-1:0][    OUT_COUNT_W-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Record buffers
  logic         [    LANES-1:0][          REC_W-1:0] head;
  logic         [    LANES-1:0]                      head_valid;
  logic         [    LANES-1:0]                      pop;
  logic         [    LANES-1:0]                      reg_push;
  logic         [    LANES-1:0][       GRANULES-1:0] ram_corr;
  logic         [    LANES-1:0][       GRANULES-1:0] ram_uncorr;
  logic         [    LANES-1:0][REC_BURST_CNT_W-1:0] allowed_r;

  // Decoder and signatures
  logic                                              use_valid;
  logic         [    REC_W-1:0]                      use_data;
  cnk_col_t                                          use_col;
  cnk_row_t                                          use_row;
  logic         [REC_SUM_W-1:0]                      write_sum;
  logic         [REC_SUM_W-1:0]                      read_sum;
  logic                                              mismatch_r;
  logic         [    LANES-1:0]                      credit_r;
  cnk_ecc_evt_t                                      ecc_r;

  // Pass, set by the start and ended by the clear
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reverse_r <= 1'b0;
      forward_r <= 1'b0;
    end else if (i_start) begin
      reverse_r <= i_desc.eight_path & i_rev;
      forward_r <= i_desc.eight_path & ~i_rev;
    end else if (i_clear) begin
      reverse_r <= 1'b0;
      forward_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    last_group_r <= i_desc.groups - 1'b1;
    col_last_r   <= i_desc.width - 1'b1;
    row_last_r   <= i_desc.height - 1'b1;
  end

  // The sums run over both passes of a job
  assign restart_sums = i_start & (i_rev | ~i_desc.eight_path);
  assign flush = i_start | i_clear;

  // Reverse pass
  cnk_rev_encode u_encode (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (flush),
      .i_enable    (reverse_r),
      .i_col_last  (col_last_r),
      .i_row_last  (row_last_r),
      .i_last_group(last_group_r),
      .i_sgm       (i_sgm),
      .o_valid     (enc_valid),
      .o_lane      (enc_lane),
      .o_rec       (enc_rec)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_out
    assign out_push[lane] = enc_valid & (enc_lane == lane[0]);
    assign out_pop[lane]  = ~out_empty[lane] & i_rec_ready[lane];

    cnk_fifo #(
        .WIDTH(REC_BITS),
        .DEPTH(REV_CREDITS)
    ) u_out_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(flush),
        .i_push (out_push[lane]),
        .i_wdata(enc_rec),
        .o_full (out_full[lane]),
        .i_pop  (out_pop[lane]),
        .o_rdata(out_data[lane]),
        .o_empty(out_empty[lane]),
        .o_count(out_count[lane])
    );

    assign o_rec_valid[lane] = ~out_empty[lane];
    assign o_rec[lane] = cnk_rec_t'(out_data[lane]);

`ifndef SYNTHESIS
    a_rec_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || flush)
                     o_rec_valid[lane] && !i_rec_ready[lane] |=>
                     o_rec_valid[lane] && $stable(
        o_rec[lane]
    ));
`endif
  end

  // Forward pass, one record buffer per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic                            beat_push;
    logic                            fill_full;
    logic                            fill_empty;
    logic [               REC_W-1:0] fill_data;
    logic                            ram_read;
    logic                            ram_write;
    logic [          RAM_ADDR_W-1:0] write_addr_r;
    logic [          RAM_ADDR_W-1:0] read_addr_r;
    logic [         RAM_COUNT_W-1:0] stored_r;
    logic [         REG_COUNT_W-1:0] reserved_r;
    logic [        READ_LATENCY-1:0] reading_r;
    logic                            ram_rvalid;
    logic [               REC_W-1:0] ram_rdata;
    logic                            reg_full;
    logic                            reg_empty;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [          RAM_ADDR_W-1:0] err_addr;
    logic [$clog2(FILL_DEPTH+1)-1:0] fill_count;
    logic [         REG_COUNT_W-1:0] reg_count;
    /* verilator lint_on UNUSEDSIGNAL */

    assign beat_push = forward_r & i_rec_beat[lane].valid;

    cnk_fifo #(
        .WIDTH(REC_W),
        .DEPTH(FILL_DEPTH)
    ) u_fill_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(flush),
        .i_push (beat_push),
        .i_wdata(i_rec_beat[lane].data),
        .o_full (fill_full),
        .i_pop  (ram_write),
        .o_rdata(fill_data),
        .o_empty(fill_empty),
        .o_count(fill_count)
    );

    // Reads take the port first, unless the fill queue is full, where a read
    // would lose the next beat. Reads are short of the register queue only,
    // so a deferred read costs no more than a late credit.
    assign ram_read  = forward_r & (stored_r != '0) & (reserved_r < REG_COUNT_W'(REG_DEPTH)) & ~fill_full;
    assign ram_write = ~ram_read & ~fill_empty;

    cnk_ecc_ram #(
        .DEPTH    (RAM_RECORDS),
        .DATA_W   (REC_W),
        .GRANULE_W(RAM_GRANULE_W)
    ) u_rec_ram (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_req     (ram_read | ram_write),
        .i_we      (ram_write),
        .i_addr    (ram_write ? write_addr_r : read_addr_r),
        .i_wdata   (fill_data),
        .o_rvalid  (ram_rvalid),
        .o_rdata   (ram_rdata),
        .o_corr    (ram_corr[lane]),
        .o_uncorr  (ram_uncorr[lane]),
        .o_err_addr(err_addr)
    );

    // Reads still in the RAM pipeline at a clear are dropped
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || flush) begin
        reading_r <= '0;
      end else begin
        reading_r <= {reading_r[READ_LATENCY-2:0], ram_read};
      end
    end

    assign reg_push[lane] = reading_r[READ_LATENCY-1];

    cnk_fifo #(
        .WIDTH(REC_W),
        .DEPTH(REG_DEPTH)
    ) u_reg_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(flush),
        .i_push (reg_push[lane]),
        .i_wdata(ram_rdata),
        .o_full (reg_full),
        .i_pop  (pop[lane]),
        .o_rdata(head[lane]),
        .o_empty(reg_empty),
        .o_count(reg_count)
    );

    assign head_valid[lane] = ~reg_empty;

    // Pointers, fill level and the room granted to cnk_rdma. A burst of RAM
    // room is given back once its last record is read.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || flush) begin
        write_addr_r    <= '0;
        read_addr_r     <= '0;
        stored_r        <= '0;
        reserved_r      <= '0;
        allowed_r[lane] <= REC_BURST_CNT_W'(RAM_BURSTS);
      end else begin
        if (ram_write) begin
          write_addr_r <= write_addr_r + 1'b1;
        end
        if (ram_read) begin
          read_addr_r <= read_addr_r + 1'b1;
        end
        if (ram_write && !ram_read) begin
          stored_r <= stored_r + 1'b1;
        end else if (ram_read && !ram_write) begin
          stored_r <= stored_r - 1'b1;
        end
        if (ram_read && !pop[lane]) begin
          reserved_r <= reserved_r + 1'b1;
        end else if (pop[lane] && !ram_read) begin
          reserved_r <= reserved_r - 1'b1;
        end
        if (ram_read && read_addr_r[BEAT_INDEX_W-1:0] == LAST_BEAT) begin
          allowed_r[lane] <= allowed_r[lane] + 1'b1;
        end
      end
    end

    assign o_rec_allowed[lane] = forward_r ? allowed_r[lane] : '0;

    // Assertions
`ifndef SYNTHESIS
    a_no_beat_dropped :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || flush)
                     beat_push |-> !fill_full || ram_write);

    a_beats_in_forward_pass :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_beat[lane].valid |-> forward_r);

    a_ram_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || flush)
                     ram_write |-> 32'(stored_r) < RAM_RECORDS || ram_read);

    a_granted_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || flush)
                     32'(stored_r) + 32'(fill_count) <= RAM_RECORDS);

    a_reg_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || flush)
                     reg_push[lane] |-> !reg_full || pop[lane]);

    a_reg_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || flush) pop[lane] |-> !reg_empty);

    a_read_data_returns :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) reg_push[lane] |-> ram_rvalid);
`endif
  end

  // Decoder
  cnk_rev_decode u_decode (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (flush),
      .i_forward   (forward_r),
      .i_reverse   (reverse_r),
      .i_last_group(last_group_r),
      .i_sgm       (i_sgm),
      .o_sum       (o_sum),
      .i_head      (head),
      .i_head_valid(head_valid),
      .o_pop       (pop),
      .o_use_valid (use_valid),
      .o_use_data  (use_data),
      .o_use_col   (use_col),
      .o_use_row   (use_row)
  );

  // Signatures of the records as written and as used
  cnk_rev_sig u_write_sig (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_restart(restart_sums),
      .i_flush  (i_clear),
      .i_valid  (enc_valid),
      .i_data   (enc_rec.data),
      .i_col    (enc_rec.col),
      .i_row    (enc_rec.row),
      .o_sum    (write_sum)
  );

  cnk_rev_sig u_read_sig (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_restart(restart_sums),
      .i_flush  (i_clear),
      .i_valid  (use_valid),
      .i_data   (use_data),
      .i_col    (use_col),
      .i_row    (use_row),
      .o_sum    (read_sum)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mismatch_r <= 1'b0;
    end else begin
      mismatch_r <= write_sum != read_sum;
    end
  end

  assign o_rec_mismatch = mismatch_r;

  // Credits: records leaving the output queue in the reverse pass, records
  // entering the register queue in the forward pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      credit_r <= '0;
    end else begin
      credit_r <= reverse_r ? out_pop : (forward_r ? reg_push : '0);
    end
  end

  assign o_credit = credit_r;

  // ECC events of both record RAMs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_r <= '0;
    end else begin
      ecc_r.corr   <= ECC_EVT_W'($countones(ram_corr));
      ecc_r.uncorr <= ECC_EVT_W'($countones(ram_uncorr));
    end
  end

  assign o_ecc = ecc_r;

  // Assertions
`ifndef SYNTHESIS
  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || flush)
                   enc_valid |-> !out_full[enc_lane]);

  a_records_in_reverse_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_valid != '0 |-> reverse_r);
`endif

endmodule
