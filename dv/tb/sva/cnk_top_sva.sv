// Job accounting and the stop after an event, at the ports of cnk_top and the
// sequencer's status push
module cnk_top_sva
  import cnk_pkg::*;
  import cnk_csr_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_apb_psel,
    input logic                  i_apb_penable,
    input logic                  i_apb_pwrite,
    input logic [APB_ADDR_W-1:0] i_apb_paddr,
    input logic                  o_apb_pslverr,
    input logic                  o_axi_arvalid,
    input logic                  i_axi_arready,
    input logic                  i_axi_rvalid,
    input logic                  o_axi_rready,
    input logic [           1:0] i_axi_rresp,
    input logic                  o_axi_awvalid,
    input logic                  i_axi_awready,
    input logic                  i_axi_bvalid,
    input logic                  o_axi_bready,
    input logic [           1:0] i_axi_bresp,
    input logic                  head_pop,
    input logic [           7:0] head_tag,
    input logic                  stat_push,
    input logic [           7:0] stat_tag,
    input logic                  busy,
    input logic [           7:0] run_tag,
    input logic                  clear,
    input logic [           2:0] desc_count,
    input logic [           2:0] stat_count,
    input logic [           7:0] staging_tag,
    input logic                  watchdog_fault,
    input logic                  abort_match,
    input logic                  rev,
    input logic                  eight_path,
    input logic [  AXI_ID_W-1:0] o_axi_arid,
    input logic [  AXI_ID_W-1:0] o_axi_awid
);

  // Jobs pushed, statuses pushed and statuses popped
  logic write_access;
  logic job_push;
  logic status_pop;
  logic [31:0] jobs_r;
  logic [31:0] statuses_r;
  logic [31:0] popped_r;

  assign write_access = i_rst_n && i_apb_psel && i_apb_penable && i_apb_pwrite;
  assign job_push = write_access && (i_apb_paddr[APB_ADDR_W-1:2] == REG_D_PUSH) && !o_apb_pslverr;
  assign status_pop = write_access && (i_apb_paddr[APB_ADDR_W-1:2] == REG_S_POP) && !o_apb_pslverr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jobs_r <= '0;
      statuses_r <= '0;
      popped_r <= '0;
    end else begin
      jobs_r <= jobs_r + 32'(job_push);
      statuses_r <= statuses_r + 32'(stat_push);
      popped_r <= popped_r + 32'(status_pop);
    end
  end

  a_jobs_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   jobs_r == statuses_r + 32'(desc_count) + 32'(busy));

  a_statuses_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) statuses_r == popped_r + 32'(stat_count));

  // Follow one job at a time from its push to its status
  typedef enum logic [1:0] {
    TRACK_NONE,
    TRACK_QUEUED,
    TRACK_RUNNING
  } track_e;

  track_e track_r;
  logic [2:0] ahead_r;
  logic [7:0] tag_r;
  logic tracked_take;

  assign tracked_take = (track_r == TRACK_QUEUED) && head_pop && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= TRACK_NONE;
      ahead_r <= '0;
    end else if (track_r == TRACK_NONE) begin
      if (job_push) begin
        track_r <= TRACK_QUEUED;
        ahead_r <= desc_count - 3'(head_pop);
        tag_r   <= staging_tag;
      end
    end else if (track_r == TRACK_QUEUED) begin
      if (head_pop) begin
        if (ahead_r != '0) begin
          ahead_r <= ahead_r - 3'd1;
        end else if (stat_push) begin
          track_r <= TRACK_NONE;
        end else begin
          track_r <= TRACK_RUNNING;
        end
      end
    end else if (stat_push) begin
      track_r <= TRACK_NONE;
    end
  end

  a_tracked_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   track_r == TRACK_QUEUED |-> ahead_r < desc_count);

  a_tracked_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   tracked_take |-> head_tag == tag_r && (!stat_push || stat_tag == tag_r));

  a_tracked_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   track_r == TRACK_RUNNING |-> busy && run_tag == tag_r
                   && (!stat_push || stat_tag == tag_r));

  // First event of a running job, and new bursts after it
  logic event_now;
  logic armed_r;
  logic [2:0] since_r;
  logic late_read_r;
  logic ar_stalled_r;
  logic aw_stalled_r;
  logic ar_fire_r;
  logic new_ar;
  logic new_aw;

  assign event_now = busy && ((i_axi_rvalid && o_axi_rready && i_axi_rresp[1])
      || (i_axi_bvalid && o_axi_bready && i_axi_bresp[1]) || watchdog_fault || abort_match);
  assign new_ar = o_axi_arvalid && !ar_stalled_r;
  assign new_aw = o_axi_awvalid && !aw_stalled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= 1'b0;
      since_r <= '0;
      late_read_r <= 1'b0;
      ar_stalled_r <= 1'b0;
      aw_stalled_r <= 1'b0;
      ar_fire_r <= 1'b0;
    end else begin
      ar_stalled_r <= o_axi_arvalid && !i_axi_arready;
      aw_stalled_r <= o_axi_awvalid && !i_axi_awready;
      ar_fire_r <= o_axi_arvalid && i_axi_arready;
      if (clear) begin
        armed_r <= 1'b0;
        since_r <= '0;
        late_read_r <= 1'b0;
      end else if (event_now && !armed_r) begin
        armed_r <= 1'b1;
        since_r <= 3'd1;
      end else if (armed_r) begin
        if (since_r != 3'd7) begin
          since_r <= since_r + 3'd1;
        end
        if (since_r > 3'd3 && new_ar) begin
          late_read_r <= 1'b1;
        end
      end
    end
  end

  a_no_late_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) armed_r && since_r > 3'd3 |-> !new_aw);

  a_late_read_follows_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   armed_r && since_r > 3'd3 && new_ar |-> ar_fire_r && !late_read_r);

  // Record traffic by pass: no record read and no map or histogram write in
  // the reverse pass, which only an eight-path job has
  a_reverse_only_eight_path :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rev && busy |-> eight_path);

  a_no_record_read_in_reverse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rev && o_axi_arvalid |-> o_axi_arid != RID_REC_A && o_axi_arid != RID_REC_B);

  a_only_records_written_in_reverse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rev && o_axi_awvalid |-> o_axi_awid == WID_REC);

endmodule

bind cnk_top cnk_top_sva u_top_sva (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_apb_psel    (i_apb_psel),
    .i_apb_penable (i_apb_penable),
    .i_apb_pwrite  (i_apb_pwrite),
    .i_apb_paddr   (i_apb_paddr),
    .o_apb_pslverr (o_apb_pslverr),
    .o_axi_arvalid (o_axi_arvalid),
    .i_axi_arready (i_axi_arready),
    .i_axi_rvalid  (i_axi_rvalid),
    .o_axi_rready  (o_axi_rready),
    .i_axi_rresp   (i_axi_rresp),
    .o_axi_awvalid (o_axi_awvalid),
    .i_axi_awready (i_axi_awready),
    .i_axi_bvalid  (i_axi_bvalid),
    .o_axi_bready  (o_axi_bready),
    .i_axi_bresp   (i_axi_bresp),
    .head_pop      (head_pop),
    .head_tag      (head_desc.tag),
    .stat_push     (stat_push),
    .stat_tag      (stat_entry.tag),
    .busy          (busy),
    .run_tag       (run_tag),
    .clear         (clear),
    .desc_count    (u_csr.desc_count),
    .stat_count    (u_csr.stat_count),
    .staging_tag   (u_csr.staging_r.tag),
    .watchdog_fault(u_safe.watchdog_fault),
    .abort_match   (u_safe.abort_match),
    .rev           (rev),
    .eight_path    (desc.eight_path),
    .o_axi_arid    (o_axi_arid),
    .o_axi_awid    (o_axi_awid)
);
