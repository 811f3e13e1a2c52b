// Unit bench for the ECC counters of cnk_safe, selected with +bench=safe
module tb_safe;
  import cnk_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned MAX_STEPS = 16384;
  localparam int unsigned STIMULUS_W = 2 * ECC_SOURCES * ECC_EVT_W + 1;
  localparam int unsigned EXPECT_W = 2 * ECC_SOURCES * ECC_COUNT_W + 1;

  logic clk;
  logic rst_n;
  logic selected;
  string bench_name;
  string vectors;
  int unsigned steps;
  bit failed;

  // Vectors from dv/tests/gen_safe.py
  logic [STIMULUS_W-1:0] stimulus_mem[MAX_STEPS];
  logic [EXPECT_W-1:0] expect_mem[MAX_STEPS];

  // DUT connections
  cnk_ecc_evt_t [ECC_SOURCES-1:0] ecc;
  logic clear;
  logic [ECC_SOURCES-1:0][ECC_COUNT_W-1:0] corr_count;
  logic [ECC_SOURCES-1:0][ECC_COUNT_W-1:0] uncorr_count;
  logic uncorr_any;
  logic event_flag;

  cnk_safe_ecc u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_ecc         (ecc),
      .i_clear       (clear),
      .o_corr_count  (corr_count),
      .o_uncorr_count(uncorr_count),
      .o_uncorr_any  (uncorr_any),
      .o_event       (event_flag)
  );

  task automatic fail(input string what, input int unsigned step, input longint expected,
                      input longint got);
    if (!failed) begin
      $display("TEST FAILED safe %s at step %0d: expected %0d, got %0d (vectors %s)", what, step,
               expected, got, vectors);
    end
    failed = 1'b1;
  endtask

  // Drive one step of events
  task automatic drive(input int unsigned step);
    logic [STIMULUS_W-1:0] word;
    word = stimulus_mem[step];
    for (int s = 0; s < ECC_SOURCES; s++) begin
      ecc[s].corr   <= word[s*ECC_EVT_W+:ECC_EVT_W];
      ecc[s].uncorr <= word[(ECC_SOURCES+s)*ECC_EVT_W+:ECC_EVT_W];
    end
    clear <= word[2*ECC_SOURCES*ECC_EVT_W];
  endtask

  // Counters and flag after the step's clock edge
  task automatic check(input int unsigned step);
    logic [EXPECT_W-1:0] word;
    logic expected_any;
    word = expect_mem[step];
    for (int s = 0; s < ECC_SOURCES; s++) begin
      if (corr_count[s] != word[s*ECC_COUNT_W+:ECC_COUNT_W])
        fail($sformatf("ECC_CORR_%0d", s), step, longint'(word[s*ECC_COUNT_W+:ECC_COUNT_W]),
             longint'(corr_count[s]));
      if (uncorr_count[s] != word[(ECC_SOURCES+s)*ECC_COUNT_W+:ECC_COUNT_W])
        fail($sformatf("ECC_UNCORR_%0d", s), step,
             longint'(word[(ECC_SOURCES+s)*ECC_COUNT_W+:ECC_COUNT_W]), longint'(uncorr_count[s]));
    end
    if (event_flag != word[2*ECC_SOURCES*ECC_COUNT_W])
      fail("ECC event flag", step, longint'(word[2*ECC_SOURCES*ECC_COUNT_W]), longint'(event_flag));
    expected_any = 1'b0;
    for (int s = 0; s < ECC_SOURCES; s++) begin
      expected_any |= ecc[s].uncorr != '0;
    end
    if (uncorr_any != expected_any)
      fail("uncorrectable flag", step, longint'(expected_any), longint'(uncorr_any));
  endtask

  task automatic run();
    int file;
    file = $fopen({vectors, "/config.txt"}, "r");
    if (file == 0 || $fscanf(file, "%d", steps) != 1 || steps == 0 || steps > MAX_STEPS) begin
      $display("TEST FAILED safe cannot read %s/config.txt", vectors);
      $finish;
    end
    $fclose(file);
    $readmemh({vectors, "/stimulus.hex"}, stimulus_mem, 0, steps - 1);
    $readmemh({vectors, "/expect.hex"}, expect_mem, 0, steps - 1);

    // Counters start at zero after reset
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    for (int s = 0; s < ECC_SOURCES; s++) begin
      if (corr_count[s] != '0 || uncorr_count[s] != '0)
        fail($sformatf("counters of source %0d after reset", s), 0, 0,
             longint'(corr_count[s]) + longint'(uncorr_count[s]));
    end

    // Inputs are held until after the check, where the combinational
    // uncorrectable flag still shows them
    for (int unsigned step = 0; step < steps && !failed; step++) begin
      drive(step);
      @(negedge clk);
      check(step);
    end
    if (!failed) $display("TEST PASSED safe %0d steps (vectors %s)", steps, vectors);
    $finish;
  endtask

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    clear = 1'b0;
    ecc = '0;
    failed = 1'b0;
    selected = $value$plusargs("bench=%s", bench_name) && bench_name == "safe";
    if (selected) begin
      fork
        forever #1 clk = ~clk;
      join_none
      if (!$value$plusargs("vectors=%s", vectors)) begin
        $display("TEST FAILED safe no +vectors=<folder> given");
        $finish;
      end
      run();
    end
  end

endmodule
