// Test plan cover points, bound into the RTL for the coverage build
`ifndef SYNTHESIS

// Job events and reset at the engine ports
module cnk_cover_top
  import cnk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_apb_psel,

    input logic                  i_arvalid,
    input logic                  i_arready,
    input logic                  i_rvalid,
    input logic                  i_rready,
    input logic                  i_rlast,
    input logic                  i_awvalid,
    input logic                  i_awready,
    input logic [AXI_ADDR_W-1:0] i_awaddr,
    input logic [ AXI_LEN_W-1:0] i_awlen,
    input logic                  i_wvalid,
    input logic                  i_bvalid,
    input logic                  i_bready,

    input cnk_desc_t  i_desc,
    input logic       i_busy,
    input logic       i_launch,
    input logic       i_fault,
    input logic       i_cause_set,
    input cnk_cause_e i_fault_cause,
    input logic       i_bad_desc
);

  localparam int unsigned OUTSTANDING_W = 8;

  typedef enum logic [2:0] {
    PHASE_READ_ONLY  = 3'd0,
    PHASE_READ_WRITE = 3'd1,
    PHASE_WRITE_ONLY = 3'd2,
    PHASE_LAST_BURST = 3'd3,
    PHASE_TAIL       = 3'd4
  } phase_e;

  logic [OUTSTANDING_W-1:0] reads_out_r;
  logic                     writes_seen_r;
  logic                     last_seen_r;
  logic                     last_b_r;
  logic                     last_done_r;
  logic [OUTSTANDING_W-1:0] writes_out_r;
  logic                     last_aw;
  logic                     ar_fire;
  logic                     r_last_fire;
  logic                     aw_fire;
  logic                     b_fire;
  logic                     first_event;
  phase_e                   phase;

  // Power-up counts as a reset entered without traffic
  logic                     traffic_r = 1'b0;
  logic                     rst_n_r = 1'b0;

  assign ar_fire = i_arvalid && i_arready;
  assign r_last_fire = i_rvalid && i_rready && i_rlast;
  assign aw_fire = i_awvalid && i_awready;
  assign b_fire = i_bvalid && i_bready;

  // The histogram bursts come last, so the frame's last burst ends at the
  // histogram's end
  assign last_aw = i_awvalid && (i_awaddr + ((AXI_ADDR_W'(i_awlen) + 1) << 4)
      == i_desc.hist_base + AXI_ADDR_W'(HIST_BYTES));

  // Job phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_launch) begin
      reads_out_r   <= '0;
      writes_out_r  <= '0;
      writes_seen_r <= 1'b0;
      last_seen_r   <= 1'b0;
      last_b_r      <= 1'b0;
      last_done_r   <= 1'b0;
    end else begin
      reads_out_r  <= reads_out_r + OUTSTANDING_W'(ar_fire) - OUTSTANDING_W'(r_last_fire);
      writes_out_r <= writes_out_r + OUTSTANDING_W'(aw_fire) - OUTSTANDING_W'(b_fire);
      if (i_awvalid) begin
        writes_seen_r <= 1'b1;
      end
      if (last_aw) begin
        last_seen_r <= 1'b1;
      end
      last_b_r <= last_seen_r && b_fire && (writes_out_r == OUTSTANDING_W'(1));
      if (last_b_r) begin
        last_done_r <= 1'b1;
      end
    end
  end

  // The write error of a response reaches the sequencer a cycle after its B
  // handshake, so the last burst phase keeps that cycle
  always_comb begin
    if (last_done_r) begin
      phase = PHASE_TAIL;
    end else if (last_aw || last_seen_r) begin
      phase = PHASE_LAST_BURST;
    end else if (!writes_seen_r && !i_awvalid) begin
      phase = PHASE_READ_ONLY;
    end else if ((reads_out_r != '0) || i_arvalid) begin
      phase = PHASE_READ_WRITE;
    end else begin
      phase = PHASE_WRITE_ONLY;
    end
  end

  assign first_event = i_fault && !i_cause_set;

  c_slverr_read_only :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  first_event && i_fault_cause == CAUSE_SLVERR && phase == PHASE_READ_ONLY);
  c_slverr_read_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  first_event && i_fault_cause == CAUSE_SLVERR && phase == PHASE_READ_WRITE);
  c_slverr_last_burst :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  first_event && i_fault_cause == CAUSE_SLVERR && phase == PHASE_LAST_BURST);
  c_decerr_read_only :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  first_event && i_fault_cause == CAUSE_DECERR && phase == PHASE_READ_ONLY);
  c_decerr_read_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  first_event && i_fault_cause == CAUSE_DECERR && phase == PHASE_READ_WRITE);
  c_decerr_last_burst :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  first_event && i_fault_cause == CAUSE_DECERR && phase == PHASE_LAST_BURST);
  c_watchdog_read_only :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  first_event && i_fault_cause == CAUSE_WATCHDOG && phase == PHASE_READ_ONLY);
  c_watchdog_read_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  first_event && i_fault_cause == CAUSE_WATCHDOG && phase == PHASE_READ_WRITE);
  c_watchdog_last_burst :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  first_event && i_fault_cause == CAUSE_WATCHDOG && phase == PHASE_LAST_BURST);
  c_abort_read_only :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  first_event && i_fault_cause == CAUSE_ABORT && phase == PHASE_READ_ONLY);
  c_abort_read_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  first_event && i_fault_cause == CAUSE_ABORT && phase == PHASE_READ_WRITE);
  c_abort_last_burst :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  first_event && i_fault_cause == CAUSE_ABORT && phase == PHASE_LAST_BURST);

  // A bad descriptor is refused when it is taken, before any phase
  c_bad_desc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_bad_desc);

  // Reset entered with traffic, then an access in the first cycle after it
  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
    if (i_rst_n) begin
      traffic_r <= i_busy || i_arvalid || i_rvalid || i_awvalid || i_wvalid || i_bvalid;
    end
  end

  c_reset_in_traffic_then_access :
  cover property (@(posedge i_clk) i_rst_n && !rst_n_r && traffic_r && i_apb_psel);

endmodule

// Output pixel codes at one range. Each range gets its own module, because
// the simulator merges the counts of a generate loop's iterations.
module cnk_cover_range
  import cnk_pkg::*;
#(
    parameter int unsigned GROUPS = 1
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_clear,
    input cnk_desc_t i_desc,
    input logic      i_fire,
    input cnk_opix_t i_opix
);

  logic [CODE_W-1:0] code;
  logic              sampled;

  assign code = i_opix.data[15:12];
  assign sampled = i_fire && i_desc.groups == GROUP_W'(GROUPS);

  c_valid :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                  sampled && code < CODE_NO_MATCH && i_opix.data[DISP16_W-1:0] != '0);
  c_no_match :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                  sampled && code == CODE_NO_MATCH);
  c_outside :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                  sampled && code == CODE_OUTSIDE);
  c_unique :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                  sampled && code == CODE_UNIQUE);
  c_left_right :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                  sampled && code == CODE_LR);

endmodule

module cnk_cover_post
  import cnk_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_clear,
    input cnk_desc_t i_desc,
    input logic      i_valid,
    input logic      i_ready,
    input cnk_opix_t i_opix
);

  for (genvar groups = 1; groups <= MAX_GROUPS; groups++) begin : g_range
    cnk_cover_range #(
        .GROUPS(groups)
    ) u_range (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_desc (i_desc),
        .i_fire (i_valid && i_ready),
        .i_opix (i_opix)
    );
  end

endmodule

// Winner level, sub-pixel fit and uniqueness
module cnk_cover_refine
  import cnk_pkg::*;
  import cnk_sel_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_clear,
    input logic                   i_subpix_en,
    input logic                   i_uniq_en,
    input cnk_sel_pixel_t         i_pixel,
    input logic                   i_ambiguous,
    input logic           [ 15:0] i_den,
    input cnk_sel_fit_t           i_done,
    input logic signed    [  7:0] i_offset
);

  logic decided;
  logic fit_possible;

  assign decided = i_pixel.valid && i_pixel.found && !i_pixel.left_flag;
  assign fit_possible = decided && i_subpix_en && i_pixel.below.found && i_pixel.above.found;

  c_winner_63 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                  decided && i_pixel.level == 63);
  c_winner_64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                  decided && i_pixel.level == 64);
  c_winner_127 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                  decided && i_pixel.level == 127);
  c_winner_128 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                  decided && i_pixel.level == 128);

  c_offset_minus_8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                  i_done.valid && i_done.fit && i_offset == -8);
  c_offset_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                  i_done.valid && i_done.fit && i_offset == 0);
  c_offset_plus_8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                  i_done.valid && i_done.fit && i_offset == 8);
  c_den_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                  fit_possible && i_den == '0);

  c_unique_reject :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                  decided && i_uniq_en && i_ambiguous);
  c_unique_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                  decided && i_uniq_en && i_pixel.second.found && !i_ambiguous);

endmodule

// Left-right failures at one threshold
module cnk_cover_lr_thresh #(
    parameter int unsigned THRESH = 0
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_clear,
    input logic [1:0] i_lr_thresh,
    input logic       i_decided,
    input logic       i_fail
);

  c_fail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                  i_decided && i_fail && i_lr_thresh == 2'(THRESH));

endmodule

module cnk_cover_lr (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_clear,
    input logic [1:0] i_lr_thresh,
    input logic       i_decided,
    input logic       i_fail
);

  for (genvar thresh = 0; thresh < 4; thresh++) begin : g_thresh
    cnk_cover_lr_thresh #(
        .THRESH(thresh)
    ) u_thresh (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_clear    (i_clear),
        .i_lr_thresh(i_lr_thresh),
        .i_decided  (i_decided),
        .i_fail     (i_fail)
    );
  end

endmodule

// Median that moves its centre
module cnk_cover_median
  import cnk_pkg::*;
  import cnk_post_pkg::*;
(
    input logic          i_clk,
    input logic          i_rst_n,
    input logic          i_clear,
    input logic          i_enable,
    input logic          i_valid,
    input cnk_post_pix_t i_centre,
    input cnk_post_pix_t i_pix
);

  c_median_changes_centre :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                  i_valid && i_enable && i_pix != i_centre);

endmodule

// Descriptor push refused by a full queue
module cnk_cover_queue (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_push,
    input logic i_full
);

  c_push_refused_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_push && i_full);

endmodule

// Single and double bit errors of one ECC source
module cnk_cover_ecc_source
  import cnk_pkg::*;
#(
    parameter int unsigned SOURCE = 0
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input cnk_ecc_evt_t [ECC_SOURCES-1:0] i_ecc
);

  c_single :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ecc[SOURCE].corr != '0);
  c_double :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ecc[SOURCE].uncorr != '0);

endmodule

module cnk_cover_ecc
  import cnk_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input cnk_ecc_evt_t [ECC_SOURCES-1:0] i_ecc
);

  for (genvar source = 0; source < ECC_SOURCES; source++) begin : g_source
    cnk_cover_ecc_source #(
        .SOURCE(source)
    ) u_source (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_ecc  (i_ecc)
    );
  end

endmodule

// Events of an eight-path job by pass. The switch is the sequencer's wait for
// both DMA units after the reverse pass, and the clear cycle that follows it.
module cnk_cover_pass
  import cnk_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_reverse,
    input logic       i_switch,
    input logic       i_switch_reads,
    input logic       i_forward,
    input logic       i_first_event,
    input cnk_cause_e i_fault_cause,
    input logic       i_bad_desc,
    input logic       i_rec_mismatch
);

  logic slverr;
  logic decerr;
  logic watchdog;
  logic abort;

  assign slverr = i_first_event && i_fault_cause == CAUSE_SLVERR;
  assign decerr = i_first_event && i_fault_cause == CAUSE_DECERR;
  assign watchdog = i_first_event && i_fault_cause == CAUSE_WATCHDOG;
  assign abort = i_first_event && i_fault_cause == CAUSE_ABORT;

  c_slverr_reverse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) slverr && i_reverse);
  c_decerr_reverse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) decerr && i_reverse);
  c_watchdog_reverse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) watchdog && i_reverse);
  c_abort_reverse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort && i_reverse);

  // Reads of the reverse pass still out when its last record is answered
  c_switch_waits_for_reads :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_switch_reads);

  c_slverr_switch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) slverr && i_switch);
  c_decerr_switch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) decerr && i_switch);
  c_watchdog_switch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) watchdog && i_switch);
  c_abort_switch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort && i_switch);

  c_slverr_forward :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) slverr && i_forward);
  c_decerr_forward :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) decerr && i_forward);
  c_watchdog_forward :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) watchdog && i_forward);
  c_abort_forward :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort && i_forward);

  // An impossible descriptor is refused as it is taken, before either pass
  c_bad_desc_eight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_bad_desc);

  c_rec_mismatch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_mismatch);

endmodule

// Priming entries of the reverse pass at one range
module cnk_cover_priming_range
  import cnk_pkg::*;
#(
    parameter int unsigned GROUPS = 1
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_clear,
    input logic               i_rev,
    input logic [GROUP_W-1:0] i_groups,
    input logic               i_priming
);

  c_priming :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                  i_rev && i_priming && i_groups == GROUP_W'(GROUPS));

endmodule

module cnk_cover_priming
  import cnk_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_clear,
    input logic               i_rev,
    input logic [GROUP_W-1:0] i_groups,
    input logic [  LANES-1:0] i_priming_write
);

  for (genvar groups = 1; groups <= MAX_GROUPS; groups++) begin : g_range
    cnk_cover_priming_range #(
        .GROUPS(groups)
    ) u_range (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_clear  (i_clear),
        .i_rev    (i_rev),
        .i_groups (i_groups),
        .i_priming(|i_priming_write)
    );
  end

endmodule

// Forward-pass pixel of one lane held back by its record credit alone. LANE
// is not read, it only gives each lane a point of its own.
module cnk_cover_rec_credit_lane #(
    parameter int unsigned LANE = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_held
);

  c_held_for_record :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_held);

endmodule

module cnk_cover_rec_credit
  import cnk_pkg::*;
(
    input logic                                               i_clk,
    input logic                                               i_rst_n,
    input logic                                               i_clear,
    input logic                                               i_forward,
    input logic                                               i_running,
    input logic                                               i_phase_zero,
    input logic                                               i_slot_lane,
    input logic      [LANES-1:0]                              i_feat_valid,
    input cnk_feat_t [LANES-1:0]                              i_feat,
    input logic      [LANES-1:0]                              i_priming_held,
    input logic      [LANES-1:0]                              i_row_ready,
    input logic      [LANES-1:0][          POST_CREDIT_W-1:0] i_post_credit,
    input logic      [LANES-1:0][$clog2(REV_CREDITS + 1)-1:0] i_rec_credit
);

  logic [LANES-1:0] held;

  // Every other issue condition holds in the lane's own slot
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      held[lane] = i_forward && i_running && i_phase_zero && (i_slot_lane == lane[0])
          && i_feat_valid[lane] && !i_feat[lane].priming && !i_priming_held[lane]
          && i_row_ready[lane] && (i_post_credit[lane] != '0) && (i_rec_credit[lane] == '0);
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    cnk_cover_rec_credit_lane #(
        .LANE(lane)
    ) u_lane (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_held (held[lane])
    );
  end

endmodule

// Record buffer of one lane full in the forward pass, LANE as above
module cnk_cover_rec_room_lane #(
    parameter int unsigned LANE = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_full
);

  c_buffer_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_full);

endmodule

module cnk_cover_rec_room
  import cnk_pkg::*;
(
    input logic                                          i_clk,
    input logic                                          i_rst_n,
    input cnk_desc_t                                     i_desc,
    input logic                                          i_start,
    input logic                                          i_clear,
    input logic                                          i_rev,
    input logic                                          i_stop_issue,
    input logic                                          i_arvalid,
    input logic                                          i_arready,
    input logic      [AXI_ID_W-1:0]                      i_arid,
    input logic      [   LANES-1:0][REC_BURST_CNT_W-1:0] i_rec_allowed
);

  localparam int unsigned BURST_SHIFT = $clog2(MAX_BURST_BEATS);

  logic                                  forward_r;
  logic [LANES-1:0][REC_BURST_CNT_W-1:0] requested_r;
  logic [LANES-1:0][REC_BURST_CNT_W-1:0] lane_bursts;
  logic [LANES-1:0]                      full;

  // The grant is a running count of bursts, so the buffer is full when the
  // record reads seen on AR have used all of it. AR lags the stream's own
  // issue, so this never reports a full buffer that still has room.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      forward_r   <= 1'b0;
      requested_r <= '0;
    end else if (i_start) begin
      forward_r   <= i_desc.eight_path && !i_rev;
      requested_r <= '0;
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (i_arvalid && i_arready && i_arid == RID_REC_A + AXI_ID_W'(lane)) begin
          requested_r[lane] <= requested_r[lane] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_bursts[lane] = REC_BURST_CNT_W'((32'(i_desc.height) + 1 - lane) >> 1)
          * REC_BURST_CNT_W'(32'(i_desc.width) >> BURST_SHIFT);
      full[lane] = forward_r && !i_stop_issue && (requested_r[lane] < lane_bursts[lane])
          && (requested_r[lane] == i_rec_allowed[lane]);
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    cnk_cover_rec_room_lane #(
        .LANE(lane)
    ) u_lane (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_full (full[lane])
    );
  end

endmodule

// Window start of the fine pass at cnk_sgm, one module per start
module cnk_cover_fine_start_value
  import cnk_pkg::*;
#(
    parameter int unsigned START = 0
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_clear,
    input logic       i_slot,
    input cnk_start_t i_start
);

  c_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                  i_slot && i_start == START_W'(START));

endmodule

module cnk_cover_fine_start
  import cnk_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_clear,
    input logic         i_fine,
    input cnk_dsi_out_t i_dsi
);

  for (genvar start = 0; start <= MAX_START; start++) begin : g_start
    cnk_cover_fine_start_value #(
        .START(start)
    ) u_start (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_slot (i_fine && i_dsi.valid && i_dsi.group == '0),
        .i_start(i_dsi.start)
    );
  end

endmodule

// Fine-pass pixel whose neighbour on one path searched no group of its own
// window. PATH only gives each path a point of its own.
module cnk_cover_disjoint_path #(
    parameter int unsigned PATH = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_disjoint
);

  c_no_common_group :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_disjoint);

endmodule

module cnk_cover_disjoint
  import cnk_pkg::*;
  import cnk_sgm_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_clear,
    input logic                        i_fine,
    input cnk_col_t                    i_last_col,
    input cnk_sgm_ctrl_t               i_ctrl,
    input cnk_sgm_rowmin_t [PATHS-1:0] i_near
);

  localparam logic [AGROUP_W-1:0] SPAN = AGROUP_W'(MAX_GROUPS);

  logic [PATHS-1:0] first;
  logic [PATHS-1:0] disjoint;

  // A path that starts at the pixel has no neighbour
  always_comb begin
    first[PATH_LEFT] = i_ctrl.col == '0;
    first[PATH_UP_LEFT] = (i_ctrl.row == '0) || (i_ctrl.col == '0);
    first[PATH_UP] = i_ctrl.row == '0;
    first[PATH_UP_RIGHT] = (i_ctrl.row == '0) || (i_ctrl.col == i_last_col);
  end

  // Windows of three groups share none when their starts are three apart
  always_comb begin
    for (int unsigned path = 0; path < PATHS; path++) begin
      disjoint[path] = i_fine && i_ctrl.valid && (i_ctrl.group == '0) && !first[path]
          && ((AGROUP_W'(i_near[path].start) + SPAN <= AGROUP_W'(i_ctrl.start))
          || (AGROUP_W'(i_ctrl.start) + SPAN <= AGROUP_W'(i_near[path].start)));
    end
  end

  for (genvar path = 0; path < PATHS; path++) begin : g_path
    cnk_cover_disjoint_path #(
        .PATH(path)
    ) u_path (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_clear   (i_clear),
        .i_disjoint(disjoint[path])
    );
  end

endmodule

// Guide pixel given the default start, because no tap of its window is valid
module cnk_cover_default_start
  import cnk_post_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_valid,
    input logic i_any_valid
);

  localparam int unsigned RULE_STAGE = MEDIAN_STAGES - 1;

  logic [RULE_STAGE-1:0] valid_r;

  // The rule order is applied three cycles after the window comes in
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[RULE_STAGE-2:0], i_valid};
    end
  end

  c_default_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                  valid_r[RULE_STAGE-1] && !i_any_valid);

endmodule

// Coarse pass with every guide burst sent and a response still owed, which
// holds back the pass switch
module cnk_cover_guide_drain (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_coarse,
    input logic i_flushed,
    input logic i_outstanding
);

  c_switch_waits_for_writes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                  i_coarse && i_flushed && i_outstanding);

endmodule

// Guide buffer of one lane holding all its beats, LANE as for the records
module cnk_cover_guide_full_lane #(
    parameter int unsigned LANE = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_full
);

  c_guide_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_full);

endmodule

module cnk_cover_guide_full
  import cnk_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_clear,
    input logic             i_fine,
    input logic [LANES-1:0] i_full
);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    cnk_cover_guide_full_lane #(
        .LANE(lane)
    ) u_lane (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_full (i_fine && i_full[lane])
    );
  end

endmodule

// Fine-pass pixel of one lane held back by its guide alone
module cnk_cover_guide_held_lane #(
    parameter int unsigned LANE = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_held
);

  c_held_for_guide :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_held);

endmodule

module cnk_cover_guide_held
  import cnk_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_clear,
    input logic                  i_running,
    input logic                  i_phase_zero,
    input logic                  i_slot_lane,
    input logic      [LANES-1:0] i_feat_valid,
    input cnk_feat_t [LANES-1:0] i_feat,
    input logic      [LANES-1:0] i_priming_held,
    input logic      [LANES-1:0] i_row_ready,
    input logic      [LANES-1:0] i_credit_ok,
    input logic      [LANES-1:0] i_guide_ready
);

  logic [LANES-1:0] held;

  // Every other issue condition holds in the lane's own slot
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      held[lane] = i_running && i_phase_zero && (i_slot_lane == lane[0]) && i_feat_valid[lane]
          && !i_feat[lane].priming && !i_priming_held[lane] && i_row_ready[lane]
          && i_credit_ok[lane] && !i_guide_ready[lane];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    cnk_cover_guide_held_lane #(
        .LANE(lane)
    ) u_lane (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_held (held[lane])
    );
  end

endmodule

// Events of a 384-level job by pass, and its end without one. The switch is
// the wait for both DMA units after the last guide response, and the clear
// cycle that follows it.
module cnk_cover_coarse_pass
  import cnk_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_coarse,
    input logic       i_switch,
    input logic       i_fine,
    input logic       i_first_event,
    input cnk_cause_e i_fault_cause,
    input logic       i_clean_end
);

  logic slverr;
  logic decerr;
  logic watchdog;
  logic abort;

  assign slverr = i_first_event && i_fault_cause == CAUSE_SLVERR;
  assign decerr = i_first_event && i_fault_cause == CAUSE_DECERR;
  assign watchdog = i_first_event && i_fault_cause == CAUSE_WATCHDOG;
  assign abort = i_first_event && i_fault_cause == CAUSE_ABORT;

  c_coarse_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) slverr && i_coarse);
  c_coarse_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) decerr && i_coarse);
  c_coarse_watchdog :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) watchdog && i_coarse);
  c_coarse_abort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort && i_coarse);

  c_switch_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) slverr && i_switch);
  c_switch_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) decerr && i_switch);
  c_switch_watchdog :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) watchdog && i_switch);
  c_switch_abort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort && i_switch);

  c_fine_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) slverr && i_fine);
  c_fine_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) decerr && i_fine);
  c_fine_watchdog :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) watchdog && i_fine);
  c_fine_abort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort && i_fine);

  c_clean_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_clean_end);

endmodule

// Bindings
bind cnk_top cnk_cover_top u_cover_top (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_apb_psel   (i_apb_psel),
    .i_arvalid    (o_axi_arvalid),
    .i_arready    (i_axi_arready),
    .i_rvalid     (i_axi_rvalid),
    .i_rready     (o_axi_rready),
    .i_rlast      (i_axi_rlast),
    .i_awvalid    (o_axi_awvalid),
    .i_awready    (i_axi_awready),
    .i_awaddr     (o_axi_awaddr),
    .i_awlen      (o_axi_awlen),
    .i_wvalid     (o_axi_wvalid),
    .i_bvalid     (i_axi_bvalid),
    .i_bready     (o_axi_bready),
    .i_desc       (desc),
    .i_busy       (busy),
    .i_launch     (u_safe.launch),
    .i_fault      (u_safe.fault),
    .i_cause_set  (u_safe.cause_set_r),
    .i_fault_cause(u_safe.fault_cause),
    .i_bad_desc   (u_safe.refuse && !halted)
);

bind cnk_post cnk_cover_post u_cover_post (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_clear),
    .i_desc (i_desc),
    .i_valid(o_opix_valid),
    .i_ready(i_opix_ready),
    .i_opix (o_opix)
);

bind cnk_sel_refine cnk_cover_refine u_cover_refine (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clear    (i_clear),
    .i_subpix_en(i_subpix_en),
    .i_uniq_en  (i_uniq_en),
    .i_pixel    (i_pixel),
    .i_ambiguous(ambiguous),
    .i_den      (16'(den)),
    .i_done     (done),
    .i_offset   (8'(offset))
);

bind cnk_post_lr cnk_cover_lr u_cover_lr (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clear    (i_clear),
    .i_lr_thresh(i_lr_thresh),
    .i_decided  (decided_r),
    .i_fail     (fail)
);

bind cnk_post_median cnk_cover_median u_cover_median (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_clear (i_clear),
    .i_enable(i_enable),
    .i_valid (o_valid),
    .i_centre(centre_r[MEDIAN_STAGES-1]),
    .i_pix   (o_pix)
);

bind cnk_csr_desc_queue cnk_cover_queue u_cover_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_push),
    .i_full (o_full)
);

bind cnk_safe cnk_cover_ecc u_cover_ecc (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_ecc  (i_ecc)
);

bind cnk_safe cnk_cover_pass u_cover_pass (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_reverse     (state_r == ST_RUN && rev_r),
    .i_switch      ((state_r == ST_SWITCH || state_r == ST_TURN) && desc_r.eight_path),
    .i_switch_reads(state_r == ST_SWITCH && !i_rd_idle && desc_r.eight_path),
    .i_forward     (state_r == ST_RUN && !rev_r && desc_r.eight_path),
    .i_first_event (fault && !cause_set_r),
    .i_fault_cause (fault_cause),
    .i_bad_desc    (refuse && state_r != ST_HALT && i_head_desc.eight_path),
    .i_rec_mismatch(o_stat_push && o_stat_entry.rec_mismatch)
);

bind cnk_dsi cnk_cover_priming u_cover_priming (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_clear        (i_clear),
    .i_rev          (i_rev),
    .i_groups       (i_desc.groups),
    .i_priming_write(priming_write)
);

bind cnk_dsi_sched cnk_cover_rec_credit u_cover_rec_credit (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_clear       (i_clear),
    .i_forward     (i_eight && !i_rev),
    .i_running     (running_r),
    .i_phase_zero  (phase_r == '0),
    .i_slot_lane   (slot_lane_r),
    .i_feat_valid  (i_feat_valid),
    .i_feat        (i_feat),
    .i_priming_held(i_priming_held),
    .i_row_ready   (row_ready),
    .i_post_credit (credit_r),
    .i_rec_credit  (rec_credit_r)
);

bind cnk_top cnk_cover_rec_room u_cover_rec_room (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_desc       (desc),
    .i_start      (start),
    .i_clear      (clear),
    .i_rev        (rev),
    .i_stop_issue (stop_issue),
    .i_arvalid    (o_axi_arvalid),
    .i_arready    (i_axi_arready),
    .i_arid       (o_axi_arid),
    .i_rec_allowed(rec_allowed)
);

bind cnk_sgm cnk_cover_fine_start u_cover_fine_start (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_clear),
    .i_fine (i_desc.coarse_fine),
    .i_dsi  (i_dsi)
);

bind cnk_sgm cnk_cover_disjoint u_cover_disjoint (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_clear   (i_clear),
    .i_fine    (i_desc.coarse_fine),
    .i_last_col(last_col_r),
    .i_ctrl    (ctrl_p),
    .i_near    (near_r)
);

bind cnk_post_guide cnk_cover_default_start u_cover_default_start (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clear    (i_clear),
    .i_valid    (i_valid),
    .i_any_valid(any_2r)
);

bind cnk_wdma cnk_cover_guide_drain u_cover_guide_drain (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_clear      (i_clear),
    .i_coarse     (i_coarse && active_r),
    .i_flushed    (hist_phase_r),
    .i_outstanding(outstanding_r != '0)
);

bind cnk_dsi cnk_cover_guide_full u_cover_guide_full (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_clear),
    .i_fine (fine),
    .i_full ({g_guide[1].u_guide.full, g_guide[0].u_guide.full})
);

bind cnk_dsi_sched cnk_cover_guide_held u_cover_guide_held (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_clear       (i_clear),
    .i_running     (running_r),
    .i_phase_zero  (phase_r == '0),
    .i_slot_lane   (slot_lane_r),
    .i_feat_valid  (i_feat_valid),
    .i_feat        (i_feat),
    .i_priming_held(i_priming_held),
    .i_row_ready   (row_ready),
    .i_credit_ok   (credit_ok),
    .i_guide_ready (i_guide_ready)
);

bind cnk_safe cnk_cover_coarse_pass u_cover_coarse_pass (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_coarse     (state_r == ST_RUN && coarse_r),
    .i_switch     ((state_r == ST_SWITCH || state_r == ST_TURN) && desc_r.coarse_fine),
    .i_fine       (state_r == ST_RUN && !coarse_r && desc_r.coarse_fine),
    .i_first_event(fault && !cause_set_r),
    .i_fault_cause(fault_cause),
    .i_clean_end  (finish && desc_r.coarse_fine && o_stat_entry.cause == CAUSE_OK
                   && !o_stat_entry.corrupt)
);

`endif
