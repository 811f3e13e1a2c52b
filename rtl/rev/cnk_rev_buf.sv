// Record buffer of one lane, a two-port SECDED RAM of 256 records. In the
// forward pass cnk_rdma's beats are written in arrival order and read back in
// that order into a four-entry head queue, which the decoder pops. In the
// reverse pass the encoder's records land in a ring of sixteen 16-record
// bursts, and every complete burst is read out in column order through the
// same head queue to cnk_wdma.
module cnk_rev_buf
  import cnk_pkg::*;
  import cnk_rev_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_forward,
    input logic i_reverse,

    // Forward pass, beats from cnk_rdma and the head for the decoder
    input  logic                       i_fill_valid,
    input  logic [          REC_W-1:0] i_fill_data,
    output logic [REC_BURST_CNT_W-1:0] o_allowed,
    output logic [          REC_W-1:0] o_head,
    output logic                       o_head_valid,
    input  logic                       i_pop,

    // Reverse pass, records from the encoder and bursts to cnk_wdma
    input  logic                 i_rec_valid,
    input  cnk_rec_t             i_rec,
    output logic                 o_burst_valid,
    output cnk_row_t             o_burst_row,
    output cnk_col_t             o_burst_col,
    input  logic                 i_burst_take,
    output logic                 o_beat_valid,
    output logic     [REC_W-1:0] o_beat,
    input  logic                 i_beat_pop,

    // Record credits to cnk_dsi, both passes
    output logic o_credit,

    output logic [REC_GRANULES-1:0] o_corr,
    output logic [REC_GRANULES-1:0] o_uncorr
);

  localparam int unsigned POINTER_W = RAM_ADDR_W + 1;
  localparam int unsigned SLOT_PTR_W = SLOT_W + 1;
  localparam int unsigned BURST_W = COL_W - BEAT_INDEX_W;
  localparam int unsigned COMMIT_W = RAM_ADDR_W + 2;
  localparam logic [BEAT_INDEX_W-1:0] LAST_BEAT = '1;
  localparam logic [BURST_RECORDS-1:0] ALL_IN = '1;
  localparam logic [COMMIT_W-1:0] HOLD_LIMIT = COMMIT_W'(RAM_RECORDS - BURST_RECORDS);

  typedef logic [BURST_W-1:0] burst_t;

  // RAM ports
  logic                                              ram_read;
  logic                                              ram_write;
  logic     [     RAM_ADDR_W-1:0]                    write_addr;
  logic     [          REC_W-1:0]                    write_data;
  logic                                              ram_rvalid;
  logic     [          REC_W-1:0]                    ram_rdata;

  // Read side, shared by both passes
  logic     [      POINTER_W-1:0]                    read_ptr_r;
  logic                                              readable;
  logic     [   HEAD_COUNT_W-1:0]                    reserved_r;
  logic     [   READ_LATENCY-1:0]                    reading_r;
  logic                                              head_push;
  logic                                              head_pop;
  logic                                              head_full;
  logic                                              head_empty;
  logic     [          REC_W-1:0]                    head_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [   HEAD_COUNT_W-1:0]                    head_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Forward pass
  logic                                              fill_write;
  logic     [      POINTER_W-1:0]                    fill_ptr_r;
  logic     [REC_BURST_CNT_W-1:0]                    allowed_r;
  logic     [     LAND_DELAY-1:0]                    landing_r;
  logic     [      POINTER_W-1:0]                    uncredited_r;
  logic     [ CREDIT_COUNT_W-1:0]                    outstanding_r;
  logic                                              forward_give;

  // Reverse pass, burst ring
  logic                                              rec_write;
  logic     [     SLOT_PTR_W-1:0]                    alloc_ptr_r;
  logic     [     SLOT_PTR_W-1:0]                    done_ptr_r;
  logic     [     SLOT_PTR_W-1:0]                    open_count;
  logic     [     SLOT_PTR_W-1:0]                    used_slots;
  cnk_row_t [     RAM_BURSTS-1:0]                    slot_row_r;
  burst_t   [     RAM_BURSTS-1:0]                    slot_burst_r;
  logic     [         SLOT_W-1:0]                    older_slot;
  logic     [         SLOT_W-1:0]                    newer_slot;
  burst_t                                            rec_burst;
  logic                                              older_key;
  logic                                              newer_key;
  logic                                              match_older;
  logic                                              match_newer;
  logic                                              open_new;
  logic                                              target_newer;
  logic     [         SLOT_W-1:0]                    rec_slot;
  logic     [     RAM_ADDR_W-1:0]                    rec_addr;
  logic     [  BURST_RECORDS-1:0]                    rec_bit;
  logic     [    OPEN_BURSTS-1:0][BURST_RECORDS-1:0] mask_r;
  logic     [    OPEN_BURSTS-1:0][BURST_RECORDS-1:0] mask_set;
  logic                                              older_done;

  // Reverse pass, credits and offer
  logic     [ CREDIT_COUNT_W-1:0]                    owed_r;
  logic     [       COMMIT_W-1:0]                    committed;
  logic                                              reverse_give;
  logic                                              credit_r;
  logic     [     SLOT_PTR_W-1:0]                    offer_ptr_r;
  logic     [         SLOT_W-1:0]                    offer_slot;
  logic                                              active_r;
  logic     [   BEAT_INDEX_W-1:0]                    popped_r;
  logic                                              take;
  logic                                              beat_pop;

  // Write port, rdma beats in the forward pass and encoder records in the reverse
  assign fill_write = i_forward & i_fill_valid;
  assign rec_write = i_reverse & i_rec_valid;
  assign ram_write = fill_write | rec_write;
  assign rec_addr = {rec_slot, i_rec.col[BEAT_INDEX_W-1:0]};
  assign write_addr = i_forward ? fill_ptr_r[RAM_ADDR_W-1:0] : rec_addr;
  assign write_data = i_forward ? i_fill_data : i_rec.data;

  // Reads run in address order in both passes. A forward read needs a word
  // written in an earlier cycle, a reverse read a complete burst.
  assign readable = i_forward ? (read_ptr_r != fill_ptr_r) :
      (i_reverse & (read_ptr_r[POINTER_W-1:BEAT_INDEX_W] != done_ptr_r));
  assign ram_read = readable & (reserved_r < HEAD_COUNT_W'(HEAD_DEPTH));

  cnk_ecc_ram_2p #(
      .DEPTH    (RAM_RECORDS),
      .DATA_W   (REC_W),
      .GRANULE_W(RAM_GRANULE_W)
  ) u_rec_ram (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_re    (ram_read),
      .i_raddr (read_ptr_r[RAM_ADDR_W-1:0]),
      .o_rvalid(ram_rvalid),
      .o_rdata (ram_rdata),
      .o_corr  (o_corr),
      .o_uncorr(o_uncorr),
      .i_we    (ram_write),
      .i_waddr (write_addr),
      .i_wdata (write_data)
  );

  // Reads still in the RAM pipeline at a clear are dropped
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      reading_r <= '0;
    end else begin
      reading_r <= {reading_r[READ_LATENCY-2:0], ram_read};
    end
  end

  assign head_push = reading_r[READ_LATENCY-1];
  assign beat_pop  = i_reverse & active_r & i_beat_pop;
  assign head_pop  = (i_forward & i_pop) | beat_pop;

  // Head queue
  cnk_fifo #(
      .WIDTH(REC_W),
      .DEPTH(HEAD_DEPTH)
  ) u_head (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push (head_push),
      .i_wdata(ram_rdata),
      .o_full (head_full),
      .i_pop  (head_pop),
      .o_rdata(head_data),
      .o_empty(head_empty),
      .o_count(head_count)
  );

  // Read pointer and head room. The room counts reads in flight, so a read
  // never finds the queue full when its data returns.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      read_ptr_r <= '0;
      reserved_r <= '0;
    end else begin
      if (ram_read) begin
        read_ptr_r <= read_ptr_r + 1'b1;
      end
      if (ram_read && !head_pop) begin
        reserved_r <= reserved_r + 1'b1;
      end else if (head_pop && !ram_read) begin
        reserved_r <= reserved_r - 1'b1;
      end
    end
  end

  assign o_head = head_data;
  assign o_head_valid = i_forward & ~head_empty;

  // Forward fill pointer and the room granted to cnk_rdma. A burst of room
  // comes back once its last record is read.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      fill_ptr_r <= '0;
      allowed_r  <= REC_BURST_CNT_W'(RAM_BURSTS);
    end else begin
      if (fill_write) begin
        fill_ptr_r <= fill_ptr_r + 1'b1;
      end
      if (i_forward && ram_read && read_ptr_r[BEAT_INDEX_W-1:0] == LAST_BEAT) begin
        allowed_r <= allowed_r + 1'b1;
      end
    end
  end

  assign o_allowed = i_forward ? allowed_r : '0;

  // Forward credits. A record is credited once a read of it could have
  // reached the head, because with no pipeline in front of the decoder the
  // pixel can arrive in the cycle after its credit.
  assign forward_give = i_forward & (uncredited_r != '0)
      & (outstanding_r < CREDIT_COUNT_W'(REV_CREDITS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      landing_r     <= '0;
      uncredited_r  <= '0;
      outstanding_r <= '0;
    end else begin
      landing_r <= {landing_r[LAND_DELAY-2:0], fill_write};
      if (landing_r[LAND_DELAY-1] && !forward_give) begin
        uncredited_r <= uncredited_r + 1'b1;
      end else if (forward_give && !landing_r[LAND_DELAY-1]) begin
        uncredited_r <= uncredited_r - 1'b1;
      end
      if (forward_give && !(i_forward && i_pop)) begin
        outstanding_r <= outstanding_r + 1'b1;
      end else if (i_forward && i_pop && !forward_give) begin
        outstanding_r <= outstanding_r - 1'b1;
      end
    end
  end

  // Burst of each record, the older open burst sits at the done pointer
  assign rec_burst = i_rec.col[COL_W-1:BEAT_INDEX_W];
  assign open_count = alloc_ptr_r - done_ptr_r;
  assign used_slots = alloc_ptr_r - read_ptr_r[POINTER_W-1:BEAT_INDEX_W];
  assign older_slot = done_ptr_r[SLOT_W-1:0];
  assign newer_slot = older_slot + 1'b1;
  assign older_key = {slot_row_r[older_slot], slot_burst_r[older_slot]} == {i_rec.row, rec_burst};
  assign newer_key = {slot_row_r[newer_slot], slot_burst_r[newer_slot]} == {i_rec.row, rec_burst};
  assign match_older = (open_count != '0) && older_key;
  assign match_newer = (open_count == SLOT_PTR_W'(OPEN_BURSTS)) && newer_key;
  assign open_new = rec_write & ~match_older & ~match_newer;
  assign target_newer = match_newer | (~match_older & (open_count != '0));
  assign rec_slot = match_older ? older_slot : (match_newer ? newer_slot : alloc_ptr_r[SLOT_W-1:0]);
  assign rec_bit = BURST_RECORDS'(1) << i_rec.col[BEAT_INDEX_W-1:0];

  always_comb begin
    mask_set = mask_r;
    if (rec_write) begin
      mask_set[target_newer] = mask_r[target_newer] | rec_bit;
    end
  end

  assign older_done = mask_set[0] == ALL_IN;

  // A new burst takes the next ring slot
  always_ff @(posedge i_clk) begin
    if (open_new) begin
      slot_row_r[alloc_ptr_r[SLOT_W-1:0]]   <= i_rec.row;
      slot_burst_r[alloc_ptr_r[SLOT_W-1:0]] <= rec_burst;
    end
  end

  // Fill masks of the open bursts, a complete one moves on to the read side
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      alloc_ptr_r <= '0;
      done_ptr_r  <= '0;
      mask_r      <= '0;
    end else begin
      if (open_new) begin
        alloc_ptr_r <= alloc_ptr_r + 1'b1;
      end
      if (older_done) begin
        done_ptr_r <= done_ptr_r + 1'b1;
        mask_r     <= {BURST_RECORDS'(0), mask_set[1]};
      end else begin
        mask_r <= mask_set;
      end
    end
  end

  // Reverse credits, one per record written. They are held back while the
  // slots in use and the records that may still arrive could fill the ring,
  // and the margin of one burst covers a record that opens a new burst.
  assign committed = COMMIT_W'({used_slots, {BEAT_INDEX_W{1'b0}}}) + COMMIT_W'(REV_CREDITS)
      - COMMIT_W'(owed_r);
  assign reverse_give = i_reverse & (owed_r != '0) & (committed < HOLD_LIMIT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      owed_r   <= '0;
      credit_r <= 1'b0;
    end else begin
      if (rec_write && !reverse_give) begin
        owed_r <= owed_r + 1'b1;
      end else if (reverse_give && !rec_write) begin
        owed_r <= owed_r - 1'b1;
      end
      credit_r <= forward_give | reverse_give;
    end
  end

  assign o_credit = credit_r;

  // Offer, take and pops. The head queue is full only with the first four
  // beats of the next burst once the taken one is popped.
  assign o_burst_valid = i_reverse & ~active_r & head_full;
  assign take = o_burst_valid & i_burst_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      offer_ptr_r <= '0;
      active_r    <= 1'b0;
      popped_r    <= '0;
    end else begin
      if (take) begin
        offer_ptr_r <= offer_ptr_r + 1'b1;
        active_r    <= 1'b1;
        popped_r    <= '0;
      end else if (beat_pop) begin
        popped_r <= popped_r + 1'b1;
        if (popped_r == LAST_BEAT) begin
          active_r <= 1'b0;
        end
      end
    end
  end

  assign offer_slot = offer_ptr_r[SLOT_W-1:0];
  assign o_burst_row = o_burst_valid ? slot_row_r[offer_slot] : '0;
  assign o_burst_col = o_burst_valid ? {slot_burst_r[offer_slot], {BEAT_INDEX_W{1'b0}}} : '0;
  assign o_beat_valid = i_reverse & active_r & ~head_empty;
  assign o_beat = i_reverse ? head_data : '0;

  // Assertions
`ifndef SYNTHESIS
  // Words written and not yet read, kept for the checks only
  logic                   checks_off;
  logic [RAM_RECORDS-1:0] stored_r;

  assign checks_off = ~i_rst_n | i_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      stored_r <= '0;
    end else begin
      if (ram_write) begin
        stored_r[write_addr] <= 1'b1;
      end
      if (ram_read) begin
        stored_r[read_ptr_r[RAM_ADDR_W-1:0]] <= 1'b0;
      end
    end
  end

  a_no_write_over_unread :
  assert property (@(posedge i_clk) disable iff (checks_off) ram_write |-> !stored_r[write_addr]);

  a_no_read_of_unwritten :
  assert property (@(posedge i_clk) disable iff (checks_off)
                   ram_read |-> stored_r[read_ptr_r[RAM_ADDR_W-1:0]]);

  a_one_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_forward && i_reverse));

  a_fill_in_forward_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill_valid |-> i_forward);

  a_records_in_reverse_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_valid |-> i_reverse);

  a_fill_within_room :
  assert property (@(posedge i_clk) disable iff (checks_off)
                   fill_write |-> (fill_ptr_r - read_ptr_r) != POINTER_W'(RAM_RECORDS));

  a_head_at_pop :
  assert property (@(posedge i_clk) disable iff (checks_off) i_forward && i_pop |-> !head_empty);

  a_head_no_overflow :
  assert property (@(posedge i_clk) disable iff (checks_off) head_push |-> !head_full || head_pop);

  a_read_data_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_push |-> ram_rvalid);

  a_forward_credit_bound :
  assert property (@(posedge i_clk) disable iff (checks_off) 32'(outstanding_r) <= REV_CREDITS);

  a_beat_written_once :
  assert property (@(posedge i_clk) disable iff (checks_off)
                   rec_write |-> (mask_r[target_newer] & rec_bit) == '0);

  a_two_open_bursts :
  assert property (@(posedge i_clk) disable iff (checks_off)
                   open_new |-> open_count < SLOT_PTR_W'(OPEN_BURSTS));

  a_ring_room :
  assert property (@(posedge i_clk) disable iff (checks_off)
                   open_new |-> used_slots < SLOT_PTR_W'(RAM_BURSTS));

  a_bursts_complete_in_order :
  assert property (@(posedge i_clk) disable iff (checks_off) mask_set[1] != ALL_IN);

  a_offer_held :
  assert property (@(posedge i_clk) disable iff (checks_off)
                   o_burst_valid && !i_burst_take |=>
                   o_burst_valid && $stable(
      o_burst_row
  ) && $stable(
      o_burst_col
  ));

  a_offer_complete :
  assert property (@(posedge i_clk) disable iff (checks_off)
                   o_burst_valid |-> offer_ptr_r != done_ptr_r);

  a_take_offered :
  assert property (@(posedge i_clk) disable iff (checks_off) i_burst_take |-> o_burst_valid);

  a_pop_taken :
  assert property (@(posedge i_clk) disable iff (checks_off) i_beat_pop |-> o_beat_valid);

  a_beats_without_gaps :
  assert property (@(posedge i_clk) disable iff (checks_off) active_r |-> !head_empty);
`endif

endmodule
