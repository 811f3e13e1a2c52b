// Unit bench for cnk_sel, selected with +bench=sel
module tb_sel;
  import cnk_pkg::*;
  import cnk_tb_pkg::*;

  // Scoreboard arithmetic mixes port field widths with 32- and 64-bit counters
  /* verilator lint_off WIDTHEXPAND */

  localparam int unsigned MAX_PIXELS = 32768;
  localparam int unsigned MAX_ELEMENTS = 3_000_000;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned DRAIN_CYCLES = 300;
  localparam int unsigned SLOT_CYCLES = 3;
  localparam int unsigned LANE_CYCLES = 2 * SLOT_CYCLES;
  localparam int unsigned PIXEL_W = 26;
  localparam int unsigned FLAG_BIT = 25;
  localparam int unsigned DINT_LSB = 16;
  localparam int unsigned RWIN_W = 10;
  localparam int unsigned FOUND_BIT = 9;
  localparam int unsigned RWIN_LATENCY = 24;

  logic clk;
  logic rst_n;
  logic selected;
  string bench_name;
  string vectors;
  string folder;
  string test_name;
  int unsigned seed;

  // Bench knobs
  int unsigned gap_pct;
  int unsigned lane_b_delay;
  int unsigned clear_after;
  int unsigned clear_gap;
  bit reset_mid;
  bit release_reset;
  int unsigned jobs;

  // Job
  cnk_desc_t desc;
  logic start;
  logic clear;
  int unsigned job;
  int unsigned width;
  int unsigned height;
  int unsigned groups;
  int unsigned levels;
  int unsigned reach;
  int unsigned dmin;
  int unsigned pixels;
  logic feeding;

  // Vectors from the reference model
  logic [TSUM_W-1:0] sum_mem[MAX_ELEMENTS];
  logic [GROUP_DISP-1:0] invalid_mem[MAX_PIXELS*MAX_GROUPS];
  logic [PIXEL_W-1:0] pixel_mem[MAX_PIXELS];
  logic [RWIN_W-1:0] rwin_mem[MAX_PIXELS];
  cnk_start_t start_mem[MAX_PIXELS];

  // DUT connections
  cnk_tsum_out_t sgm;
  cnk_disp_t disp;
  cnk_rwin_t [LANES-1:0] rwin;
  cnk_ecc_evt_t ecc;

  // Slot schedule
  longint cycle;
  longint job_start;
  bit failed;
  int unsigned phase;
  int unsigned slot_lane;
  bit slot_busy;
  int unsigned slot_row;
  int unsigned slot_col;
  int unsigned next_row[LANES];
  int unsigned next_col[LANES];
  int unsigned issued;
  longint entered[MAX_PIXELS];

  // Scoreboard
  bit checking;
  bit quiet;
  int unsigned disp_row[LANES];
  int unsigned disp_col[LANES];
  int unsigned disp_done;
  longint disp_latency;
  int unsigned right_row[LANES];
  int unsigned right_col[LANES];
  int unsigned right_done;
  longint right_slowest;
  int unsigned disp_total;
  int unsigned right_total;

  cnk_sel u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_desc (desc),
      .i_start(start),
      .i_clear(clear),
      .i_sum  (sgm),
      .o_disp (disp),
      .o_rwin (rwin),
      .o_ecc  (ecc)
  );

  function automatic int unsigned random_range(input int unsigned low, input int unsigned high);
    if (high <= low) begin
      return low;
    end
    return low + ($urandom % (high - low + 1));
  endfunction

  task automatic fail(input string signal, input longint expected, input longint got);
    if (!failed) begin
      $display("TEST FAILED config=%s seed=%0d cycle=%0d job=%0d signal=%s expected=%0d got=%0d",
               test_name, seed, cycle, job, signal, expected, got);
      $display("tb_sel: %0d pixels and %0d right winners matched before the failure",
               disp_total + disp_done, right_total + right_done);
    end
    failed = 1'b1;
  endtask

  function automatic int unsigned pixel_index(input int unsigned row, input int unsigned col);
    return row * width + col;
  endfunction

  // Left pixel whose arrival makes the winner of right column xr final
  function automatic int unsigned deciding_col(input int unsigned right);
    int unsigned last;
    last = right + dmin + reach - 1;
    return (last < width) ? last : width - 1;
  endfunction

  // Idle cycles carry random payload, so a unit that ignores valid shows up
  task automatic drive_idle();
    logic [GROUP_DISP-1:0][TSUM_W-1:0] noise;
    for (int k = 0; k < GROUP_DISP; k++) begin
      noise[k] = TSUM_W'($urandom);
    end
    sgm <= '{
        valid: 1'b0,
        lane: 1'($urandom),
        row: ROW_W'($urandom),
        col: COL_W'($urandom),
        group: GROUP_W'($urandom),
        start: START_W'($urandom),
        left_flag: 1'($urandom),
        sum: noise,
        invalid: {$urandom, $urandom}
    };
  endtask

  // One group on the input. The vectors hold each pixel's groups in the
  // order they issue, so a window start only reaches the start field.
  task automatic drive_group(input int unsigned lane, input int unsigned row,
                             input int unsigned col, input int unsigned group);
    int unsigned pixel;
    int unsigned base;
    logic [GROUP_DISP-1:0][TSUM_W-1:0] group_sum;
    pixel = pixel_index(row, col);
    base  = pixel * levels + group * GROUP_DISP;
    for (int k = 0; k < GROUP_DISP; k++) begin
      group_sum[k] = sum_mem[base+k];
    end
    sgm <= '{
        valid: 1'b1,
        lane: lane[0],
        row: ROW_W'(row),
        col: COL_W'(col),
        group: GROUP_W'(group),
        start: start_mem[pixel],
        left_flag: pixel_mem[pixel][FLAG_BIT],
        sum: group_sum,
        invalid: invalid_mem[pixel*groups+group]
    };
    if (group + 1 == groups) begin
      entered[pixel] = cycle;
    end
  endtask

  // Slot scheduler as in cnk_dsi, with random empty slots
  task automatic schedule();
    if (phase == 0) begin
      slot_busy = 1'b0;
      if (next_row[slot_lane] < height
          && !(slot_lane == LANE_B && cycle - job_start < longint'(lane_b_delay))
          && random_range(
              1, 100
          ) > gap_pct) begin
        slot_busy = 1'b1;
        slot_row  = next_row[slot_lane];
        slot_col  = next_col[slot_lane];
        issued++;
        if (next_col[slot_lane] + 1 == width) begin
          next_col[slot_lane] = 0;
          next_row[slot_lane] += LANES;
        end else begin
          next_col[slot_lane]++;
        end
      end
    end
    if (slot_busy && phase < groups) begin
      quiet = 1'b0;
      drive_group(slot_lane, slot_row, slot_col, phase);
    end else begin
      drive_idle();
    end
    if (phase + 1 == SLOT_CYCLES) begin
      phase = 0;
      slot_lane ^= 1;
    end else begin
      phase++;
    end
  endtask

  // Left winners, one port for both lanes, each lane in its own pixel order
  task automatic check_disp();
    int unsigned lane;
    int unsigned row;
    int unsigned col;
    int unsigned pixel;
    if (!disp.valid) begin
      return;
    end
    lane = 32'(disp.lane);
    row  = disp_row[lane];
    col  = disp_col[lane];
    if (row >= height) begin
      fail($sformatf("o_disp lane %0d valid after its last pixel", lane), 0, 1);
      return;
    end
    if (32'(disp.row) != row || 32'(disp.col) != col) begin
      fail($sformatf("o_disp lane %0d position (row x width + col)", lane), row * width + col,
           32'(disp.row) * width + 32'(disp.col));
      return;
    end
    pixel = pixel_index(row, col);
    if (entered[pixel] < 0) begin
      fail($sformatf("o_disp row %0d col %0d before its last group", row, col), 0, 1);
      return;
    end
    if (disp_latency < 0) begin
      disp_latency = cycle - entered[pixel];
    end else if (cycle - entered[pixel] != disp_latency) begin
      fail($sformatf("o_disp latency after the last group, row %0d col %0d", row, col),
           disp_latency, cycle - entered[pixel]);
      return;
    end
    if (disp.code !== pixel_mem[pixel][15:12]) begin
      fail($sformatf("o_disp.code row %0d col %0d", row, col), pixel_mem[pixel][15:12], disp.code);
    end else if (disp.disp16 !== pixel_mem[pixel][11:0]) begin
      fail($sformatf("o_disp.disp16 row %0d col %0d", row, col), pixel_mem[pixel][11:0],
           disp.disp16);
    end else if (disp.dint !== pixel_mem[pixel][DINT_LSB+:WIDE_DINT_W]) begin
      fail($sformatf("o_disp.dint row %0d col %0d", row, col),
           pixel_mem[pixel][DINT_LSB+:WIDE_DINT_W], disp.dint);
    end
    disp_done++;
    if (col + 1 == width) begin
      disp_col[lane] = 0;
      disp_row[lane] += LANES;
    end else begin
      disp_col[lane]++;
    end
  endtask

  // Right winners of one lane: every column of every row in order, each one
  // after its last candidate arrived and within the latency bound
  task automatic check_right(input int unsigned lane);
    int unsigned row;
    int unsigned col;
    int unsigned decider;
    int drain_first;
    longint final_at;
    longint deadline;
    logic [RWIN_W-1:0] expected;
    string where;
    row = right_row[lane];
    col = right_col[lane];
    if (row >= height) begin
      if (rwin[lane].valid) begin
        fail($sformatf("o_rwin[%0d].valid after its last row", lane), 0, 1);
      end
      return;
    end
    where = $sformatf("o_rwin[%0d] row %0d col %0d", lane, row, col);
    decider = deciding_col(col);
    final_at = entered[pixel_index(row, decider)];

    // Winners made final by the row's last pixel drain at one per cycle
    drain_first = int'(width) - int'(dmin) - int'(reach);
    if (drain_first < 0) drain_first = 0;
    deadline = final_at + RWIN_LATENCY;
    if (decider == width - 1) begin
      deadline += longint'(int'(col) - drain_first);
    end

    if (!rwin[lane].valid) begin
      if (final_at >= 0 && cycle > deadline) begin
        fail({where, " cycles after its last candidate"}, deadline - final_at, cycle - final_at);
      end
      return;
    end
    if (32'(rwin[lane].row) != row || 32'(rwin[lane].col) != col) begin
      fail($sformatf("o_rwin[%0d] position (row x width + col)", lane), row * width + col,
           32'(rwin[lane].row) * width + 32'(rwin[lane].col));
      return;
    end

    // A column with no candidate at all is final from the start
    if (col + dmin < width && (final_at < 0 || cycle <= final_at)) begin
      fail($sformatf("%s before pixel %0d arrived", where, decider), 1, 0);
      return;
    end
    if (final_at >= 0 && cycle - (deadline - RWIN_LATENCY) > right_slowest) begin
      right_slowest = cycle - (deadline - RWIN_LATENCY);
    end

    expected = rwin_mem[pixel_index(row, col)];
    if (rwin[lane].found !== expected[FOUND_BIT]) begin
      fail({where, " found"}, expected[FOUND_BIT], rwin[lane].found);
    end else if (rwin[lane].dint !== expected[WIDE_DINT_W-1:0]) begin
      fail({where, " dint"}, expected[WIDE_DINT_W-1:0], rwin[lane].dint);
    end
    right_done++;
    if (col + 1 == width) begin
      right_col[lane] = 0;
      right_row[lane] += LANES;
    end else begin
      right_col[lane]++;
    end
  endtask

  task automatic check_outputs();
    if (ecc != '0) begin
      fail("cnk_sel o_ecc without an injected error", 0, 1);
    end
    if (quiet) begin
      if (disp.valid || rwin[LANE_A].valid || rwin[LANE_B].valid) begin
        fail("o_disp or o_rwin valid after i_clear or reset", 0, 1);
      end
      return;
    end
    if (!checking) begin
      return;
    end
    check_disp();
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      check_right(lane);
    end
  endtask

  always @(negedge clk) begin
    if (selected) begin
      cycle <= cycle + 1;
      if ((rst_n || quiet) && !failed) begin
        check_outputs();
      end
      if (rst_n && !failed && feeding) begin
        schedule();
      end else begin
        drive_idle();
      end
    end
  end

  task automatic read_config();
    int file;
    string name;
    int value;
    file = $fopen({folder, "/config.txt"}, "r");
    if (file == 0) begin
      $display("TEST FAILED config=%s cannot open %s/config.txt", test_name, folder);
      $finish;
    end
    // Fields cnk_sel has no use for are random
    desc = '0;
    desc.tag = 8'($urandom);
    desc.weight_census = WEIGHT_W'($urandom);
    desc.weight_sad = WEIGHT_W'($urandom);
    desc.p1 = COST_W'($urandom);
    desc.map_base = $urandom;
    desc.watchdog = $urandom;
    while ($fscanf(
        file, "%s %d\n", name, value
    ) == 2) begin
      if (name == "eight_path") begin
        desc.eight_path = 1'(value);
      end else if (name == "coarse_fine") begin
        desc.coarse_fine = 1'(value);
      end else if (!set_feature_field(desc, name, value)) begin
        $display("TEST FAILED config=%s unknown config line '%s'", test_name, name);
        $finish;
      end
    end
    $fclose(file);
    width  = desc.width;
    height = desc.height;
    groups = desc.groups;
    dmin   = desc.dmin;
    levels = groups * GROUP_DISP;
    reach  = desc.coarse_fine ? WIDE_LEVELS : levels;
    pixels = width * height;
    if (pixels == 0 || groups == 0 || pixels > MAX_PIXELS || pixels * levels > MAX_ELEMENTS) begin
      $display("TEST FAILED config=%s vectors do not fit the bench (%0d x %0d x %0d)", test_name,
               width, height, levels);
      $finish;
    end
  endtask

  task automatic read_jobs();
    int file;
    string name;
    file = $fopen({vectors, "/jobs.txt"}, "r");
    if (file == 0 || $fscanf(file, "%s %d\n", name, jobs) != 2 || name != "jobs" || jobs == 0) begin
      $display("TEST FAILED config=%s no job count in %s/jobs.txt", test_name, vectors);
      $finish;
    end
    $fclose(file);
  endtask

  task automatic load_job();
    folder = $sformatf("%s/job%0d", vectors, job);
    read_config();
    $readmemh({folder, "/sum.hex"}, sum_mem, 0, pixels * levels - 1);
    $readmemh({folder, "/invalid.hex"}, invalid_mem, 0, pixels * groups - 1);
    $readmemh({folder, "/pixel.hex"}, pixel_mem, 0, pixels - 1);
    $readmemh({folder, "/rwin.hex"}, rwin_mem, 0, pixels - 1);
    $readmemh({folder, "/start.hex"}, start_mem, 0, pixels - 1);
  endtask

  task automatic reset_job();
    phase = 0;
    slot_lane = LANE_A;
    slot_busy = 1'b0;
    issued = 0;
    disp_total += disp_done;
    right_total += right_done;
    disp_done = 0;
    right_done = 0;
    right_slowest = 0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      next_row[lane]  = lane;
      next_col[lane]  = 0;
      disp_row[lane]  = lane;
      disp_col[lane]  = 0;
      right_row[lane] = lane;
      right_col[lane] = 0;
    end
    for (int unsigned pixel = 0; pixel < pixels; pixel++) begin
      entered[pixel] = -1;
    end
  endtask

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    start = 1'b0;
    clear = 1'b0;
    feeding = 1'b0;
    failed = 1'b0;
    checking = 1'b0;
    quiet = 1'b0;
    cycle = 0;
    job = 0;
    disp_done = 0;
    right_done = 0;
    disp_total = 0;
    right_total = 0;
    desc = '0;
    sgm = '0;
    selected = $value$plusargs("bench=%s", bench_name) && bench_name == "sel";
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
      if (!$value$plusargs("lane_b_delay=%d", lane_b_delay)) lane_b_delay = 0;
      if (!$value$plusargs("clear_after=%d", clear_after)) clear_after = 0;
      if (!$value$plusargs("clear_gap=%d", clear_gap)) clear_gap = 0;
      reset_mid = $test$plusargs("reset_mid");
      if (gap_pct > 90) gap_pct = 90;
      void'($urandom(seed));
      read_jobs();
      run_jobs();
    end
  end

  // With +clear_after the first job ends in a clear once that many pixels
  // were issued, or with +reset_mid in a reset, and the following jobs must
  // still be bit-exact. After a reset the next job starts in the first cycle
  // out of reset.
  task automatic run_jobs();
    longint limit;
    bit cut;
    int unsigned checked_jobs;
    checked_jobs  = 0;
    disp_latency  = -1;
    release_reset = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    for (job = 0; job < jobs; job++) begin
      cut = (job == 0) && (clear_after > 0) && (jobs > 1);
      @(negedge clk);
      if (release_reset) begin
        rst_n <= 1'b1;
        release_reset = 1'b0;
      end
      load_job();
      reset_job();
      checking = 1'b1;
      start <= 1'b1;
      @(negedge clk);
      start   <= 1'b0;
      feeding <= 1'b1;
      job_start = cycle;
      limit = cycle + 4000 + longint'(lane_b_delay) + longint'(pixels) * LANE_CYCLES * 10;
      while (!failed && cycle < limit
             && (cut ? issued < clear_after : (disp_done < pixels || right_done < pixels))) begin
        @(negedge clk);
      end
      if (!failed && cycle >= limit) begin
        fail("watchdog, pixels and right winners out", 2 * pixels, disp_done + right_done);
      end
      feeding <= 1'b0;
      if (!cut) begin
        repeat (DRAIN_CYCLES) @(negedge clk);
        if (!failed && (issued != pixels || disp_done != pixels || right_done != pixels)) begin
          fail("pixels issued, left and right winners out", pixels, right_done);
        end
        if (!failed) begin
          checked_jobs++;
          $display(
              "tb_sel job %0d: %0dx%0d, dmin %0d, %0d levels, %0d cycles, o_disp latency %0d, o_rwin latency %0d",
              job, width, height, dmin, reach, cycle - job_start, disp_latency, right_slowest);
        end
      end else if (!failed) begin
        if (reset_mid) begin
          $display("tb_sel job %0d: reset after %0d of %0d pixels", job, issued, pixels);
        end else begin
          $display("tb_sel job %0d: cleared after %0d of %0d pixels", job, issued, pixels);
        end
      end

      // Clear or reset, after which the unit must be idle from the next cycle
      checking = 1'b0;
      if (cut && reset_mid) begin
        rst_n <= 1'b0;
        repeat (2) @(negedge clk);
        quiet = 1'b1;
        repeat (RESET_CYCLES + clear_gap) @(negedge clk);
        release_reset = 1'b1;
      end else begin
        clear <= 1'b1;
        @(negedge clk);
        clear <= 1'b0;
        @(negedge clk);
        quiet = 1'b1;
        repeat (clear_gap) @(negedge clk);
      end
      if (failed) begin
        break;
      end
    end
    if (!failed && checked_jobs == 0) begin
      fail("jobs checked to the end", 1, 0);
    end
    if (!failed) begin
      $display("TEST PASSED config=%s seed=%0d jobs=%0d", test_name, seed, jobs);
    end
    $finish;
  endtask

  /* verilator lint_on WIDTHEXPAND */

endmodule
