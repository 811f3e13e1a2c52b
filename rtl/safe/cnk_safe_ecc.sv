// Saturating corrected and uncorrectable ECC event counters, one pair per source
module cnk_safe_ecc
  import cnk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  cnk_ecc_evt_t [ECC_SOURCES-1:0]                  i_ecc,
    input  logic                                            i_clear,
    output logic         [ECC_SOURCES-1:0][ECC_COUNT_W-1:0] o_corr_count,
    output logic         [ECC_SOURCES-1:0][ECC_COUNT_W-1:0] o_uncorr_count,
    output logic                                            o_uncorr_any,
    output logic                                            o_event
);

  localparam logic [ECC_COUNT_W-1:0] COUNT_MAX = '1;

  logic [ECC_SOURCES-1:0][ECC_COUNT_W-1:0] corr_r;
  logic [ECC_SOURCES-1:0][ECC_COUNT_W-1:0] uncorr_r;
  logic [ECC_SOURCES-1:0][ECC_COUNT_W-1:0] corr_nxt;
  logic [ECC_SOURCES-1:0][ECC_COUNT_W-1:0] uncorr_nxt;
  logic [ECC_SOURCES-1:0]                  uncorr_seen;
  logic [ECC_SOURCES-1:0]                  event_seen;
  logic                                    event_r;

  function automatic logic [ECC_COUNT_W-1:0] bump(logic [ECC_COUNT_W-1:0] count,
                                                  logic [ECC_EVT_W-1:0] events, logic clear);
    logic [ECC_COUNT_W:0] sum;
    sum = {1'b0, count} + (ECC_COUNT_W + 1)'(events);
    if (clear) begin
      return ECC_COUNT_W'(events);
    end
    return sum[ECC_COUNT_W] ? COUNT_MAX : sum[ECC_COUNT_W-1:0];
  endfunction

  // Next counts, a clear keeps only this cycle's events
  always_comb begin
    for (int s = 0; s < ECC_SOURCES; s++) begin
      corr_nxt[s] = bump(corr_r[s], i_ecc[s].corr, i_clear);
      uncorr_nxt[s] = bump(uncorr_r[s], i_ecc[s].uncorr, i_clear);
      uncorr_seen[s] = i_ecc[s].uncorr != '0;
      event_seen[s] = (i_ecc[s].corr != '0) || (i_ecc[s].uncorr != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_r   <= '0;
      uncorr_r <= '0;
      event_r  <= 1'b0;
    end else begin
      corr_r   <= corr_nxt;
      uncorr_r <= uncorr_nxt;
      event_r  <= |event_seen;
    end
  end

  assign o_corr_count = corr_r;
  assign o_uncorr_count = uncorr_r;
  assign o_uncorr_any = |uncorr_seen;

  // Flagged with the counter update, also when a counter is saturated
  assign o_event = event_r;

  // Assertions
`ifndef SYNTHESIS
  for (genvar s = 0; s < ECC_SOURCES; s++) begin : g_check
    a_corr_never_falls_without_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_clear |=> corr_r[s] >= $past(
        corr_r[s]
    ));

    a_uncorr_never_falls_without_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_clear |=> uncorr_r[s] >= $past(
        uncorr_r[s]
    ));
  end

  // Shadow counts kept from the event inputs alone. They never saturate, so
  // the saturation and the clear rule are checked against plain totals.
  longint unsigned corr_shadow  [ECC_SOURCES];
  longint unsigned uncorr_shadow[ECC_SOURCES];
  longint unsigned events_now;
  longint unsigned event_total;

  function automatic logic [ECC_COUNT_W-1:0] saturated(longint unsigned count);
    return (count > 64'(COUNT_MAX)) ? COUNT_MAX : ECC_COUNT_W'(count);
  endfunction

  always_comb begin
    events_now = 0;
    for (int s = 0; s < ECC_SOURCES; s++) begin
      events_now += 64'(i_ecc[s].corr) + 64'(i_ecc[s].uncorr);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < ECC_SOURCES; s++) begin
        corr_shadow[s]   <= 0;
        uncorr_shadow[s] <= 0;
      end
      event_total <= 0;
    end else begin
      for (int s = 0; s < ECC_SOURCES; s++) begin
        corr_shadow[s]   <= (i_clear ? 64'd0 : corr_shadow[s]) + 64'(i_ecc[s].corr);
        uncorr_shadow[s] <= (i_clear ? 64'd0 : uncorr_shadow[s]) + 64'(i_ecc[s].uncorr);
      end
      event_total <= event_total + events_now;
    end
  end

  for (genvar s = 0; s < ECC_SOURCES; s++) begin : g_shadow
    a_corr_matches_shadow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_corr_count[s] == saturated(
        corr_shadow[s]
    ));

    a_uncorr_matches_shadow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_uncorr_count[s] == saturated(
        uncorr_shadow[s]
    ));
  end

  // One flag for every cycle that brought events, saturated counters included
  a_event_matches_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_event == (event_total != $past(
      event_total
  )));
`endif

endmodule
