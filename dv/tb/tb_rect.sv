// Bench of cnk_mesh and cnk_rect, both cameras, against the reference model, in
// the forward pass, the reverse pass or both in the order of an eight-path job,
// and in the coarse pass of a 384-level job with or without its fine pass
module tb_rect;
  import cnk_pkg::*;

  localparam int unsigned CAMERAS = 2;
  localparam int unsigned STREAMS = 2;
  localparam int unsigned MESH_STREAM = 0;
  localparam int unsigned IMAGE_STREAM = 1;
  localparam int unsigned NODES_PER_BEAT = 4;
  localparam int unsigned MAX_PAIRS = MAX_WIDTH * MAX_HEIGHT / 2;
  localparam int unsigned MAX_IMAGE_BEATS = MAX_WIDTH / BEAT_BYTES * MAX_HEIGHT;
  localparam int unsigned MAX_MESH_BEATS = (MESH_MAX_COLS + NODES_PER_BEAT - 1) / NODES_PER_BEAT
      * MESH_MAX_ROWS;
  localparam int unsigned HISTORY = 256;
  localparam int unsigned HISTORY_W = $clog2(HISTORY);
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned DRAIN_CYCLES = 64;
  localparam int unsigned PERCENT = 100;
  localparam int unsigned BANK_ADDR_W = 11;
  localparam int unsigned DECIM_ADDR_W = $clog2(MAX_WIDTH / 2);
  localparam int unsigned WALKERS = 2;

  logic             clk;
  logic             rst_n;
  logic             rev_pass;
  logic             coarse_pass;
  logic             selected;
  logic             running;
  logic             bench_clear;
  cnk_desc_t        desc;
  logic             start;
  logic             clear;
  longint           cycle;
  longint           start_cycle;

  // Test settings
  string            vectors;
  int               seed;
  int               fill_pct;
  int               gap_max;
  int               latency;
  int               ready_pct;
  int               inject;
  int               inject_at;
  longint           clear_at;
  longint           reset_at;
  int               clears;
  int               clear_min;
  int               clear_max;
  int               min_clear_hits;
  longint           max_cycles;
  longint           watchdog_base;
  real              min_rate;
  int               rev;
  int               eight;
  int               coarse;
  int               fine_after;
  int               width;
  int               height;
  int               out_width;
  int               out_height;
  int               node_rows;
  int               beats_per_row    [STREAMS];
  int               rows_total       [STREAMS];

  // Results
  int               error_count;
  string            first_error;
  int               pixels_total     [CAMERAS];
  int               pairs_total      [CAMERAS];
  int               bounds_total     [CAMERAS];
  longint           first_cycle      [CAMERAS];
  longint           last_cycle       [CAMERAS];
  longint           corrected_total  [CAMERAS];
  longint           uncorrected_total[CAMERAS];
  longint           mesh_corr_total  [CAMERAS];
  longint           mesh_uncorr_total[CAMERAS];
  longint           yield_total      [CAMERAS];
  longint           split_total      [CAMERAS];
  int               samples_total    [CAMERAS];
  longint           first_sample     [CAMERAS];
  longint           last_sample      [CAMERAS];
  int               clear_hits       [CAMERAS] [WALKERS];
  logic      [23:0] config_words     [      2];

  function automatic void fail(string message);
    if (error_count == 0) begin
      first_error = message;
    end
    if (error_count < 10) begin
      $display("mismatch: %s", message);
    end
    error_count++;
  endfunction

  // Image coordinates of a scan column and scan row
  function automatic int image_x(int scan_x);
    return rev_pass ? width - 1 - scan_x : scan_x;
  endfunction

  function automatic int image_y(int scan_y);
    return rev_pass ? height - 1 - scan_y : scan_y;
  endfunction

  // Small reproducible random source per stream
  function automatic logic [31:0] xorshift(logic [31:0] state);
    logic [31:0] next;
    next = state ^ (state << 13);
    next = next ^ (next >> 17);
    next = next ^ (next << 5);
    return next;
  endfunction

  for (genvar cam = 0; cam < CAMERAS; cam++) begin : g_cam
    logic         [AXI_DATA_W-1:0] mesh_mem           [ MAX_MESH_BEATS];
    logic         [AXI_DATA_W-1:0] image_mem          [MAX_IMAGE_BEATS];
    logic         [          23:0] exp_pix            [      MAX_PAIRS];
    logic         [          63:0] exp_pos            [      MAX_PAIRS];
    logic         [          27:0] exp_bounds         [     MAX_HEIGHT];

    cnk_beat_t                     beat               [        STREAMS];
    cnk_rowcnt_t                   allowed            [        STREAMS];
    logic                          bounds_valid;
    logic                          bounds_ready;
    cnk_bounds_t                   bounds;
    logic                          pos_valid;
    logic                          pos_ready;
    cnk_pos_t                      pos;
    logic                          pix_valid;
    logic                          pix_ready;
    cnk_rpix_t                     pix;
    cnk_ecc_evt_t                  ecc;
    cnk_ecc_evt_t                  mesh_ecc;
    longint                        mesh_corrected;
    longint                        mesh_uncorrectable;
    logic         [          31:0] sink_random;
    int                            pixels_seen;
    int                            pairs_seen;
    int                            bounds_seen;
    longint                        first_pixel_cycle;
    longint                        last_pixel_cycle;
    longint                        corrected;
    longint                        uncorrectable;
    longint                        yield_cycles;
    longint                        split_pairs;
    int                            samples_seen;
    longint                        first_sample_cycle;
    longint                        last_sample_cycle;

    assign pixels_total[cam] = pixels_seen;
    assign pairs_total[cam] = pairs_seen;
    assign bounds_total[cam] = bounds_seen;
    assign first_cycle[cam] = first_pixel_cycle;
    assign last_cycle[cam] = last_pixel_cycle;
    assign corrected_total[cam] = corrected;
    assign uncorrected_total[cam] = uncorrectable;
    assign mesh_corr_total[cam] = mesh_corrected;
    assign mesh_uncorr_total[cam] = mesh_uncorrectable;
    assign yield_total[cam] = yield_cycles;
    assign split_total[cam] = split_pairs;
    assign samples_total[cam] = samples_seen;
    assign first_sample[cam] = first_sample_cycle;
    assign last_sample[cam] = last_sample_cycle;

    cnk_mesh u_mesh (
        .i_clk         (clk),
        .i_rst_n       (rst_n),
        .i_desc        (desc),
        .i_start       (start),
        .i_clear       (clear),
        .i_rev         (rev_pass),
        .i_beat        (beat[MESH_STREAM]),
        .o_rows_allowed(allowed[MESH_STREAM]),
        .o_bounds_valid(bounds_valid),
        .i_bounds_ready(bounds_ready),
        .o_bounds      (bounds),
        .o_pos_valid   (pos_valid),
        .i_pos_ready   (pos_ready),
        .o_pos         (pos),
        .o_ecc         (mesh_ecc)
    );

    cnk_rect u_rect (
        .i_clk         (clk),
        .i_rst_n       (rst_n),
        .i_desc        (desc),
        .i_start       (start),
        .i_clear       (clear),
        .i_rev         (rev_pass),
        .i_coarse      (coarse_pass),
        .i_beat        (beat[IMAGE_STREAM]),
        .o_rows_allowed(allowed[IMAGE_STREAM]),
        .i_bounds_valid(bounds_valid),
        .o_bounds_ready(bounds_ready),
        .i_bounds      (bounds),
        .i_pos_valid   (pos_valid),
        .o_pos_ready   (pos_ready),
        .i_pos         (pos),
        .o_pix_valid   (pix_valid),
        .i_pix_ready   (pix_ready),
        .o_pix         (pix),
        .o_ecc         (ecc)
    );

    // Node pairs granted to each walker and not yet answered, counted at the
    // node store ports. A pair still open at the end of a clear cycle is
    // dropped by the store, so the walker must forget it too.
    int pairs_open[WALKERS];
    int hits      [WALKERS];

    for (genvar walker = 0; walker < WALKERS; walker++) begin : g_walker
      logic granted;
      logic answered;
      int   open_after;

      assign granted = u_mesh.u_nodes.i_req_valid[walker] && u_mesh.u_nodes.o_req_ready[walker];
      assign answered = u_mesh.u_nodes.o_rsp_valid[walker];
      assign open_after = pairs_open[walker] + int'(granted) - int'(answered);
      assign clear_hits[cam][walker] = hits[walker];

      always @(posedge clk) begin
        if (!rst_n) begin
          pairs_open[walker] <= 0;
          hits[walker]       <= 0;
        end else if (clear) begin
          pairs_open[walker] <= 0;
          if (open_after > 0) begin
            hits[walker] <= hits[walker] + 1;
          end
        end else begin
          pairs_open[walker] <= open_after;
        end
      end
    end

    // Beat sources standing in for cnk_rdma: rows in order, from the last row
    // in the reverse pass, each only once the credit for it has been visible
    // for the read latency. row counts rows in fetch order.
    for (genvar stream = 0; stream < STREAMS; stream++) begin : g_source
      cnk_rowcnt_t        history      [HISTORY];
      cnk_rowcnt_t        seen_allowed;
      cnk_rowcnt_t        last_allowed;
      int                 row;
      int                 source_row;
      int                 word;
      int                 gap;
      logic        [31:0] random_state;

      assign seen_allowed = (cycle - longint'(latency) <= start_cycle) ? '0 :
          history[HISTORY_W'(cycle)-HISTORY_W'(latency)];
      assign source_row = rev_pass ? rows_total[stream] - 1 - row : row;

      always @(posedge clk) begin
        history[HISTORY_W'(cycle)] <= running ? allowed[stream] : '0;
        beat[stream].valid <= 1'b0;
        if (!running || bench_clear) begin
          row          <= 0;
          word         <= 0;
          gap          <= 0;
          last_allowed <= '0;
          random_state <= 32'(seed) * 32'd2654435761 + 32'(cam * 2 + stream + 1) * 32'd40503;
        end else begin
          random_state <= xorshift(random_state);
          if (allowed[stream] < last_allowed) begin
            fail($sformatf(
                 "camera %0d stream %0d: rows_allowed fell from %0d to %0d",
                 cam,
                 stream,
                 last_allowed,
                 allowed[stream]
                 ));
          end
          last_allowed <= allowed[stream];
          if (gap > 0) begin
            gap <= gap - 1;
          end else if (row < rows_total[stream] && row < int'(seen_allowed)
                       && random_state % PERCENT < 32'(fill_pct)) begin
            beat[stream].valid <= 1'b1;
            beat[stream].row   <= ROW_W'(source_row);
            beat[stream].word  <= WORD_W'(word);
            if (stream == MESH_STREAM) begin
              beat[stream].data <= mesh_mem[source_row*beats_per_row[stream]+word];
            end else begin
              beat[stream].data <= image_mem[source_row*beats_per_row[stream]+word];
            end
            if (word == beats_per_row[stream] - 1) begin
              row  <= row + 1;
              word <= 0;
              gap  <= (gap_max > 0) ? int'((random_state >> 8) % (32'(gap_max) + 1)) : 0;
            end else begin
              word <= word + 1;
              if ((word + 1) % MAX_BURST_BEATS == 0) begin
                gap <= (gap_max > 0) ? int'((random_state >> 8) % (32'(gap_max) + 1)) : 0;
              end
            end
          end
        end
      end
    end

    // Interface monitors and the pixel sink
    assign pix_ready = running && (sink_random % PERCENT < 32'(ready_pct));

    always @(posedge clk) begin
      if (!running || bench_clear) begin
        sink_random        <= 32'(seed) * 32'd747796405 + 32'(cam + 11);
        pixels_seen        <= 0;
        pairs_seen         <= 0;
        bounds_seen        <= 0;
        first_pixel_cycle  <= -1;
        last_pixel_cycle   <= -1;
        corrected          <= 0;
        uncorrectable      <= 0;
        mesh_corrected     <= 0;
        mesh_uncorrectable <= 0;
        yield_cycles       <= 0;
        split_pairs        <= 0;
        samples_seen       <= 0;
        first_sample_cycle <= -1;
        last_sample_cycle  <= -1;
      end else begin
        sink_random <= xorshift(sink_random);
        corrected <= corrected + longint'(ecc.corr);
        uncorrectable <= uncorrectable + longint'(ecc.uncorr);
        mesh_corrected <= mesh_corrected + longint'(mesh_ecc.corr);
        mesh_uncorrectable <= mesh_uncorrectable + longint'(mesh_ecc.uncorr);
        yield_cycles <= yield_cycles + longint'(u_rect.yield);
        split_pairs <= split_pairs + longint'(u_rect.issue.valid && u_rect.issue.serves == 2'b01);

        // Samples leaving the sampler, which the decimator takes in the coarse pass
        if (u_rect.out_pop) begin
          samples_seen <= samples_seen + (u_rect.sample_pix.two ? 2 : 1);
          if (first_sample_cycle < 0) begin
            first_sample_cycle <= cycle;
          end
          last_sample_cycle <= cycle;
        end

        if (bounds_valid && bounds_ready) begin
          logic [27:0] expected;
          logic [27:0] got;
          expected = exp_bounds[bounds_seen];
          got = {3'b000, bounds.any, 1'b0, bounds.lo, 1'b0, bounds.hi};
          if (bounds_seen >= height) begin
            fail($sformatf("camera %0d: bounds beyond row %0d", cam, height - 1));
          end else if (got != expected && !(inject == 4 && cam == 0)) begin
            fail($sformatf(
                 "camera %0d seed %0d signal bounds row %0d: expected %07h, got %07h",
                 cam,
                 seed,
                 image_y(
                     bounds_seen
                 ),
                 expected,
                 got
                 ));
          end
          bounds_seen <= bounds_seen + 1;
        end

        if (pos_valid && pos_ready) begin
          logic [63:0] expected;
          logic        last_expected;
          expected = exp_pos[pairs_seen];
          last_expected = (pairs_seen % (width / 2)) == (width / 2 - 1);
          if (pairs_seen >= (width / 2 * height)) begin
            fail($sformatf("camera %0d: positions beyond the last pair", cam));
          end else if (pos.last != last_expected || ({pos.u0, pos.v0, pos.u1, pos.v1} != expected
                                                     && !(inject == 4 && cam == 0))) begin
            fail($sformatf(
                 "camera %0d seed %0d signal pos pair %0d (row %0d): expected %016h last %0d, got %016h last %0d",
                 cam,
                 seed,
                 pairs_seen,
                 image_y(
                     pairs_seen / (width / 2)
                 ),
                 expected,
                 last_expected,
                 {
                   pos.u0, pos.v0, pos.u1, pos.v1
                 },
                 pos.last
                 ));
          end
          if (bounds_seen <= pairs_seen / (width / 2)) begin
            fail($sformatf(
                 "camera %0d: positions of row %0d before its bounds", cam, pairs_seen / (width / 2)
                 ));
          end
          pairs_seen <= pairs_seen + 1;
        end

        if (pix_valid && pix_ready) begin
          // The upper bits of each flag digit are always zero
          /* verilator lint_off UNUSEDSIGNAL */
          logic [23:0] expected_pair;
          /* verilator lint_on UNUSEDSIGNAL */
          logic [ 8:0] got0;
          logic [ 8:0] got1;
          logic [ 8:0] expected0;
          logic [ 8:0] expected1;
          int          index;
          index = pixels_seen;
          expected_pair = exp_pix[index/2];
          // Pair entries are {flag0, pix0, flag1, pix1} with each flag in a hex digit
          expected0 = (index % 2 == 0) ? {expected_pair[20], expected_pair[19:12]} :
              {expected_pair[8], expected_pair[7:0]};
          expected1 = {expected_pair[8], expected_pair[7:0]};
          got0 = {pix.flag0, pix.pix0};
          got1 = {pix.flag1, pix.pix1};
          if (first_pixel_cycle < 0) begin
            first_pixel_cycle <= cycle;
          end
          last_pixel_cycle <= cycle;
          if (index + (pix.two ? 2 : 1) > (out_width * out_height)) begin
            fail($sformatf("camera %0d: pixels beyond the last one", cam));
          end else if (pix.two && index % 2 != 0) begin
            fail($sformatf("camera %0d: pair starts at odd pixel %0d", cam, index));
          end else if (!((inject == 2 || inject == 4 || inject == 6) && cam == 0)) begin
            if (got0 != expected0) begin
              fail($sformatf(
                   "camera %0d seed %0d signal pix0 x %0d y %0d: expected flag %0d pix %0d, got flag %0d pix %0d",
                   cam,
                   seed,
                   image_x(
                       index % out_width
                   ),
                   image_y(
                       index / out_width
                   ),
                   expected0[8],
                   expected0[7:0],
                   got0[8],
                   got0[7:0]
                   ));
            end
            if (pix.two && got1 != expected1) begin
              fail($sformatf(
                   "camera %0d seed %0d signal pix1 x %0d y %0d: expected flag %0d pix %0d, got flag %0d pix %0d",
                   cam,
                   seed,
                   image_x(
                       (index + 1) % out_width
                   ),
                   image_y(
                       (index + 1) / out_width
                   ),
                   expected1[8],
                   expected1[7:0],
                   got1[8],
                   got1[7:0]
                   ));
            end
          end
          pixels_seen <= index + (pix.two ? 2 : 1);
        end
      end
    end
  end

  // Cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (max_cycles > 0 && cycle - watchdog_base >= max_cycles) begin
      $display(
          "TEST FAILED rect cycle watchdog: no end after %0d cycles (vectors %s, seed %0d, %0d of %0d pixels)",
          cycle - watchdog_base, vectors, seed, pixels_total[0], out_width * out_height);
      $finish;
    end
  end

  // Error injection into the left line cache, bank 0, with +inject=1 or 2. The
  // write seen at a falling edge lands on the next rising edge, so the flip
  // follows one cycle on.
  int                     bank_writes;
  logic                   flip_pending;
  logic [BANK_ADDR_W-1:0] flip_addr;
  always @(negedge clk) begin
    if (!running || bench_clear) begin
      bank_writes  <= 0;
      flip_pending <= 1'b0;
    end else if (inject == 1 || inject == 2) begin
      flip_pending <= 1'b0;
      if (flip_pending) begin
        g_cam[0].u_rect.u_cache.g_bank[0].u_bank.u_ram.flip_bit(int'(flip_addr), 5);
        // Bit 30 is in the same (39,32) granule as bit 5, so the pair is a double error
        if (inject == 2) begin
          g_cam[0].u_rect.u_cache.g_bank[0].u_bank.u_ram.flip_bit(int'(flip_addr), 30);
        end
      end
      if (g_cam[0].u_rect.u_cache.bank_we[0]) begin
        bank_writes <= bank_writes + 1;
        if (bank_writes == inject_at) begin
          flip_pending <= 1'b1;
          flip_addr    <= g_cam[0].u_rect.u_cache.bank_addr[0];
        end
      end
    end
  end

  // Error injection into the left decimator row RAM, with +inject=5 or 6. Bits
  // 3 and 7 are pair sum bits of the one (15,10) granule, so the pair is a
  // double error.
  int                      decim_writes;
  logic                    decim_flip_pending;
  logic                    decim_flipped;
  logic [DECIM_ADDR_W-1:0] decim_flip_addr;
  always @(negedge clk) begin
    if (!running || bench_clear) begin
      decim_writes       <= 0;
      decim_flip_pending <= 1'b0;
      decim_flipped      <= 1'b0;
    end else if (inject == 5 || inject == 6) begin
      decim_flip_pending <= 1'b0;
      if (decim_flip_pending) begin
        g_cam[0].u_rect.u_decim.u_row.u_ram.flip_bit(int'(decim_flip_addr), 3);
        if (inject == 6) begin
          g_cam[0].u_rect.u_decim.u_row.u_ram.flip_bit(int'(decim_flip_addr), 7);
        end
        decim_flipped <= 1'b1;
      end
      if (g_cam[0].u_rect.u_decim.ram_write) begin
        decim_writes <= decim_writes + 1;
        if (decim_writes == inject_at) begin
          decim_flip_pending <= 1'b1;
          decim_flip_addr    <= g_cam[0].u_rect.u_decim.pair_r.col;
        end
      end
    end
  end

  // Error injection into the left node RAM, with +inject=3 or 4. Bits 31 and
  // 30 are the top bits of v in granule 0, so the double flip moves node 4k of
  // the row far from the image and the walkers must still finish.
  int         node_writes;
  logic       node_flip_pending;
  logic [5:0] node_flip_addr;
  always @(negedge clk) begin
    if (!running || bench_clear) begin
      node_writes       <= 0;
      node_flip_pending <= 1'b0;
    end else if (inject == 3 || inject == 4) begin
      node_flip_pending <= 1'b0;
      if (node_flip_pending) begin
        g_cam[0].u_mesh.u_nodes.u_ram.u_ram.flip_bit(int'(node_flip_addr), 31);
        if (inject == 4) begin
          g_cam[0].u_mesh.u_nodes.u_ram.u_ram.flip_bit(int'(node_flip_addr), 30);
        end
      end
      if (g_cam[0].u_mesh.u_nodes.u_ram.i_req && g_cam[0].u_mesh.u_nodes.u_ram.i_we) begin
        node_writes <= node_writes + 1;
        if (node_writes == inject_at) begin
          node_flip_pending <= 1'b1;
          node_flip_addr    <= g_cam[0].u_mesh.u_nodes.u_ram.i_addr;
        end
      end
    end
  end

  // Positions of camera 0 that differ from the model
  longint moved_positions;
  always @(posedge clk) begin
    if (!running || bench_clear) begin
      moved_positions <= 0;
    end else if (g_cam[0].pos_valid && g_cam[0].pos_ready && g_cam[0].pairs_seen < (width / 2 * height)
                 && {g_cam[0].pos.u0, g_cam[0].pos.v0, g_cam[0].pos.u1, g_cam[0].pos.v1}
                 != g_cam[0].exp_pos[g_cam[0].pairs_seen]) begin
      moved_positions <= moved_positions + 1;
    end
  end

  function automatic bit all_done();
    for (int cam = 0; cam < CAMERAS; cam++) begin
      if (pixels_total[cam] < (out_width * out_height)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Pass signals and the size of the image the units emit in that pass
  function automatic void set_pass(logic coarse_now);
    coarse_pass = coarse_now;
    out_width   = coarse_now ? width / 2 : width;
    out_height  = coarse_now ? height / 2 : height;
  endfunction

  // Nothing offered or accepted between jobs
  task automatic check_quiet(string when);
    if (g_cam[0].allowed[MESH_STREAM] != '0 || g_cam[0].allowed[IMAGE_STREAM] != '0
        || g_cam[1].allowed[MESH_STREAM] != '0 || g_cam[1].allowed[IMAGE_STREAM] != '0) begin
      fail($sformatf("rows_allowed not 0 %s", when));
    end
    if (g_cam[0].bounds_valid || g_cam[1].bounds_valid || g_cam[0].bounds_ready
        || g_cam[1].bounds_ready || g_cam[0].pos_valid || g_cam[1].pos_valid
        || g_cam[0].pix_valid || g_cam[1].pix_valid) begin
      fail($sformatf("a bounds, position or pixel handshake signal is high %s", when));
    end
  endtask

  task automatic start_job();
    @(negedge clk);
    start = 1'b1;
    running = 1'b1;
    start_cycle = cycle;
    @(negedge clk);
    start = 1'b0;
  endtask

  // Expected values of one pass, in the order the units emit them. The first
  // and last entries are set unknown first, so that a short or missing file
  // cannot leave the other pass's values in place.
  task automatic load_expected();
    string suffix;
    int    last_pair;
    suffix = coarse_pass ? "_coarse" : rev_pass ? "_rev" : "";
    last_pair = out_width / 2 * out_height - 1;
    g_cam[0].exp_pix[0] = 'x;
    g_cam[0].exp_pix[last_pair] = 'x;
    g_cam[0].exp_pos[0] = 'x;
    g_cam[0].exp_pos[last_pair] = 'x;
    g_cam[0].exp_bounds[0] = 'x;
    g_cam[0].exp_bounds[height-1] = 'x;
    g_cam[1].exp_pix[0] = 'x;
    g_cam[1].exp_pix[last_pair] = 'x;
    g_cam[1].exp_pos[0] = 'x;
    g_cam[1].exp_pos[last_pair] = 'x;
    g_cam[1].exp_bounds[0] = 'x;
    g_cam[1].exp_bounds[height-1] = 'x;
    $readmemh({vectors, "/pix", suffix, "0.hex"}, g_cam[0].exp_pix);
    $readmemh({vectors, "/pos", suffix, "0.hex"}, g_cam[0].exp_pos);
    $readmemh({vectors, "/bounds", suffix, "0.hex"}, g_cam[0].exp_bounds);
    $readmemh({vectors, "/pix", suffix, "1.hex"}, g_cam[1].exp_pix);
    $readmemh({vectors, "/pos", suffix, "1.hex"}, g_cam[1].exp_pos);
    $readmemh({vectors, "/bounds", suffix, "1.hex"}, g_cam[1].exp_bounds);
    if ($isunknown(
            g_cam[0].exp_pix[0]
        ) || $isunknown(
            g_cam[0].exp_pix[last_pair]
        ) || $isunknown(
            g_cam[0].exp_pos[0]
        ) || $isunknown(
            g_cam[0].exp_pos[last_pair]
        ) || $isunknown(
            g_cam[0].exp_bounds[0]
        ) || $isunknown(
            g_cam[0].exp_bounds[height-1]
        ) || $isunknown(
            g_cam[1].exp_pix[0]
        ) || $isunknown(
            g_cam[1].exp_pix[last_pair]
        ) || $isunknown(
            g_cam[1].exp_pos[0]
        ) || $isunknown(
            g_cam[1].exp_pos[last_pair]
        ) || $isunknown(
            g_cam[1].exp_bounds[0]
        ) || $isunknown(
            g_cam[1].exp_bounds[height-1]
        )) begin
      $display("TEST FAILED cannot read the expected %s pass values in %s", pass_name(), vectors);
      $finish;
    end
  endtask

  function automatic string pass_name();
    return coarse_pass ? "coarse" : rev_pass ? "reverse" : "forward";
  endfunction

  // End of one pass: every bounds, position and pixel seen, ECC events as
  // injected, the rate, and the clears that met node pairs in flight
  task automatic finish_pass();
    real rate;
    real rate_from_start;

    while (!all_done()) @(negedge clk);
    repeat (DRAIN_CYCLES) @(negedge clk);


    // Completeness and ECC events
    for (int cam = 0; cam < CAMERAS; cam++) begin
      if (bounds_total[cam] != height) begin
        fail($sformatf("camera %0d: %0d bounds for %0d rows", cam, bounds_total[cam], height));
      end
      if (pairs_total[cam] != (width / 2 * height)) begin
        fail($sformatf(
             "camera %0d: %0d position pairs, expected %0d",
             cam,
             pairs_total[cam],
             width / 2 * height
             ));
      end
      if (pixels_total[cam] != (out_width * out_height)) begin
        fail($sformatf(
             "camera %0d: %0d pixels, expected %0d", cam, pixels_total[cam], out_width * out_height
             ));
      end
      if (samples_total[cam] != (width * height)) begin
        fail($sformatf(
             "camera %0d: %0d samples left the sampler, expected %0d",
             cam,
             samples_total[cam],
             width * height
             ));
      end
      if (!((inject == 1 || inject == 2 || inject == 5 || inject == 6) && cam == 0)
          && (corrected_total[cam] != 0 || uncorrected_total[cam] != 0)) begin
        fail($sformatf(
             "camera %0d: unexpected ECC events, %0d corrected, %0d uncorrectable",
             cam,
             corrected_total[cam],
             uncorrected_total[cam]
             ));
      end
    end
    for (int cam = 0; cam < CAMERAS; cam++) begin
      if (!((inject == 3 || inject == 4) && cam == 0)
          && (mesh_corr_total[cam] != 0 || mesh_uncorr_total[cam] != 0)) begin
        fail($sformatf(
             "camera %0d: unexpected mesh ECC events, %0d corrected, %0d uncorrectable",
             cam,
             mesh_corr_total[cam],
             mesh_uncorr_total[cam]
             ));
      end
    end
    if (inject == 3 && (mesh_corr_total[0] == 0 || mesh_uncorr_total[0] != 0)) begin
      fail($sformatf(
           "single-bit mesh injection: expected corrected events only, got %0d corrected, %0d uncorrectable",
           mesh_corr_total[0],
           mesh_uncorr_total[0]
           ));
    end
    if (inject == 4 && mesh_uncorr_total[0] == 0) begin
      fail($sformatf(
           "double-bit mesh injection: no uncorrectable event (%0d corrected)", mesh_corr_total[0]
           ));
    end
    if (inject == 4 && moved_positions == 0) begin
      fail("double-bit mesh injection: no position of camera 0 moved");
    end
    if (inject == 1 && (corrected_total[0] == 0 || uncorrected_total[0] != 0)) begin
      fail($sformatf(
           "single-bit injection: expected corrected events only, got %0d corrected, %0d uncorrectable",
           corrected_total[0],
           uncorrected_total[0]
           ));
    end
    if (inject == 2 && uncorrected_total[0] == 0) begin
      fail($sformatf(
           "double-bit injection: no uncorrectable event (%0d corrected)", corrected_total[0]));
    end

    // A decimator word is read exactly once, so each flip counts exactly once
    if (inject == 5 && (corrected_total[0] != 1 || uncorrected_total[0] != 0)) begin
      fail($sformatf(
           "single-bit decimator injection: expected 1 corrected event, got %0d corrected, %0d uncorrectable",
           corrected_total[0],
           uncorrected_total[0]
           ));
    end
    if (inject == 6 && (corrected_total[0] != 0 || uncorrected_total[0] != 1)) begin
      fail($sformatf(
           "double-bit decimator injection: expected 1 uncorrectable event, got %0d corrected, %0d uncorrectable",
           corrected_total[0],
           uncorrected_total[0]
           ));
    end
    if ((inject == 5 || inject == 6) && !decim_flipped) begin
      fail("decimator injection: no word was flipped");
    end

    // Rate, of the sampler in the coarse pass
    for (int cam = 0; cam < CAMERAS; cam++) begin
      if (coarse_pass) begin
        rate = real'(width * height) / real'(last_sample[cam] - first_sample[cam] + 1);
        rate_from_start = real'(width * height) / real'(last_sample[cam] - start_cycle + 1);
        $display(
            "rect coarse pixels per cycle: camera %0d %0.3f from first to last coarse pixel (%0dx%0d)",
            cam, real'(out_width * out_height) / real'(last_cycle[cam] - first_cycle[cam] + 1),
            out_width, out_height);
      end else begin
        rate = real'(width * height) / real'(last_cycle[cam] - first_cycle[cam] + 1);
        rate_from_start = real'(width * height) / real'(last_cycle[cam] - start_cycle + 1);
      end
      $display(
          "rect samples per cycle, %s pass: camera %0d %0.3f from first to last pixel, %0.3f from start (%0dx%0d, ready %0d%%, %0d split pairs, %0d yield cycles)",
          pass_name(), cam, rate, rate_from_start, width, height, ready_pct, split_total[cam],
          yield_total[cam]);
      if (min_rate > 0.0 && rate < min_rate) begin
        fail($sformatf(
             "camera %0d, %s pass: %0.3f samples per cycle, target above %0.2f",
             cam,
             pass_name(),
             rate,
             min_rate
             ));
      end
    end

    // Clears that met node pairs in flight, so that a walker which kept them
    // after a clear would have run out of span places
    if (clears > 0) begin
      int fewest_hits;
      fewest_hits = clears;
      for (int cam = 0; cam < CAMERAS; cam++) begin
        for (int walker = 0; walker < WALKERS; walker++) begin
          if (clear_hits[cam][walker] < fewest_hits) fewest_hits = clear_hits[cam][walker];
        end
      end
      $display(
          "rect clears that met node pairs in flight: camera 0 scan %0d send %0d, camera 1 scan %0d send %0d, of %0d clears",
          clear_hits[0][0], clear_hits[0][1], clear_hits[1][0], clear_hits[1][1], clears);
      if (fewest_hits < min_clear_hits) begin
        fail($sformatf(
             "a walker had node pairs in flight at only %0d clears, fewer than %0d",
             fewest_hits,
             min_clear_hits
             ));
      end
    end

  endtask


  task automatic run_test();
    string path;

    if (!$value$plusargs("vectors=%s", vectors)) begin
      $display("TEST FAILED no +vectors=<folder> given");
      $finish;
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("fill_pct=%d", fill_pct)) fill_pct = 100;
    if (!$value$plusargs("gap_max=%d", gap_max)) gap_max = 0;
    if (!$value$plusargs("latency=%d", latency)) latency = 20;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("inject=%d", inject)) inject = 0;
    if (!$value$plusargs("inject_at=%d", inject_at)) inject_at = 40;
    if (!$value$plusargs("clear_at=%d", clear_at)) clear_at = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("clears=%d", clears)) clears = 0;
    if (!$value$plusargs("clear_min=%d", clear_min)) clear_min = 1;
    if (!$value$plusargs("clear_max=%d", clear_max)) clear_max = 4000;
    if (!$value$plusargs("min_clear_hits=%d", min_clear_hits)) min_clear_hits = 0;
    if (clears > 0 && (clear_min < 1 || clear_max < clear_min)) begin
      $display("TEST FAILED +clear_min=%0d and +clear_max=%0d do not make a range from 1",
               clear_min, clear_max);
      $finish;
    end
    if (!$value$plusargs("min_rate=%f", min_rate)) min_rate = 0.0;
    if (!$value$plusargs("rev=%d", rev)) rev = 0;
    if (!$value$plusargs("eight=%d", eight)) eight = 0;
    if (!$value$plusargs("coarse=%d", coarse)) coarse = 0;
    if (!$value$plusargs("fine_after=%d", fine_after)) fine_after = 0;
    if (coarse != 0 && (rev != 0 || eight != 0)) begin
      $display("TEST FAILED +coarse=1 cannot go with +rev=1 or +eight=1");
      $finish;
    end
    if (latency < 1 || latency >= int'(HISTORY)) begin
      $display("TEST FAILED +latency=%0d outside 1 to %0d", latency, HISTORY - 1);
      $finish;
    end

    // Vectors
    config_words[0] = 'x;
    config_words[1] = 'x;
    path = {vectors, "/config.hex"};
    $readmemh(path, config_words);
    if ($isunknown(config_words[0]) || $isunknown(config_words[1])) begin
      $display("TEST FAILED cannot read %s", path);
      $finish;
    end
    width = int'(config_words[0]);
    height = int'(config_words[1]);
    node_rows = (height + 31) / 32 + 1;
    beats_per_row[MESH_STREAM] = ((width + 31) / 32 + 1 + NODES_PER_BEAT - 1) / NODES_PER_BEAT;
    beats_per_row[IMAGE_STREAM] = width / BEAT_BYTES;
    rows_total[MESH_STREAM] = node_rows;
    rows_total[IMAGE_STREAM] = height;
    if (coarse != 0 && (width % 4 != 0 || height % 2 != 0)) begin
      $display("TEST FAILED the coarse pass needs a width in multiples of 4 and an even height");
      $finish;
    end
    $readmemh({vectors, "/mesh0.hex"}, g_cam[0].mesh_mem);
    $readmemh({vectors, "/image0.hex"}, g_cam[0].image_mem);
    $readmemh({vectors, "/mesh1.hex"}, g_cam[1].mesh_mem);
    $readmemh({vectors, "/image1.hex"}, g_cam[1].image_mem);
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 64'(40 * width * height + 200000);
    end

    desc = '0;
    desc.width = COL_W'(width);
    desc.height = ROW_W'(height);

    // The reverse pass comes first in an eight-path job, the coarse pass in a
    // 384-level job
    rev_pass = (rev != 0) || (eight != 0);
    set_pass(coarse != 0);
    load_expected();

    // Reset
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    // A clear or a reset part-way through, then the whole job again
    start_job();
    if (clear_at > 0 || reset_at > 0) begin
      while (cycle < start_cycle + ((clear_at > 0) ? clear_at : reset_at)) @(negedge clk);
      bench_clear = 1'b1;
      if (clear_at > 0) begin
        clear = 1'b1;
        @(negedge clk);
        clear = 1'b0;
      end else begin
        rst_n = 1'b0;
        repeat (RESET_CYCLES) begin
          @(negedge clk);
          check_quiet("during reset");
        end
        rst_n = 1'b1;
      end
      bench_clear = 1'b0;
      running = 1'b0;
      check_quiet((clear_at > 0) ? "in the cycle after clear" : "in the cycle after reset");
      start_job();
    end

    // Repeated clears at offsets drawn from the seed, each followed by a new
    // start. The watchdog counts from the latest start.
    if (clears > 0) begin
      logic [31:0] offset_random;
      int          offset;
      offset_random = 32'(seed) * 32'd2891336453 + 32'd12345;
      for (int round = 0; round < clears; round++) begin
        offset_random = xorshift(offset_random);
        offset = clear_min + int'(offset_random % 32'(clear_max - clear_min + 1));
        while (cycle < start_cycle + longint'(offset)) @(negedge clk);
        bench_clear = 1'b1;
        clear = 1'b1;
        @(negedge clk);
        clear = 1'b0;
        bench_clear = 1'b0;
        running = 1'b0;
        check_quiet("in the cycle after clear");
        start_job();
        watchdog_base = start_cycle;
      end
    end

    finish_pass();

    // The forward pass of an eight-path job follows a clear, with the pass
    // signal falling in the clear cycle
    if (eight != 0) begin
      @(negedge clk);
      bench_clear = 1'b1;
      clear = 1'b1;
      rev_pass = 1'b0;
      @(negedge clk);
      clear = 1'b0;
      bench_clear = 1'b0;
      running = 1'b0;
      check_quiet("in the cycle after the clear between the passes");
      load_expected();
      start_job();
      watchdog_base = start_cycle;
      finish_pass();
    end

    // The fine pass of a 384-level job follows a clear, with the pass signal
    // falling in the clear cycle
    if (coarse != 0 && fine_after != 0) begin
      @(negedge clk);
      bench_clear = 1'b1;
      clear = 1'b1;
      set_pass(1'b0);
      @(negedge clk);
      clear = 1'b0;
      bench_clear = 1'b0;
      running = 1'b0;
      check_quiet("in the cycle after the clear between the passes");
      load_expected();
      start_job();
      watchdog_base = start_cycle;
      finish_pass();
    end

    if (error_count == 0) begin
      string passes;
      passes = {pass_name(), " pass"};
      if (eight != 0) passes = "reverse and forward pass";
      if (coarse != 0 && fine_after != 0) passes = "coarse and fine pass";
      $display("TEST PASSED rect %s (%0dx%0d, seed %0d, %s)", vectors, width, height, seed, passes);
    end else begin
      $display("TEST FAILED rect %s: %s (%0d errors)", vectors, first_error, error_count);
    end
    $finish;
  endtask

  initial begin
    string bench;
    selected = 1'b0;
    if ($value$plusargs("bench=%s", bench) && bench == "rect") selected = 1'b1;
    if (selected) begin
      clk = 1'b0;
      cycle = 0;
      error_count = 0;
      running = 1'b0;
      bench_clear = 1'b0;
      rev_pass = 1'b0;
      coarse_pass = 1'b0;
      watchdog_base = 0;
      start = 1'b0;
      clear = 1'b0;
      rst_n = 1'b0;
      desc = '0;
      fork
        forever #1 clk = ~clk;
      join_none
      run_test();
    end
  end

endmodule
