// Unit testbench of the shared leaves in rtl/common, run with +bench=common
module tb_common;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam logic [31:0] CRC_POLYNOMIAL = 32'hEDB8_8320;
  localparam logic [31:0] CRC_CHECK_VALUE = 32'hCBF4_3926;

  logic        clk = 1'b0;
  bit          failed = 1'b0;
  int unsigned checks = 0;

  // Verdict
  task automatic fail(string message);
    if (!failed) begin
      failed = 1'b1;
      $display("TEST FAILED bench=common %s", message);
      $finish;
    end
  endtask

  task automatic expect_equal(string what, logic [255:0] actual, logic [255:0] expected);
    checks++;
    if (actual !== expected) begin
      fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, actual, expected));
    end
  endtask

  function automatic logic [255:0] random_bits();
    logic [255:0] bits;
    for (int unsigned chunk = 0; chunk < 8; chunk++) begin
      bits[32*chunk+:32] = $urandom;
    end
    return bits;
  endfunction

  // SECDED check widths against the extended Hamming table
  task automatic test_check_width();
    int unsigned data_widths [6] = '{64, 72, 128, 8, 16, 32};
    int unsigned check_widths[6] = '{8, 8, 9, 5, 6, 7};
    foreach (data_widths[index]) begin
      expect_equal($sformatf("secded_check_width(%0d)", data_widths[index]),
                   256'(cnk_secded_pkg::secded_check_width(data_widths[index])),
                   256'(check_widths[index]));
    end
  endtask

  // SECDED encoder and decoder
  localparam int unsigned SECDED_CASES = 3;
  localparam int unsigned SECDED_WIDTHS[SECDED_CASES] = '{64, 72, 128};
  localparam int unsigned SECDED_WORDS = 40;
  localparam int unsigned SECDED_DOUBLES = 64;

  for (genvar case_index = 0; case_index < SECDED_CASES; case_index++) begin : g_secded
    localparam int unsigned DATA_W = SECDED_WIDTHS[case_index];
    localparam int unsigned CODE_W = DATA_W + cnk_secded_pkg::secded_check_width(DATA_W);

    logic [DATA_W-1:0] enc_data;
    logic [CODE_W-1:0] enc_code;
    logic [CODE_W-1:0] dec_code;
    logic [DATA_W-1:0] dec_data;
    logic              dec_corr;
    logic              dec_uncorr;

    cnk_secded_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .i_data(enc_data),
        .o_code(enc_code)
    );

    cnk_secded_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .i_code  (dec_code),
        .o_data  (dec_data),
        .o_corr  (dec_corr),
        .o_uncorr(dec_uncorr)
    );

    task automatic decode(string what, logic [CODE_W-1:0] code, logic [DATA_W-1:0] data, logic corr,
                          logic uncorr, bit check_data);
      dec_code = code;
      #1;
      expect_equal($sformatf("secded %0d %s corr", DATA_W, what), 256'(dec_corr), 256'(corr));
      expect_equal($sformatf("secded %0d %s uncorr", DATA_W, what), 256'(dec_uncorr), 256'(uncorr));
      if (check_data) begin
        expect_equal($sformatf("secded %0d %s data", DATA_W, what), 256'(dec_data), 256'(data));
      end
    endtask

    task automatic run();
      logic [DATA_W-1:0] data;
      logic [CODE_W-1:0] code;
      int unsigned first;
      int unsigned second;
      for (int unsigned word = 0; word < SECDED_WORDS; word++) begin
        case (word)
          0: data = '0;
          1: data = '1;
          default: data = DATA_W'(random_bits());
        endcase
        enc_data = data;
        #1;
        code = enc_code;
        expect_equal($sformatf("secded %0d data field", DATA_W), 256'(code[DATA_W-1:0]),
                     256'(data));
        decode("clean word", code, data, 1'b0, 1'b0, 1'b1);

        // Every single flip
        for (int unsigned position = 0; position < CODE_W; position++) begin
          decode($sformatf("flip %0d", position), code ^ (CODE_W'(1) << position), data, 1'b1, 1'b0,
                 1'b1);
        end

        // Double flips, every pair on word 2 and random pairs elsewhere
        if (word == 2) begin
          for (first = 0; first < CODE_W; first++) begin
            for (second = first + 1; second < CODE_W; second++) begin
              decode($sformatf("flips %0d and %0d", first, second),
                     code ^ (CODE_W'(1) << first) ^ (CODE_W'(1) << second), data, 1'b0, 1'b1, 1'b0);
            end
          end
        end else begin
          for (int unsigned trial = 0; trial < SECDED_DOUBLES; trial++) begin
            first  = $urandom_range(CODE_W - 1);
            second = (first + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
            decode($sformatf("flips %0d and %0d", first, second),
                   code ^ (CODE_W'(1) << first) ^ (CODE_W'(1) << second), data, 1'b0, 1'b1, 1'b0);
          end
        end
      end
    endtask
  end

  // Plain RAM
  localparam int unsigned RAM_DEPTH = 5;
  localparam int unsigned RAM_WIDTH = 12;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned RAM_CYCLES = 2000;

  logic                  ram_req = 1'b0;
  logic                  ram_we = 1'b0;
  logic [RAM_ADDR_W-1:0] ram_addr = '0;
  logic [ RAM_WIDTH-1:0] ram_wdata = '0;
  logic [ RAM_WIDTH-1:0] ram_rdata;

  cnk_ram_1p #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) u_ram (
      .i_clk  (clk),
      .i_req  (ram_req),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  task automatic test_ram();
    logic [RAM_WIDTH-1:0] model[RAM_DEPTH];
    logic [RAM_WIDTH-1:0] last_read = '0;
    bit read_seen = 1'b0;
    int unsigned addr;
    int unsigned position;
    int unsigned choice;

    for (int unsigned cycle = 0; cycle < RAM_CYCLES; cycle++) begin
      @(negedge clk);

      // Read data holds until the next read
      if (read_seen) begin
        expect_equal("ram o_rdata", 256'(ram_rdata), 256'(last_read));
      end

      // Fill, then random reads, writes and bit flips
      ram_req = 1'b0;
      ram_we  = 1'b0;
      addr    = $urandom_range(RAM_DEPTH - 1);
      choice  = $urandom_range(99);
      if (cycle < RAM_DEPTH) begin
        addr   = cycle;
        choice = 99;
      end else if (choice < 10) begin
        position = $urandom_range(RAM_WIDTH - 1);
        u_ram.flip_bit(addr, position);
        model[addr][position] = !model[addr][position];
      end
      ram_addr = RAM_ADDR_W'(addr);
      if (choice < 50) begin
        ram_req   = 1'b1;
        last_read = model[addr];
        read_seen = 1'b1;
      end else if (choice >= 70) begin
        ram_req = 1'b1;
        ram_we = 1'b1;
        ram_wdata = RAM_WIDTH'($urandom);
        model[addr] = ram_wdata;
      end
    end

    @(negedge clk);
    ram_req = 1'b0;
  endtask

  // ECC RAM
  localparam int unsigned ECC_DEPTH = 24;
  localparam int unsigned ECC_DATA_W = 72;
  localparam int unsigned ECC_ADDR_W = $clog2(ECC_DEPTH);
  localparam int unsigned ECC_CODE_W = ECC_DATA_W + cnk_secded_pkg::secded_check_width(ECC_DATA_W);
  localparam int unsigned ECC_CYCLES = 6000;

  typedef struct packed {
    logic                  valid;
    logic [ECC_ADDR_W-1:0] addr;
    logic [ECC_DATA_W-1:0] data;
    logic                  corr;
    logic                  uncorr;
  } ecc_read_t;

  logic                  ecc_rst_n = 1'b0;
  logic                  ecc_req = 1'b0;
  logic                  ecc_we = 1'b0;
  logic [ECC_ADDR_W-1:0] ecc_addr = '0;
  logic [ECC_DATA_W-1:0] ecc_wdata = '0;
  logic                  ecc_rvalid;
  logic [ECC_DATA_W-1:0] ecc_rdata;
  logic                  ecc_corr;
  logic                  ecc_uncorr;
  logic [ECC_ADDR_W-1:0] ecc_err_addr;

  cnk_ecc_ram #(
      .DEPTH (ECC_DEPTH),
      .DATA_W(ECC_DATA_W)
  ) u_ecc_ram (
      .i_clk     (clk),
      .i_rst_n   (ecc_rst_n),
      .i_req     (ecc_req),
      .i_we      (ecc_we),
      .i_addr    (ecc_addr),
      .i_wdata   (ecc_wdata),
      .o_rvalid  (ecc_rvalid),
      .o_rdata   (ecc_rdata),
      .o_corr    (ecc_corr),
      .o_uncorr  (ecc_uncorr),
      .o_err_addr(ecc_err_addr)
  );

  task automatic test_ecc_ram();
    logic [ECC_DATA_W-1:0] model_data[ECC_DEPTH];
    logic [ECC_CODE_W-1:0] model_flips[ECC_DEPTH];
    ecc_read_t in_array = '0;
    ecc_read_t at_output = '0;
    ecc_read_t issued;
    int unsigned addr;
    int unsigned position;
    int unsigned corr_seen = 0;
    int unsigned uncorr_seen = 0;
    int unsigned reads_seen = 0;
    int unsigned resets = 0;
    int unsigned choice;

    for (int unsigned cycle = 0; cycle < ECC_CYCLES; cycle++) begin
      @(negedge clk);

      // Outputs of the last edge
      expect_equal("ecc o_rvalid", 256'(ecc_rvalid), 256'(at_output.valid));
      expect_equal("ecc o_corr", 256'(ecc_corr), 256'(at_output.corr));
      expect_equal("ecc o_uncorr", 256'(ecc_uncorr), 256'(at_output.uncorr));
      if (at_output.valid) begin
        reads_seen++;
        expect_equal("ecc o_err_addr", 256'(ecc_err_addr), 256'(at_output.addr));
        if (!at_output.uncorr) begin
          expect_equal($sformatf("ecc o_rdata at %0d", at_output.addr), 256'(ecc_rdata),
                       256'(at_output.data));
        end
        corr_seen += 32'(at_output.corr);
        uncorr_seen += 32'(at_output.uncorr);
      end

      // Reset at the start and twice in mid-traffic
      ecc_req   = 1'b0;
      ecc_we    = 1'b0;
      ecc_rst_n = !(cycle < 3 || cycle == 2500 || cycle == 2501 || cycle == 4000);
      resets += 32'(!ecc_rst_n);

      // Fill every word, then random traffic with bit flips
      issued = '0;
      if (ecc_rst_n && cycle >= 3 && cycle < 3 + ECC_DEPTH) begin
        addr = cycle - 3;
        ecc_req = 1'b1;
        ecc_we = 1'b1;
        ecc_addr = ECC_ADDR_W'(addr);
        ecc_wdata = ECC_DATA_W'(random_bits());
        model_data[addr] = ecc_wdata;
        model_flips[addr] = '0;
      end else if (ecc_rst_n && cycle >= 3) begin
        if ($urandom_range(99) < 8) begin
          addr = $urandom_range(ECC_DEPTH - 1);
          position = $urandom_range(ECC_CODE_W - 1);
          if ($countones(model_flips[addr]) < 2 || model_flips[addr][position]) begin
            u_ecc_ram.u_ram.flip_bit(addr, position);
            model_flips[addr][position] = !model_flips[addr][position];
          end
        end
        choice = $urandom_range(99);
        addr = $urandom_range(ECC_DEPTH - 1);
        ecc_addr = ECC_ADDR_W'(addr);
        if (choice < 55) begin
          ecc_req = 1'b1;
          issued.valid = 1'b1;
          issued.addr = ECC_ADDR_W'(addr);
          issued.data = model_data[addr];
          issued.corr = $countones(model_flips[addr]) == 1;
          issued.uncorr = $countones(model_flips[addr]) == 2;
        end else if (choice < 70) begin
          ecc_req = 1'b1;
          ecc_we = 1'b1;
          ecc_wdata = ECC_DATA_W'(random_bits());
          model_data[addr] = ecc_wdata;
          model_flips[addr] = '0;
        end
      end

      // Two-stage read pipeline, cleared by reset
      at_output = ecc_rst_n ? in_array : '0;
      in_array  = ecc_rst_n ? issued : '0;
    end

    @(negedge clk);
    ecc_req = 1'b0;
    expect_equal("ecc reset cycles", 256'(resets), 256'(6));
    if (corr_seen < 20 || uncorr_seen < 20 || reads_seen < 1000) begin
      fail($sformatf(
           "ecc traffic too thin: %0d reads, %0d corrected, %0d uncorrectable",
           reads_seen,
           corr_seen,
           uncorr_seen
           ));
    end
    $display("ecc ram: %0d reads, %0d corrected, %0d uncorrectable", reads_seen, corr_seen,
             uncorr_seen);
  endtask

  // FIFO
  localparam int unsigned FIFO_CASES = 3;
  localparam int unsigned FIFO_DEPTHS[FIFO_CASES] = '{3, 4, 1};
  localparam int unsigned FIFO_WIDTH = 8;
  localparam int unsigned FIFO_CYCLES = 4000;

  for (genvar case_index = 0; case_index < FIFO_CASES; case_index++) begin : g_fifo
    localparam int unsigned DEPTH = FIFO_DEPTHS[case_index];
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

    logic                  rst_n = 1'b0;
    logic                  clear = 1'b0;
    logic                  push = 1'b0;
    logic [FIFO_WIDTH-1:0] wdata = '0;
    logic                  full;
    logic                  pop = 1'b0;
    logic [FIFO_WIDTH-1:0] rdata;
    logic                  empty;
    logic [   COUNT_W-1:0] count;

    cnk_fifo #(
        .WIDTH(FIFO_WIDTH),
        .DEPTH(DEPTH)
    ) u_fifo (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_clear(clear),
        .i_push (push),
        .i_wdata(wdata),
        .o_full (full),
        .i_pop  (pop),
        .o_rdata(rdata),
        .o_empty(empty),
        .o_count(count)
    );

    task automatic run();
      logic [FIFO_WIDTH-1:0] model[$];
      int unsigned push_percent;
      int unsigned pop_percent;
      int unsigned full_seen = 0;
      int unsigned full_push_pop_seen = 0;
      int unsigned pops_seen = 0;

      for (int unsigned cycle = 0; cycle < FIFO_CYCLES; cycle++) begin
        @(negedge clk);

        // State after the last edge
        expect_equal($sformatf("fifo %0d o_count", DEPTH), 256'(count), 256'(model.size()));
        expect_equal($sformatf("fifo %0d o_empty", DEPTH), 256'(empty), 256'(model.size() == 0));
        expect_equal($sformatf("fifo %0d o_full", DEPTH), 256'(full), 256'(model.size() == DEPTH));
        if (model.size() != 0) begin
          expect_equal($sformatf("fifo %0d o_rdata", DEPTH), 256'(rdata), 256'(model[0]));
        end

        // Phases that lean towards full, towards empty, then mixed
        case ((cycle / 200) % 3)
          0: begin
            push_percent = 80;
            pop_percent  = 30;
          end
          1: begin
            push_percent = 30;
            pop_percent  = 80;
          end
          default: begin
            push_percent = 60;
            pop_percent  = 60;
          end
        endcase

        rst_n = !(cycle < 2 || cycle == 1500 || cycle == 3100);
        clear = rst_n && $urandom_range(99) < 2;
        pop   = !empty && $urandom_range(99) < pop_percent;
        push  = (!full || pop) && $urandom_range(99) < push_percent;
        wdata = FIFO_WIDTH'($urandom);

        if (full && push && pop) begin
          full_push_pop_seen++;
        end
        full_seen += 32'(full);

        // Model update for the coming edge
        if (!rst_n || clear) begin
          model.delete();
        end else begin
          if (pop) begin
            void'(model.pop_front());
            pops_seen++;
          end
          if (push) begin
            model.push_back(wdata);
          end
        end
      end

      @(negedge clk);
      push = 1'b0;
      pop  = 1'b0;
      if (full_seen < 50 || full_push_pop_seen < 10 || pops_seen < 500) begin
        fail($sformatf(
             "fifo %0d traffic too thin: %0d full, %0d push and pop when full, %0d pops",
             DEPTH,
             full_seen,
             full_push_pop_seen,
             pops_seen
             ));
      end
    endtask
  end

  // Skid buffer
  localparam int unsigned SKID_WIDTH = 16;
  localparam int unsigned SKID_CYCLES = 5000;

  logic                  skid_rst_n = 1'b0;
  logic                  skid_clear = 1'b0;
  logic                  skid_in_valid = 1'b0;
  logic                  skid_in_ready;
  logic [SKID_WIDTH-1:0] skid_in_data = '0;
  logic                  skid_out_valid;
  logic                  skid_out_ready = 1'b0;
  logic [SKID_WIDTH-1:0] skid_out_data;

  cnk_skid #(
      .WIDTH(SKID_WIDTH)
  ) u_skid (
      .i_clk  (clk),
      .i_rst_n(skid_rst_n),
      .i_clear(skid_clear),
      .i_valid(skid_in_valid),
      .o_ready(skid_in_ready),
      .i_data (skid_in_data),
      .o_valid(skid_out_valid),
      .i_ready(skid_out_ready),
      .o_data (skid_out_data)
  );

  task automatic test_skid();
    logic [SKID_WIDTH-1:0] model[$];
    logic [SKID_WIDTH-1:0] expected;
    logic [SKID_WIDTH-1:0] next_value = '0;
    logic stalled = 1'b0;
    logic [SKID_WIDTH-1:0] stalled_data = '0;
    int unsigned stream_cycles = 0;
    int unsigned stream_beats = 0;
    int unsigned beats = 0;
    bit streaming;
    bit in_reset;
    bit accepted = 1'b0;

    for (int unsigned cycle = 0; cycle < SKID_CYCLES; cycle++) begin
      @(negedge clk);
      in_reset = !skid_rst_n;

      // A stalled beat stays in place
      if (stalled) begin
        expect_equal("skid o_valid held", 256'(skid_out_valid), 256'(1));
        expect_equal("skid o_data held", 256'(skid_out_data), 256'(stalled_data));
      end
      if (in_reset) begin
        expect_equal("skid o_valid after reset", 256'(skid_out_valid), 256'(0));
        expect_equal("skid o_ready after reset", 256'(skid_in_ready), 256'(0));
      end

      // Random handshakes, with a stretch of full streaming
      streaming = cycle >= 3000 && cycle < 3200;
      skid_rst_n = !(cycle < 2 || cycle == 1800 || cycle == 4200);
      skid_clear = skid_rst_n && !streaming && $urandom_range(99) < 1;
      skid_out_ready = streaming || $urandom_range(99) < 60;
      if (!skid_in_valid || accepted) begin
        skid_in_valid = streaming || $urandom_range(99) < 60;
        skid_in_data  = next_value;
      end

      // Scoreboard for the coming edge
      accepted = skid_in_valid && skid_in_ready && skid_rst_n && !skid_clear;
      if (!skid_rst_n || skid_clear) begin
        model.delete();
        stalled = 1'b0;
      end else begin
        if (skid_out_valid && skid_out_ready) begin
          if (model.size() == 0) begin
            fail($sformatf("skid delivered 0x%0h that was never sent", skid_out_data));
          end else begin
            expected = model.pop_front();
            expect_equal("skid o_data", 256'(skid_out_data), 256'(expected));
          end
          beats++;
          stream_beats += 32'(streaming && cycle >= 3010);
        end
        if (accepted) begin
          model.push_back(skid_in_data);
          next_value = next_value + SKID_WIDTH'(1);
        end
        stalled = skid_out_valid && !skid_out_ready;
        stalled_data = skid_out_data;
      end
      stream_cycles += 32'(streaming && cycle >= 3010);
    end

    // Drain
    repeat (4) begin
      @(negedge clk);
      skid_in_valid  = 1'b0;
      skid_out_ready = 1'b1;
      if (skid_out_valid) begin
        expected = model.pop_front();
        expect_equal("skid o_data drain", 256'(skid_out_data), 256'(expected));
        beats++;
      end
    end
    expect_equal("skid beats left after drain", 256'(model.size()), 256'(0));
    expect_equal("skid streaming beats", 256'(stream_beats), 256'(stream_cycles));
    if (beats < 1000) begin
      fail($sformatf("skid traffic too thin: %0d beats", beats));
    end
  endtask

  // CRC-32 step
  localparam int unsigned CRC_CASES = 3;
  localparam int unsigned CRC_MAX_BYTES[CRC_CASES] = '{1, 2, 16};
  localparam int unsigned CRC_TRIALS = 3000;
  localparam string CRC_CHECK_STRING = "123456789";

  function automatic logic [31:0] crc32_serial(logic [31:0] crc, logic [127:0] data,
                                               int unsigned count);
    logic feedback;
    for (int unsigned index = 0; index < 8 * count; index++) begin
      feedback = crc[0] ^ data[index];
      crc = crc >> 1;
      if (feedback) begin
        crc = crc ^ CRC_POLYNOMIAL;
      end
    end
    return crc;
  endfunction

  task automatic test_crc_reference();
    logic [127:0] data = '0;
    for (int unsigned index = 0; index < CRC_CHECK_STRING.len(); index++) begin
      data[8*index+:8] = CRC_CHECK_STRING[index];
    end
    expect_equal("reference crc of 123456789", 256'(crc32_serial(
                 32'hFFFF_FFFF, data, CRC_CHECK_STRING.len()) ^ 32'hFFFF_FFFF),
                 256'(CRC_CHECK_VALUE));
  endtask

  for (genvar case_index = 0; case_index < CRC_CASES; case_index++) begin : g_crc
    localparam int unsigned MAX_BYTES = CRC_MAX_BYTES[case_index];
    localparam int unsigned COUNT_W = $clog2(MAX_BYTES + 1);

    logic [           31:0] crc_in;
    logic [8*MAX_BYTES-1:0] data;
    logic [    COUNT_W-1:0] count;
    logic [           31:0] crc_out;

    cnk_crc32_step #(
        .MAX_BYTES(MAX_BYTES)
    ) u_crc (
        .i_crc  (crc_in),
        .i_data (data),
        .i_count(count),
        .o_crc  (crc_out)
    );

    task automatic run();
      logic [31:0] crc = 32'hFFFF_FFFF;
      int unsigned position = 0;
      int unsigned chunk;

      // Check string in random chunks, empty ones included
      while (position < CRC_CHECK_STRING.len()) begin
        chunk = $urandom_range(MAX_BYTES);
        if (chunk > CRC_CHECK_STRING.len() - position) begin
          chunk = CRC_CHECK_STRING.len() - position;
        end
        data = (8 * MAX_BYTES)'(random_bits());
        for (int unsigned lane = 0; lane < chunk; lane++) begin
          data[8*lane+:8] = CRC_CHECK_STRING[position+lane];
        end
        crc_in = crc;
        count  = COUNT_W'(chunk);
        #1;
        crc = crc_out;
        position += chunk;
      end
      expect_equal($sformatf("crc %0d bytes check value", MAX_BYTES), 256'(crc ^ 32'hFFFF_FFFF),
                   256'(CRC_CHECK_VALUE));

      // Random states, data and counts against the bit-serial reference
      for (int unsigned trial = 0; trial < CRC_TRIALS; trial++) begin
        crc_in = $urandom;
        data = (8 * MAX_BYTES)'(random_bits());
        count = COUNT_W
            '((trial < 2 * (MAX_BYTES + 1)) ? trial % (MAX_BYTES + 1) : $urandom_range(MAX_BYTES));
        #1;
        expect_equal($sformatf("crc %0d bytes, count %0d", MAX_BYTES, count), 256'(crc_out),
                     256'(crc32_serial(crc_in, 128'(data), count)));
        if (count == 0) begin
          expect_equal($sformatf("crc %0d bytes, count 0", MAX_BYTES), 256'(crc_out), 256'(crc_in));
        end
      end
    endtask
  end

  // Sequence
  task automatic run_bench();
    int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    $display("bench=common seed=%0d", seed);

    // Clock and cycle watchdog
    fork
      forever #5 clk = ~clk;
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        fail($sformatf("watchdog expired after %0d cycles", WATCHDOG_CYCLES));
      end
    join_none

    test_check_width();
    test_ram();
    g_secded[0].run();
    g_secded[1].run();
    g_secded[2].run();
    test_ecc_ram();
    g_fifo[0].run();
    g_fifo[1].run();
    g_fifo[2].run();
    test_skid();
    test_crc_reference();
    g_crc[0].run();
    g_crc[1].run();
    g_crc[2].run();

    if (!failed) begin
      $display("TEST PASSED bench=common checks=%0d", checks);
    end
    $finish;
  endtask

  initial begin
    string bench;
    if ($value$plusargs("bench=%s", bench) && bench == "common") begin
      run_bench();
    end
  end

endmodule
