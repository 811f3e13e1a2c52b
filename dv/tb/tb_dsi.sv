// Unit bench for cnk_cost feeding cnk_dsi, selected with +bench=dsi
module tb_dsi;
  import cnk_pkg::*;

  localparam int unsigned MAX_PIXELS = MAX_WIDTH * 64;
  localparam int unsigned MAX_ELEMENTS = 1_600_000;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned DRAIN_CYCLES = 64;
  localparam int unsigned SLOT_CYCLES = 3;

  // Fine pass of a 384-level job, independent of the RTL package where the
  // specification gives the figure
  localparam int unsigned FINE_LEVELS = 384;
  localparam int unsigned FINE_GROUPS = 3;
  localparam int unsigned GUIDE_BUFFER_BEATS = 32;
  localparam int unsigned GUIDE_PIXEL_COLS = 2;
  localparam int unsigned GUIDE_BEAT_PIXELS = 8;
  localparam int unsigned GUIDE_BEAT_COLS = GUIDE_PIXEL_COLS * GUIDE_BEAT_PIXELS;
  localparam int unsigned GUIDE_BURST_BEATS = 16;

  // Bit flipped by +flip: left row 5 (slot 5), word 1, bit 13 of the code word
  localparam int unsigned FLIP_ROW = 5;
  localparam int unsigned FLIP_WORD = 1;
  localparam int unsigned FLIP_BIT = 13;

  logic clk;
  logic rst_n;
  logic selected;
  string bench_name;
  string vectors;
  string test_name;
  int unsigned seed;

  // Bench knobs
  int unsigned gap_pct;
  int unsigned pair_pct;
  int unsigned wb_delay_min;
  int unsigned wb_delay_max;
  int unsigned credit_delay_min;
  int unsigned credit_delay_max;
  int unsigned jobs;
  bit flip_enabled;
  int unsigned abort_at;
  int unsigned reset_at;
  int unsigned rec_delay_min;
  int unsigned rec_delay_max;
  int unsigned rec_queue;
  int unsigned rec_pct;
  int unsigned noise_pct;
  string second;
  int unsigned guide_delay_min;
  int unsigned guide_delay_max;
  int unsigned guide_gap_pct;
  int unsigned guide_in_flight;
  int guide_rng;

  // Job
  cnk_desc_t desc;
  logic start;
  logic clear;
  logic rev;
  bit rev_pass;
  bit eight;
  bit fine;
  int unsigned width;
  int unsigned height;
  int unsigned groups;
  int unsigned levels;
  int unsigned vector_levels;
  int unsigned pixels;
  logic feeding;

  // Vectors from the reference model
  logic [PIX_W:0] left_mem[MAX_PIXELS];
  logic [PIX_W:0] right_mem[MAX_PIXELS];
  logic [15:0] p2_mem[MAX_PIXELS];
  logic [PIX_W:0] expect_mem[MAX_ELEMENTS];
  logic [15:0] guide_mem[MAX_PIXELS/4];
  logic [3:0] starts_mem[MAX_PIXELS];

  // DUT connections
  logic left_valid;
  logic left_ready;
  cnk_rpix_t left_pix;
  logic right_valid;
  logic right_ready;
  cnk_rpix_t right_pix;
  logic [LANES-1:0] feat_valid;
  logic [LANES-1:0] feat_ready;
  cnk_feat_t [LANES-1:0] feat;
  cnk_wb_t [LANES-1:0] wb;
  logic [LANES-1:0] post_credit;
  logic [LANES-1:0] rev_credit;
  cnk_dsi_out_t dsi;
  cnk_ecc_evt_t ecc;
  cnk_beat_t [LANES-1:0] guide_beat;
  logic [LANES-1:0][REC_BURST_CNT_W-1:0] guide_allowed;

  // Scoreboard state
  longint cycle;
  longint start_cycle;
  bit failed;
  int unsigned left_pos;
  int unsigned right_pos;
  int unsigned next_issue_col[LANES];
  int unsigned next_issue_row[LANES];
  int unsigned next_out_col[LANES];
  int unsigned next_out_row[LANES];
  int unsigned out_group[LANES];
  int unsigned pixels_done;
  int unsigned issued;
  longint issue_cycle[MAX_PIXELS];
  longint latency;
  longint first_b_issue;
  longint last_issue;
  longint lane_last_issue[LANES];
  int unsigned issued_after_fill;
  int unsigned credit_stalls;
  int unsigned record_stalls;
  int unsigned outstanding[LANES];
  int unsigned max_outstanding[LANES];
  longint wb_due[LANES][$];
  cnk_wb_t wb_next[LANES][$];
  longint credit_due[LANES][$];
  int unsigned rec_outstanding[LANES];
  int unsigned max_rec_outstanding[LANES];
  longint rec_due[LANES][$];
  int unsigned rec_held[LANES];
  int unsigned rec_supplied[LANES];
  int unsigned lane_pixels[LANES];
  int unsigned priming_seen[LANES];
  int unsigned priming_total;
  bit flipped;
  bit flip_overwritten;
  int unsigned flip_reads;
  int unsigned corr_events;
  int unsigned uncorr_events;

  // Guide reads of the fine pass, as cnk_rdma makes them: bursts granted,
  // bursts in flight with their arrival cycle, beats delivered and freed
  int unsigned row_beats;
  int unsigned row_bursts;
  int unsigned guide_rows;
  int unsigned lane_bursts;
  int unsigned granted_bursts[LANES];
  int unsigned granted_beats[LANES];
  int unsigned read_bursts[LANES];
  longint burst_due[LANES][$];
  int unsigned burst_first[LANES][$];
  int unsigned burst_beats[LANES][$];
  int unsigned beats_sent[LANES];
  int unsigned beats_delivered[LANES];
  int unsigned beats_freed[LANES];
  int unsigned most_reserved[LANES];
  int unsigned guide_stalls;

  cnk_cost u_cost (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_desc       (desc),
      .i_start      (start),
      .i_clear      (clear),
      .i_rev        (rev),
      .i_left_valid (left_valid),
      .o_left_ready (left_ready),
      .i_left_pix   (left_pix),
      .i_right_valid(right_valid),
      .o_right_ready(right_ready),
      .i_right_pix  (right_pix),
      .o_feat_valid (feat_valid),
      .i_feat_ready (feat_ready),
      .o_feat       (feat),
      .o_ecc        (ecc)
  );

  cnk_dsi u_dsi (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_desc         (desc),
      .i_start        (start),
      .i_clear        (clear),
      .i_rev          (rev),
      .i_feat_valid   (feat_valid),
      .o_feat_ready   (feat_ready),
      .i_feat         (feat),
      .i_wb           (wb),
      .i_post_credit  (post_credit),
      .i_rev_credit   (rev_credit),
      .i_guide_beat   (guide_beat),
      .o_guide_allowed(guide_allowed),
      .o_dsi          (dsi)
  );

  function automatic int unsigned random_range(int unsigned low, int unsigned high);
    if (high <= low) begin
      return low;
    end
    return low + ($urandom % (high - low + 1));
  endfunction

  // Guide timing draws from a generator of its own, so that the other streams
  // of the older tests keep their random sequences
  function automatic int unsigned guide_range(int unsigned low, int unsigned high);
    int unsigned value;
    if (high <= low) begin
      return low;
    end
    value = $random(guide_rng);
    return low + (value % (high - low + 1));
  endfunction

  // Absolute group that phase p carries: the one group of the window s to
  // s + 2 that issues at phase G mod 3
  function automatic int unsigned absolute_group(input int unsigned start,
                                                 input int unsigned phase);
    for (int unsigned group = start; group < start + FINE_GROUPS; group++) begin
      if (group % FINE_GROUPS == phase) begin
        return group;
      end
    end
    return 0;
  endfunction

  // Beats of burst n of a guide row, 16 but the remainder of the row
  function automatic int unsigned guide_burst_beats(input int unsigned burst);
    return (burst + 1 < row_bursts || row_beats % GUIDE_BURST_BEATS == 0) ? GUIDE_BURST_BEATS
        : row_beats % GUIDE_BURST_BEATS;
  endfunction

  task automatic fail(input string signal, input longint expected, input longint got);
    if (!failed) begin
      $display("TEST FAILED config=%s seed=%0d cycle=%0d signal=%s expected=%0d got=%0d",
               test_name, seed, cycle, signal, expected, got);
    end
    failed = 1'b1;
  endtask

  // Rectified pixel sources, raster order, pairs only from even columns
  function automatic cnk_rpix_t pixels_at(input int unsigned pos, input bit two, input bit right);
    cnk_rpix_t beat;
    logic [PIX_W:0] first;
    logic [PIX_W:0] second;
    first = right ? right_mem[pos] : left_mem[pos];
    second = two ? (right ? right_mem[pos+1] : left_mem[pos+1]) : '0;
    beat.two = two;
    beat.flag0 = first[PIX_W];
    beat.pix0 = first[PIX_W-1:0];
    beat.flag1 = second[PIX_W];
    beat.pix1 = second[PIX_W-1:0];
    return beat;
  endfunction

  always @(posedge clk) begin
    bit two;
    if (!feeding) begin
      left_valid <= 1'b0;
      left_pos = 0;
    end else begin
      if (left_valid && left_ready) begin
        left_pos = left_pos + (left_pix.two ? 2 : 1);
      end
      if (!left_valid || left_ready) begin
        if (left_pos < pixels && random_range(0, 99) >= gap_pct) begin
          two = (left_pos % 2 == 0) && (random_range(0, 99) < pair_pct);
          left_pix   <= pixels_at(left_pos, two, 1'b0);
          left_valid <= 1'b1;
        end else begin
          left_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    bit two;
    if (!feeding) begin
      right_valid <= 1'b0;
      right_pos = 0;
    end else begin
      if (right_valid && right_ready) begin
        right_pos = right_pos + (right_pix.two ? 2 : 1);
      end
      if (!right_valid || right_ready) begin
        if (right_pos < pixels && random_range(0, 99) >= gap_pct) begin
          two = (right_pos % 2 == 0) && (random_range(0, 99) < pair_pct);
          right_pix   <= pixels_at(right_pos, two, 1'b1);
          right_valid <= 1'b1;
        end else begin
          right_valid <= 1'b0;
        end
      end
    end
  end

  // Guide grants between jobs. A clear or a reset leaves the unit idle, with
  // no pass and so no guide grant, until the next start.
  bit between_jobs;

  always @(posedge clk) begin
    if (start) begin
      between_jobs <= 1'b0;
    end else if (!rst_n || clear) begin
      between_jobs <= 1'b1;
    end
    if (selected && rst_n && between_jobs) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (guide_allowed[lane] != '0) begin
          fail($sformatf("o_guide_allowed of lane %0d between a clear and the next start", lane),
               0, guide_allowed[lane]);
        end
      end
    end
  end

  // Issue monitor: order, slot rule, row-above rule and credits. A credit
  // pulse counts for issues from the cycle after the pulse on. Post credits
  // count in four-path jobs and in the forward pass of an eight-path job.
  // Record credits are slots of the record queue, returned after the issue, in
  // the reverse pass, and records moved into the queue, supplied ahead of the
  // issue, in the forward pass of an eight-path job. The input that a pass
  // ignores gets random pulses.
  always @(posedge clk) begin
    if (!feeding) begin
      post_credit <= '0;
      rev_credit  <= '0;
    end else begin
      cycle <= cycle + 1;
      for (int lane = 0; lane < LANES; lane++) begin
        int unsigned pick;

        // Guide grants: a running count that never falls, within the frame,
        // and never more beats than the buffer holds beside those not freed
        if (!fine && guide_allowed[lane] != '0) begin
          fail($sformatf("o_guide_allowed of lane %0d outside the fine pass", lane), 0,
               guide_allowed[lane]);
        end else if (fine) begin
          if (guide_allowed[lane] < granted_bursts[lane] || guide_allowed[lane] > lane_bursts) begin
            fail($sformatf("o_guide_allowed of lane %0d, granted before", lane),
                 granted_bursts[lane], guide_allowed[lane]);
          end
          while (granted_bursts[lane] < guide_allowed[lane]) begin
            granted_beats[lane] += guide_burst_beats(granted_bursts[lane] % row_bursts);
            granted_bursts[lane]++;
          end
          if (granted_beats[lane] - beats_freed[lane] > GUIDE_BUFFER_BEATS) begin
            fail($sformatf("guide beats of lane %0d granted and not freed", lane),
                 GUIDE_BUFFER_BEATS, granted_beats[lane] - beats_freed[lane]);
          end
          if (granted_beats[lane] - beats_freed[lane] > most_reserved[lane]) begin
            most_reserved[lane] = granted_beats[lane] - beats_freed[lane];
          end
        end

        if (feat_valid[lane] && feat_ready[lane] && feat[lane].priming) begin
          if (!rev_pass) begin
            fail($sformatf("priming entry of lane %0d in a forward pass", lane), 0, 1);
          end
          priming_seen[lane]++;
          priming_total++;
        end else if (feat_valid[lane] && feat_ready[lane]) begin
          int unsigned row;
          int unsigned col;
          longint slot_cycle;
          row = feat[lane].row;
          col = feat[lane].col;
          if (row != next_issue_row[lane] || col != next_issue_col[lane]) begin
            fail($sformatf("issue lane %0d position", lane),
                 next_issue_row[lane] * width + next_issue_col[lane], row * width + col);
          end
          slot_cycle = cycle - start_cycle;
          if (slot_cycle % (2 * SLOT_CYCLES) != SLOT_CYCLES * lane) begin
            fail($sformatf("issue lane %0d slot offset", lane), SLOT_CYCLES * lane,
                 slot_cycle % (2 * SLOT_CYCLES));
          end
          if (row != 0) begin
            cnk_wb_t other;
            int unsigned needed;
            other  = wb[1-lane];
            needed = (col + 2 < width) ? col + 2 : width;
            if (!other.valid || other.row < row - 1
                || (other.row == row - 1 && other.cols < needed)) begin
              fail($sformatf("row-above rule at row %0d col %0d, other lane cols", row, col),
                   needed, other.valid ? other.cols : -1);
            end
          end
          if (rev_pass && col == 0 && priming_seen[lane] != levels + SAD_SIZE - 2) begin
            fail($sformatf("priming entries before row %0d", row), levels + SAD_SIZE - 2,
                 priming_seen[lane]);
          end
          priming_seen[lane] = 0;
          if (!rev_pass) begin
            if (outstanding[lane] >= POST_CREDITS) begin
              fail($sformatf("issue lane %0d without a credit", lane), POST_CREDITS - 1,
                   outstanding[lane]);
            end
            outstanding[lane]++;
            if (outstanding[lane] > max_outstanding[lane]) begin
              max_outstanding[lane] = outstanding[lane];
            end
            credit_due[lane].push_back(cycle + random_range(credit_delay_min, credit_delay_max));
          end
          if (rev_pass) begin
            if (rec_outstanding[lane] >= REV_CREDITS) begin
              fail($sformatf("issue lane %0d without a record slot", lane), REV_CREDITS - 1,
                   rec_outstanding[lane]);
            end
            rec_outstanding[lane]++;
            if (rec_outstanding[lane] > max_rec_outstanding[lane]) begin
              max_rec_outstanding[lane] = rec_outstanding[lane];
            end
            rec_due[lane].push_back(cycle + random_range(rec_delay_min, rec_delay_max));
          end else if (eight) begin
            if (rec_held[lane] == 0) begin
              fail($sformatf("issue lane %0d without its record", lane), 1, 0);
            end else begin
              rec_held[lane]--;
            end
          end
          if (fine) begin
            int unsigned beat;
            beat = (row / 2) * row_beats + col / GUIDE_BEAT_COLS;
            if (beat >= beats_delivered[lane]) begin
              fail($sformatf("issue lane %0d row %0d col %0d before its guide beat", lane, row, col
                   ), beat, beats_delivered[lane]);
            end
            if (col % GUIDE_BEAT_COLS == GUIDE_BEAT_COLS - 1) begin
              beats_freed[lane]++;
            end
          end
          issue_cycle[row*width+col] = cycle;
          issued++;
          last_issue = cycle;
          lane_last_issue[lane] = cycle;
          if (lane == LANE_B && first_b_issue < 0) begin
            first_b_issue = cycle;
          end
          if (first_b_issue >= 0) begin
            issued_after_fill++;
          end
          next_issue_col[lane] = col + 1;
          if (col + 1 == width) begin
            next_issue_col[lane] = 0;
            next_issue_row[lane] = row + LANES;
          end
        end else if (feat_valid[lane] && (rev_pass ? rec_outstanding[lane] >= REV_CREDITS
                                          : outstanding[lane] >= POST_CREDITS)) begin
          credit_stalls++;
        end else if (feat_valid[lane] && !rev_pass && eight && rec_held[lane] == 0) begin
          record_stalls++;
        end else if (feat_valid[lane] && fine && (feat[lane].row / 2) * row_beats
                     + feat[lane].col / GUIDE_BEAT_COLS >= beats_delivered[lane]) begin
          guide_stalls++;
        end

        // Guide beats count from the cycle after their delivery
        if (fine && guide_beat[lane].valid) begin
          beats_delivered[lane]++;
        end

        // Post credit returns, one pulse per lane and cycle at most
        if (rev_pass) begin
          post_credit[lane] <= random_range(0, 99) < noise_pct;
        end else begin
          if (post_credit[lane]) begin
            outstanding[lane]--;
          end
          pick = 0;
          for (int index = 0; index < credit_due[lane].size(); index++) begin
            if (credit_due[lane][index] <= cycle) begin
              pick = index + 1;
              break;
            end
          end
          post_credit[lane] <= pick != 0;
          if (pick != 0) begin
            credit_due[lane].delete(pick - 1);
          end
        end

        // Record credits
        if (rev_pass) begin
          if (rev_credit[lane]) begin
            rec_outstanding[lane]--;
          end
          pick = 0;
          for (int index = 0; index < rec_due[lane].size(); index++) begin
            if (rec_due[lane][index] <= cycle) begin
              pick = index + 1;
              break;
            end
          end
          rev_credit[lane] <= pick != 0;
          if (pick != 0) begin
            rec_due[lane].delete(pick - 1);
          end
        end else if (eight) begin
          if (rev_credit[lane]) begin
            rec_held[lane]++;
          end
          if (rec_supplied[lane] < lane_pixels[lane]
              && rec_held[lane] + 32'(rev_credit[lane]) < rec_queue
              && random_range(
                  0, 99
              ) < rec_pct) begin
            rev_credit[lane] <= 1'b1;
            rec_supplied[lane]++;
          end else begin
            rev_credit[lane] <= 1'b0;
          end
        end else begin
          rev_credit[lane] <= random_range(0, 99) < noise_pct;
        end
      end
    end
  end

  // Guide reads. A granted burst arrives after a random latency, in order,
  // and its beats follow with random gaps, never held back by the DUT.
  // Outside the fine pass the same port carries random beats that the DUT
  // must ignore, as records of an eight-path job.
  always @(posedge clk) begin
    if (!feeding) begin
      guide_beat <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        cnk_beat_t beat;
        beat = '0;
        if (fine) begin
          while (read_bursts[lane] < granted_bursts[lane]
                 && burst_due[lane].size() < guide_in_flight) begin
            int unsigned burst;
            longint due;
            burst = read_bursts[lane] % row_bursts;
            due   = cycle + guide_range(guide_delay_min, guide_delay_max);
            if (burst_due[lane].size() != 0 && burst_due[lane][$] > due) begin
              due = burst_due[lane][$];
            end
            burst_due[lane].push_back(due);
            burst_first[lane].push_back(
                read_bursts[lane] / row_bursts * row_beats + burst * GUIDE_BURST_BEATS);
            burst_beats[lane].push_back(guide_burst_beats(burst));
            read_bursts[lane]++;
          end
          if (burst_due[lane].size() != 0 && burst_due[lane][0] <= cycle && guide_range(
                  0, 99
              ) >= guide_gap_pct) begin
            int unsigned row;
            int unsigned word;
            if (beats_sent[lane] != burst_first[lane][0]) begin
              fail($sformatf("guide bench of lane %0d, next beat", lane), burst_first[lane][0],
                   beats_sent[lane]);
            end
            row = beats_sent[lane] / row_beats;
            word = beats_sent[lane] % row_beats;
            beat.valid = 1'b1;
            beat.row = ROW_W'(row);
            beat.word = WORD_W'(word);
            for (int unsigned pixel = 0; pixel < GUIDE_BEAT_PIXELS; pixel++) begin
              beat.data[16*pixel+:16] = guide_mem[row*(width/2)+GUIDE_BEAT_PIXELS*word+pixel];
            end
            beats_sent[lane]++;
            burst_first[lane][0]++;
            burst_beats[lane][0]--;
            if (burst_beats[lane][0] == 0) begin
              void'(burst_due[lane].pop_front());
              void'(burst_first[lane].pop_front());
              void'(burst_beats[lane].pop_front());
            end
          end
        end else if (guide_range(0, 99) < noise_pct) begin
          beat.valid = 1'b1;
          beat.row   = ROW_W'(guide_range(0, 2047));
          beat.word  = WORD_W'(guide_range(0, 127));
          for (int unsigned part = 0; part < 4; part++) begin
            beat.data[32*part+:32] = $random(guide_rng);
          end
        end
        guide_beat[lane] <= beat;
      end
    end
  end

  // Written-back progress seen by the other lane, from the groups that came out
  always @(posedge clk) begin
    if (!feeding) begin
      wb <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        while (wb_due[lane].size() != 0 && wb_due[lane][0] <= cycle) begin
          void'(wb_due[lane].pop_front());
          wb[lane] <= wb_next[lane].pop_front();
        end
      end
    end
  end

  // Output checks
  always @(posedge clk) begin
    if (feeding && dsi.valid) begin
      int unsigned lane;
      int unsigned row;
      int unsigned col;
      int unsigned group;
      int unsigned pixel;
      int unsigned start;
      int unsigned agroup;
      lane = dsi.lane;
      row = dsi.row;
      col = dsi.col;
      group = dsi.group;
      pixel = row * width + col;
      start = fine ? starts_mem[pixel] : 0;
      agroup = fine ? absolute_group(start, group) : group;
      if (lane != row % 2) begin
        fail("o_dsi.lane", row % 2, lane);
      end else if (group >= groups) begin
        fail("o_dsi.group in range", groups - 1, group);
      end else if (group != out_group[lane]) begin
        fail($sformatf("o_dsi.group of lane %0d", lane), out_group[lane], group);
      end else if (row != next_out_row[lane] || col != next_out_col[lane]) begin
        fail($sformatf("o_dsi position of lane %0d", lane),
             next_out_row[lane] * width + next_out_col[lane], pixel);
      end else if (dsi.start != start) begin
        fail($sformatf("o_dsi.start at row %0d col %0d phase %0d", row, col, group), start,
             dsi.start);
      end else begin
        if (group == 0) begin
          if (latency < 0) begin
            latency = cycle - issue_cycle[pixel];
            if (latency % SLOT_CYCLES != 0) begin
              fail("issue to o_dsi latency, multiple of the slot", 0, latency);
            end
          end else if (cycle - issue_cycle[pixel] != latency) begin
            fail($sformatf("issue to o_dsi latency at row %0d col %0d", row, col), latency,
                 cycle - issue_cycle[pixel]);
          end
          if (dsi.p2_index != p2_mem[pixel]) begin
            fail($sformatf("o_dsi.p2_index at row %0d col %0d", row, col), p2_mem[pixel],
                 dsi.p2_index);
          end
        end
        for (int disp = 0; disp < GROUP_DISP; disp++) begin
          logic [PIX_W:0] expected;
          int unsigned level;
          level = agroup * GROUP_DISP + disp;
          expected = expect_mem[pixel*vector_levels+level];
          if (dsi.invalid[disp] != expected[PIX_W]) begin
            fail($sformatf("o_dsi.invalid at row %0d col %0d level %0d", row, col, level),
                 expected[PIX_W], dsi.invalid[disp]);
          end else if (!expected[PIX_W] && dsi.cost[disp] != expected[PIX_W-1:0]) begin
            fail($sformatf("o_dsi.cost at row %0d col %0d level %0d", row, col, level),
                 expected[PIX_W-1:0], dsi.cost[disp]);
          end
        end
        out_group[lane] = group + 1;
        if (group + 1 == groups) begin
          cnk_wb_t update;
          longint  due;
          out_group[lane] = 0;
          pixels_done++;
          next_out_col[lane] = col + 1;
          if (col + 1 == width) begin
            next_out_col[lane] = 0;
            next_out_row[lane] = row + LANES;
          end
          update.valid = 1'b1;
          update.row = ROW_W'(row);
          update.cols = (COL_W + 1)'(col + 1);
          due = cycle + random_range(wb_delay_min, wb_delay_max);
          if (wb_due[lane].size() != 0 && wb_due[lane][$] > due) begin
            due = wb_due[lane][$];
          end
          wb_due[lane].push_back(due);
          wb_next[lane].push_back(update);
        end
      end
    end else if (feeding) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (out_group[lane] != 0) begin
          fail($sformatf("o_dsi groups of lane %0d end early", lane), groups, out_group[lane]);
          out_group[lane] = 0;
        end
      end
    end
    if (feeding) begin
      corr_events += ecc.corr;
      uncorr_events += ecc.uncorr;
    end
  end

  // Single-bit error in a stored line-buffer word, flipped between clock edges
  // once the word is written
  always @(negedge clk) begin
    if (feeding && flip_enabled && !flipped && height > FLIP_ROW
        && (u_cost.u_left_buffer.written_row_r > FLIP_ROW
        || (u_cost.u_left_buffer.written_row_r == FLIP_ROW
        && u_cost.u_left_buffer.written_words_r > FLIP_WORD))) begin
      u_cost.u_left_buffer.g_slot[FLIP_ROW].u_ram.u_ram.flip_bit(FLIP_WORD, FLIP_BIT);
      flipped = 1'b1;
    end
  end

  // Reads of the flipped word until a later row overwrites it
  always @(posedge clk) begin
    if (feeding && flipped && !flip_overwritten
        && u_cost.u_left_buffer.g_slot[FLIP_ROW].u_ram.i_req
        && u_cost.u_left_buffer.g_slot[FLIP_ROW].u_ram.i_addr == FLIP_WORD) begin
      if (u_cost.u_left_buffer.g_slot[FLIP_ROW].u_ram.i_we) begin
        flip_overwritten = 1'b1;
      end else begin
        flip_reads++;
      end
    end
  end

  task automatic read_config(input string folder);
    int file;
    string name;
    int value;
    file = $fopen({folder, "/config.txt"}, "r");
    if (file == 0) begin
      $display("TEST FAILED config=%s cannot open %s/config.txt", test_name, folder);
      $finish;
    end
    desc = '0;
    rev_pass = 1'b0;
    eight = 1'b0;
    fine = 1'b0;
    while ($fscanf(
        file, "%s %d\n", name, value
    ) == 2) begin
      case (name)
        "width": desc.width = COL_W'(value);
        "height": desc.height = ROW_W'(value);
        "dmin": desc.dmin = DINT_W'(value);
        "groups": desc.groups = GROUP_W'(value);
        "weight_census": desc.weight_census = WEIGHT_W'(value);
        "weight_sad": desc.weight_sad = WEIGHT_W'(value);
        "cost_shift": desc.cost_shift = SHIFT_W'(value);
        "rev": rev_pass = value != 0;
        "eight": eight = value != 0;
        "fine": fine = value != 0;
        default: begin
          $display("TEST FAILED config=%s unknown config line '%s'", test_name, name);
          $finish;
        end
      endcase
    end
    $fclose(file);
    desc.eight_path = eight;
    desc.coarse_fine = fine;
    width = desc.width;
    height = desc.height;
    groups = desc.groups;
    levels = groups * GROUP_DISP;
    vector_levels = fine ? FINE_LEVELS : levels;
    pixels = width * height;
    row_beats = width / GUIDE_BEAT_COLS;
    row_bursts = (row_beats + GUIDE_BURST_BEATS - 1) / GUIDE_BURST_BEATS;
    guide_rows = height / 2;
    lane_bursts = guide_rows * row_bursts;
    if (fine && (groups != FINE_GROUPS || width % (2 * GUIDE_BEAT_COLS) != 0 || height % 2 != 0))
        begin
      $display("TEST FAILED config=%s fine pass outside 384-level limits (%0d x %0d, %0d groups)",
               test_name, width, height, groups);
      $finish;
    end
    if (pixels == 0 || pixels > MAX_PIXELS || pixels * vector_levels > MAX_ELEMENTS) begin
      $display("TEST FAILED config=%s vectors do not fit the bench (%0d x %0d x %0d)", test_name,
               width, height, levels);
      $finish;
    end
    $readmemh({folder, "/left.hex"}, left_mem, 0, pixels - 1);
    $readmemh({folder, "/right.hex"}, right_mem, 0, pixels - 1);
    $readmemh({folder, "/p2.hex"}, p2_mem, 0, pixels - 1);
    $readmemh({folder, "/expect.hex"}, expect_mem, 0, pixels * vector_levels - 1);
    if (fine) begin
      $readmemh({folder, "/guide.hex"}, guide_mem, 0, pixels / 4 - 1);
      $readmemh({folder, "/starts.hex"}, starts_mem, 0, pixels - 1);
    end
  endtask

  task automatic reset_scoreboard();
    cycle = 0;
    left_pos = 0;
    right_pos = 0;
    pixels_done = 0;
    issued = 0;
    latency = -1;
    first_b_issue = -1;
    last_issue = -1;
    lane_last_issue = '{default: -1};
    issued_after_fill = 0;
    credit_stalls = 0;
    record_stalls = 0;
    priming_total = 0;
    flipped = 1'b0;
    flip_overwritten = 1'b0;
    flip_reads = 0;
    corr_events = 0;
    uncorr_events = 0;
    guide_stalls = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      next_issue_row[lane] = lane;
      next_issue_col[lane] = 0;
      next_out_row[lane] = lane;
      next_out_col[lane] = 0;
      out_group[lane] = 0;
      outstanding[lane] = 0;
      max_outstanding[lane] = 0;
      wb_due[lane].delete();
      wb_next[lane].delete();
      credit_due[lane].delete();
      rec_outstanding[lane] = 0;
      max_rec_outstanding[lane] = 0;
      rec_due[lane].delete();
      rec_held[lane] = 0;
      rec_supplied[lane] = 0;
      lane_pixels[lane] = (height + 1 - lane) / LANES * width;
      priming_seen[lane] = 0;
      granted_bursts[lane] = 0;
      granted_beats[lane] = 0;
      read_bursts[lane] = 0;
      burst_due[lane].delete();
      burst_first[lane].delete();
      burst_beats[lane].delete();
      beats_sent[lane] = 0;
      beats_delivered[lane] = 0;
      beats_freed[lane] = 0;
      most_reserved[lane] = 0;
    end
  endtask

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    start = 1'b0;
    clear = 1'b0;
    feeding = 1'b0;
    failed = 1'b0;
    desc = '0;
    left_valid = 1'b0;
    right_valid = 1'b0;
    left_pix = '0;
    right_pix = '0;
    post_credit = '0;
    rev_credit = '0;
    guide_beat = '0;
    rev = 1'b0;
    wb = '0;
    selected = $value$plusargs("bench=%s", bench_name) && bench_name == "dsi";
    if (selected) begin
      fork
        forever #1 clk = ~clk;
      join_none
      if (!$value$plusargs("vectors=%s", vectors)) begin
        $display("TEST FAILED config=none no +vectors=<folder> given");
        $finish;
      end
      if (!$value$plusargs("test=%s", test_name)) test_name = vectors;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 20;
      if (!$value$plusargs("pair=%d", pair_pct)) pair_pct = 70;
      if (!$value$plusargs("wb_min=%d", wb_delay_min)) wb_delay_min = 0;
      if (!$value$plusargs("wb_max=%d", wb_delay_max)) wb_delay_max = 12;
      if (!$value$plusargs("credit_min=%d", credit_delay_min)) credit_delay_min = 10;
      if (!$value$plusargs("credit_max=%d", credit_delay_max)) credit_delay_max = 200;
      if (!$value$plusargs("jobs=%d", jobs)) jobs = 1;
      flip_enabled = $test$plusargs("flip");
      if (!$value$plusargs("abort_at=%d", abort_at)) abort_at = 0;
      if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
      if (!$value$plusargs("rec_min=%d", rec_delay_min)) rec_delay_min = 1;
      if (!$value$plusargs("rec_max=%d", rec_delay_max)) rec_delay_max = 160;
      if (!$value$plusargs("rec_queue=%d", rec_queue)) rec_queue = 4;
      if (!$value$plusargs("rec_pct=%d", rec_pct)) rec_pct = 30;
      if (!$value$plusargs("noise=%d", noise_pct)) noise_pct = 20;
      if (!$value$plusargs("second=%s", second)) second = "";
      if (!$value$plusargs("guide_min=%d", guide_delay_min)) guide_delay_min = 20;
      if (!$value$plusargs("guide_max=%d", guide_delay_max)) guide_delay_max = 400;
      if (!$value$plusargs("guide_gap=%d", guide_gap_pct)) guide_gap_pct = 25;
      if (!$value$plusargs("guide_in_flight=%d", guide_in_flight)) guide_in_flight = 8;
      guide_rng = int'(seed) ^ 32'h5a17_c0de;
      if ((abort_at != 0 || reset_at != 0 || second != "") && jobs < 2) jobs = 2;
      if (rec_queue == 0 || rec_queue > REV_CREDITS) begin
        $display("TEST FAILED config=%s +rec_queue=%0d outside 1 to %0d", test_name, rec_queue,
                 REV_CREDITS);
        $finish;
      end
      void'($urandom(seed));
      read_config(vectors);
      run_jobs();
    end
  end

  task automatic run_jobs();
    longint limit;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    for (int unsigned job = 0; job < jobs; job++) begin
      // A second folder holds the next pass of the same job
      if (job != 0 && second != "") begin
        read_config(second);
      end
      reset_scoreboard();
      repeat (2) @(posedge clk);
      start <= 1'b1;
      rev   <= rev_pass;
      @(posedge clk);
      start   <= 1'b0;
      feeding <= 1'b1;
      start_cycle = cycle;
      limit = 40000 + longint'(pixels) * (24 + 2 * gap_pct) + longint'(credit_delay_max) * 4
          + longint'(wb_delay_max) * height
          + (fine ? longint'(guide_delay_max) * (lane_bursts + 1) : 0);
      // First job cut short by a clear or a reset in mid-frame
      if (job == 0 && (abort_at != 0 || reset_at != 0)) begin
        while (pixels_done < pixels && !failed && cycle < longint'(abort_at + reset_at)) begin
          @(posedge clk);
        end
        if (failed) begin
          break;
        end
        if (pixels_done == pixels) begin
          fail("frame finished before the interruption, cycle", abort_at + reset_at, cycle);
          break;
        end
        $display("tb_dsi job 0: %s at cycle %0d with %0d of %0d pixels out",
                 (abort_at != 0) ? "clear" : "reset", cycle, pixels_done, pixels);
        feeding <= 1'b0;
        if (abort_at != 0) begin
          clear <= 1'b1;
          rev   <= 1'b0;
          @(posedge clk);
          clear <= 1'b0;
        end else begin
          rst_n <= 1'b0;
          rev   <= 1'b0;
          repeat (RESET_CYCLES) @(posedge clk);
          rst_n <= 1'b1;
        end
        continue;
      end

      while (pixels_done < pixels && !failed && cycle < limit) begin
        @(posedge clk);
      end
      if (!failed && pixels_done < pixels) begin
        fail($sformatf("watchdog after %0d cycles, pixels done", cycle), pixels, pixels_done);
      end
      repeat (DRAIN_CYCLES) @(posedge clk);
      if (!failed && (issued != pixels || feat_valid != '0)) begin
        fail("issued pixels after the frame", pixels, issued);
      end
      if (!failed && rev_pass && priming_total != height * (levels + SAD_SIZE - 2)) begin
        fail("priming entries in the pass", height * (levels + SAD_SIZE - 2), priming_total);
      end
      for (int lane = 0; lane < LANES && fine && !failed; lane++) begin
        if (granted_bursts[lane] != lane_bursts) begin
          fail($sformatf("guide bursts granted to lane %0d", lane), lane_bursts,
               granted_bursts[lane]);
        end else if (beats_delivered[lane] != guide_rows * row_beats
                     || beats_freed[lane] != guide_rows * row_beats) begin
          fail($sformatf("guide beats delivered and freed in lane %0d", lane),
               guide_rows * row_beats, beats_freed[lane]);
        end
      end
      if (!failed && uncorr_events != 0) begin
        fail("o_ecc.uncorr events", 0, uncorr_events);
      end
      if (!failed && flip_enabled && (!flipped || flip_reads == 0)) begin
        fail("reads of the flipped line-buffer word", 1, flip_reads);
      end
      if (!failed && corr_events != flip_reads) begin
        fail("o_ecc.corr events, one per read of the flipped word", flip_reads, corr_events);
      end
      if (!failed && flip_enabled) begin
        $display("tb_dsi job %0d: flipped word read %0d times, %0d corrections reported", job,
                 flip_reads, corr_events);
      end
      if (!failed) begin
        longint slots;
        slots = (first_b_issue < 0) ? 0 : (last_issue - first_b_issue) / SLOT_CYCLES + 1;
        $display("tb_dsi job %0d: %0dx%0d, %0d levels, %0d cycles, latency %0d", job, width,
                 height, levels, cycle, latency);
        if (slots > 0) begin
          longint both_end;
          longint both_slots;
          int unsigned both_issued;
          $display("tb_dsi job %0d: empty slots after fill %0d of %0d (%0.2f%%)", job,
                   slots - issued_after_fill, slots,
                   100.0 * real'(slots - issued_after_fill) / real'(slots));

          // The same while both lanes still had pixels to issue
          both_end = (lane_last_issue[LANE_A] < lane_last_issue[LANE_B])
              ? lane_last_issue[LANE_A] : lane_last_issue[LANE_B];
          both_slots = (both_end - first_b_issue) / SLOT_CYCLES + 1;
          both_issued = 0;
          for (int unsigned pixel = 0; pixel < pixels; pixel++) begin
            if (issue_cycle[pixel] >= first_b_issue && issue_cycle[pixel] <= both_end) begin
              both_issued++;
            end
          end
          $display("tb_dsi job %0d: empty slots with both lanes busy %0d of %0d (%0.2f%%)", job,
                   both_slots - both_issued, both_slots,
                   100.0 * real'(both_slots - both_issued) / real'(both_slots));
        end
        $display("tb_dsi job %0d: credit stalls %0d, most credits held %0d/%0d", job,
                 credit_stalls, max_outstanding[LANE_A], max_outstanding[LANE_B]);
        if (eight && !rev_pass) begin
          $display("tb_dsi job %0d: eight-path forward pass, %0d cycles waiting for a record", job,
                   record_stalls);
        end
        if (fine) begin
          $display(
              "tb_dsi job %0d: fine pass, %0d cycles waiting for a guide beat, most beats reserved %0d/%0d",
              job, guide_stalls, most_reserved[LANE_A], most_reserved[LANE_B]);
        end
        if (rev_pass) begin
          $display("tb_dsi job %0d: reverse pass, %0d priming entries, most record slots %0d/%0d",
                   job, priming_total, max_rec_outstanding[LANE_A], max_rec_outstanding[LANE_B]);
        end
      end
      feeding <= 1'b0;
      clear   <= 1'b1;
      rev     <= 1'b0;
      @(posedge clk);
      clear <= 1'b0;
      if (failed) begin
        break;
      end
    end
    if (!failed) begin
      $display("TEST PASSED config=%s seed=%0d jobs=%0d", test_name, seed, jobs);
    end
    $finish;
  endtask

endmodule
