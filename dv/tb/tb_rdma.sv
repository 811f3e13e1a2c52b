// Unit bench for cnk_rdma, selected with +bench=rdma
module tb_rdma;
  import cnk_pkg::*;

  localparam int unsigned READ_LIMIT = RD_OUTSTANDING;
  localparam int unsigned MEM_BYTES = 2 ** 22;
  localparam longint unsigned MEM_SIZE = 64'(MEM_BYTES);
  localparam int unsigned ROW_STREAMS = 4;
  localparam int unsigned STREAMS = ROW_STREAMS + LANES;
  localparam int unsigned REC_A = ROW_STREAMS;
  localparam longint unsigned WATCHDOG_CYCLES = 200_000;

  typedef struct {
    int unsigned width;
    int unsigned height;
    longint unsigned base[STREAMS];
    longint unsigned stride[STREAMS];
    int unsigned rd_lat_min;
    int unsigned rd_lat_max;
    int unsigned ready_pct;
    int unsigned window_min;
    int unsigned window_max;
    int unsigned grant_pct;
    int unsigned release_delay_max;
    int unsigned min_outstanding;
    real min_image_rate;
    bit rev;
    bit eight_path;
    bit coarse_fine;
    bit coarse;
    longint unsigned scratch_base;
    longint unsigned scratch_stride;
    int unsigned rec_window_min;
    int unsigned rec_window_max;
    int unsigned rec_grant_pct;
    int unsigned rec_release_delay_max;
    real min_rec_rate;
  } job_cfg_t;

  // One expected burst of a stream: address, beats and its place in the
  // credit count (row in fetch order, or burst number of a record stream)
  typedef struct {
    longint unsigned addr;
    int unsigned beats;
    int unsigned credit_index;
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
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic rvalid;
  logic rready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rev;
  cnk_beat_t beat[STREAMS];
  cnk_rowcnt_t rows_allowed[ROW_STREAMS];
  logic [LANES-1:0][REC_BURST_CNT_W-1:0] rec_allowed;
  logic [LANES-1:0][REC_BURST_CNT_W-1:0] guide_allowed;
  logic coarse;
  cnk_beat_t [LANES-1:0] rec_beat;
  logic idle;
  cnk_axi_err_t err;
  logic unused_awready;

  // Memory side, driven by the bench instead of the DUT in the checker test
  logic bench_drive;
  logic bench_arvalid;
  logic [AXI_ADDR_W-1:0] bench_araddr;
  logic [AXI_LEN_W-1:0] bench_arlen;
  logic [2:0] bench_arsize;
  logic [1:0] bench_arburst;
  logic mem_arvalid;
  logic [AXI_ID_W-1:0] mem_arid;
  logic [AXI_ADDR_W-1:0] mem_araddr;
  logic [AXI_LEN_W-1:0] mem_arlen;
  logic [2:0] mem_arsize;
  logic [1:0] mem_arburst;
  logic mem_rvalid;
  logic mem_rready;

  assign mem_arvalid = bench_drive ? bench_arvalid : arvalid;
  assign mem_arid = bench_drive ? 4'd5 : arid;
  assign mem_araddr = bench_drive ? bench_araddr : araddr;
  assign mem_arlen = bench_drive ? bench_arlen : arlen;
  assign mem_arsize = bench_drive ? bench_arsize : arsize;
  assign mem_arburst = bench_drive ? bench_arburst : arburst;
  assign mem_rready = bench_drive || rready;
  assign rvalid = mem_rvalid && !bench_drive;
  logic unused_wready;
  logic unused_bvalid;
  logic [AXI_ID_W-1:0] unused_bid;
  logic [1:0] unused_bresp;

  // Consumer and checker state
  job_cfg_t cfg;
  bit job_running;
  int unsigned stream_rows[STREAMS];
  int unsigned stream_beats[STREAMS];
  int unsigned next_row[STREAMS];
  int unsigned next_word[STREAMS];
  int unsigned rows_freed[STREAMS];
  int unsigned window[STREAMS];
  longint unsigned free_at[STREAMS][$];
  burst_t expected_ar[STREAMS][$];
  int unsigned bursts_seen;
  int unsigned bursts_expected;
  bit stop_seen;
  longint unsigned error_base;
  longint unsigned error_size;
  logic [1:0] error_resp;
  int unsigned errors_seen;
  int unsigned errors_expected;
  longint unsigned first_error_addr[STREAMS];
  longint unsigned first_error_expected[STREAMS];
  logic prev_arvalid;
  logic prev_arready;
  longint unsigned image_first_beat[2];
  longint unsigned image_last_beat[2];
  longint unsigned image_beats[2];
  longint unsigned rec_first_beat;
  longint unsigned rec_last_beat;
  longint unsigned rec_beats;

  assign beat[REC_A]   = rec_beat[0];
  assign beat[REC_A+1] = rec_beat[1];

  cnk_rdma u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_desc              (desc),
      .i_start             (start),
      .i_clear             (clear),
      .i_stop_issue        (stop_issue),
      .i_rev               (rev),
      .i_coarse            (coarse),
      .o_arvalid           (arvalid),
      .i_arready           (arready),
      .o_arid              (arid),
      .o_araddr            (araddr),
      .o_arlen             (arlen),
      .o_arsize            (arsize),
      .o_arburst           (arburst),
      .i_rvalid            (rvalid),
      .o_rready            (rready),
      .i_rid               (rid),
      .i_rdata             (rdata),
      .i_rresp             (rresp),
      .i_rlast             (rlast),
      .o_left_beat         (beat[0]),
      .i_left_rows_allowed (rows_allowed[0]),
      .o_right_beat        (beat[1]),
      .i_right_rows_allowed(rows_allowed[1]),
      .o_lmesh_beat        (beat[2]),
      .i_lmesh_rows_allowed(rows_allowed[2]),
      .o_rmesh_beat        (beat[3]),
      .i_rmesh_rows_allowed(rows_allowed[3]),
      .o_rec_beat          (rec_beat),
      .i_rec_allowed       (rec_allowed),
      .i_guide_allowed     (guide_allowed),
      .o_idle              (idle),
      .o_err               (err)
  );

  cnk_axi_mem #(
      .MEM_BYTES(MEM_BYTES)
  ) u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_arvalid(mem_arvalid),
      .o_arready(arready),
      .i_arid   (mem_arid),
      .i_araddr (mem_araddr),
      .i_arlen  (mem_arlen),
      .i_arsize (mem_arsize),
      .i_arburst(mem_arburst),
      .o_rvalid (mem_rvalid),
      .i_rready (mem_rready),
      .o_rid    (rid),
      .o_rdata  (rdata),
      .o_rresp  (rresp),
      .o_rlast  (rlast),
      .i_awvalid(1'b0),
      .o_awready(unused_awready),
      .i_awid   ('0),
      .i_awaddr ('0),
      .i_awlen  ('0),
      .i_awsize ('0),
      .i_awburst('0),
      .i_wvalid (1'b0),
      .o_wready (unused_wready),
      .i_wdata  ('0),
      .i_wstrb  ('0),
      .i_wlast  (1'b0),
      .o_bvalid (unused_bvalid),
      .i_bready (1'b0),
      .o_bid    (unused_bid),
      .o_bresp  (unused_bresp)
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

  function automatic logic [7:0] pattern(input longint unsigned addr);
    logic [31:0] a;
    a = 32'(addr ^ (addr >> 32));
    return a[7:0] ^ (a[15:8] * 8'd29) ^ (a[23:16] * 8'd113) ^ a[31:24] ^ 8'h3C;
  endfunction

  function automatic void fail(input string message);
    if (!failed) begin
      $display("TEST FAILED: rdma test=%s seed=%0d cycle=%0d %s", test_name, test_seed, cycle,
               message);
    end
    failed = 1'b1;
  endfunction

  // Stream geometry as the bench reads the specification. A stream's rows
  // are counted in fetch order: k = 0 is the first row it reads. Streams 4
  // and 5 carry records in eight-path jobs and guide rows in 384-level jobs.
  function automatic bit is_record(input int unsigned s);
    return s >= REC_A;
  endfunction

  function automatic bit is_guide(input int unsigned s);
    return is_record(s) && cfg.coarse_fine;
  endfunction

  // Credit bursts of one scratch row: whole 16-beat bursts of records, or a
  // guide row of W / 16 beats cut at 256-byte boundaries
  function automatic int unsigned row_bursts(input int unsigned s);
    return is_guide(s) ? (cfg.width / 16 + 15) / 16 : cfg.width / 16;
  endfunction

  function automatic int unsigned scratch_credit(input int unsigned s);
    return cfg.coarse_fine ? int'(guide_allowed[s-REC_A]) : int'(rec_allowed[s-REC_A]);
  endfunction

  function automatic int unsigned real_row(input int unsigned s, input int unsigned k);
    if (is_guide(s)) begin
      return k;
    end
    if (is_record(s)) begin
      return (s - REC_A) + 2 * k;
    end
    if (!cfg.rev) begin
      return k;
    end
    if (s >= 2) begin
      return (cfg.height - 1) / 32 + 1 - k;
    end
    return cfg.height - 1 - k;
  endfunction

  function automatic int unsigned tag_word(input int unsigned s, input int unsigned word);
    return (is_record(s) && !is_guide(s)) ? word / 16 : word;
  endfunction

  function automatic longint unsigned beat_address(input int unsigned s, input int unsigned k,
                                                   input int unsigned word);
    if (is_record(s)) begin
      return cfg.scratch_base + longint'(real_row(s, k)) * cfg.scratch_stride + longint'(word) * 16;
    end
    return cfg.base[s] + longint'(real_row(s, k)) * cfg.stride[s] + longint'(word) * 16;
  endfunction

  function automatic bit beat_in_error(input longint unsigned addr);
    if (addr + 16 > MEM_SIZE) begin
      return 1'b1;
    end
    return error_size != 0 && addr < error_base + error_size && error_base < addr + 16;
  endfunction

  // Reference geometry, bursts split at 256-byte blocks
  function automatic void plan_job();
    int unsigned mesh_cols;
    mesh_cols = (cfg.width + 31) / 32 + 1;
    stream_rows[0] = cfg.height;
    stream_rows[1] = cfg.height;
    stream_rows[2] = (cfg.height + 31) / 32 + 1;
    stream_rows[3] = stream_rows[2];
    stream_beats[0] = cfg.width / 16;
    stream_beats[1] = cfg.width / 16;
    stream_beats[2] = (mesh_cols + 3) / 4;
    stream_beats[3] = stream_beats[2];
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (cfg.coarse_fine) begin
        stream_rows[REC_A+lane]  = cfg.coarse ? 0 : cfg.height / 2;
        stream_beats[REC_A+lane] = cfg.width / 16;
      end else begin
        stream_rows[REC_A+lane]  = (cfg.eight_path && !cfg.rev) ? (cfg.height + 1 - lane) / 2 : 0;
        stream_beats[REC_A+lane] = cfg.width;
      end
    end
    bursts_expected = 0;
    errors_expected = 0;
    for (int unsigned s = 0; s < STREAMS; s++) first_error_expected[s] = '1;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      int unsigned burst_number;
      expected_ar[s].delete();
      burst_number = 0;
      for (int unsigned k = 0; k < stream_rows[s]; k++) begin
        longint unsigned addr;
        int unsigned left;
        addr = beat_address(s, k, 0);
        left = stream_beats[s];
        while (left != 0) begin
          int unsigned len;
          len = 16 - int'((addr / 16) % 16);
          if (len > left) len = left;
          expected_ar[s].push_back('{addr: addr, beats: len,
                                   credit_index: is_record(s) ? burst_number : k});
          addr += longint'(len) * 16;
          left -= len;
          burst_number++;
          bursts_expected++;
        end
        for (int unsigned word = 0; word < stream_beats[s]; word++) begin
          if (beat_in_error(beat_address(s, k, word))) begin
            errors_expected++;
            if (beat_address(s, k, word) < first_error_expected[s]) begin
              first_error_expected[s] = beat_address(s, k, word);
            end
          end
        end
      end
    end
  endfunction

  function automatic void reset_consumers();
    for (int unsigned s = 0; s < STREAMS; s++) begin
      next_row[s]   = 0;
      next_word[s]  = 0;
      rows_freed[s] = 0;
      free_at[s].delete();
      window[s] = is_record(s) ? random_range(cfg.rec_window_min, cfg.rec_window_max) :
          random_range(cfg.window_min, cfg.window_max);
    end
    bursts_seen = 0;
    errors_seen = 0;
    for (int unsigned s = 0; s < 2; s++) begin
      image_first_beat[s] = 0;
      image_last_beat[s] = 0;
      image_beats[s] = 0;
    end
    rec_first_beat = 0;
    rec_last_beat = 0;
    rec_beats = 0;
    for (int unsigned s = 0; s < STREAMS; s++) first_error_addr[s] = '1;
    stop_seen = 1'b0;
  endfunction

  function automatic bit all_received();
    for (int unsigned s = 0; s < STREAMS; s++) begin
      if (next_row[s] != stream_rows[s]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void set_descriptor();
    desc = '0;
    desc.width = cnk_col_t'(cfg.width);
    desc.height = cnk_row_t'(cfg.height);
    desc.left_base = 32'(cfg.base[0]);
    desc.right_base = 32'(cfg.base[1]);
    desc.lmesh_base = 32'(cfg.base[2]);
    desc.rmesh_base = 32'(cfg.base[3]);
    desc.left_stride = 32'(cfg.stride[0]);
    desc.right_stride = 32'(cfg.stride[1]);
    desc.lmesh_stride = 32'(cfg.stride[2]);
    desc.rmesh_stride = 32'(cfg.stride[3]);
    desc.eight_path = cfg.eight_path;
    desc.coarse_fine = cfg.coarse_fine;
    desc.scratch_base = 32'(cfg.scratch_base);
    desc.scratch_stride = 32'(cfg.scratch_stride);
  endfunction

  // Test configurations
  function automatic void default_cfg(input int unsigned width, input int unsigned height);
    int unsigned mesh_bytes;
    cfg.width = width;
    cfg.height = height;
    mesh_bytes = 16 * (((width + 31) / 32 + 1 + 3) / 4);
    cfg.base[0] = 64'h0001_0000;
    cfg.base[1] = 64'h0010_0000;
    cfg.base[2] = 64'h0020_0000;
    cfg.base[3] = 64'h0028_0000;
    cfg.stride[0] = 64'(width);
    cfg.stride[1] = 64'(width);
    cfg.stride[2] = 64'(mesh_bytes);
    cfg.stride[3] = 64'(mesh_bytes);
    cfg.rd_lat_min = 0;
    cfg.rd_lat_max = 0;
    cfg.ready_pct = 100;
    cfg.window_min = 64;
    cfg.window_max = 64;
    cfg.grant_pct = 100;
    cfg.release_delay_max = 0;
    cfg.min_outstanding = 0;
    cfg.min_image_rate = 0.0;
    cfg.rev = 1'b0;
    cfg.eight_path = 1'b0;
    cfg.coarse_fine = 1'b0;
    cfg.coarse = 1'b0;
    cfg.scratch_base = 64'h0030_0000;
    cfg.scratch_stride = 64'(16 * width);
    cfg.rec_window_min = 16;
    cfg.rec_window_max = 16;
    cfg.rec_grant_pct = 100;
    cfg.rec_release_delay_max = 0;
    cfg.min_rec_rate = 0.0;
    error_base = 0;
    error_size = 0;
    error_resp = AXI_RESP_OKAY;
  endfunction

  // Record credits as the record buffer gives them: a few bursts ahead of
  // the bursts consumed, granted late
  function automatic void random_record_credits();
    cfg.rec_window_min = 1;
    cfg.rec_window_max = 6;
    cfg.rec_grant_pct = 25;
    cfg.rec_release_delay_max = 120;
  endfunction

  // Fine pass of a 384-level job, guide rows W bytes apart in 256-byte steps
  function automatic void guide_cfg();
    cfg.coarse_fine = 1'b1;
    cfg.scratch_stride = 64'((cfg.width + 255) / 256 * 256);
  endfunction

  function automatic void choose_cfg();
    case (test_name)
      "basic": default_cfg(64, 6);
      "unaligned": begin
        default_cfg(336, 10);
        cfg.base[0] = 64'h0001_0130;
        cfg.base[1] = 64'h0010_0FD0;
        cfg.base[2] = 64'h0020_00F0;
        cfg.base[3] = 64'h0028_0010;
        cfg.stride[0] = 368;
        cfg.stride[1] = 400;
        cfg.stride[2] = 48;
        cfg.stride[3] = 1040;
        cfg.rd_lat_min = 0;
        cfg.rd_lat_max = 20;
        cfg.ready_pct = 80;
      end
      "backpressure": begin
        default_cfg(640, 8);
        cfg.base[0] = 64'h0001_0040;
        cfg.rd_lat_max = 100;
        cfg.ready_pct = 40;
        cfg.window_min = 1;
        cfg.window_max = 3;
        cfg.grant_pct = 20;
        cfg.release_delay_max = 50;
      end
      "latency": begin
        default_cfg(1920, 6);
        cfg.rd_lat_min = 800;
        cfg.rd_lat_max = 850;
        cfg.window_min = 8;
        cfg.window_max = 8;
        cfg.min_outstanding = 8;
      end
      "latency_range": begin
        default_cfg(512, 24);
        cfg.base[1] = 64'h0010_0090;
        cfg.stride[1] = 656;
        cfg.rd_lat_max = 850;
        cfg.ready_pct = 60;
        cfg.window_min = 2;
        cfg.window_max = 6;
        cfg.grant_pct = 30;
        cfg.release_delay_max = 400;
      end
      "credit_slow": begin
        default_cfg(256, 16);
        cfg.rd_lat_max = 300;
        cfg.window_min = 1;
        cfg.window_max = 1;
        cfg.grant_pct = 5;
        cfg.release_delay_max = 200;
      end
      "slverr": begin
        default_cfg(320, 8);
        cfg.rd_lat_max = 50;
        cfg.ready_pct = 70;
        error_base = cfg.base[1] + 3 * 320 + 100;
        error_size = 200;
        error_resp = AXI_RESP_SLVERR;
      end
      "decerr": begin
        default_cfg(256, 12);
        cfg.base[0] = 64'(MEM_BYTES) - 5 * 256 - 64;
        cfg.rd_lat_max = 30;
        error_base = cfg.base[2] + 16 * 3 + 8;
        error_size = 4;
        error_resp = AXI_RESP_DECERR;
      end
      "stop", "reset": begin
        default_cfg(1920, 32);
        cfg.rd_lat_min = 100;
        cfg.rd_lat_max = 850;
        cfg.ready_pct = 70;
        cfg.window_min = 4;
        cfg.window_max = 16;
        cfg.grant_pct = 50;
        cfg.release_delay_max = 100;
      end
      "mem_checks": default_cfg(64, 1);
      "bandwidth": begin
        default_cfg(1920, 24);
        cfg.rd_lat_min = 850;
        cfg.rd_lat_max = 850;
        cfg.min_outstanding = 16;
        cfg.min_image_rate = 2.0;
      end
      "max": begin
        default_cfg(1920, 64);
        cfg.base[0] = 64'h0001_0010;
        cfg.stride[0] = 1936;
        cfg.rd_lat_min = 200;
        cfg.rd_lat_max = 200;
        cfg.ready_pct = 90;
        cfg.window_min = 16;
        cfg.window_max = 64;
        cfg.grant_pct = 10;
        cfg.release_delay_max = 300;
        cfg.min_outstanding = 8;
      end
      "rev_basic": begin
        default_cfg(64, 6);
        cfg.rev = 1'b1;
      end
      "rev_unaligned": begin
        default_cfg(336, 37);
        cfg.rev = 1'b1;
        cfg.base[0] = 64'h0001_0130;
        cfg.base[1] = 64'h0010_0FD0;
        cfg.base[2] = 64'h0020_00F0;
        cfg.base[3] = 64'h0028_0010;
        cfg.stride[0] = 368;
        cfg.stride[1] = 400;
        cfg.stride[2] = 48;
        cfg.stride[3] = 1040;
        cfg.rd_lat_max = 20;
        cfg.ready_pct = 80;
      end
      "rev_backpressure": begin
        default_cfg(640, 65);
        cfg.rev = 1'b1;
        cfg.base[0] = 64'h0001_0040;
        cfg.rd_lat_max = 100;
        cfg.ready_pct = 40;
        cfg.window_min = 1;
        cfg.window_max = 3;
        cfg.grant_pct = 20;
        cfg.release_delay_max = 50;
      end
      "rev_eight": begin
        default_cfg(320, 11);
        cfg.rev = 1'b1;
        cfg.eight_path = 1'b1;
        cfg.rd_lat_max = 60;
        cfg.ready_pct = 70;
        cfg.window_min = 2;
        cfg.window_max = 5;
        cfg.grant_pct = 40;
        cfg.release_delay_max = 80;
      end
      "rev_outstanding": begin
        default_cfg(1920, 24);
        cfg.rev = 1'b1;
        cfg.rd_lat_min = 850;
        cfg.rd_lat_max = 850;
        cfg.min_outstanding = READ_LIMIT;
      end
      "outstanding": begin
        default_cfg(1920, 24);
        cfg.rd_lat_min = 850;
        cfg.rd_lat_max = 850;
        cfg.min_outstanding = READ_LIMIT;
      end
      "rec_basic": begin
        default_cfg(64, 6);
        cfg.eight_path = 1'b1;
      end
      "rec_credit": begin
        default_cfg(320, 9);
        cfg.eight_path = 1'b1;
        cfg.scratch_base = 64'h0030_0100;
        cfg.scratch_stride = 64'h1600;
        cfg.rd_lat_max = 300;
        cfg.ready_pct = 70;
        cfg.window_min = 2;
        cfg.window_max = 8;
        cfg.grant_pct = 30;
        cfg.release_delay_max = 100;
        random_record_credits();
      end
      "rec_outstanding": begin
        default_cfg(1920, 16);
        cfg.eight_path = 1'b1;
        cfg.rd_lat_min = 850;
        cfg.rd_lat_max = 850;
        cfg.window_min = 4;
        cfg.window_max = 4;
        cfg.release_delay_max = 2000;
        cfg.min_outstanding = READ_LIMIT;
        cfg.min_rec_rate = 5.3;
      end
      "rec_slverr": begin
        default_cfg(320, 8);
        cfg.eight_path = 1'b1;
        cfg.rd_lat_max = 50;
        cfg.ready_pct  = 70;
        random_record_credits();
        error_base = cfg.scratch_base + 5 * cfg.scratch_stride + 2 * 256 + 48;
        error_size = 40;
        error_resp = AXI_RESP_SLVERR;
      end
      "rec_decerr": begin
        default_cfg(256, 7);
        cfg.eight_path   = 1'b1;
        cfg.scratch_base = 64'(MEM_BYTES) - 5 * 16 * 256;
        cfg.rd_lat_max   = 30;
        random_record_credits();
        error_base = cfg.scratch_base + 2 * cfg.scratch_stride + 256 + 240;
        error_size = 16;
        error_resp = AXI_RESP_DECERR;
      end
      "rec_stop", "rec_reset": begin
        default_cfg(1920, 16);
        cfg.eight_path = 1'b1;
        cfg.rd_lat_min = 100;
        cfg.rd_lat_max = 850;
        cfg.ready_pct = 70;
        cfg.window_min = 4;
        cfg.window_max = 16;
        cfg.grant_pct = 50;
        cfg.release_delay_max = 100;
        random_record_credits();
      end
      "rev_stop": begin
        default_cfg(1920, 32);
        cfg.rev = 1'b1;
        cfg.eight_path = 1'b1;
        cfg.rd_lat_min = 100;
        cfg.rd_lat_max = 850;
        cfg.ready_pct = 70;
        cfg.window_min = 4;
        cfg.window_max = 16;
        cfg.grant_pct = 50;
        cfg.release_delay_max = 100;
      end
      "passes": begin
        default_cfg(512, 13);
        cfg.rev = 1'b1;
        cfg.eight_path = 1'b1;
        cfg.rd_lat_max = 200;
        cfg.ready_pct = 80;
        cfg.window_min = 2;
        cfg.window_max = 8;
        cfg.grant_pct = 50;
        cfg.release_delay_max = 60;
        random_record_credits();
      end
      "guide_basic": begin
        default_cfg(64, 6);
        guide_cfg();
      end
      "guide_split": begin
        // 120 beats a row: seven 16-beat bursts and one of 8
        default_cfg(1920, 8);
        guide_cfg();
        cfg.scratch_base = 64'h0030_0300;
        cfg.scratch_stride = 64'h0900;
        cfg.rd_lat_max = 200;
        cfg.ready_pct = 80;
      end
      "guide_credit": begin
        // 34 beats a row: two 16-beat bursts and one of 2
        default_cfg(544, 14);
        guide_cfg();
        cfg.scratch_stride = 64'h0300;
        cfg.rd_lat_max = 300;
        cfg.ready_pct = 60;
        cfg.window_min = 2;
        cfg.window_max = 8;
        cfg.grant_pct = 30;
        cfg.release_delay_max = 100;
        random_record_credits();
      end
      "guide_outstanding": begin
        default_cfg(1920, 12);
        guide_cfg();
        cfg.rd_lat_min = 850;
        cfg.rd_lat_max = 850;
        cfg.window_min = 4;
        cfg.window_max = 4;
        cfg.release_delay_max = 2000;
        cfg.rec_window_min = 16;
        cfg.rec_window_max = 16;
        cfg.min_outstanding = READ_LIMIT;
      end
      "guide_slverr": begin
        default_cfg(320, 8);
        guide_cfg();
        cfg.rd_lat_max = 50;
        cfg.ready_pct  = 70;
        random_record_credits();
        error_base = cfg.scratch_base + 2 * cfg.scratch_stride + 256 + 16;
        error_size = 24;
        error_resp = AXI_RESP_SLVERR;
      end
      "guide_coarse": begin
        // Coarse pass: images and meshes only, whatever the guide credits say
        default_cfg(320, 10);
        guide_cfg();
        cfg.coarse = 1'b1;
        cfg.rd_lat_max = 60;
        random_record_credits();
      end
      "guide_passes": begin
        default_cfg(512, 12);
        guide_cfg();
        cfg.coarse = 1'b1;
        cfg.rd_lat_max = 200;
        cfg.ready_pct = 80;
        cfg.window_min = 2;
        cfg.window_max = 8;
        cfg.grant_pct = 50;
        cfg.release_delay_max = 60;
        random_record_credits();
      end
      "guide_stop", "guide_reset": begin
        default_cfg(1920, 16);
        guide_cfg();
        cfg.rd_lat_min = 100;
        cfg.rd_lat_max = 850;
        cfg.ready_pct = 70;
        cfg.window_min = 4;
        cfg.window_max = 16;
        cfg.grant_pct = 50;
        cfg.release_delay_max = 100;
        random_record_credits();
      end
      default: begin
        fail($sformatf("unknown test '%s'", test_name));
        default_cfg(64, 1);
      end
    endcase
  endfunction


  // Consumers and checks, one pass per clock edge
  // Bench state is updated with blocking assignments inside this one process,
  // and DUT inputs are driven with nonblocking ones.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (selected) begin
      cycle++;
      if (!rst_n) begin
        if (arvalid || rready) begin
          fail($sformatf("arvalid=%0d rready=%0d during reset", arvalid, rready));
        end
        for (int unsigned s = 0; s < ROW_STREAMS; s++) begin
          rows_allowed[s] <= '0;
        end
        rec_allowed <= '0;
        guide_allowed <= '0;
        prev_arvalid = 1'b0;
        prev_arready = 1'b0;
      end else begin
        // AR monitor: each stream's bursts in the bench's order, within credit
        if (arvalid && (!prev_arvalid || prev_arready)) begin
          int unsigned s;
          s = int'(arid);
          if (s >= STREAMS) begin
            fail($sformatf("arid %0d", arid));
          end else if (expected_ar[s].size() == 0) begin
            fail($sformatf("stream %0d burst 0x%08x past its last burst", s, araddr));
          end else begin
            burst_t head;
            int unsigned credit;
            head   = expected_ar[s].pop_front();
            credit = is_record(s) ? scratch_credit(s) : int'(rows_allowed[s]);
            if (longint'(araddr) != head.addr || int'(arlen) + 1 != head.beats) begin
              fail($sformatf(
                   "stream %0d burst expected 0x%08x len %0d got 0x%08x len %0d",
                   s,
                   head.addr,
                   head.beats - 1,
                   araddr,
                   arlen
                   ));
            end
            if (head.credit_index >= credit) begin
              fail($sformatf(
                   "stream %0d burst 0x%08x needs credit %0d, granted %0d",
                   s,
                   araddr,
                   head.credit_index + 1,
                   credit
                   ));
            end
          end
          if (stop_seen) begin
            fail($sformatf("new AR 0x%08x after stop_issue", araddr));
          end
          bursts_seen++;
        end
        prev_arvalid = arvalid;
        prev_arready = arready;
        if (stop_issue) begin
          stop_seen = 1'b1;
        end

        // Beats, in order, against the bench's own addresses
        for (int unsigned s = 0; s < STREAMS; s++) begin
          if (beat[s].valid) begin
            longint unsigned addr;
            logic [127:0] expected;
            int unsigned credit_index;
            int unsigned credit;
            addr = beat_address(s, next_row[s], next_word[s]);
            credit_index = is_record(s) ? next_row[s] * row_bursts(s) + next_word[s] / 16 :
                next_row[s];
            credit = is_record(s) ? scratch_credit(s) : int'(rows_allowed[s]);
            if (next_row[s] >= stream_rows[s]) begin
              fail($sformatf("stream %0d extra beat row %0d word %0d", s, beat[s].row, beat[s].word
                   ));
            end else if (int'(beat[s].row) != real_row(
                    s, next_row[s]
                ) || int'(beat[s].word) != tag_word(
                    s, next_word[s]
                )) begin
              fail($sformatf(
                   "stream %0d beat tag expected row %0d word %0d got row %0d word %0d",
                   s,
                   real_row(
                       s, next_row[s]
                   ),
                   tag_word(
                       s, next_word[s]
                   ),
                   beat[s].row,
                   beat[s].word
                   ));
            end else if (credit_index >= credit) begin
              fail($sformatf(
                   "stream %0d beat row %0d word %0d beyond its credit %0d",
                   s,
                   beat[s].row,
                   beat[s].word,
                   credit
                   ));
            end
            if (addr + 16 <= MEM_SIZE) begin
              for (int unsigned lane = 0; lane < 16; lane++) begin
                expected[8*lane+:8] = pattern(addr + 64'(lane));
              end
              if (beat[s].data != expected) begin
                fail($sformatf(
                     "stream %0d row %0d word %0d data expected %032x got %032x",
                     s,
                     real_row(
                         s, next_row[s]
                     ),
                     next_word[s],
                     expected,
                     beat[s].data
                     ));
              end
            end
            if (beat_in_error(addr)) begin
              logic [1:0] resp;
              resp = (addr + 16 > MEM_SIZE) ? AXI_RESP_DECERR : error_resp;
              if (!err.valid || err.resp != resp || longint'(err.addr) != addr) begin
                fail($sformatf(
                     "error for beat 0x%08x expected resp %0d got valid %0d resp %0d addr 0x%08x",
                     addr,
                     resp,
                     err.valid,
                     err.resp,
                     err.addr
                     ));
              end
              if (first_error_addr[s] == '1) begin
                first_error_addr[s] = longint'(err.addr);
              end
              errors_seen++;
            end else if (err.valid) begin
              fail($sformatf("error pulse addr 0x%08x on a clean beat 0x%08x", err.addr, addr));
            end
            if (s < 2) begin
              if (image_beats[s] == 0) image_first_beat[s] = cycle;
              image_last_beat[s] = cycle;
              image_beats[s]++;
            end
            if (is_record(s)) begin
              if (rec_beats == 0) rec_first_beat = cycle;
              rec_last_beat = cycle;
              rec_beats++;
              if (next_word[s] % 16 == 15 || next_word[s] + 1 == stream_beats[s]) begin
                free_at[s].push_back(cycle + 64'(random_range(0, cfg.rec_release_delay_max)));
              end
            end
            next_word[s]++;
            if (next_word[s] == stream_beats[s]) begin
              next_word[s] = 0;
              next_row[s]++;
              if (!is_record(s)) begin
                free_at[s].push_back(cycle + 64'(random_range(0, cfg.release_delay_max)));
              end
            end
          end
        end
        if (err.valid && !(beat[0].valid || beat[1].valid || beat[2].valid || beat[3].valid ||
                           beat[4].valid || beat[5].valid)) begin
          fail($sformatf("error pulse addr 0x%08x without a beat", err.addr));
        end

        // Consumers free rows or bursts and grant credit at random times
        for (int unsigned s = 0; s < STREAMS; s++) begin
          int unsigned target;
          int unsigned total;
          int unsigned current;
          while (free_at[s].size() != 0 && free_at[s][0] <= cycle) begin
            void'(free_at[s].pop_front());
            rows_freed[s]++;
          end
          target  = rows_freed[s] + window[s];
          total   = is_record(s) ? stream_rows[s] * row_bursts(s) : stream_rows[s];
          current = is_record(s) ? scratch_credit(s) : int'(rows_allowed[s]);
          if (target > total) target = total;
          if (is_guide(s) && !clear && job_running && random_range(1, 100) <= 10) begin
            // The record credit is not the guide's and must be ignored
            rec_allowed[s-REC_A] <= REC_BURST_CNT_W'(bench_random());
          end
          if (clear) begin
            if (is_record(s)) begin
              rec_allowed[s-REC_A]   <= '0;
              guide_allowed[s-REC_A] <= '0;
            end else begin
              rows_allowed[s] <= '0;
            end
          end else if (is_record(s) && stream_rows[s] == 0) begin
            // A record credit outside the forward pass of an eight-path job
            // must not start a record read, nor a guide credit in the coarse
            // pass a guide read
            if (job_running && random_range(1, 100) <= 10) begin
              if (cfg.coarse_fine) begin
                guide_allowed[s-REC_A] <= REC_BURST_CNT_W'(bench_random());
              end else begin
                rec_allowed[s-REC_A] <= REC_BURST_CNT_W'(bench_random());
              end
            end
          end else if (job_running && target > current && random_range(
                  1, 100
              ) <= (is_record(
                  s
              ) ? cfg.rec_grant_pct : cfg.grant_pct)) begin
            if (is_guide(s)) begin
              guide_allowed[s-REC_A] <= REC_BURST_CNT_W'(target);
            end else if (is_record(s)) begin
              rec_allowed[s-REC_A] <= REC_BURST_CNT_W'(target);
            end else begin
              rows_allowed[s] <= cnk_rowcnt_t'(target);
            end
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
    reset_consumers();
    u_mem.clear_errors();
    if (error_size != 0) begin
      u_mem.add_error(error_base, error_size, error_resp);
    end
    u_mem.configure(cfg.rd_lat_min, cfg.rd_lat_max, 0, 0, cfg.ready_pct, test_seed);
    u_mem.clear_statistics();
    set_descriptor();
    job_running = 1'b1;
    rev <= cfg.rev;
    coarse <= cfg.coarse;
    pulse_start();
  endtask

  task automatic finish_job();
    while (!all_received() && !failed) begin
      @(posedge clk);
    end
    while (!idle && !failed) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    if (u_mem.reads_outstanding() != 0) begin
      fail($sformatf("memory still has %0d reads outstanding", u_mem.reads_outstanding()));
    end
    if (bursts_seen != bursts_expected || u_mem.read_bursts != bursts_expected) begin
      fail($sformatf(
           "bursts expected %0d got %0d (memory counted %0d)",
           bursts_expected,
           bursts_seen,
           u_mem.read_bursts
           ));
    end
    if (errors_seen != errors_expected) begin
      fail($sformatf("error beats expected %0d got %0d", errors_expected, errors_seen));
    end
    for (int unsigned s = 0; s < STREAMS; s++) begin
      if (first_error_addr[s] != first_error_expected[s]) begin
        fail($sformatf(
             "stream %0d first error address expected 0x%08x got 0x%08x",
             s,
             first_error_expected[s],
             first_error_addr[s]
             ));
      end
    end
    if (u_mem.max_reads_outstanding > READ_LIMIT) begin
      fail($sformatf(
           "%0d bursts outstanding, the limit is %0d", u_mem.max_reads_outstanding, READ_LIMIT));
    end
    if (u_mem.max_reads_outstanding < cfg.min_outstanding) begin
      fail($sformatf(
           "reads outstanding reached %0d, expected at least %0d",
           u_mem.max_reads_outstanding,
           cfg.min_outstanding
           ));
    end
    for (int unsigned s = 0; s < 2; s++) begin
      real rate;
      rate = 16.0 * image_beats[s] / (image_last_beat[s] - image_first_beat[s] + 1);
      $display("rdma test=%s: image stream %0d read %0.2f bytes per cycle", test_name, s, rate);
      if (rate < cfg.min_image_rate) begin
        fail($sformatf(
             "image stream %0d read %0.2f bytes per cycle, expected at least %0.2f",
             s,
             rate,
             cfg.min_image_rate
             ));
      end
    end
    if (rec_beats != 0) begin
      real rate;
      rate = 16.0 * rec_beats / (rec_last_beat - rec_first_beat + 1);
      $display("rdma test=%s: record streams read %0.2f bytes per cycle", test_name, rate);
      if (rate < cfg.min_rec_rate) begin
        fail($sformatf(
             "record streams read %0.2f bytes per cycle, expected at least %0.2f",
             rate,
             cfg.min_rec_rate
             ));
      end
    end else if (stream_rows[REC_A] != 0) begin
      fail("no scratch beat in a pass that reads the scratch region");
    end
    $display("rdma test=%s: %0d bursts, %0d error beats, max reads outstanding %0d", test_name,
             bursts_seen, errors_seen, u_mem.max_reads_outstanding);
    job_running = 1'b0;
    pulse_clear();
  endtask

  // Stops or resets the running job at a random point under traffic
  task automatic interrupt_job(input bit by_reset);
    int unsigned delay;
    delay = random_range(500, 6000);
    repeat (delay) @(posedge clk);
    if (by_reset) begin
      rst_n <= 1'b0;
      repeat (random_range(1, 5)) @(posedge clk);
      job_running = 1'b0;
      rst_n <= 1'b1;
      $display("rdma test=%s: reset after %0d cycles", test_name, delay);
    end else begin
      stop_issue <= 1'b1;
      @(posedge clk);
      while (!idle && !failed) begin
        @(posedge clk);
      end
      if (u_mem.reads_outstanding() != 0) begin
        fail($sformatf("idle with %0d reads outstanding in memory", u_mem.reads_outstanding()));
      end
      $display("rdma test=%s: stopped after %0d cycles, drained at cycle %0d", test_name, delay,
               cycle);
      job_running = 1'b0;
      stop_issue <= 1'b0;
      pulse_clear();
    end
  endtask

  initial begin
    clk = 1'b0;
    selected = $value$plusargs("bench=%s", bench_name) && bench_name == "rdma";
    if (selected) begin
      forever #5 clk = ~clk;
    end
  end

  // Checker test: the memory model must flag each bad address phase
  task automatic bench_ar(input logic [31:0] addr, input logic [7:0] len, input logic [2:0] size,
                          input logic [1:0] burst);
    bench_arvalid <= 1'b1;
    bench_araddr  <= addr;
    bench_arlen   <= len;
    bench_arsize  <= size;
    bench_arburst <= burst;
    do @(posedge clk); while (!arready);
    bench_arvalid <= 1'b0;
    // The memory model takes the handshake in this same time step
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
    bench_drive = 1'b1;
    u_mem.configure(0, 0, 0, 0, 100, test_seed);
    u_mem.expect_violations(1'b1);
    @(posedge clk);

    baseline = u_mem.protocol_errors;
    bench_ar(32'h0000_1000, 8'd3, 3'd4, 2'b01);
    expect_flags("a legal burst", baseline, 0);
    baseline = u_mem.protocol_errors;
    bench_ar(32'h0000_1000, 8'd0, 3'd3, 2'b01);
    expect_flags("arsize 3", baseline, 1);
    baseline = u_mem.protocol_errors;
    bench_ar(32'h0000_1000, 8'd0, 3'd4, 2'b00);
    expect_flags("a FIXED burst", baseline, 1);
    baseline = u_mem.protocol_errors;
    bench_ar(32'h0000_1008, 8'd0, 3'd4, 2'b01);
    expect_flags("an unaligned address", baseline, 1);
    baseline = u_mem.protocol_errors;
    bench_ar(32'h0000_10F0, 8'd1, 3'd4, 2'b01);
    expect_flags("a 256-byte crossing", baseline, 1);
    baseline = u_mem.protocol_errors;
    bench_ar(32'h0000_2000, 8'd16, 3'd4, 2'b01);
    expect_flags("17 beats", baseline, 2);

    u_mem.strict_engine_rules(1'b0);
    baseline = u_mem.protocol_errors;
    bench_ar(32'h0000_2000, 8'd16, 3'd4, 2'b01);
    expect_flags("17 beats with the engine rules off", baseline, 0);
    baseline = u_mem.protocol_errors;
    bench_ar(32'h0000_2F00, 8'd31, 3'd4, 2'b01);
    expect_flags("a 4 KB crossing", baseline, 1);
    u_mem.strict_engine_rules(1'b1);

    // Address changed while ARREADY is low
    u_mem.configure(0, 0, 0, 0, 1, test_seed);
    @(posedge clk);
    baseline = u_mem.protocol_errors;
    bench_arvalid <= 1'b1;
    bench_araddr  <= 32'h0000_3000;
    bench_arlen   <= 8'd0;
    bench_arsize  <= 3'd4;
    bench_arburst <= 2'b01;
    @(posedge clk);
    if (arready) begin
      fail("ARREADY high in the first cycle at 1% readiness, stability case not exercised");
    end
    bench_araddr <= 32'h0000_3010;
    do @(posedge clk); while (!arready);
    bench_arvalid <= 1'b0;
    @(posedge clk);
    expect_flags("an AR payload change", baseline, 1);

    u_mem.configure(0, 0, 0, 0, 100, test_seed);
    repeat (200) @(posedge clk);
    if (u_mem.reads_outstanding() != 0) begin
      fail($sformatf("%0d checker reads still outstanding", u_mem.reads_outstanding()));
    end
    $display("rdma test=mem_checks: %0d violations flagged", u_mem.protocol_errors);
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
    job_running = 1'b0;
    rst_n = 1'b0;
    start = 1'b0;
    clear = 1'b0;
    stop_issue = 1'b0;
    bench_drive = 1'b0;
    bench_arvalid = 1'b0;
    desc = '0;
    rev = 1'b0;
    coarse = 1'b0;
    for (int unsigned s = 0; s < ROW_STREAMS; s++) rows_allowed[s] = '0;
    rec_allowed = '0;
    guide_allowed = '0;
    for (int unsigned addr = 0; addr < MEM_BYTES; addr++) begin
      u_mem.mem[addr] = pattern(64'(addr));
    end
    choose_cfg();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if (test_name == "mem_checks") begin
      run_mem_checks();
    end else if (test_name == "stop" || test_name == "reset" || test_name == "rec_stop" ||
                 test_name == "rec_reset" || test_name == "rev_stop" ||
                 test_name == "guide_stop" || test_name == "guide_reset") begin
      start_job();
      interrupt_job(test_name == "reset" || test_name == "rec_reset" || test_name == "guide_reset");
      // Second job starts in the first cycle after reset or clear
      if (test_name == "guide_stop" || test_name == "guide_reset") begin
        default_cfg(192, 10);
        guide_cfg();
        random_record_credits();
      end else begin
        default_cfg(192, 9);
      end
      cfg.rd_lat_max = 40;
      cfg.ready_pct  = 80;
      if (test_name != "stop" && test_name != "reset" && !cfg.coarse_fine) begin
        cfg.eight_path = 1'b1;
        random_record_credits();
      end
      start_job();
      finish_job();
    end else if (test_name == "passes" || test_name == "guide_passes") begin
      // First pass, then the second pass with its scratch streams
      start_job();
      finish_job();
      cfg.rev = 1'b0;
      cfg.coarse = 1'b0;
      start_job();
      finish_job();
    end else begin
      start_job();
      finish_job();
    end

    if (u_mem.protocol_errors != 0) begin
      fail($sformatf("%0d AXI protocol errors", u_mem.protocol_errors));
    end
    if (!failed) begin
      $display("TEST PASSED: rdma test=%s seed=%0d cycles=%0d", test_name, test_seed, cycle);
    end
    $finish;
  endtask

  initial begin
    if ($value$plusargs("bench=%s", bench_name) && bench_name == "rdma") begin
      run_test();
    end
  end

endmodule
