// Scratch read stream of one lane. In the forward pass of an eight-path job it
// walks the record rows of its parity (lane A the even rows, lane B the odd
// ones) in whole 16-beat bursts, and each burst is tagged with its row and its
// index in the row. In the fine pass of a 384-level job both lanes walk every
// guide row, each row in 16-beat bursts and a shorter last one, and a burst is
// tagged with its guide row and the index of its first beat. Either way burst
// n is offered once the consumer has granted more than n bursts.
module cnk_rdma_rec_stream
  import cnk_pkg::*;
  import cnk_rdma_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_start,
    input  logic                                  i_clear,
    input  logic                                  i_enable,
    input  logic                                  i_guide,
    input  logic            [    BEAT_ADDR_W-1:0] i_base,
    input  logic            [    BEAT_ADDR_W-1:0] i_stride,
    input  cnk_row_t                              i_height,
    input  logic            [         WORD_W-1:0] i_row_bursts,
    input  logic            [    BURST_LEN_W-1:0] i_last_len,
    input  logic            [REC_BURST_CNT_W-1:0] i_allowed,
    output logic                                  o_valid,
    output cnk_rdma_burst_t                       o_burst,
    input  logic                                  i_grant
);

  localparam logic [BURST_LEN_W-1:0] FULL_LEN = BURST_LEN_W'(MAX_BURST_BEATS - 1);
  localparam logic [BEAT_ADDR_W-1:0] BURST_STEP = BEAT_ADDR_W'(MAX_BURST_BEATS);
  localparam cnk_rowcnt_t ROW_STEP = ROWCNT_W'(LANES);
  localparam int unsigned BURST_WORD_SHIFT = $clog2(MAX_BURST_BEATS);

  logic                              active_r;
  logic                              guide_r;
  logic        [    BURST_LEN_W-1:0] last_len_r;
  logic        [REC_BURST_CNT_W-1:0] allowed_r;
  logic        [REC_BURST_CNT_W-1:0] issued_r;
  cnk_rowcnt_t                       rows_end_r;
  logic        [         WORD_W-1:0] row_bursts_r;
  logic        [    BEAT_ADDR_W-1:0] step_r;
  cnk_rowcnt_t                       row_r;
  logic        [         WORD_W-1:0] burst_r;
  logic        [    BEAT_ADDR_W-1:0] row_addr_r;
  logic        [    BEAT_ADDR_W-1:0] beat_addr_r;

  logic        [    BEAT_ADDR_W-1:0] next_row_addr;
  logic                              row_end;

  assign next_row_addr = row_addr_r + step_r;
  assign row_end = burst_r + WORD_W'(1'b1) == row_bursts_r;

  assign o_valid = active_r && (row_r < rows_end_r) && (issued_r < allowed_r);
  assign o_burst.beat_addr = beat_addr_r;
  assign o_burst.len = (guide_r && row_end) ? last_len_r : FULL_LEN;
  assign o_burst.row = cnk_row_t'(row_r);
  assign o_burst.word = guide_r ? (burst_r << BURST_WORD_SHIFT) : burst_r;

  // Credit a cycle late, as in the row streams. It is held at zero until the
  // stream runs, so that a count left over from another pass is never used.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !active_r) begin
      allowed_r <= '0;
    end else begin
      allowed_r <= i_allowed;
    end
  end

  // Walk state. Record rows of the lane are two image rows apart, and the
  // first one is the lane's own row. Guide rows follow each other from row 0.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= 1'b0;
      guide_r      <= 1'b0;
      last_len_r   <= '0;
      issued_r     <= '0;
      rows_end_r   <= '0;
      row_bursts_r <= '0;
      step_r       <= '0;
      row_r        <= '0;
      burst_r      <= '0;
      row_addr_r   <= '0;
      beat_addr_r  <= '0;
    end else if (i_clear) begin
      active_r <= 1'b0;
      issued_r <= '0;
      burst_r  <= '0;
    end else if (i_start) begin
      active_r     <= i_enable;
      guide_r      <= i_guide;
      last_len_r   <= i_last_len;
      issued_r     <= '0;
      rows_end_r   <= ROWCNT_W'(i_height);
      row_bursts_r <= i_row_bursts;
      burst_r      <= '0;
      if (i_guide) begin
        step_r      <= i_stride;
        row_r       <= '0;
        row_addr_r  <= i_base;
        beat_addr_r <= i_base;
      end else if (LANE == 0) begin
        step_r      <= i_stride << 1;
        row_r       <= ROWCNT_W'(LANE);
        row_addr_r  <= i_base;
        beat_addr_r <= i_base;
      end else begin
        step_r      <= i_stride << 1;
        row_r       <= ROWCNT_W'(LANE);
        row_addr_r  <= i_base + i_stride;
        beat_addr_r <= i_base + i_stride;
      end
    end else if (i_grant) begin
      issued_r <= issued_r + REC_BURST_CNT_W'(1'b1);
      if (row_end) begin
        row_r       <= row_r + (guide_r ? ROWCNT_W'(1) : ROW_STEP);
        burst_r     <= '0;
        row_addr_r  <= next_row_addr;
        beat_addr_r <= next_row_addr;
      end else begin
        burst_r     <= burst_r + WORD_W'(1'b1);
        beat_addr_r <= beat_addr_r + BURST_STEP;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_grant_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> o_valid);

  a_grant_within_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_grant |-> issued_r < i_allowed && issued_r < allowed_r);

  a_credit_never_falls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   active_r && !i_clear |=> i_allowed >= $past(
      i_allowed
  ));

  a_whole_bursts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid |-> beat_addr_r[BLOCK_SLOT_W-1:0] == '0 && burst_r < row_bursts_r);

  a_row_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   active_r && !guide_r |-> row_r[0] == 1'(LANE));

  a_guide_burst_in_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && guide_r |-> 32'(o_burst.word) + 32'(o_burst.len) <
                   32'(row_bursts_r) * MAX_BURST_BEATS);
`endif

endmodule
