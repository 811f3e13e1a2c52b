// Unit bench for cnk_sgm, selected with +bench=sgm
module tb_sgm;
  import cnk_pkg::*;

  // Scoreboard arithmetic mixes port field widths with 32- and 64-bit counters
  /* verilator lint_off WIDTHEXPAND */

  localparam int unsigned MAX_PIXELS = MAX_WIDTH * 8;
  localparam int unsigned MAX_ELEMENTS = 1_600_000;
  localparam int unsigned MAX_PATH_ELEMENTS = 400_000;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned DRAIN_CYCLES = 40;
  localparam int unsigned SLOT_CYCLES = 3;
  localparam int unsigned LANE_CYCLES = 2 * SLOT_CYCLES;
  localparam int unsigned GRANULES = 18;
  localparam int unsigned CODE_BITS = 39;
  localparam int unsigned MAX_FLIPS = 16;
  localparam int unsigned FULL_RATE_PCT = 90;

  logic clk;
  logic rst_n;
  logic selected;
  string bench_name;
  string vectors;
  string test_name;
  int unsigned seed;

  // Bench knobs
  int unsigned gap_pct;
  int unsigned lane_b_delay;
  int unsigned jobs;
  int unsigned flips;
  bit full_rate;
  bit check_paths;

  // Job
  cnk_desc_t desc;
  logic start;
  logic clear;
  int unsigned width;
  int unsigned height;
  int unsigned groups;
  int unsigned levels;
  int unsigned pixels;
  logic feeding;

  // Vectors from the reference model
  logic [COST_W-1:0] cost_mem[MAX_ELEMENTS];
  logic [SUM_W-1:0] expect_mem[MAX_ELEMENTS];
  logic [PATHS-1:0][PATH_W-1:0] path_mem[MAX_PATH_ELEMENTS];
  logic [GROUP_DISP-1:0] invalid_mem[MAX_PIXELS*MAX_GROUPS];
  // P2 indices in bits 15:0, the left flag in bit 16 and the window start above
  localparam int unsigned PIXEL_FLAG = 16;
  localparam int unsigned PIXEL_START = 17;
  logic [PIXEL_START+START_W-1:0] pixel_mem[MAX_PIXELS];

  // DUT connections
  cnk_dsi_out_t dsi;
  cnk_sgm_out_t sgm;
  cnk_wb_t [LANES-1:0] wb;
  cnk_ecc_evt_t ecc;

  // Scheduler state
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
  longint last_issue[LANES];
  int unsigned issued;
  int unsigned back_to_back;
  int unsigned blocked_slots;
  longint group_issue[LANES][$];

  // Scoreboard state
  int unsigned out_row[LANES];
  int unsigned out_col[LANES];
  int unsigned out_group[LANES];
  int unsigned pixels_done;
  longint latency;
  int unsigned corr_seen;
  int unsigned uncorr_seen;
  cnk_wb_t wb_last[LANES];

  // Injected bit errors
  int unsigned flip_path[MAX_FLIPS];
  int unsigned flip_bank[MAX_FLIPS];
  int unsigned flip_granule[MAX_FLIPS];
  int unsigned flip_col[MAX_FLIPS];
  int unsigned flip_row[MAX_FLIPS];
  int unsigned flip_bit[MAX_FLIPS];
  bit flip_done[MAX_FLIPS];
  int unsigned flips_done;
  int unsigned target_path;
  int unsigned target_bank;
  int unsigned target_granule;
  int unsigned target_col;
  int unsigned target_bit;
  event flip_now;

  cnk_sgm u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_desc (desc),
      .i_start(start),
      .i_clear(clear),
      .i_dsi  (dsi),
      .o_sgm  (sgm),
      .o_wb   (wb),
      .o_ecc  (ecc)
  );

  // Bit flips go through the SRAM model of the chosen bank, whose word holds
  // the granule code words side by side, granule 0 in the low bits
  for (genvar path = PATH_UP_LEFT; path < PATHS; path++) begin : g_flip_path
    for (genvar bank = 0; bank < MAX_GROUPS; bank++) begin : g_flip_bank
      always @(flip_now) begin
        if (target_path == path && target_bank == bank) begin
          u_dut.g_buf[path].u_pbuf.g_bank[bank].u_ram.u_ram.flip_bit(
              target_col, target_granule * CODE_BITS + target_bit);
        end
      end
    end
  end

  function automatic int unsigned random_range(input int unsigned low, input int unsigned high);
    if (high <= low) begin
      return low;
    end
    return low + ($urandom % (high - low + 1));
  endfunction

  task automatic fail(input string signal, input longint expected, input longint got);
    if (!failed) begin
      $display("TEST FAILED config=%s seed=%0d cycle=%0d signal=%s expected=%0d got=%0d",
               test_name, seed, cycle, signal, expected, got);
    end
    failed = 1'b1;
  endtask

  function automatic int unsigned pixel_index(input int unsigned row, input int unsigned col);
    return row * width + col;
  endfunction

  // Row-above rule as cnk_dsi applies it
  function automatic bit may_issue(input int unsigned lane);
    int unsigned row;
    int unsigned need;
    cnk_wb_t above;
    row = next_row[lane];
    if (row == 0) begin
      return 1'b1;
    end
    above = wb[lane^1];
    need  = (next_col[lane] + 2 < width) ? next_col[lane] + 2 : width;
    if (!above.valid) begin
      return 1'b0;
    end
    return (32'(above.row) == row - 1 && 32'(above.cols) >= need) || 32'(above.row) > row - 1;
  endfunction

  // One group on the input
  task automatic drive_group(input logic lane, input int unsigned row, input int unsigned col,
                             input int unsigned group);
    int unsigned pixel;
    int unsigned base;
    pixel = pixel_index(row, col);
    base  = pixel * levels + group * GROUP_DISP;
    dsi.valid <= 1'b1;
    dsi.lane <= lane;
    dsi.row <= ROW_W'(row);
    dsi.col <= COL_W'(col);
    dsi.group <= GROUP_W'(group);
    dsi.start <= pixel_mem[pixel][PIXEL_START+:START_W];
    dsi.left_flag <= pixel_mem[pixel][PIXEL_FLAG];
    dsi.invalid <= invalid_mem[pixel*groups+group];
    dsi.p2_index <= pixel_mem[pixel][15:0];
    for (int k = 0; k < GROUP_DISP; k++) begin
      dsi.cost[k] <= cost_mem[base+k];
    end
    group_issue[lane].push_back(cycle);
  endtask

  // Slot scheduler, one decision per cycle on the falling edge
  task automatic schedule();
    if (phase == 0) begin
      slot_busy = 1'b0;
      if (next_row[slot_lane] < height) begin
        if (slot_lane == LANE_B && cycle - job_start < longint'(lane_b_delay)) begin
          slot_busy = 1'b0;
        end else if (!may_issue(slot_lane)) begin
          blocked_slots++;
        end else if (full_rate || random_range(1, 100) > gap_pct) begin
          slot_busy = 1'b1;
          slot_row  = next_row[slot_lane];
          slot_col  = next_col[slot_lane];
          if (last_issue[slot_lane] + LANE_CYCLES == cycle) begin
            back_to_back++;
          end
          last_issue[slot_lane] = cycle;
          issued++;
          if (next_col[slot_lane] + 1 == width) begin
            next_col[slot_lane] = 0;
            next_row[slot_lane] += LANES;
          end else begin
            next_col[slot_lane]++;
          end
        end
      end
    end
    if (slot_busy && phase < groups) begin
      drive_group(slot_lane[0], slot_row, slot_col, phase);
    end else begin
      dsi <= '0;
    end
    if (phase + 1 == SLOT_CYCLES) begin
      phase = 0;
      slot_lane ^= 1;
    end else begin
      phase++;
    end
  endtask

  // Bit flips land after the row wrote the word and before the next row reads it
  task automatic inject();
    for (int unsigned index = 0; index < flips; index++) begin
      cnk_wb_t above;
      above = wb[flip_row[index]%LANES];
      if (!flip_done[index] && above.valid && 32'(above.row) == flip_row[index]
          && 32'(above.cols) > flip_col[index]) begin
        target_path = flip_path[index];
        target_bank = flip_bank[index];
        target_granule = flip_granule[index];
        target_col = flip_col[index];
        target_bit = flip_bit[index];
        ->flip_now;
        #0;
        flip_done[index] = 1'b1;
        flips_done++;
      end
    end
  endtask

  task automatic choose_flips();
    for (int unsigned index = 0; index < flips; index++) begin
      bit again;
      do begin
        flip_path[index] = random_range(PATH_UP_LEFT, PATH_UP_RIGHT);
        flip_bank[index] = random_range(0, groups - 1);
        flip_granule[index] = random_range(0, GRANULES - 1);
        flip_bit[index] = random_range(0, CODE_BITS - 1);
        flip_row[index] = random_range(0, height - 2);
        // Column 0 of the up-right path is never read
        flip_col[index] = random_range((flip_path[index] == PATH_UP_RIGHT) ? 1 : 0, width - 1);
        flip_done[index] = 1'b0;
        again = 1'b0;
        for (int unsigned other = 0; other < index; other++) begin
          if (flip_path[other] == flip_path[index] && flip_bank[other] == flip_bank[index]
              && flip_granule[other] == flip_granule[index]
              && flip_row[other] == flip_row[index] && flip_col[other] == flip_col[index]) begin
            again = 1'b1;
          end
        end
      end while (again);
    end
  endtask

  // Output checks
  task automatic check_output();
    int unsigned lane;
    int unsigned pixel;
    int unsigned base;
    longint issued_at;
    logic [GROUP_DISP-1:0][SUM_W-1:0] sums;
    if (ecc.corr != '0 || ecc.uncorr != '0) begin
      corr_seen += 32'(ecc.corr);
      uncorr_seen += 32'(ecc.uncorr);
    end
    if (!sgm.valid) begin
      return;
    end
    lane = 32'(sgm.lane);
    if (group_issue[lane].size() == 0) begin
      fail($sformatf("o_sgm lane %0d valid without an issued group", lane), 0, 1);
      return;
    end
    issued_at = group_issue[lane].pop_front();
    if (latency < 0) begin
      latency = cycle - issued_at;
    end else if (cycle - issued_at != latency) begin
      fail("o_sgm latency", latency, cycle - issued_at);
    end
    if (32'(sgm.row) != out_row[lane] || 32'(sgm.col) != out_col[lane]) begin
      fail($sformatf("o_sgm lane %0d position", lane), out_row[lane] * width + out_col[lane],
           32'(sgm.row) * width + 32'(sgm.col));
      return;
    end
    if (32'(sgm.group) != out_group[lane]) begin
      fail($sformatf("o_sgm lane %0d group", lane), out_group[lane], 32'(sgm.group));
      return;
    end
    pixel = pixel_index(out_row[lane], out_col[lane]);
    base  = pixel * levels + out_group[lane] * GROUP_DISP;
    if (sgm.left_flag !== pixel_mem[pixel][PIXEL_FLAG]) begin
      fail($sformatf("o_sgm.left_flag row %0d col %0d", out_row[lane], out_col[lane]),
           pixel_mem[pixel][PIXEL_FLAG], sgm.left_flag);
    end
    if (sgm.start !== pixel_mem[pixel][PIXEL_START+:START_W]) begin
      fail($sformatf("o_sgm.start row %0d col %0d", out_row[lane], out_col[lane]),
           pixel_mem[pixel][PIXEL_START+:START_W], sgm.start);
    end
    if (sgm.invalid !== invalid_mem[pixel*groups+out_group[lane]]) begin
      fail($sformatf(
           "o_sgm.invalid row %0d col %0d group %0d", out_row[lane], out_col[lane], out_group[lane]
           ), 0, 1);
    end
    sums = sgm.sum;
    for (int k = 0; k < GROUP_DISP; k++) begin
      if (sums[k] !== expect_mem[base+k]) begin
        fail($sformatf(
             "o_sgm.sum row %0d col %0d level %0d",
             out_row[lane],
             out_col[lane],
             32'(abs_group(
                 sgm.start, sgm.group
             )) * GROUP_DISP + k
             ), expect_mem[base+k], sums[k]);
        break;
      end
    end
    if (out_group[lane] + 1 < groups) begin
      out_group[lane]++;
    end else begin
      out_group[lane] = 0;
      pixels_done++;
      if (out_col[lane] + 1 == width) begin
        out_col[lane] = 0;
        out_row[lane] += LANES;
      end else begin
        out_col[lane]++;
      end
    end
  endtask

  // Path costs of every path, taken inside the unit where the sum is formed
  task automatic check_path_costs();
    cnk_sgm_pkg::cnk_sgm_ctrl_t ctrl;
    int unsigned base;
    ctrl = u_dut.ctrl_s;
    if (!check_paths || !ctrl.valid) begin
      return;
    end
    base = pixel_index(32'(ctrl.row), 32'(ctrl.col)) * levels + 32'(ctrl.group) * GROUP_DISP;
    for (int unsigned path = 0; path < PATHS; path++) begin
      for (int unsigned k = 0; k < GROUP_DISP; k++) begin
        if (u_dut.path_cost[path][k] !== path_mem[base+k][path]) begin
          fail($sformatf(
               "path %0d cost row %0d col %0d level %0d",
               path,
               ctrl.row,
               ctrl.col,
               32'(abs_group(
                   ctrl.start, ctrl.group
               )) * GROUP_DISP + k
               ), path_mem[base+k][path], u_dut.path_cost[path][k]);
          return;
        end
      end
    end
  endtask

  // A column may be reported written back only after its results came out
  task automatic check_wb();
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (wb[lane] != wb_last[lane] && wb[lane].valid) begin
        int unsigned row;
        int unsigned cols;
        row  = 32'(wb[lane].row);
        cols = 32'(wb[lane].cols);
        if (row % LANES != lane || row >= height || cols == 0 || cols > width) begin
          fail($sformatf("o_wb[%0d] row %0d", lane, row), width, cols);
        end else if (out_row[lane] < row || (out_row[lane] == row && out_col[lane] < cols)) begin
          fail($sformatf("o_wb[%0d] ahead of the results, row %0d", lane, row),
               out_row[lane] == row ? out_col[lane] : 0, cols);
        end
      end
      wb_last[lane] = wb[lane];
    end
  endtask

  task automatic read_config();
    int file;
    string name;
    int value;
    file = $fopen({vectors, "/config.txt"}, "r");
    if (file == 0) begin
      $display("TEST FAILED config=%s cannot open %s/config.txt", test_name, vectors);
      $finish;
    end
    desc = '0;
    while ($fscanf(
        file, "%s %d\n", name, value
    ) == 2) begin
      if (value < 0 || value > 255 * 16) begin
        $display("TEST FAILED config=%s config value %s %0d out of range", test_name, name, value);
        $finish;
      end
      if (name.substr(0, 2) == "p2_") begin
        desc.p2[name.substr(3, name.len()-1).atoi()] = COST_W'(value);
      end else begin
        case (name)
          "width": desc.width = COL_W'(value);
          "height": desc.height = ROW_W'(value);
          "dmin": desc.dmin = DINT_W'(value);
          "groups": desc.groups = GROUP_W'(value);
          "p1": desc.p1 = COST_W'(value);
          "coarse_fine": desc.coarse_fine = (value != 0);
          default: begin
            $display("TEST FAILED config=%s unknown config line '%s'", test_name, name);
            $finish;
          end
        endcase
      end
    end
    $fclose(file);
    width  = desc.width;
    height = desc.height;
    groups = desc.groups;
    levels = groups * GROUP_DISP;
    pixels = width * height;
    if (pixels == 0 || groups == 0 || pixels > MAX_PIXELS || pixels * levels > MAX_ELEMENTS) begin
      $display("TEST FAILED config=%s vectors do not fit the bench (%0d x %0d x %0d)", test_name,
               width, height, levels);
      $finish;
    end
    if (flips > MAX_FLIPS || (flips > 0 && height < 2)) begin
      $display("TEST FAILED config=%s cannot place %0d bit flips", test_name, flips);
      $finish;
    end
  endtask

  task automatic reset_job();
    phase = 0;
    slot_lane = LANE_A;
    slot_busy = 1'b0;
    issued = 0;
    back_to_back = 0;
    blocked_slots = 0;
    pixels_done = 0;
    latency = -1;
    corr_seen = 0;
    uncorr_seen = 0;
    flips_done = 0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      next_row[lane] = lane;
      next_col[lane] = 0;
      out_row[lane] = lane;
      out_col[lane] = 0;
      out_group[lane] = 0;
      last_issue[lane] = -LANE_CYCLES;
      group_issue[lane].delete();
      wb_last[lane] = '0;
    end
    choose_flips();
  endtask

  always @(negedge clk) begin
    if (selected) begin
      cycle <= cycle + 1;
      if (rst_n && !failed) begin
        check_output();
        check_path_costs();
        check_wb();
      end
      if (rst_n && !failed && feeding) begin
        inject();
        schedule();
      end else begin
        dsi <= '0;
      end
    end
  end

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    start = 1'b0;
    clear = 1'b0;
    feeding = 1'b0;
    failed = 1'b0;
    cycle = 0;
    desc = '0;
    dsi = '0;
    selected = $value$plusargs("bench=%s", bench_name) && bench_name == "sgm";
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
      if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 25;
      if (!$value$plusargs("lane_b_delay=%d", lane_b_delay)) lane_b_delay = 0;
      if (!$value$plusargs("jobs=%d", jobs)) jobs = 1;
      if (!$value$plusargs("flips=%d", flips)) flips = 0;
      full_rate   = $test$plusargs("full");
      check_paths = $test$plusargs("paths");
      void'($urandom(seed));
      read_config();
      $readmemh({vectors, "/cost.hex"}, cost_mem, 0, pixels * levels - 1);
      $readmemh({vectors, "/expect.hex"}, expect_mem, 0, pixels * levels - 1);
      $readmemh({vectors, "/invalid.hex"}, invalid_mem, 0, pixels * groups - 1);
      $readmemh({vectors, "/pixel.hex"}, pixel_mem, 0, pixels - 1);
      if (check_paths) begin
        if (pixels * levels > MAX_PATH_ELEMENTS) begin
          $display("TEST FAILED config=%s path costs do not fit the bench", test_name);
          $finish;
        end
        $readmemh({vectors, "/paths.hex"}, path_mem, 0, pixels * levels - 1);
      end
      run_jobs();
    end
  end

  task automatic run_jobs();
    longint limit;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    for (int unsigned job = 0; job < jobs; job++) begin
      @(negedge clk);
      reset_job();
      start <= 1'b1;
      @(negedge clk);
      start   <= 1'b0;
      feeding <= 1'b1;
      job_start = cycle;
      limit = cycle + 2000 + longint'(lane_b_delay) + longint'(pixels) * LANE_CYCLES * 8;
      while (pixels_done < pixels && !failed && cycle < limit) begin
        @(negedge clk);
      end
      if (!failed && pixels_done < pixels) begin
        fail("watchdog, pixels done", pixels, pixels_done);
      end
      feeding <= 1'b0;
      repeat (DRAIN_CYCLES) @(negedge clk);
      if (!failed && (issued != pixels || group_issue[LANE_A].size() != 0
          || group_issue[LANE_B].size() != 0)) begin
        fail("groups left without a result", 0,
             group_issue[LANE_A].size() + group_issue[LANE_B].size());
      end
      if (!failed) begin
        int unsigned last_lane;
        last_lane = (height - 1) % LANES;
        if (!wb[last_lane].valid || 32'(wb[last_lane].row) != height - 1
            || 32'(wb[last_lane].cols) != width) begin
          fail("o_wb of the last row at the end", width, wb[last_lane].cols);
        end
      end
      if (!failed && (corr_seen != flips_done || uncorr_seen != 0 || flips_done != flips)) begin
        fail($sformatf(
             "o_ecc corrections (uncorrectable %0d, flips placed %0d)", uncorr_seen, flips_done),
             flips, corr_seen);
      end
      if (!failed && full_rate && back_to_back * 100 < (pixels - 2) * FULL_RATE_PCT) begin
        fail("pixels issued six cycles after the lane's previous one", pixels, back_to_back);
      end
      if (!failed) begin
        $display("tb_sgm job %0d: %0dx%0d, %0d levels, %0d cycles, latency %0d", job, width,
                 height, levels, cycle - job_start, latency);
        $display("tb_sgm job %0d: %0d of %0d pixels six cycles after their lane's last", job,
                 back_to_back, pixels);
        $display("tb_sgm job %0d: %0d slots held by the row-above rule, %0d ECC corrections", job,
                 blocked_slots, corr_seen);
      end
      clear <= 1'b1;
      @(negedge clk);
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

  /* verilator lint_on WIDTHEXPAND */

endmodule
