// Per-frame disparity histogram in flops. An increment is registered, the
// addressed bin is read in the next cycle and written back plus one in the
// cycle after, so one pixel can be counted every cycle. A read that meets the
// write of the same bin takes the incremented value from the write stage.
module cnk_wdma_hist
  import cnk_pkg::*;
  import cnk_wdma_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_clear,
    input  logic                    i_zero,
    input  logic                    i_valid,
    input  logic [HIST_INDEX_W-1:0] i_bin,
    output logic                    o_busy,
    input  logic [ HIST_BEAT_W-1:0] i_read_beat,
    output logic [  AXI_DATA_W-1:0] o_read_data
);

  logic [   HIST_BINS-1:0][HIST_BIN_W-1:0] bin_r;

  logic                                    fetch_valid_r;
  logic [HIST_INDEX_W-1:0]                 fetch_bin_r;
  logic                                    write_valid_r;
  logic [HIST_INDEX_W-1:0]                 write_bin_r;
  logic [  HIST_BIN_W-1:0]                 write_count_r;
  logic [  HIST_BIN_W-1:0]                 write_value;
  logic                                    forward;

  assign write_value = write_count_r + 1'b1;
  assign forward = write_valid_r && (write_bin_r == fetch_bin_r);

  // Increment pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      fetch_valid_r <= 1'b0;
      fetch_bin_r   <= '0;
      write_valid_r <= 1'b0;
      write_bin_r   <= '0;
      write_count_r <= '0;
    end else begin
      fetch_valid_r <= i_valid;
      fetch_bin_r   <= i_bin;
      write_valid_r <= fetch_valid_r;
      write_bin_r   <= fetch_bin_r;
      write_count_r <= forward ? write_value : bin_r[fetch_bin_r];
    end
  end

  // Bins
  for (genvar bin = 0; bin < HIST_BINS; bin++) begin : g_bin
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_zero) begin
        bin_r[bin] <= '0;
      end else if (write_valid_r && (write_bin_r == HIST_INDEX_W'(unsigned'(bin)))) begin
        bin_r[bin] <= write_value;
      end
    end
  end

  assign o_busy = fetch_valid_r || write_valid_r;
  assign o_read_data = AXI_DATA_W'(bin_r[{i_read_beat, 2'b00}+:BINS_PER_BEAT]);

  // Assertions
`ifndef SYNTHESIS
  a_no_count_during_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_zero |-> !o_busy && !i_valid);
`endif

endmodule
