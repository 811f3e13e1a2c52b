// Per-frame disparity histogram in flops that counts one pixel per cycle. A
// bin is read over two registered 16:1 stages (low nibble, then high nibble)
// and written back plus one at the end of the second stage. The pixel right
// behind a write to the same bin has read the old count, so it takes the
// written count instead. A job start clears only the 256 used flags, and a bin
// whose flag is clear reads as zero.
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

  localparam int unsigned NIBBLE_W = HIST_INDEX_W / 2;
  localparam int unsigned GROUPS = 2 ** NIBBLE_W;
  localparam int unsigned GROUP_BINS = HIST_BINS / GROUPS;
  localparam int unsigned BEAT_BIN_W = $clog2(BINS_PER_BEAT);

  // Bins
  logic [    HIST_BINS-1:0][HIST_BIN_W-1:0] bin_r;
  logic [    HIST_BINS-1:0]                 used_r;
  logic [    HIST_BINS-1:0]                 write_enable;

  // Fetch stage
  logic                                     fetch_valid_r;
  logic [ HIST_INDEX_W-1:0]                 fetch_bin_r;
  logic [   GROUP_BINS-1:0]                 fetch_low_r;
  logic [    HIST_BINS-1:0]                 fetch_pick;
  logic [       GROUPS-1:0][HIST_BIN_W-1:0] group_count;

  // Select stage
  logic                                     select_valid_r;
  logic [ HIST_INDEX_W-1:0]                 select_bin_r;
  logic [       GROUPS-1:0]                 select_high_r;
  logic [   GROUP_BINS-1:0]                 select_low_r;
  logic [       GROUPS-1:0][HIST_BIN_W-1:0] group_count_r;
  logic [   HIST_BIN_W-1:0]                 read_count;
  logic [   HIST_BIN_W-1:0]                 write_count;
  logic                                     forward;

  // Last write
  logic                                     last_valid_r;
  logic [ HIST_INDEX_W-1:0]                 last_bin_r;
  logic [   HIST_BIN_W-1:0]                 last_count_r;

  // Read port
  logic [BINS_PER_BEAT-1:0][HIST_BIN_W-1:0] beat_count;

  // Fetch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      fetch_valid_r <= 1'b0;
      fetch_bin_r   <= '0;
      fetch_low_r   <= '0;
    end else begin
      fetch_valid_r <= i_valid;
      fetch_bin_r   <= i_bin;
      fetch_low_r   <= GROUP_BINS'(1'b1) << i_bin[NIBBLE_W-1:0];
    end
  end

  // First read stage, low nibble
  // The used flag goes into the pick, so a bin left over from an earlier job
  // never reaches the count.
  assign fetch_pick = {GROUPS{fetch_low_r}} & used_r;

  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      group_count[group] = '0;
      for (int unsigned low = 0; low < GROUP_BINS; low++) begin
        group_count[group] = group_count[group] |
            (bin_r[group*GROUP_BINS+low] & {HIST_BIN_W{fetch_pick[group*GROUP_BINS+low]}});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      select_valid_r <= 1'b0;
      select_bin_r   <= '0;
      select_high_r  <= '0;
      select_low_r   <= '0;
    end else begin
      select_valid_r <= fetch_valid_r;
      select_bin_r   <= fetch_bin_r;
      select_high_r  <= GROUPS'(1'b1) << fetch_bin_r[HIST_INDEX_W-1:NIBBLE_W];
      select_low_r   <= fetch_low_r;
    end
  end

  always_ff @(posedge i_clk) begin
    group_count_r <= group_count;
  end

  // Second read stage, high nibble, and increment
  always_comb begin
    read_count = '0;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      read_count = read_count | (group_count_r[group] & {HIST_BIN_W{select_high_r[group]}});
    end
  end

  assign forward = last_valid_r && (last_bin_r == select_bin_r);
  assign write_count = (forward ? last_count_r : read_count) + HIST_BIN_W'(1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_zero) begin
      last_valid_r <= 1'b0;
      last_bin_r   <= '0;
      last_count_r <= '0;
    end else begin
      last_valid_r <= select_valid_r;
      last_bin_r   <= select_bin_r;
      last_count_r <= write_count;
    end
  end

  // Write back
  for (genvar bin = 0; bin < HIST_BINS; bin++) begin : g_bin
    assign write_enable[bin] = select_valid_r && select_high_r[bin/GROUP_BINS] &&
        select_low_r[bin%GROUP_BINS];

    always_ff @(posedge i_clk) begin
      if (write_enable[bin]) begin
        bin_r[bin] <= write_count;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_zero) begin
      used_r <= '0;
    end else begin
      used_r <= used_r | write_enable;
    end
  end

  // Read port for the W beats
  always_comb begin
    for (int unsigned slot = 0; slot < BINS_PER_BEAT; slot++) begin
      beat_count[slot] = used_r[{i_read_beat, BEAT_BIN_W'(slot)}] ?
          bin_r[{i_read_beat, BEAT_BIN_W'(slot)}] : '0;
    end
  end

  assign o_busy = fetch_valid_r || select_valid_r;
  assign o_read_data = AXI_DATA_W'(beat_count);

  // Assertions
`ifndef SYNTHESIS
  a_no_count_during_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_zero |-> !o_busy && !i_valid);

  a_fetch_one_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_valid_r |-> $onehot(fetch_low_r));

  a_select_one_bin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) select_valid_r |-> $onehot(
      select_high_r
  ) && $onehot(
      select_low_r
  ) && $onehot(
      write_enable
  ));

  a_no_write_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !select_valid_r |-> write_enable == '0);

  // Reference counts kept at the input, so the two read stages and the
  // forwarding are checked on every write. A clear can drop pixels in flight,
  // so the reference holds again only from the next zeroing.
  logic [HIST_BINS-1:0][HIST_BIN_W-1:0] shadow_r;
  logic shadow_ok_r;
  logic [HIST_BIN_W-1:0] fetch_expect_r;
  logic [HIST_BIN_W-1:0] select_expect_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r    <= '0;
      shadow_ok_r <= 1'b1;
    end else if (i_zero) begin
      shadow_r    <= '0;
      shadow_ok_r <= 1'b1;
    end else begin
      if (i_valid) begin
        shadow_r[i_bin] <= shadow_r[i_bin] + HIST_BIN_W'(1'b1);
      end
      if (i_clear) begin
        shadow_ok_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    fetch_expect_r  <= shadow_r[i_bin] + HIST_BIN_W'(1'b1);
    select_expect_r <= fetch_expect_r;
  end

  a_write_matches_reference :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   select_valid_r && shadow_ok_r |-> write_count == select_expect_r);

  a_read_matches_reference :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !o_busy && shadow_ok_r |->
                   beat_count == shadow_r[{i_read_beat, BEAT_BIN_W'(0)}+:BINS_PER_BEAT]);
`endif

endmodule
