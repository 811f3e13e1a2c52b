// W bursts without gaps and peak outstanding bursts, at the engine's AXI ports
module cnk_axi_burst_monitor (
    input logic   i_clk,
    input logic   i_rst_n,
    input longint i_cycle,
    input logic   i_arvalid,
    input logic   i_arready,
    input logic   i_rvalid,
    input logic   i_rready,
    input logic   i_rlast,
    input logic   i_awvalid,
    input logic   i_awready,
    input logic   i_wvalid,
    input logic   i_wready,
    input logic   i_wlast,
    input logic   i_bvalid,
    input logic   i_bready
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned MAX_SHOWN = 20;

  logic ar_fire;
  logic r_last_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign ar_fire = i_arvalid && i_arready;
  assign r_last_fire = i_rvalid && i_rready && i_rlast;
  assign aw_fire = i_awvalid && i_awready;
  assign w_fire = i_wvalid && i_wready;
  assign b_fire = i_bvalid && i_bready;

  // Bursts open and the W position
  logic [COUNT_W-1:0] reads_open_r;
  logic [COUNT_W-1:0] writes_open_r;
  logic [COUNT_W-1:0] aw_taken_r;
  logic [COUNT_W-1:0] w_bursts_done_r;
  logic [COUNT_W-1:0] beats_taken_r;
  logic [COUNT_W-1:0] aw_presented;
  logic burst_open;
  logic address_waits;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_open_r <= '0;
      writes_open_r <= '0;
      aw_taken_r <= '0;
      w_bursts_done_r <= '0;
      beats_taken_r <= '0;
    end else begin
      reads_open_r <= reads_open_r + COUNT_W'(ar_fire) - COUNT_W'(r_last_fire);
      writes_open_r <= writes_open_r + COUNT_W'(aw_fire) - COUNT_W'(b_fire);
      aw_taken_r <= aw_taken_r + COUNT_W'(aw_fire);
      if (w_fire && i_wlast) begin
        w_bursts_done_r <= w_bursts_done_r + 1'b1;
        beats_taken_r   <= '0;
      end else if (w_fire) begin
        beats_taken_r <= beats_taken_r + 1'b1;
      end
    end
  end

  // A burst is open once one of its beats was taken. A burst has its AW
  // presented when AWVALID is up for it now or was taken before.
  assign aw_presented = aw_taken_r + COUNT_W'(i_awvalid);
  assign burst_open = beats_taken_r != '0;
  assign address_waits = aw_presented > w_bursts_done_r;

  // Figures of the whole test, kept across resets
  bit was_reset;
  int unsigned peak_reads;
  int unsigned peak_writes;
  int unsigned w_bursts;
  int unsigned w_led_bursts;
  int unsigned data_wait;
  int unsigned longest_data_wait;
  int unsigned violations;
  string first_violation;
  int unsigned min_reads;
  int unsigned min_writes;

  initial begin
    was_reset = 1'b0;
    peak_reads = 0;
    peak_writes = 0;
    w_bursts = 0;
    w_led_bursts = 0;
    data_wait = 0;
    longest_data_wait = 0;
    violations = 0;
    first_violation = "";
    if (!$value$plusargs("min_outstanding_reads=%d", min_reads)) min_reads = 0;
    if (!$value$plusargs("min_outstanding_writes=%d", min_writes)) min_writes = 0;
  end

  function automatic void violation(input string message);
    if (violations == 0) first_violation = message;
    if (violations < MAX_SHOWN) $display("[%0d] ERROR AXI burst rule: %s", i_cycle, message);
    violations++;
  endfunction

  // The counters hold random values until the first reset. The figures are
  // plain variables, because report() reads them between clock edges.
  /* verilator lint_off BLKSEQ */
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      was_reset = 1'b1;
      data_wait = 0;
    end else if (was_reset) begin
      if (reads_open_r > peak_reads) peak_reads = reads_open_r;
      if (writes_open_r > peak_writes) peak_writes = writes_open_r;
      if (w_fire && !burst_open) begin
        w_bursts++;
        if (aw_presented <= w_bursts_done_r) w_led_bursts++;
      end
      if (address_waits && !burst_open && !i_wvalid) data_wait++;
      else data_wait = 0;
      if (data_wait > longest_data_wait) longest_data_wait = data_wait;
    end
  end
  /* verilator lint_on BLKSEQ */

  // The beats of a started burst are all in the engine, so none is held back
  a_w_burst_unbroken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) burst_open |-> i_wvalid)
  else
    violation(
        $sformatf(
        "WVALID low inside a W burst after %0d of its beats were taken", $sampled(beats_taken_r)));

  // Printed at the end of the test, and the first problem returned
  function automatic string report();
    $display("AXI ports: peak outstanding read bursts %0d, write bursts %0d", peak_reads,
             peak_writes);
    $display("AXI ports: %0d W bursts, %0d of them ahead of their AW, %0d burst rule errors",
             w_bursts, w_led_bursts, violations);
    $display("AXI ports: at most %0d cycles from a presented AW to the first beat of its data",
             longest_data_wait);
    if (violations != 0) return {"AXI burst rule: ", first_violation};
    if (peak_reads < min_reads)
      return $sformatf(
          "peak of %0d outstanding read bursts, the test needs %0d", peak_reads, min_reads
      );
    if (peak_writes < min_writes)
      return $sformatf(
          "peak of %0d outstanding write bursts, the test needs %0d", peak_writes, min_writes
      );
    return "";
  endfunction

endmodule
