// Unit testbench of the macro tilings of the RAM wrappers, run with +bench=ram_tiles
module tb_ram_tiles;

  localparam int unsigned WATCHDOG_CYCLES = 50_000;
  localparam int unsigned RANDOM_CYCLES = 4000;
  localparam int unsigned READ_PERCENT = 45;
  localparam int unsigned WRITE_PERCENT = 35;
  localparam int unsigned MAX_W = 1024;

  // The shapes are the engine's RAMs as elaborated for cnk_top at full size,
  // then one RAM for each macro shape that the tiling rule can pick, with more
  // than one row of macros where the rule allows it. The expected macro is the
  // one whose tiling has the smallest footprint, worked out apart from the RTL
  // from the same footprint figures.
  localparam int unsigned ONE_PORT_RAMS = 15;
  localparam int unsigned TWO_PORT_RAMS = 4;

  typedef int unsigned one_port_table_t[ONE_PORT_RAMS];
  typedef int unsigned two_port_table_t[TWO_PORT_RAMS];

  // Single-port tilings
  localparam one_port_table_t ONE_PORT_DEPTH = '{
      1920,  // cnk_sgm path buffer bank
      512,  // the same at the layout width, fakeram7_256x256, 2 x 3
      1920,  // cnk_rect line cache bank
      1920,  // cnk_post disparity rows
      1920,  // cnk_sgm row minimum
      240,  // cnk_cost line buffer slot
      64,  // cnk_mesh node rows
      4096,  // fakeram7_2048x39, 2 x 2
      512,  // fakeram7_256x256, 2 x 2
      160,  // fakeram7_128x64, 2 x 2
      512,  // fakeram7_256x32, 2 x 3
      300,  // fakeram7_256x34, 2 x 2
      160,  // fakeram7_64x21, 3 x 2
      96,  // fakeram7_64x25, 2 x 3
      160  // fakeram7_64x28, 3 x 3
  };
  localparam one_port_table_t ONE_PORT_WIDTH = '{
      702,
      702,
      156,
      39,
      14,
      80,
      156,
      40,
      385,
      103,
      69,
      65,
      35,
      65,
      76
  };
  localparam one_port_table_t ONE_PORT_MACRO_DEPTH = '{
      2048,
      256,
      2048,
      2048,
      2048,
      256,
      64,
      2048,
      256,
      128,
      256,
      256,
      64,
      64,
      64
  };
  localparam one_port_table_t ONE_PORT_MACRO_WIDTH = '{
      39,
      256,
      39,
      39,
      39,
      32,
      28,
      39,
      256,
      64,
      32,
      34,
      21,
      25,
      28
  };

  // Two-port tilings of the cnk_wdma histogram bins, fakeregfile_128x64 (2 x 2),
  // fakeregfile_32x46 (1 x 4) and the input queue of a cnk_post lane, four
  // fakeregfile_128x64 in a column (4 x 1)
  localparam two_port_table_t TWO_PORT_DEPTH = '{64, 160, 24, 512};
  localparam two_port_table_t TWO_PORT_WIDTH = '{156, 65, 171, 22};
  localparam two_port_table_t TWO_PORT_MACRO_DEPTH = '{64, 128, 32, 128};
  localparam two_port_table_t TWO_PORT_MACRO_WIDTH = '{64, 64, 46, 64};

  // fakeram7_64x256 costs more than a tiling of fakeram7_64x28 at every size,
  // so the rule never picks it and its model is run on its own
  localparam int unsigned LONE_DEPTH = 64;
  localparam int unsigned LONE_WIDTH = 256;
  localparam int unsigned LONE_ADDR_W = $clog2(LONE_DEPTH);

  localparam int unsigned RUNS = ONE_PORT_RAMS + TWO_PORT_RAMS + 1;

  logic        clk = 1'b0;
  bit          started = 1'b0;
  bit          failed = 1'b0;
  int unsigned finished = 0;
  int unsigned checks = 0;
  int unsigned seed = 1;

  // Verdict
  task automatic fail(string message);
    if (!failed) begin
      failed = 1'b1;
      $display("TEST FAILED bench=ram_tiles %s", message);
      $finish;
    end
  endtask

  task automatic expect_equal(string what, logic [MAX_W-1:0] actual, logic [MAX_W-1:0] expected);
    checks++;
    if (actual !== expected) begin
      fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, actual, expected));
    end
  endtask

  function automatic logic [MAX_W-1:0] random_bits();
    logic [MAX_W-1:0] bits;
    for (int unsigned chunk = 0; chunk < MAX_W / 32; chunk++) begin
      bits[32*chunk+:32] = $urandom;
    end
    return bits;
  endfunction

  // Single-port RAMs
  for (genvar index = 0; index < ONE_PORT_RAMS; index++) begin : g_one_port
    localparam int unsigned DEPTH = ONE_PORT_DEPTH[index];
    localparam int unsigned WIDTH = ONE_PORT_WIDTH[index];
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    logic              req = 1'b0;
    logic              we = 1'b0;
    logic [ADDR_W-1:0] addr = '0;
    logic [ WIDTH-1:0] wdata = '0;
    logic [ WIDTH-1:0] rdata;

    cnk_ram_tiles #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tiles (
        .i_clk  (clk),
        .i_req  (req),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(rdata)
    );

    task automatic run();
      logic [WIDTH-1:0] model[DEPTH];
      logic [WIDTH-1:0] expected = '0;
      bit read_last = 1'b0;
      int unsigned word;
      int unsigned choice;
      string name = $sformatf("1p %0dx%0d", DEPTH, WIDTH);

      expect_equal({name, " macro depth"}, MAX_W'(u_tiles.MACRO_DEPTH),
                   MAX_W'(ONE_PORT_MACRO_DEPTH[index]));
      expect_equal({name, " macro width"}, MAX_W'(u_tiles.MACRO_WIDTH),
                   MAX_W'(ONE_PORT_MACRO_WIDTH[index]));

      for (int unsigned cycle = 0; cycle < DEPTH + RANDOM_CYCLES; cycle++) begin
        @(negedge clk);

        // Read data of the last edge
        if (read_last) begin
          expect_equal($sformatf("%s read of %0d", name, addr), MAX_W'(rdata), MAX_W'(expected));
        end

        // Fill every word, then random reads and writes
        req = 1'b0;
        we = 1'b0;
        read_last = 1'b0;
        word = (cycle < DEPTH) ? cycle : $urandom_range(DEPTH - 1);
        choice = (cycle < DEPTH) ? 99 : $urandom_range(99);
        addr = ADDR_W'(word);
        if (choice < READ_PERCENT) begin
          req = 1'b1;
          expected = model[word];
          read_last = 1'b1;
        end else if (choice >= 100 - WRITE_PERCENT) begin
          req = 1'b1;
          we = 1'b1;
          wdata = WIDTH'(random_bits());
          model[word] = wdata;
        end
      end

      @(negedge clk);
      if (read_last) begin
        expect_equal($sformatf("%s read of %0d", name, addr), MAX_W'(rdata), MAX_W'(expected));
      end
      req = 1'b0;
    endtask

    initial begin
      wait (started);
      process::self().srandom(seed + index);
      run();
      finished++;
    end
  end

  // Two-port RAMs
  for (genvar index = 0; index < TWO_PORT_RAMS; index++) begin : g_two_port
    localparam int unsigned DEPTH = TWO_PORT_DEPTH[index];
    localparam int unsigned WIDTH = TWO_PORT_WIDTH[index];
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    logic              re = 1'b0;
    logic [ADDR_W-1:0] raddr = '0;
    logic [ WIDTH-1:0] rdata;
    logic              we = 1'b0;
    logic [ADDR_W-1:0] waddr = '0;
    logic [ WIDTH-1:0] wdata = '0;

    cnk_ram_2p_tiles #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tiles (
        .i_clk  (clk),
        .i_re   (re),
        .i_raddr(raddr),
        .o_rdata(rdata),
        .i_we   (we),
        .i_waddr(waddr),
        .i_wdata(wdata)
    );

    task automatic run();
      logic [WIDTH-1:0] model[DEPTH];
      logic [WIDTH-1:0] expected = '0;
      bit read_last = 1'b0;
      int unsigned read_word;
      int unsigned write_word;
      string name = $sformatf("2p %0dx%0d", DEPTH, WIDTH);

      expect_equal({name, " macro depth"}, MAX_W'(u_tiles.MACRO_DEPTH),
                   MAX_W'(TWO_PORT_MACRO_DEPTH[index]));
      expect_equal({name, " macro width"}, MAX_W'(u_tiles.MACRO_WIDTH),
                   MAX_W'(TWO_PORT_MACRO_WIDTH[index]));

      for (int unsigned cycle = 0; cycle < DEPTH + RANDOM_CYCLES; cycle++) begin
        @(negedge clk);

        // Read data of the last edge
        if (read_last) begin
          expect_equal($sformatf("%s read of %0d", name, raddr), MAX_W'(rdata), MAX_W'(expected));
        end

        // Fill every word, then reads and writes on both ports at random
        re = 1'b0;
        we = 1'b0;
        read_last = 1'b0;
        read_word = $urandom_range(DEPTH - 1);
        write_word = (cycle < DEPTH) ? cycle : $urandom_range(DEPTH - 1);
        if (cycle >= DEPTH && $urandom_range(99) < 50) begin
          re = 1'b1;
          raddr = ADDR_W'(read_word);
          expected = model[read_word];
          read_last = 1'b1;
        end

        // The wrapper leaves a read of the word being written undefined
        if (cycle < DEPTH || ($urandom_range(99) < 50 && !(re && write_word == read_word))) begin
          we = 1'b1;
          waddr = ADDR_W'(write_word);
          wdata = WIDTH'(random_bits());
          model[write_word] = wdata;
        end
      end

      @(negedge clk);
      if (read_last) begin
        expect_equal($sformatf("%s read of %0d", name, raddr), MAX_W'(rdata), MAX_W'(expected));
      end
      re = 1'b0;
      we = 1'b0;
    endtask

    initial begin
      wait (started);
      process::self().srandom(seed + ONE_PORT_RAMS + index);
      run();
      finished++;
    end
  end

  // Lone fakeram7_64x256 model
  logic                   lone_ce = 1'b0;
  logic                   lone_we = 1'b0;
  logic [LONE_ADDR_W-1:0] lone_addr = '0;
  logic [ LONE_WIDTH-1:0] lone_wdata = '0;
  logic [ LONE_WIDTH-1:0] lone_rdata;

  fakeram7_64x256 u_lone (
      .clk    (clk),
      .ce_in  (lone_ce),
      .we_in  (lone_we),
      .addr_in(lone_addr),
      .wd_in  (lone_wdata),
      .rd_out (lone_rdata)
  );

  task automatic test_lone();
    logic [LONE_WIDTH-1:0] model[LONE_DEPTH];
    logic [LONE_WIDTH-1:0] expected = '0;
    bit read_last = 1'b0;
    int unsigned word;
    int unsigned choice;

    for (int unsigned cycle = 0; cycle < LONE_DEPTH + RANDOM_CYCLES; cycle++) begin
      @(negedge clk);
      if (read_last) begin
        expect_equal($sformatf("fakeram7_64x256 read of %0d", lone_addr), MAX_W'(lone_rdata),
                     MAX_W'(expected));
      end

      lone_ce = 1'b0;
      lone_we = 1'b0;
      read_last = 1'b0;
      word = (cycle < LONE_DEPTH) ? cycle : $urandom_range(LONE_DEPTH - 1);
      choice = (cycle < LONE_DEPTH) ? 99 : $urandom_range(99);
      lone_addr = LONE_ADDR_W'(word);
      if (choice < READ_PERCENT) begin
        lone_ce   = 1'b1;
        expected  = model[word];
        read_last = 1'b1;
      end else if (choice >= 100 - WRITE_PERCENT) begin
        lone_ce = 1'b1;
        lone_we = 1'b1;
        lone_wdata = LONE_WIDTH'(random_bits());
        model[word] = lone_wdata;
      end
    end

    @(negedge clk);
    lone_ce = 1'b0;
  endtask

  initial begin
    wait (started);
    process::self().srandom(seed + RUNS);
    test_lone();
    finished++;
  end

  // Sequence
  task automatic run_bench();
    void'($value$plusargs("seed=%d", seed));
    $display("bench=ram_tiles seed=%0d", seed);

    // Clock and cycle watchdog
    fork
      forever #5 clk = ~clk;
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        fail($sformatf("watchdog expired after %0d cycles", WATCHDOG_CYCLES));
      end
    join_none

    started = 1'b1;
    wait (finished == RUNS);

    if (!failed) begin
      $display("TEST PASSED bench=ram_tiles checks=%0d", checks);
    end
    $finish;
  endtask

  initial begin
    string bench;
    if ($value$plusargs("bench=%s", bench) && bench == "ram_tiles") begin
      run_bench();
    end
  end

endmodule
