// Proof harness of the job and status accounting: cnk_csr with both queues
// and the sequencer of cnk_safe. The script names the descriptor check, the
// ECC counters and the signatures as cut points, but read_slang elaborates
// flat, so they stay in the proof.
module cnk_status_formal
  import cnk_pkg::*;
  import cnk_csr_pkg::*;
(
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic                            i_psel,
    input logic                            i_penable,
    input logic                            i_pwrite,
    input logic         [  APB_ADDR_W-1:0] i_paddr,
    input logic         [  APB_DATA_W-1:0] i_pwdata,
    input logic         [APB_DATA_W/8-1:0] i_pstrb,
    input logic         [             2:0] i_pprot,
    input logic                            i_rd_idle,
    input cnk_axi_err_t                    i_rd_err,
    input logic                            i_wr_idle,
    input cnk_axi_err_t                    i_wr_err,
    input logic                            i_map_done,
    input logic                            i_pick
);

  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic head_valid;
  cnk_desc_t head_desc;
  logic head_ok;
  logic head_pop;
  logic stop;
  logic abort_req;
  logic [7:0] abort_tag;
  logic stat_room;
  logic stat_push;
  cnk_status_t stat_entry;
  logic busy;
  logic idle;
  logic halted;
  logic [7:0] run_tag;
  logic [ECC_SOURCES-1:0][ECC_COUNT_W-1:0] ecc_corr_count;
  logic [ECC_SOURCES-1:0][ECC_COUNT_W-1:0] ecc_uncorr_count;
  logic ecc_event;
  logic ecc_clear;
  logic irq;
  cnk_desc_t desc;
  logic start;
  logic clear;
  logic stop_issue;
  logic rev;
  logic coarse;

  cnk_csr u_csr (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_psel            (i_psel),
      .i_penable         (i_penable),
      .i_pwrite          (i_pwrite),
      .i_paddr           (i_paddr),
      .i_pwdata          (i_pwdata),
      .i_pstrb           (i_pstrb),
      .i_pprot           (i_pprot),
      .o_prdata          (prdata),
      .o_pready          (pready),
      .o_pslverr         (pslverr),
      .o_head_valid      (head_valid),
      .o_head_desc       (head_desc),
      .o_head_ok         (head_ok),
      .i_head_pop        (head_pop),
      .o_stop            (stop),
      .o_abort_req       (abort_req),
      .o_abort_tag       (abort_tag),
      .o_stat_room       (stat_room),
      .i_stat_push       (stat_push),
      .i_stat_entry      (stat_entry),
      .i_busy            (busy),
      .i_idle            (idle),
      .i_halted          (halted),
      .i_run_tag         (run_tag),
      .i_ecc_corr_count  (ecc_corr_count),
      .i_ecc_uncorr_count(ecc_uncorr_count),
      .i_ecc_event       (ecc_event),
      .o_ecc_clear       (ecc_clear),
      .o_irq             (irq)
  );

  cnk_safe u_safe (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_head_valid      (head_valid),
      .i_head_desc       (head_desc),
      .i_head_ok         (head_ok),
      .o_head_pop        (head_pop),
      .i_stop            (stop),
      .i_abort_req       (abort_req),
      .i_abort_tag       (abort_tag),
      .i_stat_room       (stat_room),
      .o_stat_push       (stat_push),
      .o_stat_entry      (stat_entry),
      .o_busy            (busy),
      .o_idle            (idle),
      .o_halted          (halted),
      .o_run_tag         (run_tag),
      .o_desc            (desc),
      .o_start           (start),
      .o_clear           (clear),
      .o_stop_issue      (stop_issue),
      .o_rev             (rev),
      .o_coarse          (coarse),
      .i_rd_idle         (i_rd_idle),
      .i_rd_err          (i_rd_err),
      .i_wr_idle         (i_wr_idle),
      .i_wr_err          (i_wr_err),
      .i_map_done        (i_map_done),
      .i_ecc             ('0),
      .i_ecc_clear       (ecc_clear),
      .o_ecc_corr_count  (ecc_corr_count),
      .o_ecc_uncorr_count(ecc_uncorr_count),
      .o_ecc_event       (ecc_event),
      .i_rect_left_fire  (1'b0),
      .i_rect_left_pix   ('0),
      .i_rect_right_fire (1'b0),
      .i_rect_right_pix  ('0),
      .i_opix_fire       (1'b0),
      .i_opix            ('0),
      .i_rec_mismatch    (1'b0),
      .i_rec_beat        ('0)
  );

  // Reset in the first cycle, free afterwards
  logic first_cycle = 1'b1;
  always_ff @(posedge i_clk) first_cycle <= 1'b0;

  always_comb begin
    if (first_cycle) begin
      assume (!i_rst_n);
    end
  end

  // Jobs and status entries at the APB port and at the status queue
  localparam int unsigned TALLY_W = 4;
  localparam int unsigned AHEAD_W = 3;

  logic write_access;
  logic job_push;
  logic status_pop;
  logic [TALLY_W-1:0] jobs_r;
  logic [TALLY_W-1:0] statuses_r;
  logic [TALLY_W-1:0] popped_r;

  assign write_access = i_rst_n && i_psel && i_penable && i_pwrite;
  assign job_push = write_access && (i_paddr[APB_ADDR_W-1:2] == REG_D_PUSH) && !pslverr;
  assign status_pop = write_access && (i_paddr[APB_ADDR_W-1:2] == REG_S_POP) && !pslverr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jobs_r <= '0;
      statuses_r <= '0;
      popped_r <= '0;
    end else begin
      jobs_r <= jobs_r + TALLY_W'(job_push);
      statuses_r <= statuses_r + TALLY_W'(stat_push);
      popped_r <= popped_r + TALLY_W'(status_pop);
    end
  end

  // One tracked job with a free tag, followed from its push to its status
  typedef enum logic [1:0] {
    TRACK_NONE,
    TRACK_QUEUED,
    TRACK_RUNNING,
    TRACK_DONE
  } track_e;

  logic [7:0] symbol;
  track_e track_r;
  logic [AHEAD_W-1:0] ahead_r;
  logic pick;
  logic tracked_take;

  // Free tag that never changes, because the register has no reset
  always_ff @(posedge i_clk) symbol <= symbol;

  assign pick = job_push && i_pick && (u_csr.staging_r.tag == symbol) && (track_r == TRACK_NONE);
  assign tracked_take = (track_r == TRACK_QUEUED) && head_pop && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= TRACK_NONE;
      ahead_r <= '0;
    end else begin
      if (pick) begin
        track_r <= TRACK_QUEUED;
        ahead_r <= AHEAD_W'(u_csr.desc_count) - AHEAD_W'(head_pop);
      end else if (track_r == TRACK_QUEUED && head_pop) begin
        if (ahead_r != '0) begin
          ahead_r <= ahead_r - AHEAD_W'(1'b1);
        end else if (stat_push) begin
          track_r <= TRACK_DONE;
        end else begin
          track_r <= TRACK_RUNNING;
        end
      end else if (track_r == TRACK_RUNNING && stat_push) begin
        track_r <= TRACK_DONE;
      end
    end
  end

  always_comb begin
    if (i_rst_n && !first_cycle) begin
      // Every job pushed is queued, running or has exactly one status
      a_jobs_conserved :
      assert (jobs_r == statuses_r + TALLY_W'(u_csr.desc_count) + TALLY_W'(busy));
      a_statuses_kept : assert (statuses_r == popped_r + TALLY_W'(u_csr.stat_count));
      a_status_room : assert (!stat_push || stat_room);
      a_take_has_head : assert (!head_pop || head_valid);

      // The tracked job leaves the queue at its turn and gets its own status once
      if (track_r == TRACK_QUEUED) begin
        a_tracked_queued : assert (32'(ahead_r) < 32'(u_csr.desc_count));
        if (tracked_take) begin
          a_tracked_head : assert (head_desc.tag == symbol);
        end
      end
      if (tracked_take && stat_push) begin
        a_tracked_refused : assert (stat_entry.tag == symbol);
      end
      if (track_r == TRACK_RUNNING) begin
        a_tracked_running : assert (busy && run_tag == symbol);
        if (stat_push) begin
          a_tracked_status : assert (stat_entry.tag == symbol);
        end
      end
    end
  end

  // Two passes of an eight-path or 384-level job: the second pass starts only
  // after the first pass saw its last write response and both DMA units idle,
  // and each pass flag moves only with a start or after a clear
  logic rev_done_r;
  logic rev_idle_r;
  logic rev_prev_r;
  logic coarse_prev_r;
  logic rev_fall_ok_r;
  logic first_pass;

  assign first_pass = rev || coarse;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rev_done_r <= 1'b0;
      rev_idle_r <= 1'b0;
      rev_prev_r <= 1'b0;
      coarse_prev_r <= 1'b0;
      rev_fall_ok_r <= 1'b0;
    end else begin
      rev_prev_r <= rev;
      coarse_prev_r <= coarse;
      rev_fall_ok_r <= clear;
      if (head_pop) begin
        rev_done_r <= 1'b0;
        rev_idle_r <= 1'b0;
      end else if (first_pass && busy) begin
        if (i_map_done) begin
          rev_done_r <= 1'b1;
        end
        if ((rev_done_r || i_map_done) && i_rd_idle && i_wr_idle) begin
          rev_idle_r <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (i_rst_n && !first_cycle) begin
      a_no_status_between_passes :
      assert (!stat_push || !(u_safe.state_r == 3'd5 || u_safe.state_r == 3'd6));
      if (start && !rev && desc.eight_path) begin
        a_forward_after_reverse : assert (rev_done_r && rev_idle_r);
      end
      if (rev != rev_prev_r) begin
        a_rev_moves_at_pass_edges : assert ((start && rev) || (!rev && rev_fall_ok_r));
      end
      a_rev_in_eight_path_job : assert (!rev || (desc.eight_path && (busy || clear || halted)));
      if (start && !coarse && desc.coarse_fine) begin
        a_fine_after_coarse : assert (rev_done_r && rev_idle_r);
      end
      if (coarse != coarse_prev_r) begin
        a_coarse_moves_at_pass_edges : assert ((start && coarse) || (!coarse && rev_fall_ok_r));
      end
      a_coarse_in_coarse_fine_job :
      assert (!coarse || (desc.coarse_fine && (busy || clear || halted)));
    end
  end

  // Induction helpers
  logic [31:0] tracked_slot;
  assign tracked_slot = (32'(u_csr.u_desc_queue.rd_ptr_r) + 32'(ahead_r)) % DESC_QUEUE_DEPTH;

  always_comb begin
    if (i_rst_n && !first_cycle) begin
      h_desc_count : assert (32'(u_csr.u_desc_queue.count_r) <= DESC_QUEUE_DEPTH);
      h_desc_pointers :
      assert ((32'(u_csr.u_desc_queue.rd_ptr_r) + 32'(u_csr.u_desc_queue.count_r))
                                % DESC_QUEUE_DEPTH == 32'(u_csr.u_desc_queue.wr_ptr_r));
      h_stat_count : assert (32'(u_csr.u_stat_queue.count_r) <= STAT_QUEUE_DEPTH);
      h_state : assert (u_safe.state_r <= 3'd6);
      h_room_while_running : assert (!busy || !u_csr.stat_full);
      h_drain_count : assert (32'(u_safe.drain_count_r) <= DRAIN_LIMIT);
      h_run_tag : assert (!busy || u_safe.desc_r.tag == run_tag);
      h_switch : assert (!(u_safe.state_r == 3'd5) || (first_pass && rev_done_r));
      h_turn : assert (!(u_safe.state_r == 3'd6) || (first_pass && rev_done_r && rev_idle_r));
      h_forward_start :
      assert (!(u_safe.start_r && !rev && desc.eight_path) || (rev_done_r && rev_idle_r));
      h_fine_start :
      assert (!(u_safe.start_r && !coarse && desc.coarse_fine) || (rev_done_r && rev_idle_r));
      h_coarse_state : assert (!coarse || u_safe.state_r != 3'd0);
      h_rev_state : assert (!rev || u_safe.state_r != 3'd0);
      for (int unsigned slot = 0; slot < DESC_QUEUE_DEPTH; slot++) begin
        if (track_r == TRACK_QUEUED && tracked_slot == slot) begin
          assert (u_csr.u_desc_queue.entry_r[slot].tag == symbol);
        end
      end
    end
  end

endmodule
