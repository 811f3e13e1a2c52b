// Unit bench for cnk_sel with cnk_post, selected with +bench=post. Vectors of a
// 384-level fine pass drive cnk_post alone, with cnk_sel's timing of the left
// and right winners modelled here. Bit errors go into the row array (+flips,
// +double_flips) and into the two-port RAMs of the lanes (+lane_flips,
// +lane_double_flips): input queue, left-right pending queue and winner ring.
module tb_post;
  import cnk_pkg::*;
  import cnk_tb_pkg::*;

  /* verilator lint_off WIDTHEXPAND */

  localparam int unsigned MAX_PIXELS = 32768;
  localparam int unsigned MAX_ELEMENTS = 3_000_000;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned DRAIN_CYCLES = 40;
  localparam int unsigned SLOT_CYCLES = 3;
  localparam int unsigned LANE_CYCLES = 2 * SLOT_CYCLES;
  localparam int unsigned PIXEL_W = 26;
  localparam int unsigned FLAG_BIT = 25;
  localparam int unsigned DINT_LSB = 16;
  localparam int unsigned RWIN_W = 10;
  localparam int unsigned FOUND_BIT = 9;
  localparam int unsigned BANKS = 4;
  localparam int unsigned GRANULES = 2;
  localparam int unsigned GRANULE_CODE_W = 32 + cnk_secded_pkg::secded_check_width(32);
  localparam int unsigned BANK_CODE_W = GRANULES * GRANULE_CODE_W;
  localparam int unsigned FLIP_PERIOD = 10;
  localparam int unsigned SECDED_WORD_W = GRANULE_CODE_W;
  // Code words of the lane RAMs, one granule each, in the order of
  // cnk_post_pkg's LANE_RAM_INPUT, LANE_RAM_PENDING and LANE_RAM_RING
  localparam int unsigned LANE_RAMS = cnk_post_pkg::LANE_RAMS;
  localparam int unsigned LANE_RAM_INPUT = cnk_post_pkg::LANE_RAM_INPUT;
  localparam int unsigned LANE_RAM_PENDING = cnk_post_pkg::LANE_RAM_PENDING;
  localparam int unsigned LANE_RAM_RING = cnk_post_pkg::LANE_RAM_RING;
  localparam int unsigned LANE_RAM_WORDS = 512;
  localparam int unsigned INPUT_DATA_W = 16;
  localparam int unsigned PENDING_DATA_W = 1 + WIDE_DINT_W;
  localparam int unsigned RING_DATA_W = WIDE_DINT_W;

  logic clk;
  logic rst_n;
  logic selected;
  string bench_name;
  string vectors;
  string test_name;
  int unsigned seed;

  // Bench knobs
  int unsigned gap_pct;
  int unsigned stall_pct;
  int unsigned stall_len;
  int unsigned lane_b_delay;
  int unsigned jobs;
  int unsigned clear_after;
  int unsigned min_credit_waits;
  int unsigned flips;
  int unsigned double_flips;
  int unsigned lane_flips;
  int unsigned lane_double_flips;
  int unsigned min_burst;
  int max_credit_waits;
  int unsigned direct_latency;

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
  logic coarse;
  bit direct;
  int unsigned direct_levels;

  // Vectors from the reference model
  logic [SUM_W-1:0] sum_mem[MAX_ELEMENTS];
  logic [GROUP_DISP-1:0] invalid_mem[MAX_PIXELS*MAX_GROUPS];
  logic [PIXEL_W-1:0] pixel_mem[MAX_PIXELS];
  logic [15:0] map_mem[MAX_PIXELS];
  logic [RWIN_W-1:0] rwin_mem[MAX_PIXELS];

  // DUT connections
  cnk_sgm_out_t sgm;
  cnk_disp_t sel_disp;
  cnk_rwin_t [LANES-1:0] sel_rwin;
  cnk_disp_t bench_disp;
  cnk_rwin_t [LANES-1:0] bench_rwin;
  cnk_disp_t disp;
  cnk_rwin_t [LANES-1:0] rwin;
  cnk_ecc_evt_t sel_ecc;
  cnk_ecc_evt_t post_ecc;
  logic [LANES-1:0] credit;
  logic opix_valid;
  logic opix_ready;
  cnk_opix_t opix;

  // Slot schedule and credits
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
  int credits[LANES];
  int unsigned issued;
  int unsigned credit_waits;
  longint issue_cycle[LANES][$];
  longint direct_due[LANES][$];
  int unsigned direct_pixel[LANES][$];
  int unsigned disp_row[LANES];
  int unsigned disp_cols[LANES];
  int unsigned bench_right_row[LANES];
  int unsigned bench_right_col[LANES];

  // Scoreboard
  int unsigned sel_row[LANES];
  int unsigned sel_col[LANES];
  int unsigned sel_done;
  longint sel_latency;
  int unsigned right_row[LANES];
  int unsigned right_col[LANES];
  int unsigned right_done;
  bit rwin_due;
  int unsigned row_next[MAX_PIXELS];
  int unsigned rows_open;
  int unsigned most_rows_open;
  int unsigned out_done;
  int unsigned burst;
  int unsigned longest_burst;
  int unsigned stall_left;
  logic [31:0] random_state;
  bit burst_due;
  bit burst_stall;
  bit burst_window;
  bit credit_blocked[LANES];
  int unsigned corr_seen;
  int unsigned uncorr_seen;
  bit map_trusted;

  // Injected bit errors, each in a written word that an emitter will still read
  int unsigned job_index;
  int unsigned flips_done;
  int unsigned doubles_done;
  bit flipped_words[longint];
  int unsigned target_bank;
  int unsigned target_addr;
  int unsigned target_bit;
  int unsigned second_bit;
  event flip_now;

  // Injected bit errors in the lane RAMs. Every read of a flipped word, seen at
  // the RAM's read port, is due one ECC event, until a write replaces the word.
  // The RAMs take turns, so that each of them gets errors.
  int unsigned lane_flips_done;
  int unsigned lane_doubles_done;
  int unsigned lane_flips_of[LANE_RAMS];
  int unsigned lane_doubles_of[LANE_RAMS];
  int unsigned lane_turn;
  byte unsigned lane_flipped[LANES][LANE_RAMS][LANE_RAM_WORDS];
  int unsigned lane_corr_due;
  int unsigned lane_uncorr_due;
  int unsigned lane_target;
  int unsigned lane_target_ram;
  int unsigned lane_target_addr;
  int unsigned lane_target_bit;
  event lane_flip_now;

  // 11-bit sums widened for the 12-bit input
  cnk_tsum_out_t sgm_sum;

  always_comb begin
    sgm_sum.valid     = sgm.valid;
    sgm_sum.lane      = sgm.lane;
    sgm_sum.row       = sgm.row;
    sgm_sum.col       = sgm.col;
    sgm_sum.group     = sgm.group;
    sgm_sum.start     = sgm.start;
    sgm_sum.left_flag = sgm.left_flag;
    sgm_sum.invalid   = sgm.invalid;
    for (int k = 0; k < GROUP_DISP; k++) sgm_sum.sum[k] = TSUM_W'(sgm.sum[k]);
  end

  cnk_sel u_sel (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_desc (desc),
      .i_start(start),
      .i_clear(clear),
      .i_sum  (sgm_sum),
      .o_disp (sel_disp),
      .o_rwin (sel_rwin),
      .o_ecc  (sel_ecc)
  );

  assign disp = direct ? bench_disp : sel_disp;
  assign rwin = direct ? bench_rwin : sel_rwin;

  cnk_post u_post (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_desc      (desc),
      .i_start     (start),
      .i_clear     (clear),
      .i_coarse    (coarse),
      .i_disp      (disp),
      .i_rwin      (rwin),
      .o_credit    (credit),
      .o_opix_valid(opix_valid),
      .i_opix_ready(opix_ready),
      .o_opix      (opix),
      .o_ecc       (post_ecc)
  );

  // The four banks share one array at address 4 x word + bank, in two granules
  for (genvar granule = 0; granule < GRANULES; granule++) begin : g_flip_granule
    always @(flip_now) begin
      if (target_bit / GRANULE_CODE_W == granule) begin
        u_post.u_rows.g_granule[granule].u_ram.u_ram.flip_bit(target_addr * BANKS + target_bank,
                                                              target_bit % GRANULE_CODE_W);
      end
    end
  end

  // The lane RAMs, flipped from inject_lane() and watched at every clock edge
  for (genvar lane = 0; lane < LANES; lane++) begin : g_flip_lane
    always @(lane_flip_now) begin
      if (lane_target == lane) begin
        case (lane_target_ram)
          LANE_RAM_INPUT:
          u_post.g_fill[lane].u_fill.u_buffer.u_ram.u_ram.flip_bit(lane_target_addr,
                                                                    lane_target_bit);
          LANE_RAM_PENDING:
          u_post.g_fill[lane].u_fill.u_lr.u_pending.u_ram.u_ram.flip_bit(lane_target_addr,
                                                                          lane_target_bit);
          default:
          u_post.g_fill[lane].u_fill.u_lr.u_ring.u_ram.flip_bit(lane_target_addr,
                                                                 lane_target_bit);
        endcase
      end
    end

    always @(posedge clk) begin
      if (selected && rst_n) begin
        watch_lane_ram(lane, LANE_RAM_INPUT, u_post.g_fill[lane].u_fill.u_buffer.u_ram.i_re,
                       32'(u_post.g_fill[lane].u_fill.u_buffer.u_ram.i_raddr),
                       u_post.g_fill[lane].u_fill.u_buffer.u_ram.i_we,
                       32'(u_post.g_fill[lane].u_fill.u_buffer.u_ram.i_waddr));
        watch_lane_ram(lane, LANE_RAM_PENDING,
                       u_post.g_fill[lane].u_fill.u_lr.u_pending.u_ram.i_re,
                       32'(u_post.g_fill[lane].u_fill.u_lr.u_pending.u_ram.i_raddr),
                       u_post.g_fill[lane].u_fill.u_lr.u_pending.u_ram.i_we,
                       32'(u_post.g_fill[lane].u_fill.u_lr.u_pending.u_ram.i_waddr));
        watch_lane_ram(lane, LANE_RAM_RING, u_post.g_fill[lane].u_fill.u_lr.u_ring.i_re,
                       32'(u_post.g_fill[lane].u_fill.u_lr.u_ring.i_raddr),
                       u_post.g_fill[lane].u_fill.u_lr.u_ring.i_we,
                       32'(u_post.g_fill[lane].u_fill.u_lr.u_ring.i_waddr));
      end
    end
  end

  // One edge of one lane RAM: a read of a flipped word is due an event, and a
  // write replaces the word
  function automatic void watch_lane_ram(input int unsigned lane, input int unsigned ram,
                                         input bit re, input int unsigned raddr, input bit we,
                                         input int unsigned waddr);
    if (re && lane_flipped[lane][ram][raddr] == 1) begin
      lane_corr_due++;
    end else if (re && lane_flipped[lane][ram][raddr] == 2) begin
      lane_uncorr_due++;
    end
    if (we) begin
      lane_flipped[lane][ram][waddr] = 0;
    end
  endfunction

  // Stimulus draws on a xorshift of its own and not on $urandom, because the
  // power-up fill of every RAM model in the binary takes from that stream.
  function automatic int unsigned random_range(input int unsigned low, input int unsigned high);
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    if (high <= low) begin
      return low;
    end
    return low + (random_state % (high - low + 1));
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

  // One group on the input
  task automatic drive_group(input int unsigned lane, input int unsigned row,
                             input int unsigned col, input int unsigned group);
    int unsigned pixel;
    int unsigned base;
    logic [GROUP_DISP-1:0][SUM_W-1:0] group_sum;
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
        start: START_W'(0),
        left_flag: pixel_mem[pixel][FLAG_BIT],
        sum: group_sum,
        invalid: invalid_mem[pixel*groups+group]
    };
  endtask

  // Slot scheduler as in cnk_dsi, with a credit counter per lane
  task automatic schedule();
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      credits[lane] += int'(credit[lane]);
      if (credits[lane] > int'(POST_CREDITS)) begin
        fail($sformatf("o_credit[%0d] beyond the credits issued", lane), POST_CREDITS,
             credits[lane]);
      end
    end
    if (phase == 0) begin
      slot_busy = 1'b0;
      if (next_row[slot_lane] < height
          && !(slot_lane == LANE_B && cycle - job_start < longint'(lane_b_delay))) begin
        if (credits[slot_lane] == 0) begin
          credit_waits++;
          credit_blocked[slot_lane] = 1'b1;
        end else if (random_range(1, 100) > gap_pct) begin
          slot_busy = 1'b1;
          slot_row  = next_row[slot_lane];
          slot_col  = next_col[slot_lane];
          credits[slot_lane]--;
          issued++;
          issue_cycle[slot_lane].push_back(cycle + 1);
          if (direct) begin
            direct_due[slot_lane].push_back(cycle + longint'(direct_latency));
            direct_pixel[slot_lane].push_back(pixel_index(next_row[slot_lane],
                                                          next_col[slot_lane]));
          end
          if (next_col[slot_lane] + 1 == width) begin
            next_col[slot_lane] = 0;
            next_row[slot_lane] += LANES;
          end else begin
            next_col[slot_lane]++;
          end
        end
      end
    end
    if (slot_busy && phase < groups && !direct) begin
      drive_group(slot_lane, slot_row, slot_col, phase);
    end else begin
      sgm <= '0;
    end
    if (phase + 1 == SLOT_CYCLES) begin
      phase = 0;
      slot_lane ^= 1;
    end else begin
      phase++;
    end
  endtask

  // Left winners at a fixed latency after issue, and each right winner once
  // left column xr + DMIN + R - 1 of its row has gone in or the row has ended,
  // at most one per lane and cycle, as cnk_sel gives them
  task automatic drive_direct();
    int unsigned pixel;
    int unsigned row;
    int unsigned col;
    bit due;
    bench_disp <= '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      row = bench_right_row[lane];
      col = bench_right_col[lane];
      due = row < height && (row < disp_row[lane]
          || (row == disp_row[lane] && disp_cols[lane] >= col + desc.dmin + direct_levels));
      if (due) begin
        pixel = pixel_index(row, col);
        bench_rwin[lane] <= '{
            valid: 1'b1,
            row: ROW_W'(row),
            col: COL_W'(col),
            found: rwin_mem[pixel][FOUND_BIT],
            dint: rwin_mem[pixel][WIDE_DINT_W-1:0]
        };
        if (col + 1 == width) begin
          bench_right_col[lane] = 0;
          bench_right_row[lane] += LANES;
        end else begin
          bench_right_col[lane]++;
        end
      end else begin
        bench_rwin[lane] <= '0;
      end
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (direct_due[lane].size() > 0 && direct_due[lane][0] <= cycle) begin
        void'(direct_due[lane].pop_front());
        pixel = direct_pixel[lane].pop_front();
        row = pixel / width;
        col = pixel % width;
        bench_disp <= '{
            valid: 1'b1,
            lane: lane[0],
            row: ROW_W'(row),
            col: COL_W'(col),
            disp16: pixel_mem[pixel][11:0],
            dint: pixel_mem[pixel][DINT_LSB+:WIDE_DINT_W],
            code: pixel_mem[pixel][15:12]
        };
        if (col + 1 == width) begin
          disp_row[lane] += LANES;
          disp_cols[lane] = 0;
        end else begin
          disp_cols[lane]++;
        end
      end
    end
  endtask

  // Right winners of one lane, every column of every row in order
  task automatic check_right(input int unsigned lane);
    int unsigned row;
    int unsigned col;
    if (!rwin[lane].valid) begin
      return;
    end
    row = right_row[lane];
    col = right_col[lane];
    if (row >= height) begin
      fail($sformatf("o_rwin[%0d].valid after its last row", lane), 0, 1);
      return;
    end
    if (32'(rwin[lane].row) != row || 32'(rwin[lane].col) != col) begin
      fail($sformatf("o_rwin[%0d] position (row x width + col)", lane), row * width + col,
           32'(rwin[lane].row) * width + 32'(rwin[lane].col));
      return;
    end
    if (rwin[lane].found !== rwin_mem[pixel_index(row, col)][FOUND_BIT]) begin
      fail($sformatf("o_rwin[%0d].found row %0d col %0d", lane, row, col), rwin_mem[pixel_index(
           row, col)][FOUND_BIT], rwin[lane].found);
    end else if (rwin[lane].dint !== rwin_mem[pixel_index(row, col)][WIDE_DINT_W-1:0]) begin
      fail($sformatf("o_rwin[%0d].dint row %0d col %0d", lane, row, col), rwin_mem[pixel_index(
           row, col)][WIDE_DINT_W-1:0], rwin[lane].dint);
    end
    right_done++;
    rwin_due = 1'b1;
    if (col + 1 == width) begin
      right_col[lane] = 0;
      right_row[lane] += LANES;
    end else begin
      right_col[lane]++;
    end
  endtask

  // Winners out of cnk_sel, in lane order at a fixed latency
  task automatic check_sel();
    int unsigned lane;
    int unsigned pixel;
    longint issued_at;
    if (sel_ecc != '0) begin
      fail("cnk_sel o_ecc without an injected error", 0, 1);
    end
    for (int unsigned right_lane = 0; right_lane < LANES; right_lane++) begin
      check_right(right_lane);
    end
    if (!disp.valid) begin
      return;
    end
    lane = 32'(disp.lane);
    if (issue_cycle[lane].size() == 0) begin
      fail($sformatf("o_disp lane %0d valid without an issued pixel", lane), 0, 1);
      return;
    end
    issued_at = issue_cycle[lane].pop_front();
    if (sel_latency < 0) begin
      sel_latency = cycle - issued_at;
    end else if (cycle - issued_at != sel_latency) begin
      fail("o_disp latency", sel_latency, cycle - issued_at);
    end
    if (32'(disp.row) != sel_row[lane] || 32'(disp.col) != sel_col[lane]) begin
      fail($sformatf("o_disp lane %0d position", lane), sel_row[lane] * width + sel_col[lane],
           32'(disp.row) * width + 32'(disp.col));
      return;
    end
    pixel = pixel_index(sel_row[lane], sel_col[lane]);
    if (disp.code !== pixel_mem[pixel][15:12]) begin
      fail($sformatf("o_disp.code row %0d col %0d", sel_row[lane], sel_col[lane]),
           pixel_mem[pixel][15:12], disp.code);
    end else if (disp.disp16 !== pixel_mem[pixel][11:0]) begin
      fail($sformatf("o_disp.disp16 row %0d col %0d", sel_row[lane], sel_col[lane]),
           pixel_mem[pixel][11:0], disp.disp16);
    end else if (disp.dint !== pixel_mem[pixel][DINT_LSB+:WIDE_DINT_W]) begin
      fail($sformatf("o_disp.dint row %0d col %0d", sel_row[lane], sel_col[lane]),
           pixel_mem[pixel][DINT_LSB+:WIDE_DINT_W], disp.dint);
    end
    sel_done++;
    if (sel_col[lane] + 1 == width) begin
      sel_col[lane] = 0;
      sel_row[lane] += LANES;
    end else begin
      sel_col[lane]++;
    end
  endtask

  // Both lanes out of credits or out of pixels
  function automatic bit input_blocked();
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (!credit_blocked[lane] && next_row[lane] < height) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Consumer with random stalls, checking every accepted pixel. With
  // +min_burst the first stall of a job is held until the input has run out
  // of credits, and ready then stays high until that many pixels came out in a
  // row or the output ran dry. This places the drain run on purpose instead of
  // leaving it to the odds of a long gap between random stalls.
  task automatic consume();
    int unsigned row;
    int unsigned col;
    if (stall_left > 0) begin
      stall_left--;
      opix_ready = 1'b0;
    end else if (burst_stall && !input_blocked()) begin
      opix_ready = 1'b0;
    end else if (burst_stall || burst_window) begin
      burst_stall  = 1'b0;
      burst_window = 1'b1;
      opix_ready   = 1'b1;
    end else if (random_range(1, 100) <= stall_pct) begin
      stall_left = random_range(1, stall_len) - 1;
      opix_ready = 1'b0;
      if (burst_due) begin
        burst_due   = 1'b0;
        burst_stall = 1'b1;
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          credit_blocked[lane] = 1'b0;
        end
      end
    end else begin
      opix_ready = 1'b1;
    end
    if (!opix_valid || !opix_ready) begin
      burst = 0;
      if (opix_ready) begin
        burst_window = 1'b0;
      end
      return;
    end
    burst++;
    if (burst > longest_burst) begin
      longest_burst = burst;
    end
    if (burst >= min_burst) begin
      burst_window = 1'b0;
    end
    row = 32'(opix.row);
    col = 32'(opix.col);
    if (row >= height) begin
      fail("o_opix.row", height - 1, row);
      return;
    end
    if (col != row_next[row]) begin
      fail($sformatf("o_opix.col of row %0d", row), row_next[row], col);
      return;
    end
    if (opix.last !== (col + 1 == width)) begin
      fail($sformatf("o_opix.last row %0d col %0d", row, col), col + 1 == width, opix.last);
    end
    // A double-bit error leaves the rest of its job's map without meaning
    if (map_trusted && opix.data !== map_mem[pixel_index(row, col)]) begin
      fail($sformatf("o_opix.data row %0d col %0d", row, col), map_mem[pixel_index(row, col)],
           opix.data);
    end
    if (col == 0) begin
      rows_open++;
      if (rows_open > most_rows_open) begin
        most_rows_open = rows_open;
      end
      if (rows_open > LANES) begin
        fail($sformatf("rows in emission when row %0d starts", row), LANES, rows_open);
      end
    end
    if (col + 1 == width) begin
      rows_open--;
    end
    row_next[row]++;
    out_done++;
  endtask

  // Read position of a lane's emitter, row and next word
  task automatic emit_position(input int unsigned lane, output int unsigned row,
                               output int unsigned word);
    if (lane == LANE_A) begin
      row  = 32'(u_post.g_emit[LANE_A].u_emit.read_row_r);
      word = 32'(u_post.g_emit[LANE_A].u_emit.read_word_r);
    end else begin
      row  = 32'(u_post.g_emit[LANE_B].u_emit.read_row_r);
      word = 32'(u_post.g_emit[LANE_B].u_emit.read_word_r);
    end
  endtask

  // An emitter reads a row while it emits that row and, with the median on,
  // the rows above and below it. Each lane emits every second row in order.
  task automatic still_read(input int unsigned row, input int unsigned word, output bit ahead);
    int unsigned first;
    int unsigned last;
    int unsigned emit_row;
    int unsigned emit_word;
    first = ((desc.median_en || coarse) && row > 0) ? row - 1 : row;
    last  = ((desc.median_en || coarse) && row + 1 < height) ? row + 1 : row;
    ahead = 1'b0;
    for (int unsigned reader = first; reader <= last; reader++) begin
      emit_position(reader % LANES, emit_row, emit_word);
      if (emit_row < reader || (emit_row == reader && emit_word < word)) begin
        ahead = 1'b1;
      end
    end
  endtask

  // Flip one bit of a word that its row has written and an emitter will still
  // read. A word is flipped at most once per job, so two single flips never
  // meet in one SECDED word.
  task automatic inject();
    int unsigned row;
    int unsigned word;
    int unsigned bank;
    int unsigned written;
    longint key;
    bit ahead;
    if ((flips_done >= flips && (job_index > 0 || doubles_done >= double_flips)) || random_range(
            1, FLIP_PERIOD
        ) != 1) begin
      return;
    end
    bank = random_range(0, BANKS - 1);
    row = 32'(u_post.bank_row[bank]);
    written = 32'(u_post.bank_written[bank]);
    if (!u_post.bank_busy[bank] || row >= height || written == 0) begin
      return;
    end
    word = random_range(0, written - 1);
    key = longint'(row) * MAX_PIXELS + longint'(word);
    if (flipped_words.exists(key)) begin
      return;
    end
    still_read(row, word, ahead);
    if (!ahead) begin
      return;
    end
    flipped_words[key] = 1'b1;
    target_bank = bank;
    target_addr = word;
    target_bit = random_range(0, BANK_CODE_W - 1);
    ->flip_now;
    #0;
    if (flips_done < flips) begin
      flips_done++;
    end else begin
      // Second bit in the same SECDED word
      second_bit = random_range(0, SECDED_WORD_W - 2);
      if (second_bit >= target_bit % SECDED_WORD_W) begin
        second_bit++;
      end
      target_bit = target_bit - target_bit % SECDED_WORD_W + second_bit;
      ->flip_now;
      #0;
      doubles_done++;
      map_trusted = 1'b0;
    end
  endtask

  // Code word width of a lane RAM
  function automatic int unsigned lane_code_w(input int unsigned ram);
    int unsigned data_w;
    case (ram)
      LANE_RAM_INPUT: data_w = INPUT_DATA_W;
      LANE_RAM_PENDING: data_w = PENDING_DATA_W;
      default: data_w = RING_DATA_W;
    endcase
    return data_w + cnk_secded_pkg::secded_check_width(data_w);
  endfunction

  // Stored state of one lane's queue: RAM read address and words in the RAM
  task automatic queue_state(input int unsigned lane, input int unsigned ram,
                             output int unsigned read_addr, output int unsigned stored);
    if (lane == LANE_A && ram == LANE_RAM_INPUT) begin
      read_addr = 32'(u_post.g_fill[LANE_A].u_fill.u_buffer.read_addr_r);
      stored = 32'(u_post.g_fill[LANE_A].u_fill.u_buffer.stored_r);
    end else if (lane == LANE_A) begin
      read_addr = 32'(u_post.g_fill[LANE_A].u_fill.u_lr.u_pending.read_addr_r);
      stored = 32'(u_post.g_fill[LANE_A].u_fill.u_lr.u_pending.stored_r);
    end else if (ram == LANE_RAM_INPUT) begin
      read_addr = 32'(u_post.g_fill[LANE_B].u_fill.u_buffer.read_addr_r);
      stored = 32'(u_post.g_fill[LANE_B].u_fill.u_buffer.stored_r);
    end else begin
      read_addr = 32'(u_post.g_fill[LANE_B].u_fill.u_lr.u_pending.read_addr_r);
      stored = 32'(u_post.g_fill[LANE_B].u_fill.u_lr.u_pending.stored_r);
    end
  endtask

  // Ring slot that a lane reads at the next edge, if it reads one: the head
  // pixel is decided with a check
  task automatic ring_read_due(input int unsigned lane, output bit due,
                               output int unsigned slot);
    if (lane == LANE_A) begin
      due  = u_post.g_fill[LANE_A].u_fill.u_lr.decide && u_post.g_fill[LANE_A].u_fill.u_lr.pend_check;
      slot = 32'(u_post.g_fill[LANE_A].u_fill.u_lr.need_col) % LANE_RAM_WORDS;
    end else begin
      due  = u_post.g_fill[LANE_B].u_fill.u_lr.decide && u_post.g_fill[LANE_B].u_fill.u_lr.pend_check;
      slot = 32'(u_post.g_fill[LANE_B].u_fill.u_lr.need_col) % LANE_RAM_WORDS;
    end
  endtask

  // Flip one bit, or two bits of one code word, of a lane RAM word that will
  // still be read: a queue word between the RAM's read address and the last
  // write, or the ring slot of the winner read at the next edge. Singles go
  // into every job, doubles into the first one only. A word holds at most one
  // flip at a time.
  task automatic inject_lane();
    int unsigned lane;
    int unsigned ram;
    int unsigned addr;
    int unsigned read_addr;
    int unsigned stored;
    int unsigned code_w;
    int unsigned second;
    bit due;
    bit double_bit;
    if (lane_flips_done >= lane_flips
        && (job_index > 0 || lane_doubles_done >= lane_double_flips)) begin
      return;
    end
    if (random_range(1, FLIP_PERIOD) != 1) begin
      return;
    end
    double_bit = lane_flips_done >= lane_flips;
    ram = lane_turn % LANE_RAMS;
    lane = random_range(0, LANES - 1);
    if (ram == LANE_RAM_RING) begin
      ring_read_due(lane, due, addr);
      if (!due) begin
        return;
      end
    end else begin
      queue_state(lane, ram, read_addr, stored);
      if (stored == 0) begin
        return;
      end
      addr = (read_addr + random_range(0, stored - 1)) % LANE_RAM_WORDS;
    end
    if (lane_flipped[lane][ram][addr] != 0) begin
      return;
    end
    code_w = lane_code_w(ram);
    lane_target = lane;
    lane_target_ram = ram;
    lane_target_addr = addr;
    lane_target_bit = random_range(0, code_w - 1);
    ->lane_flip_now;
    #0;
    if (double_bit) begin
      second = random_range(0, code_w - 2);
      if (second >= lane_target_bit) begin
        second++;
      end
      lane_target_bit = second;
      ->lane_flip_now;
      #0;
      lane_flipped[lane][ram][addr] = 2;
      lane_doubles_done++;
      lane_doubles_of[ram]++;
      map_trusted = 1'b0;
    end else begin
      lane_flipped[lane][ram][addr] = 1;
      lane_flips_done++;
      lane_flips_of[ram]++;
    end
    lane_turn++;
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
    coarse = 1'b0;
    direct = 1'b0;
    direct_levels = 0;
    while ($fscanf(
        file, "%s %d\n", name, value
    ) == 2) begin
      if (name == "coarse") begin
        coarse = 1'(value);
      end else if (name == "default_start") begin
        desc.default_start = START_W'(value);
      end else if (name == "coarse_fine") begin
        desc.coarse_fine = 1'(value);
      end else if (name == "direct") begin
        direct = 1'(value);
      end else if (name == "levels") begin
        direct_levels = value;
      end else if (!set_feature_field(desc, name, value)) begin
        $display("TEST FAILED config=%s unknown config line '%s'", test_name, name);
        $finish;
      end
    end
    $fclose(file);
    width  = desc.width;
    height = desc.height;
    groups = desc.groups;
    levels = groups * GROUP_DISP;
    pixels = width * height;
    if (direct && direct_levels == 0) begin
      $display("TEST FAILED config=%s direct vectors without their levels", test_name);
      $finish;
    end
    if (pixels == 0 || groups == 0 || pixels > MAX_PIXELS
        || (!direct && pixels * levels > MAX_ELEMENTS)) begin
      $display("TEST FAILED config=%s vectors do not fit the bench (%0d x %0d x %0d)", test_name,
               width, height, levels);
      $finish;
    end
  endtask

  task automatic reset_job();
    phase = 0;
    slot_lane = LANE_A;
    slot_busy = 1'b0;
    issued = 0;
    credit_waits = 0;
    sel_done = 0;
    sel_latency = -1;
    rows_open = 0;
    most_rows_open = 0;
    out_done = 0;
    burst = 0;
    longest_burst = 0;
    stall_left = 0;
    burst_due = min_burst > 0;
    burst_stall = 1'b0;
    burst_window = 1'b0;
    corr_seen = 0;
    uncorr_seen = 0;
    flips_done = 0;
    doubles_done = 0;
    flipped_words.delete();
    lane_flips_done = 0;
    lane_doubles_done = 0;
    lane_corr_due = 0;
    lane_uncorr_due = 0;
    lane_turn = 0;
    for (int unsigned ram = 0; ram < LANE_RAMS; ram++) begin
      lane_flips_of[ram] = 0;
      lane_doubles_of[ram] = 0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned word = 0; word < LANE_RAM_WORDS; word++) begin
          lane_flipped[lane][ram][word] = 0;
        end
      end
    end
    map_trusted = 1'b1;
    right_done = 0;
    // A build without the left-right check need not give right winners, but
    // once one shows up every one must follow.
    rwin_due = FEATURES_BUILT[FEAT_LR];
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      next_row[lane] = lane;
      next_col[lane] = 0;
      sel_row[lane] = lane;
      sel_col[lane] = 0;
      right_row[lane] = lane;
      right_col[lane] = 0;
      credits[lane] = POST_CREDITS;
      credit_blocked[lane] = 1'b0;
      issue_cycle[lane].delete();
      direct_due[lane].delete();
      direct_pixel[lane].delete();
      disp_row[lane] = lane;
      disp_cols[lane] = 0;
      bench_right_row[lane] = lane;
      bench_right_col[lane] = 0;
    end
    for (int unsigned row = 0; row < height; row++) begin
      row_next[row] = 0;
    end
  endtask

  always @(negedge clk) begin
    if (selected) begin
      cycle <= cycle + 1;
      if (rst_n && !failed) begin
        check_sel();
        consume();
        corr_seen += 32'(post_ecc.corr);
        uncorr_seen += 32'(post_ecc.uncorr);
      end else begin
        opix_ready = 1'b0;
      end
      if (rst_n && !failed && feeding) begin
        inject();
        inject_lane();
        schedule();
        if (direct) begin
          drive_direct();
        end
      end else begin
        sgm <= '0;
        bench_disp <= '0;
        bench_rwin <= '0;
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
    sgm = '0;
    bench_disp = '0;
    bench_rwin = '0;
    coarse = 1'b0;
    direct = 1'b0;
    opix_ready = 1'b0;
    selected = $value$plusargs("bench=%s", bench_name) && bench_name == "post";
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
      if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 20;
      if (!$value$plusargs("stall_len=%d", stall_len)) stall_len = 1;
      if (!$value$plusargs("lane_b_delay=%d", lane_b_delay)) lane_b_delay = 0;
      if (!$value$plusargs("jobs=%d", jobs)) jobs = 1;
      if (!$value$plusargs("clear_after=%d", clear_after)) clear_after = 0;
      if (!$value$plusargs("min_credit_waits=%d", min_credit_waits)) min_credit_waits = 0;
      if (!$value$plusargs("flips=%d", flips)) flips = 0;
      if (!$value$plusargs("double_flips=%d", double_flips)) double_flips = 0;
      if (!$value$plusargs("lane_flips=%d", lane_flips)) lane_flips = 0;
      if (!$value$plusargs("lane_double_flips=%d", lane_double_flips)) lane_double_flips = 0;
      if (!$value$plusargs("min_burst=%d", min_burst)) min_burst = 0;
      if (!$value$plusargs("max_credit_waits=%d", max_credit_waits)) max_credit_waits = -1;
      if (!$value$plusargs("direct_latency=%d", direct_latency)) direct_latency = 30;
      if (stall_len == 0) stall_len = 1;
      void'($urandom(seed));
      random_state = seed ^ 32'h9e37_79b9;
      read_config();
      if (!direct) begin
        $readmemh({vectors, "/sum.hex"}, sum_mem, 0, pixels * levels - 1);
        $readmemh({vectors, "/invalid.hex"}, invalid_mem, 0, pixels * groups - 1);
      end
      $readmemh({vectors, "/pixel.hex"}, pixel_mem, 0, pixels - 1);
      $readmemh({vectors, "/map.hex"}, map_mem, 0, pixels - 1);
      $readmemh({vectors, "/rwin.hex"}, rwin_mem, 0, pixels - 1);
      run_jobs();
    end
  end

  // A job cut short by +clear_after ends in a clear once that many pixels came
  // out, and the following job must still be bit-exact.
  task automatic run_jobs();
    longint limit;
    bit cut;
    int unsigned checked_jobs;
    int unsigned reads;
    string mode_text;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    checked_jobs = 0;
    if ((double_flips > 0 || lane_double_flips > 0) && jobs < 2) begin
      fail("jobs with +double_flips or +lane_double_flips, one to corrupt and one to check", 2,
           jobs);
    end
    for (job_index = 0; job_index < jobs && !failed; job_index++) begin
      cut = (job_index == 0) && (clear_after > 0) && (jobs > 1);
      @(negedge clk);
      reset_job();
      start <= 1'b1;
      @(negedge clk);
      start   <= 1'b0;
      feeding <= 1'b1;
      job_start = cycle;
      limit = cycle + 4000 + longint'(lane_b_delay)
          + longint'(pixels) * LANE_CYCLES * (4 + longint'(stall_len));
      while (!failed && cycle < limit
             && (cut ? out_done < clear_after
                 : (out_done < pixels || sel_done < pixels || (rwin_due && right_done < pixels)))) begin
        @(negedge clk);
      end
      if (!failed && cycle >= limit) begin
        fail("watchdog, pixels out", cut ? clear_after : pixels, out_done);
      end
      feeding <= 1'b0;
      if (!cut) begin
        repeat (DRAIN_CYCLES) @(negedge clk);
        if (!failed && (issued != pixels || sel_done != pixels || out_done != pixels)) begin
          fail("pixels issued, selected and written", pixels, out_done);
        end
        if (!failed && rwin_due && right_done != pixels) begin
          fail("right winners out of cnk_sel", pixels, right_done);
        end
        if (!failed && opix_valid) begin
          fail("o_opix_valid after the last pixel", 0, 1);
        end
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          if (!failed && credits[lane] != int'(POST_CREDITS)) begin
            fail($sformatf("credits of lane %0d at the end", lane), POST_CREDITS, credits[lane]);
          end
        end
        // Tests of the credit loop must really run out of credits
        if (!failed && credit_waits < min_credit_waits) begin
          fail("slots without a credit", min_credit_waits, credit_waits);
        end
        // Tests of the credit count must never run out
        if (!failed && max_credit_waits >= 0 && credit_waits > max_credit_waits) begin
          fail("slots without a credit, at most", max_credit_waits, credit_waits);
        end
        // After a long stall the emitters must drain at one pixel per cycle
        if (!failed && longest_burst < min_burst) begin
          fail("longest run of pixels on consecutive cycles", min_burst, longest_burst);
        end
        // The median can read a disparity row for each of three output rows,
        // and the specification leaves open whether each read counts.
        reads = (desc.median_en || coarse) ? 3 : 1;
        if (!failed && flips_done != flips) begin
          fail("single-bit flips placed", flips, flips_done);
        end
        if (!failed && job_index == 0 && doubles_done != double_flips) begin
          fail("double-bit flips placed", double_flips, doubles_done);
        end
        if (!failed && lane_flips_done != lane_flips) begin
          fail("single-bit flips placed in the lane RAMs", lane_flips, lane_flips_done);
        end
        if (!failed && job_index == 0 && lane_doubles_done != lane_double_flips) begin
          fail("double-bit flips placed in the lane RAMs", lane_double_flips, lane_doubles_done);
        end
        // Every flipped lane RAM word is read at least once
        if (!failed && lane_corr_due < lane_flips_done) begin
          fail("reads of lane RAM words with a single flip", lane_flips_done, lane_corr_due);
        end
        if (!failed && lane_uncorr_due < lane_doubles_done) begin
          fail("reads of lane RAM words with a double flip", lane_doubles_done, lane_uncorr_due);
        end
        if (!failed && (uncorr_seen < doubles_done + lane_uncorr_due
            || uncorr_seen > reads * doubles_done + lane_uncorr_due)) begin
          fail("cnk_post o_ecc uncorrectable events", doubles_done + lane_uncorr_due, uncorr_seen);
        end
        if (!failed && (corr_seen < flips_done + lane_corr_due
            || corr_seen > reads * flips_done + lane_corr_due)) begin
          fail("cnk_post o_ecc corrected events", flips_done + lane_corr_due, corr_seen);
        end
        if (!failed) begin
          checked_jobs++;
          mode_text = "";
          if (direct) mode_text = ", winners driven by the bench";
          else if (coarse) mode_text = ", coarse pass";
          $display("tb_post job %0d: %0dx%0d, dmin %0d, %0d levels, %0d cycles, sel latency %0d%s",
                   job_index, width, height, desc.dmin, direct ? direct_levels : levels,
                   cycle - job_start, sel_latency, mode_text);
          $display("tb_post job %0d: %0d rows at most in emission, %0d slots without a credit",
                   job_index, most_rows_open, credit_waits);
          $display("tb_post job %0d: %0d single-bit errors placed, %0d corrected", job_index,
                   flips_done, corr_seen);
          $display("tb_post job %0d: %0d double-bit errors placed, %0d detected", job_index,
                   doubles_done, uncorr_seen);
          if (lane_flips + lane_double_flips > 0) begin
            $display("tb_post job %0d: lane RAMs, %0d single-bit errors (input %0d, pending %0d, ring %0d) read %0d times",
                     job_index, lane_flips_done,
                     lane_flips_of[LANE_RAM_INPUT], lane_flips_of[LANE_RAM_PENDING],
                     lane_flips_of[LANE_RAM_RING], lane_corr_due);
            $display("tb_post job %0d: lane RAMs, %0d double-bit errors (input %0d, pending %0d, ring %0d) read %0d times",
                     job_index, lane_doubles_done,
                     lane_doubles_of[LANE_RAM_INPUT], lane_doubles_of[LANE_RAM_PENDING],
                     lane_doubles_of[LANE_RAM_RING], lane_uncorr_due);
          end
          $display("tb_post job %0d: %0d pixels at most on consecutive cycles", job_index,
                   longest_burst);
        end
      end else if (!failed) begin
        $display("tb_post job %0d: cleared after %0d of %0d pixels", job_index, out_done, pixels);
      end
      clear <= 1'b1;
      @(negedge clk);
      clear <= 1'b0;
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
