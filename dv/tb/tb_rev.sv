// Unit bench for cnk_rev, selected with +bench=rev
module tb_rev;
  import cnk_pkg::*;
  import cnk_tb_pkg::*;

  // Scoreboard arithmetic mixes port field widths with 32-bit counters
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  localparam int unsigned MAX_PIXELS = 4096;
  localparam int unsigned MAX_ELEMENTS = MAX_PIXELS * MAX_DISP;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned DRAIN_CYCLES = 60;
  localparam int unsigned SLOT_CYCLES = 3;
  localparam int unsigned LANE_CYCLES = 2 * SLOT_CYCLES;
  localparam int unsigned RING = 64;
  localparam int unsigned MAX_PIPE = RING - 8;
  localparam int unsigned BURST = MAX_BURST_BEATS;
  localparam int unsigned MAX_PENDING = 12;
  localparam int unsigned RAM_RECORDS = 256;
  localparam int unsigned GRANULE_CODE_W = 39;
  localparam int unsigned GRANULE_DATA_W = 32;
  localparam int unsigned BURSTS_PER_LANE_MAX = MAX_PIXELS / BURST;

  typedef enum int unsigned {
    PASS_IDLE,
    PASS_REVERSE,
    PASS_FORWARD,
    PASS_FOUR
  } pass_e;

  // A record burst of the reverse pass as the lane's pixels were issued
  typedef struct {
    int unsigned row;
    int unsigned col;
    int unsigned issued;
  } burst_t;

  typedef enum int unsigned {
    BEATS_RANDOM,
    BEATS_BACK_TO_BACK,
    BEATS_PHASE
  } beats_e;

  logic clk;
  logic rst_n;
  logic selected;
  string bench_name;
  string vectors;
  string test_name;
  string beats_name;
  int unsigned seed;

  // Bench knobs
  int unsigned gap_pct;
  int unsigned pop_pct;
  int unsigned take_pct;
  int unsigned stall;
  int unsigned abort_beats;
  int unsigned need_hold;
  int unsigned pipe;
  int unsigned max_latency;
  int unsigned flip;
  int unsigned flip_lane;
  int unsigned flip_record;
  int unsigned jobs;
  beats_e beats;

  // Job
  cnk_desc_t desc;
  logic start;
  logic clear;
  logic rev;
  int unsigned width;
  int unsigned height;
  int unsigned groups;
  int unsigned levels;
  int unsigned pixels;
  bit eight;
  pass_e pass;
  int unsigned job;

  // Vectors from the reference model
  logic [SUM_W-1:0] sb_mem[MAX_ELEMENTS];
  logic [SUM_W-1:0] sf_mem[MAX_ELEMENTS];
  logic [TSUM_W-1:0] total_mem[MAX_ELEMENTS];
  logic [REC_W-1:0] rec_mem[MAX_PIXELS];
  logic [REC_W-1:0] read_mem[MAX_PIXELS];
  logic [REC_SUM_W-1:0] signature_mem[2];

  // DUT connections
  cnk_sgm_out_t sgm;
  cnk_tsum_out_t tsum;
  logic [LANES-1:0] credit;
  logic [LANES-1:0] burst_valid;
  cnk_row_t [LANES-1:0] burst_row;
  cnk_col_t [LANES-1:0] burst_col;
  logic [LANES-1:0] burst_take;
  logic [LANES-1:0] beat_valid;
  logic [LANES-1:0][REC_W-1:0] beat;
  logic [LANES-1:0] beat_pop;
  cnk_beat_t [LANES-1:0] rec_beat;
  logic [LANES-1:0][REC_BURST_CNT_W-1:0] rec_allowed;
  logic rec_mismatch;
  cnk_ecc_evt_t ecc;

  // Slot schedule
  longint cycle;
  longint pass_start;
  bit failed;
  bit feeding;
  int unsigned phase;
  int unsigned slot_lane;
  bit slot_busy;
  int unsigned slot_row;
  int unsigned slot_col;
  int unsigned next_row[LANES];
  int unsigned next_col[LANES];
  int unsigned credits[LANES];
  int unsigned issued;

  // Groups due on the input and sums due on the output, by cycle
  bit drive_valid[RING];
  int unsigned drive_lane[RING];
  int unsigned drive_row[RING];
  int unsigned drive_col[RING];
  int unsigned drive_group[RING];
  logic drive_flag[RING];
  logic [GROUP_DISP-1:0] drive_invalid[RING];
  bit expect_valid[RING];
  cnk_sgm_out_t expect_in[RING];

  // Record bursts of the reverse pass, per lane in issue order, and the
  // burst taken by the model of cnk_wdma
  burst_t expected_bursts[LANES][$];
  int unsigned records_out;
  int unsigned beats_left[LANES];
  int unsigned beat_next[LANES];
  burst_t taken[LANES];
  bit offer_held[LANES];
  cnk_row_t offer_row[LANES];
  cnk_col_t offer_col[LANES];
  int unsigned bursts_taken[LANES];
  int unsigned held_cycles[LANES];
  bit aborted;
  bit abort_placed;
  int unsigned quiet;

  // Record beats of the forward pass
  int unsigned bursts_total[LANES];
  int unsigned bursts_issued[LANES];
  int unsigned bursts_done[LANES];
  longint pending_due[LANES][$];
  bit delivering[LANES];
  int unsigned beat_index[LANES];
  int unsigned lane_phase[LANES];
  int unsigned start_phases[LANES];
  int unsigned collisions[LANES];

  // Forward results
  int unsigned groups_checked;
  int unsigned pixels_checked;
  int unsigned damaged_pixel;
  int unsigned corr_seen;
  int unsigned uncorr_seen;
  int unsigned ram_writes;
  bit flip_armed;
  bit flip_done;
  int unsigned flip_addr;
  int unsigned flip_bit_first;
  int unsigned flip_bit_second;
  int unsigned max_credit;

  cnk_rev u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_desc        (desc),
      .i_start       (start),
      .i_clear       (clear),
      .i_rev         (rev),
      .i_sgm         (sgm),
      .o_sum         (tsum),
      .o_credit      (credit),
      .o_burst_valid (burst_valid),
      .o_burst_row   (burst_row),
      .o_burst_col   (burst_col),
      .i_burst_take  (burst_take),
      .o_beat_valid  (beat_valid),
      .o_beat        (beat),
      .i_beat_pop    (beat_pop),
      .i_rec_beat    (rec_beat),
      .o_rec_allowed (rec_allowed),
      .o_rec_mismatch(rec_mismatch),
      .o_ecc         (ecc)
  );

  function automatic int unsigned random_range(input int unsigned low, input int unsigned high);
    if (high <= low) begin
      return low;
    end
    return low + ($urandom % (high - low + 1));
  endfunction

  task automatic fail(input string signal, input longint expected, input longint got);
    if (!failed) begin
      $display(
          "TEST FAILED config=%s seed=%0d cycle=%0d job=%0d pass=%s signal=%s expected=%0d got=%0d",
          test_name, seed, cycle, job, pass.name(), signal, expected, got);
      $display("tb_rev: %0d records and %0d pixel sums matched before the failure", records_out,
               pixels_checked);
    end
    failed = 1'b1;
  endtask

  // Image pixel of a scan position in the reverse pass, of a position in the
  // forward pass
  function automatic int unsigned image_pixel(input int unsigned row, input int unsigned col);
    if (pass == PASS_REVERSE) begin
      return (height - 1 - row) * width + (width - 1 - col);
    end
    return row * width + col;
  endfunction

  // Idle cycles carry random payload, so a unit that ignores valid shows up
  task automatic drive_idle();
    logic [GROUP_DISP-1:0][SUM_W-1:0] noise;
    for (int k = 0; k < GROUP_DISP; k++) begin
      noise[k] = SUM_W'($urandom);
    end
    sgm <= '{
        valid: 1'b0,
        lane: 1'($urandom),
        row: ROW_W'($urandom),
        col: COL_W'($urandom),
        group: GROUP_W'($urandom),
        start: START_W'(0),
        left_flag: 1'($urandom),
        sum: noise,
        invalid: {$urandom, $urandom}
    };
  endtask

  // Slot scheduler as in cnk_dsi, with random empty slots and the credits of
  // the pass. A group enters the ring pipe cycles ahead of its input cycle.
  task automatic schedule();
    int unsigned slot;
    if (phase == 0) begin
      slot_busy = 1'b0;
      if (next_row[slot_lane] < height && (pass == PASS_FOUR || credits[slot_lane] > 0)
          && random_range(
              1, 100
          ) > gap_pct) begin
        slot_busy = 1'b1;
        slot_row  = next_row[slot_lane];
        slot_col  = next_col[slot_lane];
        issued++;
        if (pass != PASS_FOUR) begin
          credits[slot_lane]--;
        end
        if (pass == PASS_REVERSE) begin
          note_issue(slot_lane, image_pixel(slot_row, slot_col));
        end
        if (next_col[slot_lane] + 1 == width) begin
          next_col[slot_lane] = 0;
          next_row[slot_lane] += LANES;
        end else begin
          next_col[slot_lane]++;
        end
      end
    end
    if (slot_busy && phase < groups) begin
      slot = (cycle + pipe) % RING;
      drive_valid[slot] = 1'b1;
      drive_lane[slot] = slot_lane;
      drive_row[slot] = slot_row;
      drive_col[slot] = slot_col;
      drive_group[slot] = phase;
      drive_flag[slot] = 1'($urandom);
      drive_invalid[slot] = {$urandom, $urandom};
    end
    if (phase + 1 == SLOT_CYCLES) begin
      phase = 0;
      slot_lane ^= 1;
    end else begin
      phase++;
    end
  endtask

  // One group on the input, and the sum it must give REV_LATENCY cycles later
  task automatic drive_input();
    int unsigned slot;
    int unsigned pixel;
    int unsigned base;
    logic [GROUP_DISP-1:0][SUM_W-1:0] group_sum;
    cnk_sgm_out_t value;
    slot = cycle % RING;
    if (!drive_valid[slot]) begin
      drive_idle();
      return;
    end
    drive_valid[slot] = 1'b0;
    pixel = image_pixel(drive_row[slot], drive_col[slot]);
    base = pixel * levels + drive_group[slot] * GROUP_DISP;
    for (int k = 0; k < GROUP_DISP; k++) begin
      group_sum[k] = (pass == PASS_REVERSE) ? sb_mem[base+k] : sf_mem[base+k];
    end
    value = '{
        valid: 1'b1,
        lane: drive_lane[slot][0],
        row: ROW_W'(drive_row[slot]),
        col: COL_W'(drive_col[slot]),
        group: GROUP_W'(drive_group[slot]),
        start: START_W'(0),
        left_flag: drive_flag[slot],
        sum: group_sum,
        invalid: drive_invalid[slot]
    };
    sgm <= value;
    if (pass != PASS_REVERSE) begin
      expect_valid[(cycle+REV_LATENCY)%RING] = 1'b1;
      expect_in[(cycle+REV_LATENCY)%RING] = value;
    end
  endtask

  // Total sums, every field of the group and exactly REV_LATENCY cycles after it
  task automatic check_sum();
    int unsigned slot;
    int unsigned pixel;
    int unsigned base;
    cnk_sgm_out_t expected;
    logic [GROUP_DISP-1:0][TSUM_W-1:0] got;
    slot = cycle % RING;
    got  = tsum.sum;
    if (!expect_valid[slot]) begin
      if (tsum.valid) begin
        fail("o_sum.valid without a group REV_LATENCY cycles before", 0, 1);
      end
      return;
    end
    expect_valid[slot] = 1'b0;
    expected = expect_in[slot];
    if (!tsum.valid) begin
      fail("o_sum.valid REV_LATENCY cycles after a group", 1, 0);
      return;
    end
    if (tsum.lane !== expected.lane || tsum.row !== expected.row || tsum.col !== expected.col
        || tsum.group !== expected.group || tsum.left_flag !== expected.left_flag
        || tsum.invalid !== expected.invalid) begin
      fail(
          $sformatf(
          "o_sum side fields, row %0d col %0d group %0d", expected.row, expected.col, expected.group
          ), 1, 0);
      return;
    end
    pixel = image_pixel(expected.row, expected.col);
    base  = pixel * levels + expected.group * GROUP_DISP;
    if (!(flip == 2 && pixel == damaged_pixel)) begin
      for (int k = 0; k < GROUP_DISP; k++) begin
        if (got[k] !== total_mem[base+k]) begin
          fail($sformatf(
               "o_sum.sum[%0d] row %0d col %0d group %0d",
               k,
               expected.row,
               expected.col,
               expected.group
               ), total_mem[base+k], got[k]);
          return;
        end
      end
    end
    groups_checked++;
    if (expected.group + 1 == groups) begin
      pixels_checked++;
    end
  endtask

  // Bursts of a lane in the order its pixels were issued, which the reverse
  // scan makes the order in which they complete
  function automatic void note_issue(input int unsigned lane, input int unsigned pixel);
    int unsigned row;
    int unsigned col;
    int unsigned last;
    row  = pixel / width;
    col  = pixel % width - (pixel % width) % BURST;
    last = expected_bursts[lane].size();
    if (last == 0 || expected_bursts[lane][last-1].row != row
        || expected_bursts[lane][last-1].col != col) begin
      expected_bursts[lane].push_back('{row: row, col: col, issued: 1});
    end else begin
      expected_bursts[lane][last-1].issued++;
    end
  endfunction

  // Burst ports as cnk_wdma sees them: an offer held until taken, beats valid
  // in every cycle of a taken burst, and every record against the model's
  task automatic check_bursts();
    int unsigned pixel;
    bit pop;
    bit take;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      pop  = 1'b0;
      take = 1'b0;
      if (pass != PASS_REVERSE) begin
        if (burst_valid[lane] || beat_valid[lane] || burst_row[lane] != '0
            || burst_col[lane] != '0 || beat[lane] != '0) begin
          fail($sformatf("burst or beat ports of lane %0d outside the reverse pass", lane), 0, 1);
          return;
        end
        continue;
      end
      if (offer_held[lane] && (!burst_valid[lane] || burst_row[lane] != offer_row[lane]
                               || burst_col[lane] != offer_col[lane])) begin
        fail($sformatf("o_burst_valid[%0d] with row and column held until the take", lane), 1,
             burst_valid[lane]);
        return;
      end
      if (beats_left[lane] != 0 && burst_valid[lane]) begin
        fail($sformatf("o_burst_valid[%0d] with beats of the taken burst left", lane), 0, 1);
        return;
      end
      if (beats_left[lane] != 0 && !beat_valid[lane]) begin
        fail($sformatf("o_beat_valid[%0d] in a taken burst, beat %0d", lane, beat_next[lane]), 1,
             0);
        return;
      end

      // Pops, at random or at full rate
      if (beats_left[lane] != 0 && random_range(1, 100) <= pop_pct) begin
        pop   = 1'b1;
        pixel = taken[lane].row * width + taken[lane].col + beat_next[lane];
        if (beat[lane] !== rec_mem[pixel]) begin
          $display("tb_rev: record x %0d y %0d expected %032x got %032x", pixel % width,
                   pixel / width, rec_mem[pixel], beat[lane]);
          fail($sformatf("o_beat[%0d] x %0d y %0d", lane, pixel % width, pixel / width), 0, 1);
          return;
        end
        beat_next[lane]++;
        beats_left[lane]--;
        records_out++;
        if (abort_beats != 0 && job == 0 && records_out >= abort_beats
            && beats_left[lane] > BURST / 2) begin
          aborted = 1'b1;
        end
      end

      // Takes, none while the lane is stalled
      if (burst_valid[lane] && beats_left[lane] == 0 && cycle - pass_start >= stall && random_range(
              1, 100
          ) <= take_pct) begin
        take = 1'b1;
        if (expected_bursts[lane].size() == 0) begin
          fail($sformatf("o_burst_valid[%0d] with no burst of the lane issued", lane), 0, 1);
          return;
        end
        taken[lane] = expected_bursts[lane].pop_front();
        if (32'(burst_row[lane]) != taken[lane].row || 32'(burst_col[lane]) != taken[lane].col) begin
          fail($sformatf("o_burst_row/col[%0d] (row x width + col)", lane),
               taken[lane].row * width + taken[lane].col,
               32'(burst_row[lane]) * width + 32'(burst_col[lane]));
          return;
        end
        if (taken[lane].issued != BURST) begin
          fail($sformatf("records of the burst offered on lane %0d that were issued", lane), BURST,
               taken[lane].issued);
          return;
        end
        beats_left[lane] = BURST;
        beat_next[lane]  = 0;
        bursts_taken[lane]++;
      end
      offer_held[lane] = burst_valid[lane] && !take;
      offer_row[lane]  = burst_row[lane];
      offer_col[lane]  = burst_col[lane];
      burst_take[lane] <= take;
      beat_pop[lane]   <= pop;
    end
  endtask

  // Cycles in which a lane's reverse credits are held back for room
  task automatic watch_hold();
    if (pass != PASS_REVERSE) begin
      return;
    end
    if (u_dut.g_lane[0].u_buf.owed_r != '0 && !u_dut.g_lane[0].u_buf.reverse_give) begin
      held_cycles[0]++;
    end
    if (u_dut.g_lane[1].u_buf.owed_r != '0 && !u_dut.g_lane[1].u_buf.reverse_give) begin
      held_cycles[1]++;
    end
  endtask

  // A record RAM read in the cycle a beat arrives
  function automatic bit ram_reading(input int unsigned lane);
    if (lane == 0) begin
      return u_dut.g_lane[0].u_buf.u_rec_ram.i_re;
    end
    return u_dut.g_lane[1].u_buf.u_rec_ram.i_re;
  endfunction

  // Record beats as cnk_rdma gives them: bursts issued only within the grant,
  // each answered after a random latency, never held back once it arrives
  task automatic drive_beats();
    int unsigned row;
    int unsigned word;
    int unsigned record;
    int unsigned bursts_per_row;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      rec_beat[lane] <= '0;
    end
    if (pass != PASS_FORWARD) begin
      return;
    end
    bursts_per_row = width / BURST;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      // Issue within the grant
      if (bursts_issued[lane] < bursts_total[lane] && bursts_issued[lane] < 32'(rec_allowed[lane])
          && pending_due[lane].size() < MAX_PENDING && random_range(
              1, 100
          ) <= 60) begin
        pending_due[lane].push_back(cycle + longint'(random_range(1, max_latency)));
        bursts_issued[lane]++;
      end

      // Start of a burst
      if (!delivering[lane] && pending_due[lane].size() > 0 && pending_due[lane][0] <= cycle) begin
        case (beats)
          BEATS_PHASE: delivering[lane] = ((cycle - pass_start) % LANE_CYCLES) == lane_phase[lane];
          BEATS_RANDOM: delivering[lane] = random_range(1, 100) <= 50;
          default: delivering[lane] = 1'b1;
        endcase
        if (delivering[lane]) begin
          void'(pending_due[lane].pop_front());
          beat_index[lane] = 0;
          start_phases[lane] |= 1 << ((cycle - pass_start) % LANE_CYCLES);
          lane_phase[lane] = (lane_phase[lane] + 1) % LANE_CYCLES;
        end
      end

      // One beat, with random gaps inside a burst in the random mode
      if (delivering[lane] && (beats != BEATS_RANDOM || random_range(1, 100) <= 75)) begin
        row = lane + LANES * (bursts_done[lane] / bursts_per_row);
        word = bursts_done[lane] % bursts_per_row;
        record = row * width + word * BURST + beat_index[lane];
        if (ram_reading(lane)) begin
          collisions[lane]++;
        end
        rec_beat[lane] <= '{
            valid: 1'b1,
            row: ROW_W'(row),
            word: WORD_W'(word),
            data: read_mem[record]
        };
        if (beat_index[lane] + 1 == BURST) begin
          delivering[lane] = 1'b0;
          bursts_done[lane]++;
        end else begin
          beat_index[lane]++;
        end
      end
    end
  endtask

  // Credits of both passes, and the outputs that must stay quiet
  task automatic check_credits();
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (!credit[lane]) begin
        continue;
      end
      if (pass == PASS_FOUR || pass == PASS_IDLE) begin
        fail($sformatf("o_credit[%0d] outside an eight-path pass", lane), 0, 1);
        return;
      end
      credits[lane]++;
      if (credits[lane] > max_credit) begin
        fail($sformatf("credits of lane %0d", lane), max_credit, credits[lane]);
        return;
      end
    end
    if (pass != PASS_FORWARD && rec_allowed != '0) begin
      fail("o_rec_allowed outside the forward pass", 0, 1);
    end
    if (pass == PASS_FORWARD) begin
      corr_seen += ecc.corr;
      uncorr_seen += ecc.uncorr;
    end else if (ecc != '0) begin
      fail("o_ecc with no bit flipped", 0, 1);
    end
  endtask

  // Bit flips in the stored word of one record, once it is written
  task automatic watch_flip();
    logic we;
    if (flip == 0 || pass != PASS_FORWARD || flip_done) begin
      return;
    end
    if (flip_armed) begin
      if (flip_lane == 0) begin
        u_dut.g_lane[0].u_buf.u_rec_ram.u_ram.flip_bit(flip_addr, flip_bit_first);
        if (flip == 2) u_dut.g_lane[0].u_buf.u_rec_ram.u_ram.flip_bit(flip_addr, flip_bit_second);
      end else begin
        u_dut.g_lane[1].u_buf.u_rec_ram.u_ram.flip_bit(flip_addr, flip_bit_first);
        if (flip == 2) u_dut.g_lane[1].u_buf.u_rec_ram.u_ram.flip_bit(flip_addr, flip_bit_second);
      end
      flip_armed = 1'b0;
      flip_done  = 1'b1;
      return;
    end
    if (flip_lane == 0) begin
      we = u_dut.g_lane[0].u_buf.u_rec_ram.i_we;
    end else begin
      we = u_dut.g_lane[1].u_buf.u_rec_ram.i_we;
    end
    if (we) begin
      if (ram_writes == flip_record) begin
        flip_armed = 1'b1;
      end
      ram_writes++;
    end
  endtask

  always @(negedge clk) begin
    if (selected) begin
      cycle <= cycle + 1;
      if (rst_n && !failed && pass != PASS_IDLE) begin
        if (pass == PASS_REVERSE) begin
          if (tsum.valid) fail("o_sum.valid in the reverse pass", 0, 1);
        end else begin
          check_sum();
        end
        check_credits();
        check_bursts();
        watch_hold();
        watch_flip();
        drive_beats();
        if (feeding) begin
          schedule();
        end
        drive_input();
      end else begin
        drive_idle();
        burst_take <= '0;
        beat_pop   <= '0;
        rec_beat   <= '0;
        if (quiet != 0) begin
          quiet = quiet - 1;
        end else if (rst_n && !failed && (burst_valid != '0 || beat_valid != '0 || credit != '0)) begin
          fail("burst, beat or credit ports between passes", 0, 1);
        end
      end
    end
  end

  task automatic read_config();
    int file;
    string name;
    int value;
    file = $fopen({vectors, "/config.txt"}, "r");
    if (file == 0) begin
      $display("TEST FAILED config=%s cannot open %s/config.txt", test_name, vectors);
      $finish;
    end
    // Fields cnk_rev has no use for are random
    desc = '0;
    desc.tag = 8'($urandom);
    desc.dmin = DINT_W'($urandom);
    desc.p1 = COST_W'($urandom);
    desc.scratch_base = $urandom & ~32'hff;
    desc.scratch_stride = $urandom & ~32'hff;
    while ($fscanf(
        file, "%s %d\n", name, value
    ) == 2) begin
      case (name)
        "width":  width = value;
        "height": height = value;
        "groups": groups = value;
        "eight":  eight = value != 0;
        default: begin
          $display("TEST FAILED config=%s unknown config line '%s'", test_name, name);
          $finish;
        end
      endcase
    end
    $fclose(file);
    levels = groups * GROUP_DISP;
    pixels = width * height;
    if (pixels == 0 || pixels > MAX_PIXELS || groups == 0 || groups > MAX_GROUPS
        || width % BURST != 0) begin
      $display("TEST FAILED config=%s vectors do not fit the bench (%0d x %0d x %0d)", test_name,
               width, height, levels);
      $finish;
    end
    desc.width = COL_W'(width);
    desc.height = ROW_W'(height);
    desc.groups = GROUP_W'(groups);
    desc.eight_path = eight;
  endtask

  task automatic load_vectors();
    $readmemh({vectors, "/sb.hex"}, sb_mem, 0, pixels * levels - 1);
    $readmemh({vectors, "/sf.hex"}, sf_mem, 0, pixels * levels - 1);
    $readmemh({vectors, "/total.hex"}, total_mem, 0, pixels * levels - 1);
    $readmemh({vectors, "/rec.hex"}, rec_mem, 0, pixels - 1);
    $readmemh({vectors, "/read.hex"}, read_mem, 0, pixels - 1);
    $readmemh({vectors, "/signature.hex"}, signature_mem, 0, 1);
  endtask

  task automatic start_pass(input pass_e next);
    @(negedge clk);
    pass = next;
    phase = 0;
    slot_lane = LANE_A;
    slot_busy = 1'b0;
    issued = 0;
    groups_checked = 0;
    pixels_checked = 0;
    records_out = 0;
    corr_seen = 0;
    uncorr_seen = 0;
    ram_writes = 0;
    flip_armed = 1'b0;
    flip_done = 1'b0;
    max_credit = REV_CREDITS;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      next_row[lane] = lane;
      next_col[lane] = 0;
      credits[lane]  = (next == PASS_REVERSE) ? REV_CREDITS : 0;
      expected_bursts[lane].delete();
      beats_left[lane] = 0;
      beat_next[lane] = 0;
      offer_held[lane] = 1'b0;
      bursts_taken[lane] = 0;
      held_cycles[lane] = 0;
      pending_due[lane].delete();
      bursts_total[lane] = ((height + 1 - lane) / LANES) * (width / BURST);
      bursts_issued[lane] = 0;
      bursts_done[lane] = 0;
      delivering[lane] = 1'b0;
      lane_phase[lane] = 3 * lane;
      start_phases[lane] = 0;
      collisions[lane] = 0;
    end
    for (int unsigned slot = 0; slot < RING; slot++) begin
      drive_valid[slot]  = 1'b0;
      expect_valid[slot] = 1'b0;
    end
    rev   <= next == PASS_REVERSE;
    start <= 1'b1;
    @(negedge clk);
    start <= 1'b0;
    pass_start = cycle;
    feeding = 1'b1;
  endtask

  // Waits for every pixel of the pass, then drains
  task automatic finish_pass();
    longint limit;
    limit = cycle + 4000 + longint'(pixels) * LANE_CYCLES * 20 + longint'(max_latency) * pixels / 8
        + longint'(stall);
    while (!failed && !aborted && cycle < limit && (pass == PASS_REVERSE ? records_out < pixels :
                                                    pixels_checked < pixels)) begin
      @(negedge clk);
    end
    feeding = 1'b0;
    if (aborted) begin
      return;
    end
    if (!failed && cycle >= limit) begin
      fail("watchdog, pixels through the pass", pixels,
           pass == PASS_REVERSE ? records_out : pixels_checked);
    end
    repeat (DRAIN_CYCLES) @(negedge clk);
    if (!failed && issued != pixels) begin
      fail("pixels issued", pixels, issued);
    end
  endtask

  task automatic clear_unit();
    clear <= 1'b1;
    quiet = 2;
    pass  = PASS_IDLE;
    @(negedge clk);
    clear <= 1'b0;
    rev   <= 1'b0;
    repeat (4) @(negedge clk);
  endtask

  task automatic check_signature(input string name, input logic [REC_SUM_W-1:0] expected,
                                 input logic [REC_SUM_W-1:0] got);
    if (!failed && got !== expected) begin
      $display("tb_rev: %s expected %016x got %016x", name, expected, got);
      fail(name, 0, 1);
    end
  endtask

  // A clear in the middle of a taken burst ends the job, and the next one
  // must run as if nothing had happened
  task automatic abort_job();
    $display(
        "tb_rev job %0d: cleared in the reverse pass after %0d records, %0d beats of a burst left",
        job, records_out, beats_left[LANE_A] + beats_left[LANE_B]);
    clear_unit();
    aborted = 1'b0;
    abort_beats = 0;
    abort_placed = 1'b1;
  endtask

  task automatic run_job();
    if (!eight) begin
      start_pass(PASS_FOUR);
      finish_pass();
      clear_unit();
      if (!failed) begin
        $display("tb_rev job %0d: four-path, %0d groups passed through", job, groups_checked);
      end
      return;
    end

    // Reverse pass
    start_pass(PASS_REVERSE);
    finish_pass();
    if (aborted) begin
      abort_job();
      return;
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (!failed && expected_bursts[lane].size() != 0) begin
        fail($sformatf("bursts of lane %0d never offered", lane), 0, expected_bursts[lane].size());
      end
    end
    if (!failed && need_hold != 0 && (held_cycles[LANE_A] == 0 || held_cycles[LANE_B] == 0)) begin
      fail("cycles with reverse credits held back on both lanes (lane A x 65536 + lane B)", 1,
           held_cycles[LANE_A] * 65536 + held_cycles[LANE_B]);
    end
    check_signature("write signature after the reverse pass", signature_mem[0], u_dut.write_sum);
    if (!failed) begin
      $display(
          "tb_rev job %0d: reverse pass, %0d records in %0d/%0d bursts, %0d cycles, credits held %0d/%0d cycles",
          job, records_out, bursts_taken[LANE_A], bursts_taken[LANE_B], cycle - pass_start,
          held_cycles[LANE_A], held_cycles[LANE_B]);
    end
    clear_unit();

    // Forward pass
    damaged_pixel = (flip_lane + LANES * (flip_record / width)) * width + flip_record % width;
    start_pass(PASS_FORWARD);
    finish_pass();
    check_signature("write signature after the forward pass", signature_mem[0], u_dut.write_sum);
    if (flip != 2) begin
      check_signature("read signature", signature_mem[1], u_dut.read_sum);
    end
    if (!failed && rec_mismatch !== (flip == 2 || signature_mem[0] != signature_mem[1])) begin
      fail("o_rec_mismatch", flip == 2 || signature_mem[0] != signature_mem[1], rec_mismatch);
    end
    if (!failed && (corr_seen != (flip == 1) || uncorr_seen != (flip == 2))) begin
      fail("o_ecc corrected and uncorrectable counts x 16", (flip == 1) * 16 + (flip == 2),
           corr_seen * 16 + uncorr_seen);
    end
    if (!failed && flip != 0 && !flip_done) begin
      fail("bit flip placed", 1, 0);
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (!failed && bursts_done[lane] != bursts_total[lane]) begin
        fail($sformatf("record bursts of lane %0d", lane), bursts_total[lane], bursts_done[lane]);
      end
      // Bursts must have started on every phase of the lane slots and met reads
      if (!failed && beats == BEATS_PHASE && start_phases[lane] != (1 << LANE_CYCLES) - 1) begin
        fail($sformatf("burst start phases of lane %0d (mask)", lane), (1 << LANE_CYCLES) - 1,
             start_phases[lane]);
      end
      if (!failed && beats != BEATS_RANDOM && collisions[lane] == 0) begin
        fail($sformatf("beats of lane %0d arriving in a record RAM read cycle", lane), 1, 0);
      end
    end
    if (!failed) begin
      $display(
          "tb_rev job %0d: forward pass, %0d pixels, %0d cycles, mismatch %0d, ecc %0d/%0d, beats on reads %0d/%0d",
          job, pixels_checked, cycle - pass_start, rec_mismatch, corr_seen, uncorr_seen,
          collisions[LANE_A], collisions[LANE_B]);
    end
    clear_unit();
  endtask

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    start = 1'b0;
    clear = 1'b0;
    rev = 1'b0;
    feeding = 1'b0;
    failed = 1'b0;
    cycle = 0;
    pass = PASS_IDLE;
    desc = '0;
    sgm = '0;
    burst_take = '0;
    beat_pop = '0;
    aborted = 1'b0;
    abort_placed = 1'b0;
    quiet = 0;
    rec_beat = '0;
    records_out = 0;
    pixels_checked = 0;
    selected = $value$plusargs("bench=%s", bench_name) && bench_name == "rev";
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
      if (!$value$plusargs("ready=%d", pop_pct)) pop_pct = 70;
      if (!$value$plusargs("take=%d", take_pct)) take_pct = 50;
      if (!$value$plusargs("stall=%d", stall)) stall = 0;
      if (!$value$plusargs("abort_beats=%d", abort_beats)) abort_beats = 0;
      if (!$value$plusargs("need_hold=%d", need_hold)) need_hold = 0;
      if (!$value$plusargs("pipe=%d", pipe)) pipe = 18;
      if (!$value$plusargs("latency=%d", max_latency)) max_latency = 200;
      if (!$value$plusargs("flip=%d", flip)) flip = 0;
      if (!$value$plusargs("flip_lane=%d", flip_lane)) flip_lane = 0;
      if (!$value$plusargs("flip_record=%d", flip_record)) flip_record = 37;
      if (!$value$plusargs("jobs=%d", jobs)) jobs = 1;
      if (!$value$plusargs("beats=%s", beats_name)) beats_name = "random";
      case (beats_name)
        "random": beats = BEATS_RANDOM;
        "b2b": beats = BEATS_BACK_TO_BACK;
        "phase": beats = BEATS_PHASE;
        default: begin
          $display("TEST FAILED config=%s unknown +beats=%s", test_name, beats_name);
          $finish;
        end
      endcase
      if (gap_pct > 90) gap_pct = 90;
      if (pop_pct < 5) pop_pct = 5;
      if (take_pct < 5) take_pct = 5;
      if (pipe > MAX_PIPE) pipe = MAX_PIPE;
      if (max_latency < 1) max_latency = 1;
      if (flip > 2 || flip_lane >= LANES) begin
        $display("TEST FAILED config=%s +flip must be 0 to 2 and +flip_lane 0 or 1", test_name);
        $finish;
      end
      void'($urandom(seed));
      flip_bit_first = GRANULE_CODE_W * (flip_record % 4) + $urandom % GRANULE_DATA_W;
      flip_bit_second = GRANULE_CODE_W * (flip_record % 4)
          + (flip_bit_first % GRANULE_CODE_W + 1 + $urandom % (GRANULE_DATA_W - 1)) % GRANULE_DATA_W;
      flip_addr = flip_record % RAM_RECORDS;
      read_config();
      load_vectors();
      if (flip != 0 && (!eight || flip_record >= ((height + 1 - flip_lane) / LANES) * width)) begin
        $display("TEST FAILED config=%s +flip_record outside the lane's records", test_name);
        $finish;
      end
      repeat (RESET_CYCLES) @(posedge clk);
      rst_n <= 1'b1;
      repeat (2) @(negedge clk);
      for (job = 0; job < jobs && !failed; job++) begin
        run_job();
      end
      if (!failed && abort_beats != 0 && !abort_placed) begin
        fail("clear in a taken burst placed", 1, 0);
      end
      if (!failed) begin
        $display("TEST PASSED config=%s seed=%0d jobs=%0d", test_name, seed, jobs);
      end
      $finish;
    end
  end

  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */

endmodule
