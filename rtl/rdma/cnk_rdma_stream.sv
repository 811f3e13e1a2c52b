// One 2D strided read stream. It walks the rows of its region and offers the
// next burst of the current row, cut at 256-byte boundaries, whenever the
// consumer has granted that row. A grant advances the walk in the same cycle,
// so a stream can be granted a burst every cycle. In the reverse pass the rows
// are walked from the last one down, each still in increasing address order.
module cnk_rdma_stream
  import cnk_pkg::*;
  import cnk_rdma_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_start,
    input  logic                              i_clear,
    input  logic                              i_rev,
    input  logic            [BEAT_ADDR_W-1:0] i_base,
    input  logic            [BEAT_ADDR_W-1:0] i_stride,
    input  cnk_rowcnt_t                       i_rows,
    input  logic            [     WORD_W-1:0] i_row_beats,
    input  cnk_rowcnt_t                       i_rows_allowed,
    output logic                              o_valid,
    output cnk_rdma_burst_t                   o_burst,
    input  logic                              i_grant
);

  logic                            active_r;
  cnk_rowcnt_t                     allowed_r;
  logic        [  BEAT_ADDR_W-1:0] step_r;
  cnk_rowcnt_t                     rows_r;
  logic        [       WORD_W-1:0] row_beats_r;
  cnk_rowcnt_t                     row_r;
  cnk_row_t                        real_row_r;
  cnk_row_t                        real_step_r;
  logic        [       WORD_W-1:0] word_r;
  logic        [  BEAT_ADDR_W-1:0] row_addr_r;
  logic        [  BEAT_ADDR_W-1:0] beat_addr_r;

  // Start address of the last row, one multiplier bit per cycle
  cnk_rowcnt_t                     times_r;
  logic        [  BEAT_ADDR_W-1:0] addend_r;
  logic        [  BEAT_ADDR_W-1:0] product_step;
  logic                            placed;

  logic        [  BEAT_ADDR_W-1:0] next_row_addr;
  logic        [  BEAT_ADDR_W-1:0] next_block_addr;
  logic        [BURST_BEATS_W-1:0] to_boundary;
  logic        [       WORD_W-1:0] remaining;
  logic                            row_end;
  logic        [BURST_BEATS_W-1:0] beats;

  // Next burst of the current row
  assign next_row_addr = row_addr_r + step_r;
  assign next_block_addr = {
    beat_addr_r[BEAT_ADDR_W-1:BLOCK_SLOT_W] + (BEAT_ADDR_W - BLOCK_SLOT_W)'(1'b1),
    BLOCK_SLOT_W'(1'b0)
  };
  assign to_boundary = BURST_BEATS_W'(MAX_BURST_BEATS) - BURST_BEATS_W'(beat_addr_r[BLOCK_SLOT_W-1:0]);
  assign remaining = row_beats_r - word_r;
  assign row_end = remaining <= WORD_W'(to_boundary);
  assign beats = row_end ? BURST_BEATS_W'(remaining) : to_boundary;

  assign placed = times_r == '0;
  assign product_step = times_r[0] ? addend_r : '0;

  assign o_valid = active_r && placed && (row_r < rows_r) && (row_r < allowed_r);
  assign o_burst.beat_addr = beat_addr_r;
  assign o_burst.len = BURST_LEN_W'(beats - BURST_BEATS_W'(1'b1));
  assign o_burst.row = real_row_r;
  assign o_burst.word = word_r;

  // The credit is taken a cycle late to keep the consumer's compare off the
  // arbiter path. It never falls during a job, so a late copy is always safe.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      allowed_r <= '0;
    end else begin
      allowed_r <= i_rows_allowed;
    end
  end

  // Walk state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r    <= 1'b0;
      rows_r      <= '0;
      row_beats_r <= '0;
      step_r      <= '0;
      row_r       <= '0;
      real_row_r  <= '0;
      real_step_r <= '0;
      word_r      <= '0;
      row_addr_r  <= '0;
      beat_addr_r <= '0;
      times_r     <= '0;
      addend_r    <= '0;
    end else if (i_clear) begin
      active_r <= 1'b0;
      row_r    <= '0;
      word_r   <= '0;
      times_r  <= '0;
    end else if (i_start) begin
      active_r    <= 1'b1;
      rows_r      <= i_rows;
      row_beats_r <= i_row_beats;
      row_r       <= '0;
      word_r      <= '0;
      row_addr_r  <= i_base;
      beat_addr_r <= i_base;
      addend_r    <= i_stride;
      if (i_rev) begin
        step_r      <= -i_stride;
        real_row_r  <= cnk_row_t'(i_rows - ROWCNT_W'(1'b1));
        real_step_r <= '1;
        times_r     <= i_rows - ROWCNT_W'(1'b1);
      end else begin
        step_r      <= i_stride;
        real_row_r  <= '0;
        real_step_r <= cnk_row_t'(1'b1);
        times_r     <= '0;
      end
    end else if (!placed) begin
      row_addr_r  <= row_addr_r + product_step;
      beat_addr_r <= row_addr_r + product_step;
      addend_r    <= addend_r << 1;
      times_r     <= times_r >> 1;
    end else if (i_grant) begin
      if (row_end) begin
        row_r       <= row_r + ROWCNT_W'(1'b1);
        real_row_r  <= real_row_r + real_step_r;
        word_r      <= '0;
        row_addr_r  <= next_row_addr;
        beat_addr_r <= next_row_addr;
      end else begin
        word_r      <= word_r + WORD_W'(beats);
        beat_addr_r <= next_block_addr;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_grant_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> o_valid);

  a_grant_within_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_grant |-> row_r < i_rows_allowed && row_r < allowed_r);

  a_credit_never_falls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   active_r && !i_clear |=> i_rows_allowed >= $past(
      i_rows_allowed
  ));

  a_burst_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid |-> beats != '0 && beats <= to_boundary && remaining != '0);

  a_row_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid |-> ROWCNT_W'(real_row_r) == ((real_step_r == cnk_row_t'(1'b1)) ?
                   row_r : rows_r - ROWCNT_W'(1'b1) - row_r));
`endif

endmodule
