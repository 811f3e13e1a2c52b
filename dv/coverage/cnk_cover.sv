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

`endif
