// Register block and sequencer bench. cnk_csr and cnk_safe run against a
// stand-in for the datapath whose behaviour for each job is read from the
// job's P2 table (layout in cnk_csr_bench.h), while C sequences drive
// the registers through cnk_apb_host. The bench computes its own signatures
// and ECC counts and checks every status entry that the sequencer pushes.
// Bench processes hand values to each other in the same time step on purpose,
// and the stand-in reads only a few descriptor fields.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module tb_csr;

  import cnk_pkg::*;

  // Stand-in modes, P2 byte 2
  localparam int MODE_NORMAL = 0;
  localparam int MODE_RD_SLVERR = 1;
  localparam int MODE_RD_DECERR = 2;
  localparam int MODE_WR_SLVERR = 3;
  localparam int MODE_WR_DECERR = 4;
  localparam int MODE_HANG = 5;
  localparam int MODE_STUCK = 6;
  localparam int MODE_MEET_ABORT = 7;
  localparam int MODE_ECC = 8;

  // Two-pass options, P2 byte 7: record mismatch (eight-path) or a damaged
  // guide beat (384-level), the pass of the event or hang, a long switch that
  // an abort or a bench command ends early, and the lane of the damaged beat
  localparam int P2_EIGHT = 7;
  localparam int EIGHT_REC_MISMATCH = 0;
  localparam int EIGHT_PASS_LSB = 1;
  localparam int EIGHT_LONG_SWITCH = 3;
  localparam int GUIDE_DAMAGE_LANE = 4;
  localparam int PASS_FORWARD = 0;
  localparam int PASS_REVERSE = 1;
  localparam int PASS_SWITCH = 2;
  localparam int LONG_SWITCH_FACTOR = 16;

  // Where a job ended, for the bench command
  localparam int END_NONE = 0;
  localparam int END_REVERSE = 1;
  localparam int END_SWITCH = 2;
  localparam int END_FORWARD = 3;

  // Bench commands from the C side
  localparam int CMD_RESET = 1;
  localparam int CMD_IRQ = 2;
  localparam int CMD_CYCLE = 3;
  localparam int CMD_RESET_ACCESS = 4;
  localparam int CMD_ABORT_AT_PUSH = 5;
  localparam int CMD_ABORT_AT_POP = 6;
  localparam int CMD_PUSHES = 7;
  localparam int CMD_RELEASE = 8;
  localparam int CMD_END_PHASE = 9;

  localparam logic [11:0] ABORT_OFFSET = 12'h01C;
  localparam int MAX_TAP_BYTES = 64;
  localparam int MAX_MAP_ROWS = 6;
  localparam int MAX_MAP_COLS = 8;
  localparam int MAX_GUIDE_ROWS = 4;
  localparam int MAX_GUIDE_BEATS = 2;
  // Guide beats of the fine pass end this many cycles before the map does, so
  // that the read sums have settled, as they have in a real fine pass
  localparam int GUIDE_SETTLE = 16;

  import "DPI-C" context function int cnk_hal_bench_poll(
    output int code,
    output int arg
  );
  import "DPI-C" context function void cnk_hal_bench_complete(input int result);

  logic selected;
  logic clk;
  logic rst_n;
  longint cycle;
  int errors;
  int max_cycles;
  int seed;
  string test_name;
  string vectors;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // Between the units
  logic head_valid;
  cnk_desc_t head_desc;
  logic head_ok;
  logic head_pop;
  logic stop;
  logic abort_req;
  logic [7:0] abort_tag;
  logic stat_room;
  logic stat_push;
  cnk_status_t stat_entry;
  logic busy;
  logic idle;
  logic halted;
  logic [7:0] run_tag;
  logic [ECC_SOURCES-1:0][ECC_COUNT_W-1:0] ecc_corr_count;
  logic [ECC_SOURCES-1:0][ECC_COUNT_W-1:0] ecc_uncorr_count;
  logic ecc_clear;
  logic ecc_event;
  cnk_desc_t desc;
  logic start;
  logic clear;
  logic stop_issue;
  logic rev;
  logic coarse;
  cnk_desc_t core_desc;
  cnk_beat_t [LANES-1:0] guide_beat;

  // Stand-in outputs
  logic rd_idle;
  cnk_axi_err_t rd_err;
  logic wr_idle;
  cnk_axi_err_t wr_err;
  logic map_done;
  cnk_ecc_evt_t [ECC_SOURCES-1:0] ecc;
  logic left_fire;
  cnk_rpix_t left_pix;
  logic right_fire;
  cnk_rpix_t right_pix;
  logic opix_fire;
  cnk_opix_t opix;
  logic rec_mismatch;

  cnk_apb_host u_host (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  cnk_csr u_csr (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_psel            (psel),
      .i_penable         (penable),
      .i_pwrite          (pwrite),
      .i_paddr           (paddr),
      .i_pwdata          (pwdata),
      .i_pstrb           (pstrb),
      .i_pprot           (pprot),
      .o_prdata          (prdata),
      .o_pready          (pready),
      .o_pslverr         (pslverr),
      .o_head_valid      (head_valid),
      .o_head_desc       (head_desc),
      .o_head_ok         (head_ok),
      .i_head_pop        (head_pop),
      .o_stop            (stop),
      .o_abort_req       (abort_req),
      .o_abort_tag       (abort_tag),
      .o_stat_room       (stat_room),
      .i_stat_push       (stat_push),
      .i_stat_entry      (stat_entry),
      .i_busy            (busy),
      .i_idle            (idle),
      .i_halted          (halted),
      .i_run_tag         (run_tag),
      .i_ecc_corr_count  (ecc_corr_count),
      .i_ecc_uncorr_count(ecc_uncorr_count),
      .i_ecc_event       (ecc_event),
      .o_ecc_clear       (ecc_clear),
      .o_irq             (irq)
  );

  cnk_safe u_safe (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_head_valid      (head_valid),
      .i_head_desc       (head_desc),
      .i_head_ok         (head_ok),
      .o_head_pop        (head_pop),
      .i_stop            (stop),
      .i_abort_req       (abort_req),
      .i_abort_tag       (abort_tag),
      .i_stat_room       (stat_room),
      .o_stat_push       (stat_push),
      .o_stat_entry      (stat_entry),
      .o_busy            (busy),
      .o_idle            (idle),
      .o_halted          (halted),
      .o_run_tag         (run_tag),
      .o_desc            (desc),
      .o_start           (start),
      .o_clear           (clear),
      .o_stop_issue      (stop_issue),
      .o_rev             (rev),
      .o_core_desc       (core_desc),
      .o_coarse          (coarse),
      .i_rd_idle         (rd_idle),
      .i_rd_err          (rd_err),
      .i_wr_idle         (wr_idle),
      .i_wr_err          (wr_err),
      .i_map_done        (map_done),
      .i_ecc             (ecc),
      .i_ecc_clear       (ecc_clear),
      .o_ecc_corr_count  (ecc_corr_count),
      .o_ecc_uncorr_count(ecc_uncorr_count),
      .o_ecc_event       (ecc_event),
      .i_rect_left_fire  (left_fire),
      .i_rect_left_pix   (left_pix),
      .i_rect_right_fire (right_fire),
      .i_rect_right_pix  (right_pix),
      .i_opix_fire       (opix_fire),
      .i_opix            (opix),
      .i_rec_mismatch    (rec_mismatch),
      .i_rec_beat        (guide_beat)
  );

  // Reference CRC, bit by bit
  function automatic logic [31:0] crc_byte(logic [31:0] crc, logic [7:0] data);
    crc = crc ^ {24'b0, data};
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return crc;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) begin
      $display("bench error at cycle %0d (test %s, seed %0d): %s", cycle, test_name, seed, what);
    end
  endtask

  // Clock, only for this bench
  initial begin
    clk = 1'b0;
    selected = $test$plusargs("bench=csr");
    if (selected) begin
      forever #1 clk = ~clk;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(max_cycles)) begin
      $display("TEST FAILED csr %s seed %0d: cycle watchdog, no end after %0d cycles", test_name,
               seed, max_cycles);
      $finish;
    end
  end

  // Reset from the bench or from a C command
  int   reset_left;
  int   reset_requests;
  int   reset_served;
  int   reset_length;
  logic rst_prev;
  logic reset_access_hit;

  always @(posedge clk) begin
    if (reset_requests != reset_served) begin
      reset_served <= reset_requests;
      reset_left   <= reset_length;
      rst_n        <= 1'b0;
    end else if (reset_left > 0) begin
      rst_n <= 1'b0;
      reset_left <= reset_left - 1;
    end else begin
      rst_n <= 1'b1;
    end
    rst_prev <= rst_n;
  end

  // The access phase that ends in the first cycle out of reset
  always @(negedge clk) begin
    if (!rst_n) begin
      reset_access_hit <= 1'b0;
    end else if (!rst_prev && psel && penable && pready) begin
      reset_access_hit <= 1'b1;
    end
    if (!rst_n && pready) begin
      fail("PREADY high during reset");
    end
  end

  // Stand-in for the datapath and the DMA units
  logic active;
  int job_cycle;
  int run_length;
  int mode;
  int event_cycle;
  int drain_cycles;
  int drain_count;
  int meet_offset;
  int ecc_source;
  logic [ECC_EVT_W-1:0] ecc_corr;
  logic [ECC_EVT_W-1:0] ecc_uncorr;
  logic [31:0] err_addr;
  logic second_error;
  logic dma_busy;
  logic release_pending;
  logic release_command;
  logic abort_setup;
  logic abort_access;
  logic meet_release;
  logic [31:0] left_crc;
  logic [31:0] right_crc;
  int left_left;
  int right_left;
  int map_rows;
  int map_cols;
  int row_next_col[MAX_MAP_ROWS];
  logic [31:0] row_crc[MAX_MAP_ROWS];
  int low_row;
  logic taps_done;

  // Passes of an eight-path job
  logic job_open;
  logic pass_first;
  int job_starts;
  int event_pass;
  logic long_switch;
  int switch_count;
  logic first_done;
  logic first_drained;
  logic hang_now;
  logic event_now;
  int end_phase;

  // Guide of a 384-level job: beats written in the coarse pass, the beats
  // each lane receives in the fine pass, and the bench's own signatures
  int guide_rows;
  int guide_beats;
  logic [15:0] guide_pix[MAX_GUIDE_ROWS][8*MAX_GUIDE_BEATS];
  int guide_next_col[MAX_GUIDE_ROWS];
  int guide_low_row;
  logic guide_written;
  int guide_sent[LANES];
  int guide_quiet;
  logic guide_damage;
  int guide_damage_lane;
  int guide_damage_beat;
  logic [63:0] guide_write_sum;
  logic [63:0] guide_read_sum[LANES];

  // Expected values of the job that ends next
  logic [7:0] expect_tag;
  logic [31:0] expect_crc_left;
  logic [31:0] expect_crc_right;
  logic [31:0] expect_crc_map;
  logic [31:0] expect_err_addr;
  logic expect_corrupt;

  // Guide signature term of one beat: CRC-32 of the 16 beat bytes, then 8n
  // and j as 16-bit little-endian numbers, squared
  function automatic logic [63:0] guide_term(logic [127:0] data, int beat, int row);
    logic [31:0] crc = '1;
    logic [31:0] value;
    for (int b = 0; b < 16; b++) begin
      crc = crc_byte(crc, data[8*b+:8]);
    end
    crc = crc_byte(crc, 8'(8 * beat));
    crc = crc_byte(crc, 8'((8 * beat) >> 8));
    crc = crc_byte(crc, 8'(row));
    crc = crc_byte(crc, 8'(row >> 8));
    value = ~crc;
    return 64'(value) * 64'(value);
  endfunction

  function automatic logic [127:0] guide_data(int row, int beat);
    logic [127:0] data;
    for (int k = 0; k < 8; k++) begin
      data[16*k+:16] = guide_pix[row][8*beat+k];
    end
    return data;
  endfunction

  // Pass descriptor of the core units, from the interface rules
  function automatic cnk_desc_t expected_core(cnk_desc_t job, logic coarse_pass);
    cnk_desc_t pass = job;
    if (coarse_pass) begin
      pass.width = job.width / 2;
      pass.height = job.height / 2;
      pass.dmin = job.dmin / 2;
      pass.groups = 2'd3;
      pass.subpix_en = 1'b0;
      pass.median_en = 1'b0;
      pass.eight_path = 1'b0;
      pass.coarse_fine = 1'b0;
      pass.map_base = job.scratch_base;
      pass.map_stride = job.scratch_stride;
    end
    return pass;
  endfunction

  function automatic logic [31:0] fold_rows(int rows);
    logic [31:0] crc = '1;
    for (int r = 0; r < rows; r++) begin
      for (int b = 0; b < 4; b++) begin
        crc = crc_byte(crc, row_crc[r][8*b+:8]);
      end
    end
    return ~crc;
  endfunction

  always @(posedge clk) begin
    left_fire <= 1'b0;
    right_fire <= 1'b0;
    opix_fire <= 1'b0;
    rd_err <= '0;
    wr_err <= '0;
    ecc <= '0;
    guide_beat <= '0;
    if (rst_n && stat_push && job_open) begin
      job_open  <= 1'b0;
      end_phase <= !pass_first ? END_FORWARD : (first_done ? END_SWITCH : END_REVERSE);
    end
    if (!rst_n) begin
      active <= 1'b0;
      dma_busy <= 1'b0;
      map_done <= 1'b0;
      release_pending <= 1'b0;
      job_open <= 1'b0;
      pass_first <= 1'b0;
      rec_mismatch <= 1'b0;
      end_phase <= END_NONE;
    end else if (start) begin
      if (core_desc !== expected_core(desc, coarse)) begin
        fail($sformatf("tag %0d: pass descriptor wrong at a start, coarse %0b", desc.tag, coarse));
      end
      if (!job_open) begin
        // Job start: the pass flags repeat the mode
        if (rev !== desc.eight_path || coarse !== desc.coarse_fine) begin
          fail($sformatf(
               "tag %0d: o_rev %0b o_coarse %0b at the job start, modes %0b %0b",
               desc.tag,
               rev,
               coarse,
               desc.eight_path,
               desc.coarse_fine
               ));
        end
        if (desc.coarse_fine) begin
          automatic int rows = $urandom_range(MAX_GUIDE_ROWS, 1);
          automatic int beats = $urandom_range(MAX_GUIDE_BEATS, 1);
          guide_rows <= rows;
          guide_beats <= beats;
          guide_damage_beat <= $urandom_range(rows * beats - 1);
        end
        for (int r = 0; r < MAX_GUIDE_ROWS; r++) begin
          guide_next_col[r] <= 0;
        end
        guide_low_row <= 0;
        guide_written <= 1'b0;
        guide_sent[0] <= 0;
        guide_sent[1] <= 0;
        guide_quiet <= 0;
        guide_damage <= desc.coarse_fine && desc.p2[P2_EIGHT][EIGHT_REC_MISMATCH];
        guide_damage_lane <= int'(desc.p2[P2_EIGHT][GUIDE_DAMAGE_LANE]);
        guide_write_sum <= '0;
        guide_read_sum[0] <= '0;
        guide_read_sum[1] <= '0;
        job_starts <= 1;
        first_done <= 1'b0;
        first_drained <= 1'b0;
        expect_tag <= desc.tag;
        expect_err_addr <= 0;
        expect_corrupt <= 1'b0;
        rec_mismatch <= desc.p2[P2_EIGHT][EIGHT_REC_MISMATCH];
      end else begin
        // Forward pass of an eight-path job or fine pass of a 384-level job
        if (rev !== 1'b0 || coarse !== 1'b0 || !(desc.eight_path || desc.coarse_fine)) begin
          fail($sformatf(
               "tag %0d: second start with o_rev %0b o_coarse %0b, modes %0b %0b",
               desc.tag,
               rev,
               coarse,
               desc.eight_path,
               desc.coarse_fine
               ));
        end
        if (desc.coarse_fine && !guide_written) begin
          fail($sformatf("tag %0d: fine pass started before every guide row was written",
                         desc.tag));
        end
        if (!first_done || !first_drained) begin
          fail($sformatf("tag %0d: forward pass started before the reverse pass ended", desc.tag));
        end
        job_starts <= job_starts + 1;
      end
      job_open <= 1'b1;
      pass_first <= rev || coarse;
      event_pass <= int'(desc.p2[P2_EIGHT][EIGHT_PASS_LSB+:2]);
      long_switch <= desc.p2[P2_EIGHT][EIGHT_LONG_SWITCH];
      switch_count <= 0;
      active <= 1'b1;
      dma_busy <= 1'b1;
      map_done <= 1'b0;
      job_cycle <= 0;
      run_length <= int'({desc.p2[1], desc.p2[0]});
      mode <= int'(desc.p2[2]);
      event_cycle <= int'({desc.p2[4], desc.p2[3]});
      drain_cycles <= int'(desc.p2[5]);
      drain_count <= 0;
      meet_offset <= int'(signed'(desc.p2[6]));
      err_addr <= {desc.p2[11], desc.p2[10], desc.p2[9], desc.p2[8]};
      second_error <= desc.p2[12] != 0;
      ecc_source <= int'(desc.p2[13]) % ECC_SOURCES;
      ecc_corr <= desc.p2[14][ECC_EVT_W-1:0];
      ecc_uncorr <= desc.p2[15][ECC_EVT_W-1:0];
      release_pending <= 1'b0;
      left_crc <= '1;
      right_crc <= '1;
      left_left <= $urandom_range(MAX_TAP_BYTES);
      right_left <= $urandom_range(MAX_TAP_BYTES);
      map_rows <= $urandom_range(MAX_MAP_ROWS, 1);
      map_cols <= $urandom_range(MAX_MAP_COLS, 1);
      for (int r = 0; r < MAX_MAP_ROWS; r++) begin
        row_next_col[r] <= 0;
        row_crc[r] <= '1;
      end
      low_row   <= 0;
      taps_done <= 1'b0;
    end else if (clear) begin
      active   <= 1'b0;
      dma_busy <= 1'b0;
      map_done <= 1'b0;
    end else if (active) begin
      job_cycle <= job_cycle + 1;
      if (pass_first && stop_issue) begin
        switch_count <= switch_count + 1;
      end
      if ((rev || coarse) !== pass_first) begin
        fail($sformatf("tag %0d: o_rev or o_coarse moved within a pass", desc.tag));
      end

      // The first pass fires the rectifier taps with data that no signature
      // may take. The reverse pass also fires random output pixels, while the
      // output pixels of the coarse pass are guide rows.
      if (pass_first && !stop_issue && job_cycle < run_length) begin
        left_fire <= $urandom_range(1) == 1;
        left_pix <= cnk_rpix_t'($urandom);
        right_fire <= $urandom_range(1) == 1;
        right_pix <= cnk_rpix_t'($urandom);
        if (!desc.coarse_fine) begin
          opix_fire <= $urandom_range(1) == 1;
          opix <= '{
              row: ROW_W'($urandom_range(MAX_MAP_ROWS - 1)),
              col: COL_W'($urandom_range(MAX_MAP_COLS - 1)),
              last: $urandom_range(1) == 1,
              data: 16'($urandom)
          };
        end
      end

      // Guide rows of the coarse pass, two rows in flight, either may lead
      if (pass_first && desc.coarse_fine && !stop_issue && !guide_written) begin
        automatic int cols = 8 * guide_beats;
        if ($urandom_range(1) == 1 && guide_low_row < guide_rows) begin
          automatic int row = guide_low_row;
          automatic logic [15:0] data = 16'($urandom);
          if (guide_low_row + 1 < guide_rows && guide_next_col[guide_low_row+1] < cols &&
              ($urandom_range(1) == 1 || guide_next_col[guide_low_row] >= cols)) begin
            row = guide_low_row + 1;
          end
          if (guide_next_col[row] < cols) begin
            automatic int col = guide_next_col[row];
            opix_fire <= 1'b1;
            opix <= '{row: ROW_W'(row), col: COL_W'(col), last: col == cols - 1, data: data};
            guide_pix[row][col] <= data;
            guide_next_col[row] <= col + 1;
            if (col % 8 == 7) begin
              automatic logic [127:0] beat_data = guide_data(row, col / 8);
              beat_data[127:112] = data;
              guide_write_sum <= guide_write_sum + guide_term(beat_data, col / 8, row);
            end
            if (row == guide_low_row && col == cols - 1) begin
              guide_low_row <= guide_low_row + 1;
            end
          end
        end else if (guide_low_row < guide_rows && guide_next_col[guide_low_row] >= cols) begin
          guide_low_row <= guide_low_row + 1;
        end
        if (guide_low_row >= guide_rows) begin
          guide_written <= 1'b1;
        end
      end

      // Guide beats of the fine pass, every guide row to both lanes in order,
      // one beat damaged in one lane on request
      if (!pass_first && desc.coarse_fine && !stop_issue) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (guide_sent[lane] < guide_rows * guide_beats && $urandom_range(1) == 1) begin
            automatic int index = guide_sent[lane];
            automatic int row = index / guide_beats;
            automatic int beat = index % guide_beats;
            automatic logic [127:0] data = guide_data(row, beat);
            if (guide_damage && lane == guide_damage_lane && index == guide_damage_beat) begin
              data[$urandom_range(127)] ^= 1'b1;
            end
            guide_beat[lane] <= '{
                valid: 1'b1,
                row: ROW_W'(row),
                word: WORD_W'(beat),
                data: data
            };
            guide_read_sum[lane] <= guide_read_sum[lane] + guide_term(data, beat, row);
            guide_sent[lane] <= index + 1;
          end
        end
        if (guide_sent[0] == guide_rows * guide_beats && guide_sent[1] == guide_rows * guide_beats)
        begin
          guide_quiet <= guide_quiet + 1;
        end
      end

      // Signature taps while the job streams
      if (!pass_first && !stop_issue && !taps_done) begin
        if (left_left > 0 && $urandom_range(1) == 1) begin
          automatic logic two = (left_left > 1) && ($urandom_range(1) == 1);
          automatic logic [7:0] pix0 = 8'($urandom);
          automatic logic [7:0] pix1 = 8'($urandom);
          automatic logic [31:0] crc = crc_byte(left_crc, pix0);
          if (two) crc = crc_byte(crc, pix1);
          left_fire <= 1'b1;
          left_pix  <= '{two: two, flag0: 1'b0, pix0: pix0, flag1: 1'b0, pix1: pix1};
          left_crc  <= crc;
          left_left <= left_left - (two ? 2 : 1);
        end
        if (right_left > 0 && $urandom_range(1) == 1) begin
          automatic logic two = (right_left > 1) && ($urandom_range(1) == 1);
          automatic logic [7:0] pix0 = 8'($urandom);
          automatic logic [7:0] pix1 = 8'($urandom);
          automatic logic [31:0] crc = crc_byte(right_crc, pix0);
          if (two) crc = crc_byte(crc, pix1);
          right_fire <= 1'b1;
          right_pix  <= '{two: two, flag0: 1'b0, pix0: pix0, flag1: 1'b0, pix1: pix1};
          right_crc  <= crc;
          right_left <= right_left - (two ? 2 : 1);
        end

        // Output pixels: rows low_row and low_row + 1 in flight, either may lead
        if ($urandom_range(1) == 1 && low_row < map_rows) begin
          automatic int row = low_row;
          automatic logic [15:0] data = 16'($urandom);
          automatic logic [31:0] crc;
          if (low_row + 1 < map_rows && row_next_col[low_row+1] < map_cols && ($urandom_range(
                  1
              ) == 1 || row_next_col[low_row] >= map_cols)) begin
            row = low_row + 1;
          end
          if (row_next_col[row] < map_cols) begin
            crc = crc_byte(crc_byte(row_crc[row], data[7:0]), data[15:8]);
            opix_fire <= 1'b1;
            opix <= '{
                row: ROW_W'(row),
                col: COL_W'(row_next_col[row]),
                last: row_next_col[row] == map_cols - 1,
                data: data
            };
            row_next_col[row] <= row_next_col[row] + 1;
            row_crc[row] <= (row_next_col[row] == map_cols - 1) ? ~crc : crc;
            if (row == low_row && row_next_col[row] == map_cols - 1) begin
              low_row <= low_row + 1;
            end
          end
        end else if (low_row < map_rows && row_next_col[low_row] >= map_cols) begin
          low_row <= low_row + 1;
        end
        if (left_left == 0 && right_left == 0 && low_row >= map_rows) begin
          taps_done <= 1'b1;
          expect_crc_left <= ~left_crc;
          expect_crc_right <= ~right_crc;
          expect_crc_map <= fold_rows(map_rows);
        end
      end

      // Completion, the reverse pass without signature taps
      if ((taps_done || pass_first) && job_cycle >= run_length && !hang_now &&
          (!desc.coarse_fine || (pass_first ? guide_written : guide_quiet >= GUIDE_SETTLE))) begin
        map_done <= 1'b1;
      end
      if (pass_first && map_done) begin
        first_done <= 1'b1;
      end

      // Injected events
      if (event_now) begin
        case (mode)
          MODE_RD_SLVERR, MODE_RD_DECERR: begin
            rd_err <= '{
                valid: 1'b1,
                resp: (mode == MODE_RD_SLVERR) ? AXI_RESP_SLVERR : AXI_RESP_DECERR,
                addr: err_addr
            };
            expect_err_addr <= err_addr;
          end
          MODE_WR_SLVERR, MODE_WR_DECERR: begin
            wr_err <= '{
                valid: 1'b1,
                resp: (mode == MODE_WR_SLVERR) ? AXI_RESP_SLVERR : AXI_RESP_DECERR,
                addr: err_addr
            };
            expect_err_addr <= err_addr;
          end
          MODE_ECC: begin
            ecc[ecc_source] <= '{corr: ecc_corr, uncorr: ecc_uncorr};
            expect_corrupt  <= ecc_uncorr != 0;
          end
          default: ;
        endcase
      end

      // Drain of the DMA stand-in
      if (stop_issue && dma_busy) begin
        drain_count <= drain_count + 1;
        if (second_error && drain_count == 0) begin
          rd_err <= '{valid: 1'b1, resp: AXI_RESP_DECERR, addr: err_addr + 32'h100};
        end
        if (mode == MODE_MEET_ABORT) begin
          if (meet_release || release_pending || release_command) begin
            dma_busy <= 1'b0;
          end else if (meet_offset == 1 && abort_access) begin
            release_pending <= 1'b1;
          end
        end else if (pass_first && long_switch) begin
          if (abort_access || release_command ||
              drain_count >= LONG_SWITCH_FACTOR * drain_cycles) begin
            dma_busy <= 1'b0;
            first_drained <= 1'b1;
          end
        end else if (mode != MODE_STUCK && drain_count >= drain_cycles) begin
          dma_busy <= 1'b0;
          first_drained <= pass_first;
        end
      end
    end
  end

  // An abort meeting completion. Offset -1 lets the DMA units go idle in the
  // ABORT setup phase, 0 in its access phase, 1 one cycle after it and 2 only
  // on a bench command.
  assign abort_setup = psel && !penable && pwrite && paddr == ABORT_OFFSET;
  assign abort_access = psel && penable && pwrite && paddr == ABORT_OFFSET;
  assign meet_release = active && dma_busy && stop_issue && mode == MODE_MEET_ABORT &&
      ((meet_offset == -1 && abort_setup) || (meet_offset == 0 && abort_access));
  assign rd_idle = !dma_busy || meet_release;
  assign wr_idle = rd_idle;

  // A hang and an event each belong to one pass or to the switch
  assign hang_now = (mode == MODE_HANG) &&
      (pass_first ? (event_pass == PASS_REVERSE) : (event_pass == PASS_FORWARD));
  assign event_now = pass_first ?
      ((event_pass == PASS_REVERSE && job_cycle == event_cycle) ||
       (event_pass == PASS_SWITCH && stop_issue && switch_count == event_cycle)) :
      (event_pass == PASS_FORWARD && job_cycle == event_cycle);

  // Status checks against the bench's own record
  int pushes;
  int abort_at_push;
  int abort_at_pop;

  always @(negedge clk) begin
    if (rst_n && stat_push) begin
      pushes++;
      if (abort_req && abort_tag == stat_entry.tag) begin
        abort_at_push++;
      end
      case (stat_entry.cause)
        CAUSE_BAD_DESC, CAUSE_NOT_STARTED: begin
          if (stat_entry.eight_path != head_desc.eight_path ||
              stat_entry.coarse_fine != head_desc.coarse_fine) begin
            fail($sformatf(
                 "tag %0d cause %0d: mode bit %0b, descriptor %0b",
                 stat_entry.tag,
                 stat_entry.cause,
                 stat_entry.eight_path,
                 head_desc.eight_path
                 ));
          end
          if (stat_entry.crc_left != 0 || stat_entry.crc_right != 0 || stat_entry.crc_map != 0 ||
              stat_entry.err_addr != 0 || stat_entry.corrupt || stat_entry.abort_applied ||
              stat_entry.rec_mismatch || stat_entry.guide_mismatch) begin
            fail($sformatf(
                 "tag %0d cause %0d: entry not zero (err_addr 0x%08h crc 0x%08h)",
                 stat_entry.tag,
                 stat_entry.cause,
                 stat_entry.err_addr,
                 stat_entry.crc_left
                 ));
          end
        end
        default: begin
          automatic
          logic
          expect_rec = desc.eight_path && rec_mismatch && stat_entry.cause == CAUSE_OK;
          automatic
          logic
          expect_guide = desc.coarse_fine && stat_entry.cause == CAUSE_OK &&
              (guide_read_sum[0] != guide_write_sum || guide_read_sum[1] != guide_write_sum);
          if (stat_entry.guide_mismatch != expect_guide ||
              stat_entry.coarse_fine != desc.coarse_fine) begin
            fail($sformatf(
                 "tag %0d guide mismatch %0b mode %0b, expected %0b and %0b",
                 expect_tag,
                 stat_entry.guide_mismatch,
                 stat_entry.coarse_fine,
                 expect_guide,
                 desc.coarse_fine
                 ));
          end
          if (desc.coarse_fine && stat_entry.cause == CAUSE_OK && guide_damage && !expect_guide)
          begin
            fail($sformatf("tag %0d: the damaged guide beat left the bench's sums equal",
                           expect_tag));
          end
          if (stat_entry.tag != expect_tag) begin
            fail($sformatf("status tag expected %0d got %0d", expect_tag, stat_entry.tag));
          end
          if (stat_entry.corrupt != (expect_corrupt || expect_rec || expect_guide)) begin
            fail($sformatf(
                 "tag %0d corrupt expected %0d got %0d",
                 expect_tag,
                 expect_corrupt || expect_rec || expect_guide,
                 stat_entry.corrupt
                 ));
          end
          if (stat_entry.rec_mismatch != expect_rec || stat_entry.eight_path != desc.eight_path)
          begin
            fail($sformatf(
                 "tag %0d record mismatch %0b mode %0b, expected %0b and %0b",
                 expect_tag,
                 stat_entry.rec_mismatch,
                 stat_entry.eight_path,
                 expect_rec,
                 desc.eight_path
                 ));
          end
          if (stat_entry.cause == CAUSE_OK && (desc.eight_path || desc.coarse_fine) &&
              (job_starts != 2 || pass_first)) begin
            fail($sformatf(
                 "tag %0d: two-pass job ended OK after %0d starts", expect_tag, job_starts));
          end
          if (stat_entry.cause == CAUSE_OK) begin
            if (stat_entry.crc_left != expect_crc_left) begin
              fail($sformatf(
                   "tag %0d crc_left expected 0x%08h got 0x%08h",
                   expect_tag,
                   expect_crc_left,
                   stat_entry.crc_left
                   ));
            end
            if (stat_entry.crc_right != expect_crc_right) begin
              fail($sformatf(
                   "tag %0d crc_right expected 0x%08h got 0x%08h",
                   expect_tag,
                   expect_crc_right,
                   stat_entry.crc_right
                   ));
            end
            if (stat_entry.crc_map != expect_crc_map) begin
              fail($sformatf(
                   "tag %0d crc_map expected 0x%08h got 0x%08h",
                   expect_tag,
                   expect_crc_map,
                   stat_entry.crc_map
                   ));
            end
          end
          if ((stat_entry.cause == CAUSE_SLVERR || stat_entry.cause == CAUSE_DECERR) &&
              stat_entry.err_addr != expect_err_addr) begin
            fail($sformatf(
                 "tag %0d err_addr expected 0x%08h got 0x%08h",
                 expect_tag,
                 expect_err_addr,
                 stat_entry.err_addr
                 ));
          end
        end
      endcase
    end
    if (rst_n && head_pop && abort_req && abort_tag == head_desc.tag) begin
      abort_at_pop++;
    end
  end

  // ECC counters against a bench model
  int ecc_model_corr  [ECC_SOURCES];
  int ecc_model_uncorr[ECC_SOURCES];

  always @(posedge clk) begin
    for (int s = 0; s < ECC_SOURCES; s++) begin
      if (!rst_n) begin
        ecc_model_corr[s]   <= 0;
        ecc_model_uncorr[s] <= 0;
      end else begin
        if (ecc_clear) begin
          ecc_model_corr[s]   <= int'(ecc[s].corr);
          ecc_model_uncorr[s] <= int'(ecc[s].uncorr);
        end else begin
          ecc_model_corr[s] <= (ecc_model_corr[s] + int'(ecc[s].corr) > 65535) ? 65535 :
              ecc_model_corr[s] + int'(ecc[s].corr);
          ecc_model_uncorr[s] <= (ecc_model_uncorr[s] + int'(ecc[s].uncorr) > 65535) ? 65535 :
              ecc_model_uncorr[s] + int'(ecc[s].uncorr);
        end
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < ECC_SOURCES; s++) begin
        if (int'(ecc_corr_count[s]) != ecc_model_corr[s] ||
            int'(ecc_uncorr_count[s]) != ecc_model_uncorr[s]) begin
          fail($sformatf(
               "ECC source %0d expected %0d/%0d got %0d/%0d",
               s,
               ecc_model_corr[s],
               ecc_model_uncorr[s],
               ecc_corr_count[s],
               ecc_uncorr_count[s]
               ));
        end
      end
    end
  end

  // Commands from the C sequence
  always @(posedge clk) begin
    int code;
    int arg;
    if (start || !rst_n) begin
      release_command <= 1'b0;
    end
    if (selected && cnk_hal_bench_poll(code, arg) != 0) begin
      case (code)
        CMD_RESET: begin
          reset_length = (arg > 1) ? arg - 1 : 0;
          reset_requests++;
          cnk_hal_bench_complete(0);
        end
        CMD_IRQ: cnk_hal_bench_complete(int'(irq));
        CMD_CYCLE: cnk_hal_bench_complete(int'(cycle));
        CMD_RESET_ACCESS: cnk_hal_bench_complete(int'(reset_access_hit));
        CMD_ABORT_AT_PUSH: cnk_hal_bench_complete(abort_at_push);
        CMD_ABORT_AT_POP: cnk_hal_bench_complete(abort_at_pop);
        CMD_PUSHES: cnk_hal_bench_complete(pushes);
        CMD_END_PHASE: cnk_hal_bench_complete(end_phase);
        CMD_RELEASE: begin
          release_command <= 1'b1;
          cnk_hal_bench_complete(0);
        end
        default: begin
          fail($sformatf("unknown bench command %0d", code));
          cnk_hal_bench_complete(-1);
        end
      endcase
    end
  end

  // Test sequence
  initial begin
    int sequence_errors;
    string sequence_name;
    string sequence_arg;
    rst_n = 1'b0;
    reset_left = 4;
    reset_requests = 0;
    reset_served = 0;
    reset_length = 0;
    rst_prev = 1'b0;
    reset_access_hit = 1'b0;
    cycle = 0;
    errors = 0;
    pushes = 0;
    abort_at_push = 0;
    abort_at_pop = 0;
    if ($test$plusargs("bench=csr")) begin
      if (!$value$plusargs("test=%s", test_name)) test_name = "regmap";
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
      if (!$value$plusargs("vectors=%s", vectors)) vectors = "";
      void'($urandom(seed));

      // Sequence name and argument from the test name
      sequence_name = test_name;
      sequence_arg  = "";
      if (vectors != "") begin
        sequence_name = "run_jobs";
        sequence_arg  = {vectors, "/jobs.txt"};
      end
      wait (rst_n === 1'b1);
      @(posedge clk);
      u_host.run_sequence(sequence_name, sequence_arg, sequence_errors);
      repeat (4) @(posedge clk);
      if (sequence_errors != 0 || errors != 0) begin
        $display("TEST FAILED csr %s seed %0d: %0d sequence errors, %0d bench errors", test_name,
                 seed, sequence_errors, errors);
      end else begin
        $display("TEST PASSED csr %s seed %0d: %0d statuses checked", test_name, seed, pushes);
      end
      $finish;
    end
  end

endmodule
