// Job and slot generator of the path-cost bound harnesses. Group g of a slot's
// pixel issues on phase g, as cnk_dsi issues them, and every group is carried
// down a track of TRACK_STAGES stages beside the path pipeline. The job
// contract is assumed here and the shape of the track asserted, so both
// harnesses see the same slot order.
module cnk_sgm_slots_formal
  import cnk_pkg::*;
  import cnk_sgm_pkg::*;
  import cnk_sgm_formal_pkg::*;
#(
    parameter int unsigned TRACK_STAGES = 1,
    // Assert the spacing of a lane's slots and an empty track between jobs
    parameter bit SHAPE_HELPERS = 1'b1
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_start,
    input  logic                    i_clear,
    input  logic   [   GROUP_W-1:0] i_groups,
    input  logic                    i_issue,
    input  logic                    i_lane,
    input  logic                    i_first,
    output logic                    o_first_cycle,
    output logic                    o_issue,
    output logic   [   GROUP_W-1:0] o_groups,
    output track_t                  o_beat,
    output track_t [TRACK_STAGES:1] o_track,
    output logic   [     LANES-1:0] o_lane_busy
);

  localparam logic [GROUP_W-1:0] LAST_PHASE = GROUP_W'(MAX_GROUPS - 1);
  localparam int unsigned SPACING = 2 * MAX_GROUPS;

  // Reset in the first cycle, free afterwards
  logic first_cycle = 1'b1;
  always_ff @(posedge i_clk) first_cycle <= 1'b0;

  // Job and slots
  logic running_r;
  logic [GROUP_W-1:0] groups_r;
  logic [GROUP_W-1:0] phase_r;
  logic slot_valid_r;
  logic slot_lane_r;
  logic slot_first_r;
  logic issue;
  track_t beat;
  track_t [TRACK_STAGES:1] track_r;

  assign issue = running_r && (phase_r == '0) && i_issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      running_r    <= 1'b0;
      phase_r      <= '0;
      slot_valid_r <= 1'b0;
    end else if (i_start) begin
      running_r    <= 1'b1;
      groups_r     <= i_groups;
      phase_r      <= '0;
      slot_valid_r <= 1'b0;
    end else begin
      phase_r <= (phase_r == LAST_PHASE) ? '0 : phase_r + 1'b1;
      if (phase_r == '0) begin
        slot_valid_r <= issue;
        slot_lane_r  <= i_lane;
        slot_first_r <= i_first;
      end
    end
  end

  always_comb begin
    beat.valid = ((phase_r == '0) ? issue : slot_valid_r) && (phase_r < groups_r);
    beat.lane  = (phase_r == '0) ? i_lane : slot_lane_r;
    beat.group = phase_r;
    beat.last  = (phase_r == groups_r - 1'b1);
    beat.first = (phase_r == '0) ? i_first : slot_first_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      track_r <= '0;
    end else begin
      track_r[1] <= beat;
      for (int unsigned stage = 2; stage <= TRACK_STAGES; stage++) begin
        track_r[stage] <= track_r[stage-1];
      end
    end
  end

  assign o_first_cycle = first_cycle;
  assign o_issue       = issue;
  assign o_groups      = groups_r;
  assign o_beat        = beat;
  assign o_track       = track_r;

  // Job contract
  always_comb begin
    if (first_cycle) begin
      assume (!i_rst_n);
    end

    // cnk_safe starts a job only from idle, after reset or after the clear
    // that ended the previous job, and the descriptor check passed GROUPS
    assume (!i_start || (!running_r && !i_clear));
    assume (!i_start || (i_groups != '0 && 32'(i_groups) <= MAX_GROUPS));

    // A lane never takes two slots in a row, which gives its next pixel six
    // cycles, as the even and odd slots of cnk_dsi do. Group 0 of the slot
    // before is three stages down the track at a slot start.
    assume (!issue || !(track_r[MAX_GROUPS].valid && track_r[MAX_GROUPS].group == '0
                        && track_r[MAX_GROUPS].lane == i_lane));
  end

  // Track shape
  logic track_ordered;
  logic track_spaced;

  always_comb begin
    track_t [TRACK_STAGES:0] chain;
    chain = {track_r, beat};
    o_lane_busy = '0;
    track_ordered = (phase_r <= LAST_PHASE)
        && (!running_r || (groups_r != '0 && 32'(groups_r) <= MAX_GROUPS));
    track_spaced = 1'b1;
    for (int unsigned stage = 0; stage <= TRACK_STAGES; stage++) begin
      if (chain[stage].valid) begin
        if (stage != 0) begin
          o_lane_busy[chain[stage].lane] = 1'b1;
        end
        if (!running_r || chain[stage].group >= groups_r
            || chain[stage].last != (chain[stage].group == groups_r - 1'b1)
            || 32'(chain[stage].group) != (32'(phase_r) + MAX_GROUPS * TRACK_STAGES - stage) % MAX_GROUPS) begin
          track_ordered = 1'b0;
        end
        if (stage < TRACK_STAGES && chain[stage].group != '0) begin
          if (!chain[stage+1].valid || chain[stage+1].group != chain[stage].group - 1'b1
              || chain[stage+1].lane != chain[stage].lane
              || chain[stage+1].first != chain[stage].first) begin
            track_ordered = 1'b0;
          end
        end
        if (stage > 0 && !chain[stage].last) begin
          if (!chain[stage-1].valid || chain[stage-1].group != chain[stage].group + 1'b1
              || chain[stage-1].lane != chain[stage].lane
              || chain[stage-1].first != chain[stage].first) begin
            track_ordered = 1'b0;
          end
        end
        for (int unsigned older = stage + 1; older <= TRACK_STAGES; older++) begin
          if (chain[older].valid && chain[older].lane == chain[stage].lane
              && (older + 32'(chain[older].group)) != (stage + 32'(chain[stage].group))
              && (older + 32'(chain[older].group)) < (stage + 32'(chain[stage].group)) + SPACING) begin
            track_spaced = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    if (i_rst_n && !first_cycle) begin
      h_track_ordered : assert (track_ordered);
      if (SHAPE_HELPERS) begin
        h_track_spaced : assert (track_spaced);
        h_idle_empty : assert (running_r || (!slot_valid_r && o_lane_busy == '0));
      end
    end
  end

endmodule
