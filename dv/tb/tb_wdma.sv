// Unit bench for cnk_wdma, selected with +bench=wdma
module tb_wdma;
  import cnk_pkg::*;

  localparam int unsigned WRITE_LIMIT = WR_OUTSTANDING;
  localparam int unsigned MEM_BYTES = 2 ** 21;
  localparam longint unsigned MEM_SIZE = 64'(MEM_BYTES);
  localparam longint unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned MAX_ROWS = 128;
  localparam int unsigned REC_BYTES = REC_W / 8;
  localparam int unsigned REC_BURST_RECORDS = 16;
  localparam int unsigned REC_BURST_BYTES = REC_BURST_RECORDS * REC_BYTES;
  // An offer of a lane whose turn it is must be taken within this many cycles
  // once the write channels are free, and an offer that waits longer than
  // REC_WAIT_CYCLES counts as held back by the write side
  localparam int unsigned REC_TAKE_LIMIT = 8;
  localparam int unsigned REC_WAIT_CYCLES = 20;

  typedef struct {
    int unsigned width;
    int unsigned height;
    longint unsigned map_base;
    longint unsigned map_stride;
    longint unsigned hist_base;
    int unsigned wr_lat_min;
    int unsigned wr_lat_max;
    int unsigned ready_pct;
    int unsigned valid_pct;
    int unsigned invalid_pct;
    bit single_bin;
    int unsigned min_outstanding;
    bit one_row_at_a_time;
    int unsigned open_min;
    int unsigned open_max;
    int unsigned stall_min;
    int unsigned stall_max;
    bit expect_row_pileup;
    bit rev;
    bit coarse;
    longint unsigned scratch_base;
    longint unsigned scratch_stride;
    int unsigned rec_delay_max;
    int unsigned rec_shuffle_pct;
    int unsigned rec_noise_pct;
    bit expect_rec_stall;
    bit expect_both_lanes;
    bit expect_w_stall;
  } job_cfg_t;

  typedef struct {
    int unsigned lane;
    int unsigned row;
    int unsigned col;
  } rec_burst_t;

  typedef struct {
    longint unsigned addr;
    int unsigned beats;
  } burst_t;

  // Bench control
  logic clk;
  logic rst_n;
  bit selected;
  string bench_name;
  string test_name;
  int unsigned test_seed;
  logic [31:0] random_state;
  longint unsigned cycle;
  bit failed;

  // DUT ports
  cnk_desc_t desc;
  logic start;
  logic clear;
  logic stop_issue;
  logic opix_valid;
  logic opix_ready;
  cnk_opix_t opix;
  logic awvalid;
  logic awready;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic idle;
  logic done;
  cnk_axi_err_t err;
  cnk_ecc_evt_t ecc;
  logic unused_arready;

  // Memory side, driven by the bench instead of the DUT in the checker test
  logic bench_drive;
  logic bench_awvalid;
  logic [AXI_ADDR_W-1:0] bench_awaddr;
  logic [AXI_LEN_W-1:0] bench_awlen;
  logic [2:0] bench_awsize;
  logic bench_wvalid;
  logic [AXI_DATA_W-1:0] bench_wdata;
  logic bench_wlast;
  logic mem_awvalid;
  logic [AXI_ADDR_W-1:0] mem_awaddr;
  logic [AXI_LEN_W-1:0] mem_awlen;
  logic [2:0] mem_awsize;
  logic mem_wvalid;
  logic [AXI_DATA_W-1:0] mem_wdata;
  logic mem_wlast;
  logic mem_bvalid;
  logic mem_bready;

  assign mem_awvalid = bench_drive ? bench_awvalid : awvalid;
  assign mem_awaddr = bench_drive ? bench_awaddr : awaddr;
  assign mem_awlen = bench_drive ? bench_awlen : awlen;
  assign mem_awsize = bench_drive ? bench_awsize : awsize;
  assign mem_wvalid = bench_drive ? bench_wvalid : wvalid;
  assign mem_wdata = bench_drive ? bench_wdata : wdata;
  assign mem_wlast = bench_drive ? bench_wlast : wlast;
  assign mem_bready = bench_drive || bready;
  assign bvalid = mem_bvalid && !bench_drive;
  logic unused_rvalid;
  logic [AXI_ID_W-1:0] unused_rid;
  logic [AXI_DATA_W-1:0] unused_rdata;
  logic [1:0] unused_rresp;
  logic unused_rlast;

  // Producer and checker state
  job_cfg_t cfg;
  bit producing;
  logic [15:0] pixels[MAX_ROWS][];
  int unsigned next_col[MAX_ROWS];
  int unsigned active_rows[$];
  int unsigned next_row_to_start;
  int unsigned rows_finished;
  int unsigned hist_expected[256];
  int unsigned ecc_corr_seen;
  int unsigned ecc_uncorr_seen;
  bit hist_flip_done;
  logic [7:0] expected[MEM_BYTES];
  burst_t map_bursts[$];
  burst_t hist_bursts[$];
  longint unsigned error_base;
  longint unsigned error_size;
  logic [1:0] error_resp;
  longint unsigned first_error_addr;
  longint unsigned first_error_expected;
  int unsigned errors_seen;
  int unsigned errors_expected;
  bit stop_seen;
  logic prev_awvalid;
  logic prev_awready;
  longint unsigned pixels_sent;
  longint unsigned first_pixel_cycle;
  longint unsigned last_pixel_cycle;

  // Record side of cnk_rev: complete bursts offered per lane in the order
  // they complete, and the beats of a taken burst from the lane's head FIFO
  logic rev;
  logic coarse;
  logic [LANES-1:0] burst_valid;
  cnk_row_t [LANES-1:0] burst_row;
  cnk_col_t [LANES-1:0] burst_col;
  logic [LANES-1:0] burst_take;
  logic [LANES-1:0] beat_valid;
  logic [LANES-1:0][REC_W-1:0] beat;
  logic [LANES-1:0] beat_pop;
  logic [REC_W-1:0] rec_data[];
  rec_burst_t rec_order[LANES][$];
  rec_burst_t rec_offer[LANES];
  int unsigned rec_delay[LANES];
  int unsigned rec_beats_left[LANES];
  rec_burst_t rec_sending[LANES];
  int unsigned rec_offer_age[LANES];
  int unsigned rec_free_cycles[LANES];
  burst_t rec_bursts[$];
  bit rec_burst_launched[longint unsigned];
  rec_burst_t rec_aw_due[$];
  rec_burst_t rec_w_due[$];
  int unsigned rec_w_beat;
  bit rec_w_open;
  int unsigned rec_taken;
  int unsigned rec_answered;
  int unsigned rec_popped;
  int unsigned rec_waits;
  int unsigned rec_both_cycles;
  int unsigned rec_both_takes;
  int unsigned rec_w_stall_cycles;
  int unsigned rec_offers_cleared;
  int last_take_lane;
  bit rec_stopped;

  // Map rows completed on the W channel
  localparam int unsigned PIXELS_PER_BEAT = cnk_wdma_pkg::PIXELS_PER_BEAT;
  burst_t aw_accepted[$];
  int unsigned w_bursts_unmatched;
  int unsigned row_beats_written[MAX_ROWS];
  int unsigned rows_written;
  int unsigned held_row_starts;

  cnk_wdma #(
      .OUTSTANDING(WRITE_LIMIT)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_desc       (desc),
      .i_start      (start),
      .i_clear      (clear),
      .i_stop_issue (stop_issue),
      .i_rev        (rev),
      .i_coarse     (coarse),
      .i_opix_valid (opix_valid),
      .o_opix_ready (opix_ready),
      .i_opix       (opix),
      .i_burst_valid(burst_valid),
      .i_burst_row  (burst_row),
      .i_burst_col  (burst_col),
      .o_burst_take (burst_take),
      .i_beat_valid (beat_valid),
      .i_beat       (beat),
      .o_beat_pop   (beat_pop),
      .o_awvalid    (awvalid),
      .i_awready    (awready),
      .o_awid       (awid),
      .o_awaddr     (awaddr),
      .o_awlen      (awlen),
      .o_awsize     (awsize),
      .o_awburst    (awburst),
      .o_wvalid     (wvalid),
      .i_wready     (wready),
      .o_wdata      (wdata),
      .o_wstrb      (wstrb),
      .o_wlast      (wlast),
      .i_bvalid     (bvalid),
      .o_bready     (bready),
      .i_bid        (bid),
      .i_bresp      (bresp),
      .o_idle       (idle),
      .o_done       (done),
      .o_err        (err),
      .o_ecc        (ecc)
  );

  cnk_axi_mem #(
      .MEM_BYTES(MEM_BYTES)
  ) u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_arvalid(1'b0),
      .o_arready(unused_arready),
      .i_arid   ('0),
      .i_araddr ('0),
      .i_arlen  ('0),
      .i_arsize ('0),
      .i_arburst('0),
      .o_rvalid (unused_rvalid),
      .i_rready (1'b0),
      .o_rid    (unused_rid),
      .o_rdata  (unused_rdata),
      .o_rresp  (unused_rresp),
      .o_rlast  (unused_rlast),
      .i_awvalid(mem_awvalid),
      .o_awready(awready),
      .i_awid   (awid),
      .i_awaddr (mem_awaddr),
      .i_awlen  (mem_awlen),
      .i_awsize (mem_awsize),
      .i_awburst(awburst),
      .i_wvalid (mem_wvalid),
      .o_wready (wready),
      .i_wdata  (mem_wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (mem_wlast),
      .o_bvalid (mem_bvalid),
      .i_bready (mem_bready),
      .o_bid    (bid),
      .o_bresp  (bresp)
  );

  // Helpers
  function automatic logic [31:0] bench_random();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    return random_state;
  endfunction

  function automatic int unsigned random_range(input int unsigned low, input int unsigned high);
    return low + (bench_random() % (high - low + 1));
  endfunction

  function automatic logic [7:0] background(input longint unsigned addr);
    logic [31:0] a;
    a = 32'(addr ^ (addr >> 32));
    return a[7:0] ^ (a[15:8] * 8'd53) ^ (a[23:16] * 8'd71) ^ a[31:24] ^ 8'hA5;
  endfunction

  function automatic void fail(input string message);
    if (!failed) begin
      $display("TEST FAILED: wdma test=%s seed=%0d cycle=%0d %s", test_name, test_seed, cycle,
               message);
    end
    failed = 1'b1;
  endfunction

  function automatic bit range_in_error(input longint unsigned addr, input longint unsigned bytes);
    if (addr + bytes > MEM_SIZE) return 1'b1;
    return error_size != 0 && addr < error_base + error_size && error_base < addr + bytes;
  endfunction

  // Bursts of one region split at 256-byte blocks
  function automatic void split_region(input longint unsigned addr, input int unsigned beats,
                                       ref burst_t bursts[$]);
    while (beats != 0) begin
      int unsigned len;
      len = 16 - int'((addr / 16) % 16);
      if (len > beats) len = beats;
      bursts.push_back('{addr: addr, beats: len});
      addr += longint'(len) * 16;
      beats -= len;
    end
  endfunction

  function automatic longint unsigned rec_addr(input int unsigned row, input int unsigned col);
    return cfg.scratch_base + longint'(row) * cfg.scratch_stride + longint'(col) * REC_BYTES;
  endfunction

  // Lane of an image row, scan row H - 1 - y goes to lane A when even
  function automatic int unsigned rec_lane(input int unsigned row);
    return (cfg.height - 1 - row) % LANES;
  endfunction

  function automatic int unsigned rec_row_of(input longint unsigned addr);
    return int'((addr - cfg.scratch_base) / cfg.scratch_stride);
  endfunction

  // Record bursts of a reverse pass: each lane completes its scan rows bottom
  // up, each row right to left, and some neighbouring bursts of a lane
  // complete in swapped order
  function automatic void plan_records();
    int unsigned bursts_per_row;
    bursts_per_row = cfg.width / REC_BURST_RECORDS;
    rec_data = new[cfg.width * cfg.height];
    foreach (rec_data[index]) begin
      rec_data[index] = {bench_random(), bench_random(), bench_random(), bench_random()};
    end
    for (int unsigned lane = 0; lane < LANES; lane++) rec_order[lane].delete();
    for (int unsigned scan_row = 0; scan_row < cfg.height; scan_row++) begin
      int unsigned row;
      int unsigned lane;
      row  = cfg.height - 1 - scan_row;
      lane = scan_row % LANES;
      for (int burst = int'(bursts_per_row) - 1; burst >= 0; burst--) begin
        rec_order[lane].push_back('{lane: lane, row: row, col: 32'(burst) * REC_BURST_RECORDS});
        rec_bursts.push_back('{addr: rec_addr(row, 32'(burst) * REC_BURST_RECORDS),
                             beats: REC_BURST_RECORDS});
      end
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned index = 0; index + 1 < rec_order[lane].size(); index++) begin
        if (random_range(1, 100) <= cfg.rec_shuffle_pct) begin
          rec_burst_t keep;
          keep = rec_order[lane][index];
          rec_order[lane][index] = rec_order[lane][index+1];
          rec_order[lane][index+1] = keep;
          index++;
        end
      end
    end
  endfunction

  // Pixels, expected memory image and bursts of one job
  function automatic void plan_job();
    for (int unsigned bin = 0; bin < 256; bin++) hist_expected[bin] = 0;
    map_bursts.delete();
    hist_bursts.delete();
    rec_bursts.delete();
    if (cfg.rev) plan_records();
    for (int unsigned row = 0; row < cfg.height && !cfg.rev; row++) begin
      logic [7:0] common_bin;
      pixels[row] = new[cfg.width];
      common_bin  = 8'(random_range(0, 255));
      for (int unsigned col = 0; col < cfg.width; col++) begin
        logic [15:0] value;
        if (random_range(1, 100) <= cfg.invalid_pct) begin
          value = {4'(random_range(8, 11)), 12'h000};
        end else if (cfg.single_bin) begin
          value = {4'(random_range(0, 7)), common_bin, 4'(random_range(0, 15))};
        end else begin
          value = {4'(random_range(0, 7)), 12'(random_range(0, 4095))};
        end
        pixels[row][col] = value;
        if (!value[15]) hist_expected[value[11:4]]++;
      end
      split_region(cfg.map_base + longint'(row) * cfg.map_stride, cfg.width / 8, map_bursts);
    end
    // The coarse pass of a 384-level job writes guide rows and no histogram
    if (!cfg.rev && !cfg.coarse) split_region(cfg.hist_base, 64, hist_bursts);
    errors_expected = 0;
    first_error_expected = '1;
    foreach (map_bursts[index]) begin
      if (range_in_error(map_bursts[index].addr, longint'(map_bursts[index].beats) * 16)) begin
        errors_expected++;
        if (map_bursts[index].addr < first_error_expected) begin
          first_error_expected = map_bursts[index].addr;
        end
      end
    end
    foreach (hist_bursts[index]) begin
      if (range_in_error(hist_bursts[index].addr, longint'(hist_bursts[index].beats) * 16)) begin
        errors_expected++;
        if (first_error_expected == '1) first_error_expected = hist_bursts[index].addr;
      end
    end
    // Record tests place their error range in one burst only, so the first
    // error report is that burst whatever the launch order
    foreach (rec_bursts[index]) begin
      if (range_in_error(rec_bursts[index].addr, REC_BURST_BYTES)) begin
        errors_expected++;
        if (rec_bursts[index].addr < first_error_expected) begin
          first_error_expected = rec_bursts[index].addr;
        end
      end
    end
  endfunction

  // Memory expected after a complete job: bursts with an error response are
  // not written by the memory model
  function automatic void build_expected();
    for (int unsigned addr = 0; addr < MEM_BYTES; addr++) begin
      expected[addr] = u_mem.mem[addr];
    end
    foreach (map_bursts[index]) begin
      if (!range_in_error(map_bursts[index].addr, longint'(map_bursts[index].beats) * 16)) begin
        for (
            int unsigned byte_index = 0; byte_index < map_bursts[index].beats * 16; byte_index++
        ) begin
          longint unsigned addr;
          longint unsigned offset;
          int unsigned row;
          int unsigned col;
          addr = map_bursts[index].addr + 64'(byte_index);
          offset = addr - cfg.map_base;
          row = int'(offset / cfg.map_stride);
          col = int'((offset % cfg.map_stride) / 2);
          if (row >= MAX_ROWS) row = MAX_ROWS - 1;
          expected[21'(addr)] = (addr % 2 == 0) ? pixels[row][col][7:0] : pixels[row][col][15:8];
        end
      end
    end
    foreach (hist_bursts[index]) begin
      if (!range_in_error(hist_bursts[index].addr, longint'(hist_bursts[index].beats) * 16)) begin
        for (
            int unsigned byte_index = 0; byte_index < hist_bursts[index].beats * 16; byte_index++
        ) begin
          longint unsigned addr;
          int unsigned offset;
          addr = hist_bursts[index].addr + 64'(byte_index);
          offset = int'(addr - cfg.hist_base);
          expected[21'(addr)] = 8'(hist_expected[offset/4] >> (8 * (offset % 4)));
        end
      end
    end
    foreach (rec_bursts[index]) begin
      if (!range_in_error(rec_bursts[index].addr, REC_BURST_BYTES)) begin
        for (int unsigned byte_index = 0; byte_index < REC_BURST_BYTES; byte_index++) begin
          longint unsigned addr;
          int unsigned row;
          int unsigned col;
          addr = rec_bursts[index].addr + 64'(byte_index);
          row = rec_row_of(addr);
          col = int'((addr - rec_addr(row, 0)) / REC_BYTES);
          expected[21'(addr)] = rec_data[row*cfg.width+col][8*(byte_index%REC_BYTES)+:8];
        end
      end
    end
  endfunction

  function automatic void set_descriptor();
    desc = '0;
    desc.width = cnk_col_t'(cfg.width);
    desc.height = cnk_row_t'(cfg.height);
    desc.map_base = 32'(cfg.map_base);
    desc.map_stride = 32'(cfg.map_stride);
    desc.hist_base = 32'(cfg.hist_base);
    desc.eight_path = cfg.rev;
    desc.scratch_base = 32'(cfg.scratch_base);
    desc.scratch_stride = 32'(cfg.scratch_stride);
  endfunction

  function automatic void default_cfg(input int unsigned width, input int unsigned height);
    cfg.width = width;
    cfg.height = height;
    cfg.map_base = 64'h0001_0000;
    cfg.map_stride = 64'(2 * width);
    cfg.hist_base = 64'h0018_0000;
    cfg.wr_lat_min = 0;
    cfg.wr_lat_max = 0;
    cfg.ready_pct = 100;
    cfg.valid_pct = 100;
    cfg.invalid_pct = 20;
    cfg.single_bin = 1'b0;
    cfg.min_outstanding = 0;
    cfg.one_row_at_a_time = 1'b0;
    cfg.open_min = 0;
    cfg.open_max = 0;
    cfg.stall_min = 0;
    cfg.stall_max = 0;
    cfg.expect_row_pileup = 1'b0;
    cfg.rev = 1'b0;
    cfg.coarse = 1'b0;
    cfg.scratch_base = 64'h000C_0000;
    cfg.scratch_stride = 64'(16 * width);
    cfg.rec_delay_max = 0;
    cfg.rec_shuffle_pct = 0;
    cfg.rec_noise_pct = 50;
    cfg.expect_rec_stall = 1'b0;
    cfg.expect_both_lanes = 1'b0;
    cfg.expect_w_stall = 1'b0;
    error_base = 0;
    error_size = 0;
    error_resp = AXI_RESP_OKAY;
  endfunction

  function automatic void choose_cfg();
    // Jobs above MAX_ROWS rows do not fit the bench arrays
    case (test_name)
      "basic":      default_cfg(64, 4);
      "unaligned": begin
        default_cfg(256, 8);
        cfg.map_base   = 64'h0001_0130;
        cfg.map_stride = 592;
        cfg.hist_base  = 64'h0018_0FB0;
        cfg.wr_lat_max = 60;
        cfg.ready_pct  = 50;
        cfg.valid_pct  = 70;
      end
      "outstanding": begin
        default_cfg(16, 96);
        cfg.map_stride = 48;
        cfg.wr_lat_min = 800;
        cfg.wr_lat_max = 850;
        cfg.min_outstanding = 8;
      end
      "latency_range": begin
        default_cfg(128, 16);
        cfg.map_base   = 64'h0002_00E0;
        cfg.map_stride = 400;
        cfg.wr_lat_max = 850;
        cfg.ready_pct  = 70;
        cfg.valid_pct  = 60;
      end
      // Guide rows of a 1920-wide job, 960 pixels each, in the scratch region
      "coarse", "coarse_then_fine": begin
        default_cfg(960, 6);
        cfg.coarse      = 1'b1;
        cfg.map_base    = 64'h0010_0100;
        cfg.map_stride  = 64'h0000_0800;
        cfg.wr_lat_max  = 850;
        cfg.ready_pct   = 70;
        cfg.valid_pct   = 60;
        cfg.invalid_pct = 40;
      end
      "same_bin": begin
        default_cfg(512, 6);
        cfg.invalid_pct = 5;
        cfg.single_bin  = 1'b1;
        cfg.wr_lat_max  = 10;
      end
      "slverr": begin
        default_cfg(384, 6);
        cfg.wr_lat_max = 100;
        cfg.ready_pct = 80;
        error_base = cfg.map_base + 3 * cfg.map_stride + 300;
        error_size = 8;
        error_resp = AXI_RESP_SLVERR;
      end
      "hist_decerr": begin
        default_cfg(64, 6);
        cfg.hist_base = 64'h0018_0070;
        cfg.wr_lat_max = 30;
        error_base = cfg.hist_base + 520;
        error_size = 700;
        error_resp = AXI_RESP_DECERR;
      end
      "mem_checks": default_cfg(16, 1);
      "row_pileup": begin
        default_cfg(16, 120);
        cfg.one_row_at_a_time = 1'b1;
        cfg.wr_lat_max = 40;
        cfg.ready_pct = 70;
        cfg.open_min = 10;
        cfg.open_max = 60;
        cfg.stall_min = 40;
        cfg.stall_max = 300;
        cfg.expect_row_pileup = 1'b1;
      end
      "hist_flip": begin
        default_cfg(256, 4);
        cfg.wr_lat_max = 60;
      end
      "dense": begin
        default_cfg(1920, 4);
        cfg.wr_lat_min  = 200;
        cfg.wr_lat_max  = 200;
        cfg.invalid_pct = 10;
      end
      "rec_basic": begin
        default_cfg(64, 8);
        cfg.rev = 1'b1;
        cfg.rec_delay_max = 10;
      end
      "rec_shuffled": begin
        default_cfg(256, 16);
        cfg.rev = 1'b1;
        cfg.scratch_base = 64'h000C_4300;
        cfg.scratch_stride = 64'h1300;
        cfg.rec_shuffle_pct = 100;
        cfg.wr_lat_max = 60;
        cfg.ready_pct = 30;
        cfg.rec_delay_max = 30;
        cfg.expect_rec_stall = 1'b1;
      end
      "rec_outstanding": begin
        default_cfg(1920, 8);
        cfg.rev = 1'b1;
        cfg.wr_lat_min = 800;
        cfg.wr_lat_max = 850;
        cfg.min_outstanding = WR_OUTSTANDING;
        cfg.expect_rec_stall = 1'b1;
      end
      "rec_latency_range": begin
        default_cfg(512, 16);
        cfg.rev = 1'b1;
        cfg.scratch_stride = 64'h2100;
        cfg.rec_shuffle_pct = 50;
        cfg.wr_lat_max = 850;
        cfg.ready_pct = 70;
        cfg.rec_delay_max = 60;
      end
      "rec_slverr", "rec_decerr": begin
        default_cfg(256, 8);
        cfg.rev = 1'b1;
        cfg.rec_shuffle_pct = 30;
        cfg.wr_lat_max = 100;
        cfg.ready_pct = 80;
        error_base = rec_addr(3, 32) + 40;
        error_size = 8;
        error_resp = (test_name == "rec_slverr") ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      end
      "rec_then_map": begin
        default_cfg(320, 12);
        cfg.rev = 1'b1;
        cfg.rec_shuffle_pct = 20;
        cfg.wr_lat_max = 200;
        cfg.ready_pct = 70;
        cfg.rec_delay_max = 20;
      end
      "rec_stop", "rec_reset", "rec_abort", "rec_clear": begin
        default_cfg(1920, 8);
        cfg.rev = 1'b1;
        cfg.rec_shuffle_pct = 20;
        cfg.wr_lat_min = 100;
        cfg.wr_lat_max = 850;
        cfg.ready_pct = 60;
        cfg.rec_delay_max = 20;
        if (test_name == "rec_abort") cfg.ready_pct = 30;
      end
      "rec_both_lanes": begin
        // Responses slow enough that both lanes wait at the outstanding limit
        default_cfg(256, 16);
        cfg.rev = 1'b1;
        cfg.wr_lat_min = 500;
        cfg.wr_lat_max = 600;
        cfg.min_outstanding = WR_OUTSTANDING;
        cfg.expect_both_lanes = 1'b1;
      end
      "rec_w_backpressure": begin
        default_cfg(512, 8);
        cfg.rev = 1'b1;
        cfg.rec_shuffle_pct = 30;
        cfg.wr_lat_max = 100;
        cfg.ready_pct = 25;
        cfg.rec_delay_max = 40;
        cfg.rec_noise_pct = 100;
        cfg.expect_w_stall = 1'b1;
      end
      "stop", "reset": begin
        default_cfg(1920, 8);
        cfg.wr_lat_min = 100;
        cfg.wr_lat_max = 850;
        cfg.ready_pct  = 60;
        cfg.valid_pct  = 80;
      end
      default: begin
        fail($sformatf("unknown test '%s'", test_name));
        default_cfg(16, 1);
      end
    endcase
  endfunction

  // Producer: up to two rows in flight, each in column order
  // Bench state is updated with blocking assignments inside these processes,
  // and DUT inputs are driven with nonblocking ones.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (selected) begin
      cycle++;
      if (!rst_n) begin
        opix_valid <= 1'b0;
        if (awvalid || wvalid || bready || opix_ready) begin
          fail($sformatf(
               "awvalid=%0d wvalid=%0d bready=%0d opix_ready=%0d during reset",
               awvalid,
               wvalid,
               bready,
               opix_ready
               ));
        end
      end else if (producing && !cfg.rev) begin
        if (opix_valid && opix_ready) begin
          int unsigned row;
          row = int'(opix.row);
          pixels_sent++;
          last_pixel_cycle = cycle;
          if (pixels_sent == 1) first_pixel_cycle = cycle;
          next_col[row]++;
          if (next_col[row] == cfg.width) begin
            foreach (active_rows[index]) begin
              if (active_rows[index] == row) begin
                active_rows.delete(index);
                break;
              end
            end
            rows_finished++;
          end
        end
        if (!opix_valid || opix_ready) begin
          while (active_rows.size() < 2 && next_row_to_start < cfg.height &&
                 (active_rows.size() == 0 || (!cfg.one_row_at_a_time && random_range(
              1, 100
          ) <= 10))) begin
            active_rows.push_back(next_row_to_start);
            next_row_to_start++;
          end
          if (active_rows.size() != 0 && random_range(1, 100) <= cfg.valid_pct) begin
            int unsigned row;
            row = active_rows[random_range(0, active_rows.size()-1)];
            if (row >= MAX_ROWS) fail($sformatf("row %0d beyond the bench limit", row));
            opix_valid <= 1'b1;
            opix.row   <= cnk_row_t'(row);
            opix.col   <= cnk_col_t'(next_col[row]);
            opix.last  <= next_col[row] == cfg.width - 1;
            opix.data  <= pixels[row][next_col[row]];
          end else begin
            opix_valid <= 1'b0;
          end
        end
      end else begin
        opix_valid <= 1'b0;
      end
    end
  end

  // Record side of cnk_rev. A lane offers its next complete burst after a
  // random delay, once its taken burst has no beats left. The beats of a
  // taken burst are valid from the cycle after the take until the last pop,
  // and the lane's head FIFO shows other words at random at any other time.
  always @(posedge clk) begin
    if (selected) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (!rst_n || !producing || !cfg.rev) begin
          if (!rst_n && (burst_take[lane] || beat_pop[lane])) begin
            fail($sformatf(
                 "take %0d or pop %0d of lane %0d during reset",
                 burst_take[lane],
                 beat_pop[lane],
                 lane
                 ));
          end else if (rst_n && (burst_take[lane] || beat_pop[lane])) begin
            fail($sformatf(
                 "take %0d or pop %0d of lane %0d outside a reverse pass",
                 burst_take[lane],
                 beat_pop[lane],
                 lane
                 ));
          end
          burst_valid[lane] <= 1'b0;
          beat_valid[lane]  <= 1'b0;
          rec_beats_left[lane] = 0;
          rec_offer_age[lane]  = 0;
        end else begin
          // Pops belong to the taken burst, which has beats left
          if (beat_pop[lane]) begin
            if (rec_beats_left[lane] == 0) begin
              fail($sformatf("lane %0d popped with no taken burst left to send", lane));
            end else begin
              rec_beats_left[lane]--;
              rec_popped++;
            end
          end

          if (burst_take[lane]) begin
            if (!burst_valid[lane]) begin
              fail($sformatf("lane %0d taken without an offer", lane));
            end else begin
              if (stop_issue || rec_stopped) fail($sformatf("lane %0d taken after stop", lane));
              if (burst_valid[LANES-1-lane]) begin
                rec_both_takes++;
                if (last_take_lane == int'(lane) &&
                    rec_offer_age[LANES-1-lane] > REC_TAKE_LIMIT) begin
                  fail($sformatf(
                       "lane %0d taken twice while lane %0d had waited %0d cycles",
                       lane,
                       LANES - 1 - lane,
                       rec_offer_age[LANES-1-lane]
                       ));
                end
              end
              if (rec_offer_age[lane] > REC_WAIT_CYCLES) rec_waits++;
              last_take_lane = int'(lane);
              rec_sending[lane] = rec_offer[lane];
              rec_beats_left[lane] = REC_BURST_RECORDS;
              rec_aw_due.push_back(rec_offer[lane]);
              rec_w_due.push_back(rec_offer[lane]);
              rec_taken++;
              rec_offer_age[lane] = 0;
              rec_delay[lane] = random_range(0, cfg.rec_delay_max);
            end
          end

          // A clear drops the offer and ends the pass
          if (clear) begin
            if (burst_valid[lane] && !burst_take[lane]) rec_offers_cleared++;
            rec_order[lane].delete();
            if (rec_beats_left[lane] != 0) begin
              fail($sformatf("clear with %0d beats of lane %0d unsent", rec_beats_left[lane], lane
                   ));
            end
            burst_valid[lane] <= 1'b0;
            rec_offer_age[lane] = 0;
          end else if (burst_valid[lane] && !burst_take[lane]) begin
            rec_offer_age[lane]++;
          end else if (rec_beats_left[lane] == 0 && rec_order[lane].size() != 0) begin
            if (rec_delay[lane] != 0) begin
              rec_delay[lane]--;
              burst_valid[lane] <= 1'b0;
            end else begin
              rec_offer[lane] = rec_order[lane].pop_front();
              burst_valid[lane] <= 1'b1;
              burst_row[lane]   <= cnk_row_t'(rec_offer[lane].row);
              burst_col[lane]   <= cnk_col_t'(rec_offer[lane].col);
              rec_offer_age[lane] = 1;
            end
          end else begin
            burst_valid[lane] <= 1'b0;
          end

          if (rec_beats_left[lane] != 0) begin
            int unsigned col;
            col = rec_sending[lane].col + REC_BURST_RECORDS - rec_beats_left[lane];
            beat_valid[lane] <= 1'b1;
            beat[lane] <= rec_data[rec_sending[lane].row*cfg.width+col];
          end else begin
            beat_valid[lane] <= random_range(1, 100) <= cfg.rec_noise_pct;
            beat[lane] <= {bench_random(), bench_random(), bench_random(), bench_random()};
          end

          // An offer of a lane is taken soon once the write side is free
          if (burst_valid[lane] && !burst_take[lane] && !stop_issue && !rec_stopped && !clear &&
              !awvalid && !wvalid && rec_taken - rec_answered < WRITE_LIMIT) begin
            rec_free_cycles[lane]++;
            if (rec_free_cycles[lane] > REC_TAKE_LIMIT) begin
              fail($sformatf(
                   "lane %0d offer not taken in %0d cycles with the write channels free",
                   lane,
                   rec_free_cycles[lane]
                   ));
            end
          end else begin
            rec_free_cycles[lane] = 0;
          end
        end
      end
      if (rst_n && producing && cfg.rev && (&burst_valid)) rec_both_cycles++;
      if (stop_issue) rec_stopped = 1'b1;
    end
  end

  // Record bursts at the AXI ports: each AW is the scratch address of the
  // oldest taken burst whose AW has not been seen, exactly once, and each W
  // burst carries the records of the oldest taken burst whose data has not
  // been seen, in column order and without gaps
  always @(posedge clk) begin
    if (selected && rst_n && producing) begin
      if (awvalid && awready) begin
        if (awid != (cfg.rev ? WID_REC : WID_MAP)) begin
          fail($sformatf(
               "AW 0x%08x has ID %0d in a %s pass", awaddr, awid, cfg.rev ? "reverse" : "forward"));
        end
        if (cfg.rev) begin
          longint unsigned addr;
          addr = longint'(awaddr);
          if (rec_aw_due.size() == 0) begin
            fail($sformatf("record AW 0x%08x with no burst taken", awaddr));
          end else begin
            rec_burst_t due;
            due = rec_aw_due.pop_front();
            if (addr != rec_addr(due.row, due.col)) begin
              fail($sformatf(
                   "record AW 0x%08x, the burst taken from lane %0d is row %0d column %0d at 0x%08x",
                   awaddr,
                   due.lane,
                   due.row,
                   due.col,
                   rec_addr(
                       due.row, due.col
                   )
                   ));
            end
          end
          if (rec_burst_launched.exists(addr)) begin
            fail($sformatf("record burst 0x%08x written twice", awaddr));
          end
          if (awlen != AXI_LEN_W'(REC_BURST_RECORDS - 1)) begin
            fail($sformatf("record AW 0x%08x with awlen %0d", awaddr, awlen));
          end
          rec_burst_launched[addr] = 1'b1;
        end
      end

      if (cfg.rev) begin
        if (rec_w_open && !wvalid) fail("gap in the W beats of a record burst");
        if (wvalid && !wready) rec_w_stall_cycles++;
        if (wvalid) rec_w_open = 1'b1;
        if (wvalid && wready) begin
          if (rec_w_due.size() == 0) begin
            fail("record W beat with no burst taken");
          end else begin
            rec_burst_t  due;
            int unsigned index;
            due   = rec_w_due[0];
            index = due.row * cfg.width + due.col + rec_w_beat;
            if (wdata != rec_data[index]) begin
              fail($sformatf(
                   "record W beat %0d of row %0d column %0d (lane %0d) is %032x, expected %032x",
                   rec_w_beat,
                   due.row,
                   due.col,
                   due.lane,
                   wdata,
                   rec_data[index]
                   ));
            end
            if (wlast != (rec_w_beat == REC_BURST_RECORDS - 1)) begin
              fail($sformatf("record W beat %0d with wlast %0d", rec_w_beat, wlast));
            end
            rec_w_beat++;
            if (wlast) begin
              void'(rec_w_due.pop_front());
              rec_w_beat = 0;
              rec_w_open = 1'b0;
            end
          end
        end
        if (bvalid && bready && bid == WID_REC) rec_answered++;
      end
    end
  end

  // Address, response and error monitor
  always @(posedge clk) begin
    if (selected && rst_n) begin
      if (awvalid && (!prev_awvalid || prev_awready)) begin
        if (stop_seen) begin
          fail($sformatf("new AW 0x%08x after stop_issue", awaddr));
        end
      end
      prev_awvalid = awvalid;
      prev_awready = awready;
      if (stop_issue) stop_seen = 1'b1;
      if (err.valid) begin
        errors_seen++;
        if (first_error_addr == '1) begin
          first_error_addr = longint'(err.addr);
          if (err.resp != error_resp) begin
            fail($sformatf("error resp expected %0d got %0d", error_resp, err.resp));
          end
        end
      end
    end else if (selected) begin
      prev_awvalid = 1'b0;
      prev_awready = 1'b0;
    end
  end

  // A held pixel of a new row's first beat counts when two rows sent before it
  // are still incomplete on the W channel. W bursts follow their AW order, so
  // each completed W burst is matched to the oldest AW not yet matched.
  always @(posedge clk) begin
    if (selected && rst_n && producing) begin
      if (opix_valid && !opix_ready && int'(opix.col) < PIXELS_PER_BEAT &&
          rows_finished >= rows_written + 2) begin
        held_row_starts++;
      end

      if (awvalid && awready) begin
        aw_accepted.push_back('{addr: longint'(awaddr), beats: int'(awlen) + 1});
      end
      if (wvalid && wready && wlast) w_bursts_unmatched++;
      while (w_bursts_unmatched != 0 && aw_accepted.size() != 0) begin
        burst_t burst;
        burst = aw_accepted.pop_front();
        w_bursts_unmatched--;
        if (burst.addr >= cfg.map_base &&
            burst.addr < cfg.map_base + longint'(cfg.height) * cfg.map_stride) begin
          int unsigned row;
          row = int'((burst.addr - cfg.map_base) / cfg.map_stride);
          if (row < MAX_ROWS) begin
            row_beats_written[row] += burst.beats;
            if (row_beats_written[row] == cfg.width / PIXELS_PER_BEAT) rows_written++;
          end
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // Watchdog
  always @(posedge clk) begin
    if (selected && cycle > WATCHDOG_CYCLES) begin
      fail("watchdog expired");
      $finish;
    end
  end

  // Stimulus
  task automatic pulse_start();
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
  endtask

  task automatic pulse_clear();
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
  endtask

  task automatic start_job();
    plan_job();
    ecc_corr_seen   = 0;
    ecc_uncorr_seen = 0;
    hist_flip_done  = 1'b0;
    for (int unsigned row = 0; row < MAX_ROWS; row++) next_col[row] = 0;
    active_rows.delete();
    next_row_to_start = 0;
    rows_finished = 0;
    errors_seen = 0;
    first_error_addr = '1;
    stop_seen = 1'b0;
    pixels_sent = 0;
    aw_accepted.delete();
    w_bursts_unmatched = 0;
    for (int unsigned row = 0; row < MAX_ROWS; row++) row_beats_written[row] = 0;
    rows_written = 0;
    held_row_starts = 0;
    rec_burst_launched.delete();
    rec_aw_due.delete();
    rec_w_due.delete();
    rec_w_beat = 0;
    rec_w_open = 1'b0;
    rec_taken = 0;
    rec_answered = 0;
    rec_popped = 0;
    rec_waits = 0;
    rec_both_cycles = 0;
    rec_both_takes = 0;
    rec_w_stall_cycles = 0;
    rec_offers_cleared = 0;
    last_take_lane = -1;
    rec_stopped = 1'b0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      rec_delay[lane] = random_range(0, cfg.rec_delay_max);
      rec_beats_left[lane] = 0;
      rec_offer_age[lane] = 0;
      rec_free_cycles[lane] = 0;
    end
    rev = cfg.rev;
    coarse = cfg.coarse;
    u_mem.clear_errors();
    if (error_size != 0) u_mem.add_error(error_base, error_size, error_resp);
    u_mem.configure(0, 0, cfg.wr_lat_min, cfg.wr_lat_max, cfg.ready_pct, test_seed);
    if (cfg.stall_max != 0) begin
      u_mem.configure_write_stalls(cfg.open_min, cfg.open_max, cfg.stall_min, cfg.stall_max);
    end
    u_mem.clear_statistics();
    set_descriptor();
    pulse_start();
    producing = 1'b1;
  endtask

  task automatic check_memory();
    int unsigned mismatches;
    mismatches = 0;
    for (int unsigned addr = 0; addr < MEM_BYTES; addr++) begin
      if (u_mem.mem[addr] != expected[addr]) begin
        if (mismatches == 0) begin
          fail($sformatf(
               "memory byte 0x%06x expected %02x got %02x", addr, expected[addr], u_mem.mem[addr]));
        end
        mismatches++;
      end
    end
    if (mismatches != 0) $display("wdma test=%s: %0d bytes differ", test_name, mismatches);
  endtask

  // Histogram RAM errors
  // In the hist_flip test one bit of a used bin is flipped as the read-out
  // begins, so exactly one corrected error is expected. Every other job must
  // report none, whatever the power-up contents of the RAM.
  localparam int unsigned HIST_GRANULE_CODE_W = 39;
  localparam int unsigned HIST_FLIP_BIT = 3;

  always @(posedge clk) begin
    if (rst_n) begin
      ecc_corr_seen += int'(ecc.corr);
      ecc_uncorr_seen += int'(ecc.uncorr);
    end
  end

  always @(negedge clk) begin
    if (rst_n && test_name == "hist_flip" && !hist_flip_done && u_dut.hist_phase_r) begin
      for (int unsigned bin = 0; bin < 256; bin++) begin
        if (hist_expected[bin] != 0 && !hist_flip_done) begin
          u_dut.u_hist.u_ram.u_ram.flip_bit(bin / 4,
                                            (bin % 4) * HIST_GRANULE_CODE_W + HIST_FLIP_BIT);
          hist_flip_done = 1'b1;
          $display("wdma test=%s: bit flipped in histogram bin %0d", test_name, bin);
        end
      end
    end
  end

  function automatic void check_ecc_events();
    int unsigned expected_corr;
    expected_corr = (test_name == "hist_flip") ? 1 : 0;
    if (test_name == "hist_flip" && !hist_flip_done) fail("no histogram bit was flipped");
    if (ecc_corr_seen != expected_corr || ecc_uncorr_seen != 0)
      fail($sformatf(
           "ECC events: %0d corrected and %0d uncorrectable, expected %0d and 0",
           ecc_corr_seen,
           ecc_uncorr_seen,
           expected_corr
           ));
  endfunction

  task automatic finish_job();
    build_expected();
    while (!done && !failed) @(posedge clk);
    if (cfg.rev && u_mem.writes_outstanding() != 0) begin
      fail($sformatf("o_done with %0d record bursts unanswered", u_mem.writes_outstanding()));
    end
    if (cfg.coarse && u_mem.writes_outstanding() != 0) begin
      fail($sformatf("o_done with %0d guide bursts unanswered", u_mem.writes_outstanding()));
    end
    check_ecc_events();
    producing = 1'b0;
    if (cfg.rev) begin
      if (rec_taken != rec_bursts.size() || rec_popped != rec_taken * REC_BURST_RECORDS) begin
        fail($sformatf(
             "done after %0d of %0d record bursts taken and %0d beats popped",
             rec_taken,
             rec_bursts.size(),
             rec_popped
             ));
      end
      if (rec_aw_due.size() != 0 || rec_w_due.size() != 0) begin
        fail($sformatf(
             "done with %0d record AW and %0d record W bursts not seen",
             rec_aw_due.size(),
             rec_w_due.size()
             ));
      end
      if (cfg.expect_rec_stall && rec_waits == 0) begin
        fail($sformatf("no offer waited over %0d cycles for the write side", REC_WAIT_CYCLES));
      end
      if (cfg.expect_both_lanes && rec_both_takes == 0) begin
        fail("no burst was taken while both lanes offered");
      end
      if (cfg.expect_w_stall && rec_w_stall_cycles == 0) begin
        fail("WREADY never held a record beat back");
      end
      $display(
          "wdma test=%s: %0d record bursts, %0d waited, %0d cycles and %0d takes with both lanes offering, %0d W stall cycles",
          test_name, rec_taken, rec_waits, rec_both_cycles, rec_both_takes, rec_w_stall_cycles);
    end else if (rows_finished != cfg.height) begin
      fail($sformatf("done after %0d of %0d rows", rows_finished, cfg.height));
    end
    repeat (8) begin
      @(posedge clk);
      if (!done) fail("o_done fell before clear");
    end
    if (!idle) fail("done but not idle");
    if (u_mem.writes_outstanding() != 0) begin
      fail($sformatf("memory still has %0d writes outstanding", u_mem.writes_outstanding()));
    end
    if (u_mem.write_bursts != map_bursts.size() + hist_bursts.size() + rec_bursts.size()) begin
      fail($sformatf(
           "write bursts expected %0d got %0d",
           map_bursts.size() + hist_bursts.size() + rec_bursts.size(),
           u_mem.write_bursts
           ));
    end
    if (errors_seen != errors_expected) begin
      fail($sformatf("error responses expected %0d got %0d", errors_expected, errors_seen));
    end
    if (errors_expected != 0 && first_error_addr != first_error_expected) begin
      fail($sformatf(
           "first error address expected 0x%08x got 0x%08x", first_error_expected, first_error_addr
           ));
    end
    if (u_mem.max_writes_outstanding > WRITE_LIMIT) begin
      fail($sformatf(
           "%0d bursts outstanding, the limit is %0d", u_mem.max_writes_outstanding, WRITE_LIMIT));
    end
    if (u_mem.max_writes_outstanding < cfg.min_outstanding) begin
      fail($sformatf(
           "writes outstanding reached %0d, expected at least %0d",
           u_mem.max_writes_outstanding,
           cfg.min_outstanding
           ));
    end
    check_memory();
    if (cfg.expect_row_pileup) begin
      if (rows_written != cfg.height) begin
        fail($sformatf("W channel completed %0d of %0d rows", rows_written, cfg.height));
      end
      if (held_row_starts == 0) begin
        fail("no new row was held back behind two rows still being written");
      end
      $display("wdma test=%s: %0d cycles with a new row held behind two unwritten rows", test_name,
               held_row_starts);
    end
    $display("wdma test=%s: %0d pixels in %0d cycles, %0d bursts, max writes outstanding %0d",
             test_name, pixels_sent, last_pixel_cycle - first_pixel_cycle + 1, u_mem.write_bursts,
             u_mem.max_writes_outstanding);
    pulse_clear();
    @(posedge clk);
    if (done) fail("o_done still set after clear");
  endtask

  // The records of the reverse pass after the forward pass of the same job
  function automatic void check_records_kept();
    int unsigned mismatches;
    mismatches = 0;
    for (int unsigned row = 0; row < cfg.height; row++) begin
      for (int unsigned col = 0; col < cfg.width; col++) begin
        for (int unsigned byte_index = 0; byte_index < REC_BYTES; byte_index++) begin
          logic [7:0] value;
          value = u_mem.mem[21'(rec_addr(row, col)+64'(byte_index))];
          if (value != rec_data[row*cfg.width+col][8*byte_index+:8]) mismatches++;
        end
      end
    end
    if (mismatches != 0) begin
      fail($sformatf("%0d record bytes changed by the forward pass", mismatches));
    end
  endfunction

  // Stops or resets the running job at a random point under traffic. The
  // record abort test stops while a taken burst still has beats to send.
  task automatic interrupt_job(input bit by_reset);
    int unsigned delay;
    if (test_name == "rec_abort") begin
      int unsigned takes;
      takes = random_range(3, 40);
      while (rec_taken < takes && !failed) @(posedge clk);
      repeat (random_range(0, 8)) @(posedge clk);
      delay = int'(cycle);
      if (rec_beats_left[0] == 0 && rec_beats_left[1] == 0) begin
        fail("no taken burst had beats left when the stop came");
      end
    end else begin
      delay = random_range(1000, 12000);
      repeat (delay) @(posedge clk);
    end
    if (by_reset) begin
      // The producers stop in the first cycle of the reset, which they see
      rst_n <= 1'b0;
      @(posedge clk);
      producing = 1'b0;
      repeat (random_range(0, 4)) @(posedge clk);
      rst_n <= 1'b1;
      $display("wdma test=%s: reset after %0d cycles", test_name, delay);
    end else begin
      int unsigned taken_at_stop;
      taken_at_stop = rec_taken;
      stop_issue <= 1'b1;
      @(posedge clk);
      while (!idle && !failed) @(posedge clk);
      // A reverse pass keeps offering its bursts until the clear
      if (!cfg.rev) producing = 1'b0;
      if (cfg.rev) begin
        if (rec_aw_due.size() != 0 || rec_w_due.size() != 0 ||
            rec_popped != rec_taken * REC_BURST_RECORDS || rec_taken != taken_at_stop ||
            u_mem.write_bursts != rec_taken) begin
          fail($sformatf(
               "drained with %0d taken, %0d at the stop, %0d popped, %0d written, %0d AW and %0d W due",
               rec_taken,
               taken_at_stop,
               rec_popped,
               u_mem.write_bursts,
               rec_aw_due.size(),
               rec_w_due.size()
               ));
        end
      end
      if (u_mem.writes_outstanding() != 0) begin
        fail($sformatf("idle with %0d writes outstanding in memory", u_mem.writes_outstanding()));
      end
      // Every 16-byte beat is either untouched or holds its pixels
      build_expected();
      for (int unsigned addr = 0; addr < MEM_BYTES; addr += 16) begin
        bit untouched;
        bit written;
        untouched = 1'b1;
        written   = 1'b1;
        for (int unsigned lane = 0; lane < 16; lane++) begin
          if (u_mem.mem[addr+lane] != background(64'(addr + lane))) untouched = 1'b0;
          if (u_mem.mem[addr+lane] != expected[addr+lane]) written = 1'b0;
        end
        if (!untouched && !written) begin
          fail($sformatf("beat 0x%06x neither untouched nor complete after stop", addr));
        end
      end
      $display("wdma test=%s: stopped after %0d cycles, drained at cycle %0d, %0d bursts",
               test_name, delay, cycle, u_mem.write_bursts);
      stop_issue <= 1'b0;
      if (test_name == "rec_clear") begin
        int unsigned wait_cycles;
        wait_cycles = 0;
        while (burst_valid == '0 && wait_cycles < 200) begin
          @(posedge clk);
          wait_cycles++;
        end
      end
      // The record producer sees the clear in the cycle this task returns in,
      // so it is stopped one cycle later
      pulse_clear();
      @(posedge clk);
      producing = 1'b0;
      if (test_name == "rec_clear") begin
        if (rec_offers_cleared == 0) fail("no burst was offered at the clear");
        $display("wdma test=%s: %0d offers dropped by the clear", test_name, rec_offers_cleared);
      end
    end
  endtask

  // Checker test: the memory model must flag each bad write and take W beats
  // that arrive before their AW
  task automatic bench_aw(input logic [31:0] addr, input logic [7:0] len, input logic [2:0] size);
    bench_awvalid <= 1'b1;
    bench_awaddr  <= addr;
    bench_awlen   <= len;
    bench_awsize  <= size;
    do @(posedge clk); while (!awready);
    bench_awvalid <= 1'b0;
    // The memory model takes the handshake in this same time step
    @(posedge clk);
  endtask

  task automatic bench_w(input logic [127:0] data, input logic last);
    bench_wvalid <= 1'b1;
    bench_wdata  <= data;
    bench_wlast  <= last;
    do @(posedge clk); while (!wready);
    bench_wvalid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic expect_flags(input string what, input int unsigned baseline,
                              input int unsigned count);
    if (u_mem.protocol_errors != baseline + count) begin
      fail($sformatf(
           "memory model flagged %0d violations for %s, expected %0d",
           u_mem.protocol_errors - baseline,
           what,
           count
           ));
    end
  endtask

  task automatic run_mem_checks();
    int unsigned baseline;
    logic [127:0] first_beat;
    logic [127:0] second_beat;
    bench_drive = 1'b1;
    u_mem.configure(0, 0, 0, 0, 100, test_seed);
    u_mem.expect_violations(1'b1);
    @(posedge clk);

    // Data before address, then read back
    first_beat = {4{bench_random()}};
    second_beat = {4{bench_random()}};
    baseline = u_mem.protocol_errors;
    bench_w(first_beat, 1'b0);
    bench_w(second_beat, 1'b1);
    repeat (5) @(posedge clk);
    bench_aw(32'h0000_4000, 8'd1, 3'd4);
    repeat (5) @(posedge clk);
    expect_flags("W beats ahead of their AW", baseline, 0);
    for (int unsigned lane = 0; lane < 32; lane++) begin
      logic [7:0] value;
      value = (lane < 16) ? first_beat[8*lane+:8] : second_beat[8*(lane-16)+:8];
      if (u_mem.read_byte(64'h4000 + 64'(lane)) != value) begin
        fail($sformatf(
             "W-before-AW byte 0x%04x expected %02x got %02x",
             16'h4000 + 16'(lane),
             value,
             u_mem.read_byte(
                 64'h4000 + 64'(lane)
             )
             ));
      end
    end

    baseline = u_mem.protocol_errors;
    bench_aw(32'h0000_4100, 8'd0, 3'd3);
    bench_w(first_beat, 1'b1);
    expect_flags("awsize 3", baseline, 1);

    baseline = u_mem.protocol_errors;
    bench_aw(32'h0000_4200, 8'd1, 3'd4);
    bench_w(first_beat, 1'b1);
    expect_flags("an early WLAST", baseline, 1);

    baseline = u_mem.protocol_errors;
    bench_aw(32'h0000_4300, 8'd0, 3'd4);
    bench_w(first_beat, 1'b0);
    repeat (3) @(posedge clk);
    bench_w(second_beat, 1'b1);
    expect_flags("a late WLAST", baseline, 1);

    baseline = u_mem.protocol_errors;
    bench_aw(32'h0000_44F0, 8'd1, 3'd4);
    bench_w(first_beat, 1'b0);
    bench_w(second_beat, 1'b1);
    expect_flags("a 256-byte crossing", baseline, 1);

    // Data changed while WREADY is low
    u_mem.configure(0, 0, 0, 0, 1, test_seed);
    @(posedge clk);
    baseline = u_mem.protocol_errors;
    bench_wvalid <= 1'b1;
    bench_wdata  <= first_beat;
    bench_wlast  <= 1'b1;
    @(posedge clk);
    if (wready) begin
      fail("WREADY high in the first cycle at 1% readiness, stability case not exercised");
    end
    bench_wdata <= second_beat;
    do @(posedge clk); while (!wready);
    bench_wvalid <= 1'b0;
    @(posedge clk);
    expect_flags("a W payload change", baseline, 1);
    u_mem.configure(0, 0, 0, 0, 100, test_seed);
    bench_aw(32'h0000_4600, 8'd0, 3'd4);

    repeat (50) @(posedge clk);
    if (u_mem.writes_outstanding() != 0) begin
      fail($sformatf("%0d checker writes still outstanding", u_mem.writes_outstanding()));
    end
    $display("wdma test=mem_checks: %0d violations flagged", u_mem.protocol_errors);
    u_mem.expect_violations(1'b0);
    u_mem.protocol_errors = 0;
    bench_drive = 1'b0;
  endtask

  task automatic run_test();
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", test_seed)) test_seed = 1;
    random_state = test_seed * 32'h9E37_79B9 + 32'h7F4A_7C15;
    if (random_state == 0) random_state = 1;
    cycle = 0;
    failed = 1'b0;
    producing = 1'b0;
    rst_n = 1'b0;
    start = 1'b0;
    clear = 1'b0;
    stop_issue = 1'b0;
    opix_valid = 1'b0;
    opix = '0;
    rev = 1'b0;
    coarse = 1'b0;
    burst_valid = '0;
    burst_row = '0;
    burst_col = '0;
    beat_valid = '0;
    beat = '0;
    bench_drive = 1'b0;
    bench_awvalid = 1'b0;
    bench_wvalid = 1'b0;
    desc = '0;
    for (int unsigned addr = 0; addr < MEM_BYTES; addr++) begin
      u_mem.mem[addr] = background(64'(addr));
    end
    choose_cfg();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if (test_name == "mem_checks") begin
      run_mem_checks();
    end else if (test_name == "stop" || test_name == "reset" || test_name == "rec_stop" ||
                 test_name == "rec_reset" || test_name == "rec_abort" ||
                 test_name == "rec_clear") begin
      start_job();
      interrupt_job(test_name == "reset" || test_name == "rec_reset");
      // A second, smaller job over the same map starts at once. After a record
      // abort or clear it is a reverse pass again, at another scratch base.
      for (int unsigned addr = 0; addr < MEM_BYTES; addr++) begin
        u_mem.mem[addr] = background(64'(addr));
      end
      default_cfg(640, 6);
      cfg.wr_lat_max = 100;
      cfg.ready_pct  = 70;
      if (test_name == "rec_abort" || test_name == "rec_clear") begin
        cfg.rev = 1'b1;
        cfg.scratch_base = 64'h0010_0000;
        cfg.rec_delay_max = 10;
      end
      start_job();
      finish_job();
    end else if (test_name == "coarse_then_fine") begin
      // The fine pass of the same job follows at twice the width, with its
      // map and histogram
      start_job();
      finish_job();
      cfg.coarse     = 1'b0;
      cfg.width      = 2 * cfg.width;
      cfg.map_base   = 64'h0001_0000;
      cfg.map_stride = 64'(2 * cfg.width);
      start_job();
      finish_job();
    end else if (test_name == "rec_then_map") begin
      // The forward pass follows the reverse pass with the same descriptor
      start_job();
      finish_job();
      cfg.rev = 1'b0;
      cfg.wr_lat_max = 100;
      start_job();
      finish_job();
      check_records_kept();
    end else begin
      start_job();
      finish_job();
    end

    if (u_mem.protocol_errors != 0) begin
      fail($sformatf("%0d AXI protocol errors", u_mem.protocol_errors));
    end
    if (!failed) begin
      $display("TEST PASSED: wdma test=%s seed=%0d cycles=%0d", test_name, test_seed, cycle);
    end
    $finish;
  endtask

  initial begin
    clk = 1'b0;
    selected = $value$plusargs("bench=%s", bench_name) && bench_name == "wdma";
    if (selected) begin
      forever #5 clk = ~clk;
    end
  end

  initial begin
    if ($value$plusargs("bench=%s", bench_name) && bench_name == "wdma") begin
      run_test();
    end
  end

endmodule
