// Job sequencer of the engine. It takes a checked descriptor from the queue,
// starts the datapath, and ends every job through one drain: stop issuing
// bursts, wait for both DMA units to go idle, push exactly one status and clear
// the datapath. An eight-path job first runs a reverse pass and a 384-level
// job a coarse pass, which ends like a job but without a status, then a clear
// and the second pass. The first
// error, watchdog expiry or matching abort sets the cause, and a drain that
// outlasts the drain limit halts the engine, after which every queued
// descriptor is returned with a not-started status.
module cnk_safe
  import cnk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Descriptor queue head
    input  logic      i_head_valid,
    input  cnk_desc_t i_head_desc,
    input  logic      i_head_ok,
    output logic      o_head_pop,

    // Control from the registers
    input logic       i_stop,
    input logic       i_abort_req,
    input logic [7:0] i_abort_tag,

    // Status queue
    input  logic        i_stat_room,
    output logic        o_stat_push,
    output cnk_status_t o_stat_entry,

    // Engine state
    output logic       o_busy,
    output logic       o_idle,
    output logic       o_halted,
    output logic [7:0] o_run_tag,

    // Job control to the datapath
    output cnk_desc_t o_desc,
    output logic      o_start,
    output logic      o_clear,
    output logic      o_stop_issue,
    output logic      o_rev,
    output cnk_desc_t o_core_desc,
    output logic      o_coarse,

    // DMA state
    input logic         i_rd_idle,
    input cnk_axi_err_t i_rd_err,
    input logic         i_wr_idle,
    input cnk_axi_err_t i_wr_err,
    input logic         i_map_done,

    // ECC events
    input  cnk_ecc_evt_t [ECC_SOURCES-1:0]                  i_ecc,
    input  logic                                            i_ecc_clear,
    output logic         [ECC_SOURCES-1:0][ECC_COUNT_W-1:0] o_ecc_corr_count,
    output logic         [ECC_SOURCES-1:0][ECC_COUNT_W-1:0] o_ecc_uncorr_count,
    output logic                                            o_ecc_event,

    // Signature taps
    input logic      i_rect_left_fire,
    input cnk_rpix_t i_rect_left_pix,
    input logic      i_rect_right_fire,
    input cnk_rpix_t i_rect_right_pix,
    input logic      i_opix_fire,
    input cnk_opix_t i_opix,

    // Record signature of an eight-path job
    input logic i_rec_mismatch,

    // Guide beats read in the fine pass of a 384-level job
    input cnk_beat_t [LANES-1:0] i_rec_beat
);

  localparam int unsigned CYCLES_W = 32;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_LIMIT + 1);
  localparam logic [CYCLES_W-1:0] CYCLES_MAX = '1;

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_RUN    = 3'd1,
    ST_DRAIN  = 3'd2,
    ST_CLEAR  = 3'd3,
    ST_HALT   = 3'd4,
    ST_SWITCH = 3'd5,
    ST_TURN   = 3'd6
  } state_e;

  state_e                    state_r;
  state_e                    state_nxt;
  cnk_desc_t                 desc_r;
  logic                      start_r;
  logic                      rev_r;
  logic                      coarse_r;
  cnk_desc_t                 core_desc_r;
  logic       [         7:0] run_tag_r;
  logic       [CYCLES_W-1:0] cycles_r;
  logic       [ DRAIN_W-1:0] drain_count_r;

  // Job outcome so far
  logic                      cause_set_r;
  cnk_cause_e                cause_r;
  cnk_addr_t                 err_addr_r;
  logic                      aborted_r;
  logic                      corrupt_r;

  // This cycle
  logic                      running;
  logic                      take;
  logic                      launch;
  logic                      refuse;
  logic                      finish;
  logic                      drain_expired;
  logic                      rd_fault;
  logic                      wr_fault;
  logic                      watchdog_fault;
  logic                      abort_match;
  logic                      fault;
  logic                      turn;
  logic                      rec_flag;
  logic                      guide_flag;
  logic                      guide_mismatch;
  logic                      guide_busy;
  logic                      first_pass;
  cnk_cause_e                fault_cause;
  cnk_addr_t                 fault_addr;
  cnk_cause_e                cause_now;
  cnk_addr_t                 err_addr_now;
  logic                      uncorr_any;
  logic       [        31:0] crc_left;
  logic       [        31:0] crc_right;
  logic       [        31:0] crc_map;

  assign running = (state_r == ST_RUN) || (state_r == ST_DRAIN) ||
      (state_r == ST_SWITCH) || (state_r == ST_TURN);

  // Taking the head. A halted engine returns every descriptor, whatever STOP says.
  assign take = i_head_valid & i_stat_room &
      (((state_r == ST_IDLE) & ~i_stop) | (state_r == ST_HALT));
  assign launch = take & (state_r == ST_IDLE) & i_head_ok;
  assign refuse = take & ~launch;

  // Events of the running job
  function automatic cnk_cause_e resp_cause(logic [1:0] resp);
    return (resp == AXI_RESP_DECERR) ? CAUSE_DECERR : CAUSE_SLVERR;
  endfunction

  assign rd_fault = i_rd_err.valid & i_rd_err.resp[1];
  assign wr_fault = i_wr_err.valid & i_wr_err.resp[1];
  assign watchdog_fault = cycles_r == desc_r.watchdog;
  assign abort_match = i_abort_req & (i_abort_tag == desc_r.tag);
  assign fault = running & (rd_fault | wr_fault | watchdog_fault | abort_match);

  // Same-cycle events are ranked read error, write error, watchdog, abort
  always_comb begin
    fault_cause = CAUSE_ABORT;
    fault_addr  = '0;
    if (rd_fault) begin
      fault_cause = resp_cause(i_rd_err.resp);
      fault_addr  = i_rd_err.addr;
    end else if (wr_fault) begin
      fault_cause = resp_cause(i_wr_err.resp);
      fault_addr  = i_wr_err.addr;
    end else if (watchdog_fault) begin
      fault_cause = CAUSE_WATCHDOG;
    end
  end

  // An event in the cycle of the push still counts, so an abort meeting the
  // completion wins.
  assign cause_now = cause_set_r ? cause_r : (fault ? fault_cause : CAUSE_OK);
  assign err_addr_now = cause_set_r ? err_addr_r : (fault ? fault_addr : '0);

  // Drain
  assign finish = (state_r == ST_DRAIN) & i_rd_idle & i_wr_idle;
  assign drain_expired = (state_r == ST_DRAIN) & ~finish & (drain_count_r == DRAIN_W'(DRAIN_LIMIT));

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (launch) begin
          state_nxt = ST_RUN;
        end
      end
      ST_RUN: begin
        if (fault) begin
          state_nxt = ST_DRAIN;
        end else if (i_map_done) begin
          state_nxt = first_pass ? ST_SWITCH : ST_DRAIN;
        end
      end
      ST_SWITCH: begin
        if (fault) begin
          state_nxt = ST_DRAIN;
        end else if (i_rd_idle && i_wr_idle) begin
          state_nxt = ST_TURN;
        end
      end
      ST_TURN: begin
        state_nxt = fault ? ST_DRAIN : ST_RUN;
      end
      ST_DRAIN: begin
        if (finish) begin
          state_nxt = ST_CLEAR;
        end else if (drain_expired) begin
          state_nxt = ST_HALT;
        end
      end
      ST_CLEAR: state_nxt = ST_IDLE;
      ST_HALT:  state_nxt = ST_HALT;
      default:  state_nxt = ST_IDLE;
    endcase
  end

  // The second pass starts after the clear between the passes
  assign first_pass = rev_r | coarse_r;
  assign turn = (state_r == ST_TURN) & ~fault;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      start_r <= 1'b0;
      rev_r <= 1'b0;
      coarse_r <= 1'b0;
      run_tag_r <= '0;
      cycles_r <= '0;
      drain_count_r <= '0;
      cause_set_r <= 1'b0;
      cause_r <= CAUSE_OK;
      err_addr_r <= '0;
      aborted_r <= 1'b0;
      corrupt_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      start_r <= launch | turn;

      // First pass from the job start to the clear that ends it. A halt has no
      // clear, so the flags hold until the reset and the units stay in their
      // pass for any response that arrives after the time-out.
      if (launch) begin
        rev_r <= i_head_desc.eight_path;
        coarse_r <= i_head_desc.coarse_fine;
      end else if (o_clear) begin
        rev_r <= 1'b0;
        coarse_r <= 1'b0;
      end

      if (take) begin
        run_tag_r <= i_head_desc.tag;
      end

      // Job cycle count from the pop, saturating
      if (launch) begin
        cycles_r <= CYCLES_W'(1'b1);
      end else if (running && cycles_r != CYCLES_MAX) begin
        cycles_r <= cycles_r + CYCLES_W'(1'b1);
      end

      if (state_r != ST_DRAIN) begin
        drain_count_r <= '0;
      end else if (drain_count_r != DRAIN_W'(DRAIN_LIMIT)) begin
        drain_count_r <= drain_count_r + DRAIN_W'(1);
      end

      // Outcome
      if (launch) begin
        cause_set_r <= 1'b0;
        cause_r <= CAUSE_OK;
        err_addr_r <= '0;
        aborted_r <= 1'b0;
        corrupt_r <= 1'b0;
      end else if (running) begin
        if (fault && !cause_set_r) begin
          cause_set_r <= 1'b1;
          cause_r <= fault_cause;
          err_addr_r <= fault_addr;
        end
        if (abort_match) begin
          aborted_r <= 1'b1;
        end
        if (uncorr_any) begin
          corrupt_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (launch) begin
      desc_r <= i_head_desc;
    end
  end

  // A signature mismatch counts only for a job of its mode that ends well
  assign rec_flag = desc_r.eight_path & i_rec_mismatch & ~drain_expired & (cause_now == CAUSE_OK);
  assign guide_flag = desc_r.coarse_fine & guide_mismatch & ~drain_expired &
      (cause_now == CAUSE_OK);

  // Status entry
  always_comb begin
    o_stat_entry = '0;
    if (running) begin
      o_stat_entry.tag = desc_r.tag;
      o_stat_entry.cause = drain_expired ? CAUSE_DRAIN_TIMEOUT : cause_now;
      o_stat_entry.corrupt = corrupt_r | uncorr_any | rec_flag | guide_flag;
      o_stat_entry.abort_applied = aborted_r | abort_match;
      o_stat_entry.rec_mismatch = rec_flag;
      o_stat_entry.guide_mismatch = guide_flag;
      o_stat_entry.eight_path = desc_r.eight_path;
      o_stat_entry.coarse_fine = desc_r.coarse_fine;
      o_stat_entry.err_addr = err_addr_now;
      o_stat_entry.crc_left = crc_left;
      o_stat_entry.crc_right = crc_right;
      o_stat_entry.crc_map = crc_map;
      o_stat_entry.cycles = cycles_r;
    end else begin
      o_stat_entry.tag = i_head_desc.tag;
      o_stat_entry.cause = (state_r == ST_HALT) ? CAUSE_NOT_STARTED : CAUSE_BAD_DESC;
      o_stat_entry.eight_path = i_head_desc.eight_path;
      o_stat_entry.coarse_fine = i_head_desc.coarse_fine;
    end
  end

  assign o_stat_push = refuse | finish | drain_expired;
  assign o_head_pop  = take;

  // Pass descriptor of the core units, the half-size job in the coarse pass
  function automatic cnk_desc_t coarse_desc(cnk_desc_t job);
    cnk_desc_t pass;
    pass = job;
    pass.width = job.width >> 1;
    pass.height = job.height >> 1;
    pass.dmin = job.dmin >> 1;
    pass.groups = GROUP_W'(MAX_GROUPS);
    pass.subpix_en = 1'b0;
    pass.median_en = 1'b0;
    pass.eight_path = 1'b0;
    pass.coarse_fine = 1'b0;
    pass.map_base = job.scratch_base;
    pass.map_stride = job.scratch_stride;
    return pass;
  endfunction

  always_ff @(posedge i_clk) begin
    if (launch) begin
      core_desc_r <= i_head_desc.coarse_fine ? coarse_desc(i_head_desc) : i_head_desc;
    end else if (turn) begin
      core_desc_r <= desc_r;
    end
  end

  // Outputs
  assign o_desc = desc_r;
  assign o_start = start_r;
  assign o_clear = (state_r == ST_CLEAR) || (state_r == ST_TURN);
  assign o_stop_issue = (state_r == ST_DRAIN) || (state_r == ST_HALT) ||
      (state_r == ST_SWITCH) || (state_r == ST_TURN);
  assign o_rev = rev_r;

  assign o_core_desc = core_desc_r;
  assign o_coarse = coarse_r;
  assign o_busy = running;
  assign o_idle = ~running & i_rd_idle & i_wr_idle;
  assign o_halted = state_r == ST_HALT;
  assign o_run_tag = run_tag_r;

  // ECC counters
  cnk_safe_ecc u_ecc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ecc         (i_ecc),
      .i_clear       (i_ecc_clear),
      .o_corr_count  (o_ecc_corr_count),
      .o_uncorr_count(o_ecc_uncorr_count),
      .o_uncorr_any  (uncorr_any),
      .o_event       (o_ecc_event)
  );

  // Signatures. The rectifiers also fire on the rotated images of the reverse
  // pass and on the full-size images of the coarse pass, which the signatures
  // leave out.
  cnk_safe_sig u_sig (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (launch),
      .i_left_fire (i_rect_left_fire & ~first_pass),
      .i_left_pix  (i_rect_left_pix),
      .i_right_fire(i_rect_right_fire & ~first_pass),
      .i_right_pix (i_rect_right_pix),
      .i_opix_fire (i_opix_fire & ~first_pass),
      .i_opix      (i_opix),
      .o_crc_left  (crc_left),
      .o_crc_right (crc_right),
      .o_crc_map   (crc_map)
  );

  // Guide signature, written in the coarse pass and read in the fine pass
  cnk_safe_guide u_guide (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_restart    (launch),
      .i_write_fire (i_opix_fire & coarse_r),
      .i_opix       (i_opix),
      .i_read_enable(running & desc_r.coarse_fine & ~coarse_r),
      .i_beat       (i_rec_beat),
      .o_mismatch   (guide_mismatch),
      .o_busy       (guide_busy)
  );

  // Assertions
`ifndef SYNTHESIS
  logic [31:0] pops_r;
  logic [31:0] pushes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pops_r   <= '0;
      pushes_r <= '0;
    end else begin
      pops_r   <= pops_r + 32'(o_head_pop);
      pushes_r <= pushes_r + 32'(o_stat_push);
    end
  end

  // Exactly one status per descriptor taken
  a_one_status_per_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pops_r - pushes_r == 32'(running));

  a_push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stat_push |-> i_stat_room);

  a_pop_needs_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_head_pop |-> i_head_valid);

  a_start_after_idle_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_start |-> $past(
      (state_r == ST_IDLE && launch) || (state_r == ST_TURN && !fault)
  ));

  a_start_with_dma_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start |-> i_rd_idle && i_wr_idle);

  a_clear_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clear |=> !o_clear);

  a_desc_stable_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && running && !o_start |-> $stable(
      desc_r
  ));

  a_no_start_when_halted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_halted |-> !o_start && !launch);

  a_drain_within_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(drain_count_r) <= DRAIN_LIMIT);

  // Two passes of an eight-path or 384-level job
  logic rev_done_r;
  logic rev_idle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || launch) begin
      rev_done_r <= 1'b0;
      rev_idle_r <= 1'b0;
    end else if (state_r == ST_SWITCH) begin
      rev_idle_r <= i_rd_idle && i_wr_idle;
    end else if (state_r == ST_RUN && first_pass && i_map_done) begin
      rev_done_r <= 1'b1;
    end
  end

  a_no_status_between_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_SWITCH || state_r == ST_TURN |-> !o_stat_push);

  a_one_start_per_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start && $past(
      i_rst_n && !launch
  ) |-> (desc_r.eight_path || desc_r.coarse_fine) && !o_rev && !o_coarse && rev_done_r);

  a_forward_after_reverse_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_start && !o_rev && desc_r.eight_path |-> rev_done_r && rev_idle_r);

  a_forward_start_dma_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) && o_start && !o_rev && desc_r.eight_path |-> $past(
      i_rd_idle && i_wr_idle, 2
  ));

  a_rev_stable_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $changed(
      o_rev
  ) |-> (o_start && o_rev) || (!o_rev && $past(
      o_clear
  )));

  a_rev_in_eight_path_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rev |-> desc_r.eight_path && (running || o_clear || o_halted));

  a_rev_from_job_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start && $past(
      i_rst_n && launch
  ) |-> o_rev == desc_r.eight_path);

  // The fine pass, and with it every guide read, starts only after every
  // guide write of the coarse pass has its response
  a_fine_after_coarse_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_start && !o_coarse && desc_r.coarse_fine |-> rev_done_r && rev_idle_r);

  a_fine_start_dma_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) && o_start && !o_coarse && desc_r.coarse_fine |-> $past(
      i_rd_idle && i_wr_idle, 2
  ));

  a_no_guide_beat_in_coarse_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_coarse |-> !i_rec_beat[LANE_A].valid && !i_rec_beat[LANE_B].valid);

  a_coarse_stable_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $changed(
      o_coarse
  ) |-> (o_start && o_coarse) || (!o_coarse && $past(
      o_clear
  )));

  a_coarse_in_coarse_fine_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_coarse |-> desc_r.coarse_fine && (running || o_clear || o_halted));

  a_coarse_from_job_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start && $past(
      i_rst_n && launch
  ) |-> o_coarse == desc_r.coarse_fine);

  a_core_desc_stable_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && running && !o_start |-> $stable(
      core_desc_r
  ));

  a_core_desc_of_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_start && !o_coarse |-> core_desc_r == desc_r);

  // The guide beats of a job that ends well reach the sums before its status
  a_guide_sums_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_stat_push && running && desc_r.coarse_fine &&
                   o_stat_entry.cause == CAUSE_OK |-> !guide_busy);

  a_guide_mismatch_only_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_stat_push && o_stat_entry.guide_mismatch |->
                   o_stat_entry.cause == CAUSE_OK && o_stat_entry.corrupt &&
                   o_stat_entry.coarse_fine);

  a_rec_mismatch_only_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_stat_push && o_stat_entry.rec_mismatch |->
                   o_stat_entry.cause == CAUSE_OK && o_stat_entry.corrupt && o_stat_entry.eight_path);
`endif

endmodule
