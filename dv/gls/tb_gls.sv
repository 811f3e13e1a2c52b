// Gate-level bench of the synthesized engine, for Icarus and Verilator
`timescale 1ns / 1ps

module tb_gls;

  localparam real CLOCK_PERIOD_NS = 2.353;
  localparam int MEM_BYTES = 2 ** 20;
  localparam int EXPECT_BYTES = 2 ** 16;
  localparam int MEM_ADDR_W = $clog2(MEM_BYTES);
  localparam int BEAT_BYTES = 16;
  localparam int READ_QUEUE = 64;
  localparam int WRITE_QUEUE = 64;
  localparam int BEAT_QUEUE = 512;
  localparam int CONTROL_PORTS = 8;
  localparam int APB_WAIT_LIMIT = 16;
  localparam int POLL_LIMIT = 100000;
  localparam int MAX_ERRORS_SHOWN = 20;
  localparam int HIST_BYTES = 1024;
  localparam int NAME_W = 8 * 16;

  // Bench settings
  int reset_cycles;
  int xcheck_cycles;
  int read_latency;
  int write_latency;
  int ready_pct;
  int verbose;
  longint max_cycles;
  string vectors;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // AXI
  logic arvalid;
  logic arready;
  logic [3:0] arid;
  logic [31:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic rvalid;
  logic rready;
  logic [3:0] rid;
  logic [127:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic awvalid;
  logic awready;
  logic [3:0] awid;
  logic [31:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic wvalid;
  logic wready;
  logic [127:0] wdata;
  logic [15:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic irq;

  cnk_top u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_apb_psel   (psel),
      .i_apb_penable(penable),
      .i_apb_pwrite (pwrite),
      .i_apb_paddr  (paddr),
      .i_apb_pwdata (pwdata),
      .i_apb_pstrb  (4'hF),
      .i_apb_pprot  (3'd0),
      .o_apb_prdata (prdata),
      .o_apb_pready (pready),
      .o_apb_pslverr(pslverr),
      .o_axi_arvalid(arvalid),
      .i_axi_arready(arready),
      .o_axi_arid   (arid),
      .o_axi_araddr (araddr),
      .o_axi_arlen  (arlen),
      .o_axi_arsize (arsize),
      .o_axi_arburst(arburst),
      .o_axi_arlock (arlock),
      .o_axi_arcache(arcache),
      .o_axi_arprot (arprot),
      .o_axi_arqos  (arqos),
      .i_axi_rvalid (rvalid),
      .o_axi_rready (rready),
      .i_axi_rid    (rid),
      .i_axi_rdata  (rdata),
      .i_axi_rresp  (rresp),
      .i_axi_rlast  (rlast),
      .o_axi_awvalid(awvalid),
      .i_axi_awready(awready),
      .o_axi_awid   (awid),
      .o_axi_awaddr (awaddr),
      .o_axi_awlen  (awlen),
      .o_axi_awsize (awsize),
      .o_axi_awburst(awburst),
      .o_axi_awlock (awlock),
      .o_axi_awcache(awcache),
      .o_axi_awprot (awprot),
      .o_axi_awqos  (awqos),
      .o_axi_wvalid (wvalid),
      .i_axi_wready (wready),
      .o_axi_wdata  (wdata),
      .o_axi_wstrb  (wstrb),
      .o_axi_wlast  (wlast),
      .i_axi_bvalid (bvalid),
      .o_axi_bready (bready),
      .i_axi_bid    (bid),
      .i_axi_bresp  (bresp),
      .o_irq        (irq)
  );

  function automatic void fail(input string text);
    errors++;
    if (errors <= MAX_ERRORS_SHOWN) $display("[%0d] ERROR %s", cycle, text);
  endfunction

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD_NS / 2.0) clk = ~clk;
  end

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (max_cycles > 0 && cycle >= max_cycles) begin
      $display("TEST FAILED cycle watchdog: %0d cycles, %0d errors before", cycle, errors);
      $finish;
    end
  end

  // Control outputs sampled at the falling edge, when the netlist has settled
  logic [CONTROL_PORTS-1:0] control;
  logic [NAME_W-1:0] control_name[CONTROL_PORTS];

  assign control = {irq, bready, wvalid, awvalid, rready, arvalid, pslverr, pready};

  // Ports that the specification holds low in reset, all but pslverr
  localparam logic [CONTROL_PORTS-1:0] RESET_LOW = 8'b1111_1101;

  initial begin
    control_name[0] = "o_apb_pready";
    control_name[1] = "o_apb_pslverr";
    control_name[2] = "o_axi_arvalid";
    control_name[3] = "o_axi_rready";
    control_name[4] = "o_axi_awvalid";
    control_name[5] = "o_axi_wvalid";
    control_name[6] = "o_axi_bready";
    control_name[7] = "o_irq";
  end

  // Unknown control values, per port, with the first cycle each was seen
  int unknown_count[CONTROL_PORTS];
  longint unknown_first[CONTROL_PORTS];
  logic unknown_value[CONTROL_PORTS];
  int unknown_total;
  int xchecks_done;

  function automatic void check_controls();
    for (int port = 0; port < CONTROL_PORTS; port++) begin
      if (control[port] !== 1'b0 && control[port] !== 1'b1) begin
        if (unknown_count[port] == 0) begin
          unknown_first[port] = cycle;
          unknown_value[port] = control[port];
        end
        unknown_count[port]++;
        unknown_total++;
      end
    end
  endfunction

  // Reset from X, then the control ports must be known in every cycle
  task automatic reset_from_x();
    longint release_cycle;
    for (int port = 0; port < CONTROL_PORTS; port++) unknown_count[port] = 0;
    rst_n = 1'b0;
    repeat (reset_cycles) @(posedge clk);
    @(negedge clk);
    check_controls();
    if (unknown_total == 0 && (control & RESET_LOW) !== '0) begin
      fail($sformatf("control ports %b in reset, where pready, every AXI valid and ready and the interrupt are low",
                     control));
    end
    rst_n = 1'b1;
    release_cycle = cycle;
    for (int step = 0; step < xcheck_cycles; step++) begin
      @(negedge clk);
      check_controls();
      xchecks_done++;
    end
    for (int port = 0; port < CONTROL_PORTS; port++) begin
      if (unknown_count[port] != 0) begin
        fail($sformatf("X check: %0s is %b at cycle %0d (reset released at %0d), unknown in %0d of %0d cycles",
                       control_name[port], unknown_value[port], unknown_first[port], release_cycle,
                       unknown_count[port], xcheck_cycles + 1));
      end
    end
    $display("[%0d] X check: %0d reset cycles, %0d cycles after reset, %0d unknown control values",
             cycle, reset_cycles, xchecks_done, unknown_total);
  endtask

  // APB requester: setup and access phases driven at the falling edge
  task automatic apb_transfer(input logic write, input logic [11:0] addr, input logic [31:0] data,
                              output logic [31:0] read_data, output logic error);
    int waited;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    waited = 0;
    while (pready !== 1'b1 && waited < APB_WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (pready !== 1'b1) fail($sformatf("APB %03h: no PREADY after %0d cycles", addr, waited));
    read_data = prdata;
    error = pslverr;
    if (verbose != 0) begin
      $display("[%0d] APB %0s %03h %08h PSLVERR %b", cycle, write ? "write" : "read", addr,
               write ? data : read_data, error);
    end
    @(posedge clk);
    #0.1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  // Register script of the generator
  task automatic run_script(input string path);
    int file;
    int fields;
    int polls;
    int lines;
    string text;
    string verb;
    logic [31:0] addr;
    logic [31:0] mask;
    logic [31:0] value;
    logic [31:0] data;
    logic error;
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %0s", path));
      return;
    end
    lines = 0;
    while (!$feof(file)) begin
      text = "";
      if ($fgets(text, file) == 0) break;
      if ($sscanf(text, "%s", verb) != 1) continue;

      // Each verb has a format of its own length, because a conversion
      // without input fails the whole call in a Verilator build
      if (verb == "w") fields = $sscanf(text, "%s %h %h", verb, addr, mask);
      else fields = $sscanf(text, "%s %h %h %h", verb, addr, mask, value);
      lines++;
      if (verb == "w" && fields == 3) begin
        apb_transfer(1'b1, addr[11:0], mask, data, error);
        if (error !== 1'b0) fail($sformatf("APB write %03h %08h: PSLVERR %b", addr[11:0], mask, error));
      end else if (verb == "r" && fields == 4) begin
        apb_transfer(1'b0, addr[11:0], 32'h0, data, error);
        if (error !== 1'b0 || (data & mask) !== (value & mask)) begin
          fail($sformatf("APB read %03h: %08h (PSLVERR %b), expected %08h", addr[11:0], data, error,
                         value));
        end else begin
          $display("[%0d] APB read %03h: %08h as expected", cycle, addr[11:0], data);
        end
      end else if (verb == "poll" && fields == 4) begin
        polls = 0;
        do begin
          apb_transfer(1'b0, addr[11:0], 32'h0, data, error);
          polls++;
        end while ((data & mask) !== (value & mask) && polls < POLL_LIMIT);
        if ((data & mask) !== (value & mask)) begin
          fail($sformatf("APB poll %03h: %08h after %0d reads, waiting for %08h under %08h", addr[11:0],
                         data, polls, value, mask));
        end
      end else begin
        fail($sformatf("%0s: cannot read line '%0s'", path, text));
      end
    end
    $fclose(file);
    if (lines == 0) fail($sformatf("%0s holds no access", path));
  endtask

  // AXI memory: arrays, latency, random ready and in-order answers
  logic [7:0] mem[MEM_BYTES];
  logic [7:0] expect_mem[EXPECT_BYTES];
  logic [31:0] random_state;

  function automatic logic chance();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    return (random_state % 100) < 32'(ready_pct);
  endfunction

  function automatic logic in_memory(input logic [31:0] addr, input int beats);
    return 64'(addr) + 64'(beats * BEAT_BYTES) <= 64'(MEM_BYTES) && addr[3:0] == 4'h0;
  endfunction

  // Outputs of the engine, as they stand before the next rising edge
  logic arvalid_s;
  logic [3:0] arid_s;
  logic [31:0] araddr_s;
  logic [7:0] arlen_s;
  logic rready_s;
  logic awvalid_s;
  logic [3:0] awid_s;
  logic [31:0] awaddr_s;
  logic [7:0] awlen_s;
  logic wvalid_s;
  logic [127:0] wdata_s;
  logic [15:0] wstrb_s;
  logic wlast_s;
  logic bready_s;

  always @(negedge clk) begin
    arvalid_s = arvalid;
    arid_s = arid;
    araddr_s = araddr;
    arlen_s = arlen;
    rready_s = rready;
    awvalid_s = awvalid;
    awid_s = awid;
    awaddr_s = awaddr;
    awlen_s = awlen;
    wvalid_s = wvalid;
    wdata_s = wdata;
    wstrb_s = wstrb;
    wlast_s = wlast;
    bready_s = bready;
  end

  // Queues as rings
  logic [31:0] read_addr_q[READ_QUEUE];
  logic [3:0] read_id_q[READ_QUEUE];
  int read_beats_q[READ_QUEUE];
  longint read_due_q[READ_QUEUE];
  int read_head;
  int read_tail;
  int read_sent;
  logic [31:0] write_addr_q[WRITE_QUEUE];
  logic [3:0] write_id_q[WRITE_QUEUE];
  int write_beats_q[WRITE_QUEUE];
  int write_head;
  int write_tail;
  logic [127:0] beat_data_q[BEAT_QUEUE];
  logic [15:0] beat_strb_q[BEAT_QUEUE];
  logic beat_last_q[BEAT_QUEUE];
  int beat_head;
  int beat_tail;
  int beat_in_burst;
  logic [3:0] resp_id_q[WRITE_QUEUE];
  longint resp_due_q[WRITE_QUEUE];
  int resp_head;
  int resp_tail;
  int read_bursts;
  int write_bursts;

  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      awready <= 1'b0;
      wready <= 1'b0;
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      read_head = 0;
      read_tail = 0;
      read_sent = 0;
      write_head = 0;
      write_tail = 0;
      beat_head = 0;
      beat_tail = 0;
      beat_in_burst = 0;
      resp_head = 0;
      resp_tail = 0;
    end else begin
      // Handshakes of the edge that is now
      if (arvalid_s === 1'b1 && arready) begin
        if (!in_memory(araddr_s, int'(arlen_s) + 1)) fail($sformatf("AR outside memory: %h", araddr_s));
        read_addr_q[read_tail%READ_QUEUE] = araddr_s;
        read_id_q[read_tail%READ_QUEUE] = arid_s;
        read_beats_q[read_tail%READ_QUEUE] = int'(arlen_s) + 1;
        read_due_q[read_tail%READ_QUEUE] = cycle + longint'(read_latency);
        read_tail++;
        read_bursts++;
      end else if (arvalid_s !== 1'b0 && arvalid_s !== 1'b1 && xchecks_done == xcheck_cycles) begin
        fail($sformatf("arvalid is %b", arvalid_s));
      end
      if (rvalid && rready_s === 1'b1) begin
        read_sent++;
        if (read_sent == read_beats_q[read_head%READ_QUEUE]) begin
          read_head++;
          read_sent = 0;
        end
      end
      if (awvalid_s === 1'b1 && awready) begin
        if (!in_memory(awaddr_s, int'(awlen_s) + 1)) fail($sformatf("AW outside memory: %h", awaddr_s));
        write_addr_q[write_tail%WRITE_QUEUE] = awaddr_s;
        write_id_q[write_tail%WRITE_QUEUE] = awid_s;
        write_beats_q[write_tail%WRITE_QUEUE] = int'(awlen_s) + 1;
        write_tail++;
      end else if (awvalid_s !== 1'b0 && awvalid_s !== 1'b1 && xchecks_done == xcheck_cycles) begin
        fail($sformatf("awvalid is %b", awvalid_s));
      end
      if (wvalid_s === 1'b1 && wready) begin
        beat_data_q[beat_tail%BEAT_QUEUE] = wdata_s;
        beat_strb_q[beat_tail%BEAT_QUEUE] = wstrb_s;
        beat_last_q[beat_tail%BEAT_QUEUE] = wlast_s;
        beat_tail++;
      end else if (wvalid_s !== 1'b0 && wvalid_s !== 1'b1 && xchecks_done == xcheck_cycles) begin
        fail($sformatf("wvalid is %b", wvalid_s));
      end
      if (bvalid && bready_s === 1'b1) resp_head++;

      // Write beats meet their burst, W may run ahead of AW
      while (beat_head != beat_tail && write_head != write_tail) begin
        for (int lane = 0; lane < BEAT_BYTES; lane++) begin
          if (beat_strb_q[beat_head%BEAT_QUEUE][lane]) begin
            mem[MEM_ADDR_W'(write_addr_q[write_head%WRITE_QUEUE]) + MEM_ADDR_W'(BEAT_BYTES * beat_in_burst + lane)] =
                beat_data_q[beat_head%BEAT_QUEUE][8*lane+:8];
          end
        end
        beat_in_burst++;
        if (beat_last_q[beat_head%BEAT_QUEUE] !== (beat_in_burst == write_beats_q[write_head%WRITE_QUEUE])) begin
          fail($sformatf("WLAST %b on beat %0d of a %0d-beat burst", beat_last_q[beat_head%BEAT_QUEUE],
                         beat_in_burst, write_beats_q[write_head%WRITE_QUEUE]));
        end
        beat_head++;
        if (beat_in_burst == write_beats_q[write_head%WRITE_QUEUE]) begin
          resp_id_q[resp_tail%WRITE_QUEUE] = write_id_q[write_head%WRITE_QUEUE];
          resp_due_q[resp_tail%WRITE_QUEUE] = cycle + longint'(write_latency);
          resp_tail++;
          write_head++;
          beat_in_burst = 0;
          write_bursts++;
        end
      end

      // Next cycle's outputs
      arready <= chance() && (read_tail - read_head) < READ_QUEUE;
      awready <= chance() && (write_tail - write_head) < WRITE_QUEUE;
      wready <= chance() && (beat_tail - beat_head) < BEAT_QUEUE;
      if (read_head != read_tail && read_due_q[read_head%READ_QUEUE] <= cycle) begin
        rvalid <= 1'b1;
        rid <= read_id_q[read_head%READ_QUEUE];
        rresp <= 2'b00;
        rlast <= read_sent + 1 == read_beats_q[read_head%READ_QUEUE];
        for (int lane = 0; lane < BEAT_BYTES; lane++) begin
          rdata[8*lane+:8] <= mem[MEM_ADDR_W'(read_addr_q[read_head%READ_QUEUE]) +
                                  MEM_ADDR_W'(BEAT_BYTES * read_sent + lane)];
        end
      end else begin
        rvalid <= 1'b0;
      end
      if (resp_head != resp_tail && resp_due_q[resp_head%WRITE_QUEUE] <= cycle) begin
        bvalid <= 1'b1;
        bid <= resp_id_q[resp_head%WRITE_QUEUE];
        bresp <= 2'b00;
      end else begin
        bvalid <= 1'b0;
      end
    end
  end

  // Map, guide and histogram regions of checks.txt against expect.hex
  task automatic compare_results(input string path);
    int file;
    int fields;
    int regions;
    int mismatches;
    int tag;
    int base;
    int stride;
    int width;
    int height;
    int offset;
    int row_bytes;
    int rows;
    string text;
    string kind;
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %0s", path));
      return;
    end
    regions = 0;
    while (!$feof(file)) begin
      text = "";
      if ($fgets(text, file) == 0) break;
      if ($sscanf(text, "%s", kind) != 1) continue;
      if (kind == "map" || kind == "guide") begin
        fields = $sscanf(text, "%s %d %d %d %d %d %d", kind, tag, base, stride, width, height, offset);
        if (fields != 7) fail($sformatf("%0s: cannot read line '%0s'", path, text));
        row_bytes = 2 * width;
        rows = height;
      end else if (kind == "hist") begin
        fields = $sscanf(text, "%s %d %d %d", kind, tag, base, offset);
        if (fields != 4) fail($sformatf("%0s: cannot read line '%0s'", path, text));
        stride = 0;
        row_bytes = HIST_BYTES;
        rows = 1;
      end else begin
        continue;
      end
      regions++;
      mismatches = 0;
      for (int row = 0; row < rows; row++) begin
        for (int index = 0; index < row_bytes; index += 2) begin
          if ({mem[base+row*stride+index+1], mem[base+row*stride+index]} !==
              {expect_mem[offset+row*stride+index+1], expect_mem[offset+row*stride+index]}) begin
            mismatches++;
            if (mismatches <= 4) begin
              fail($sformatf("%0s of job %0d, row %0d, byte %0d: %h, expected %h", kind, tag, row, index,
                             {mem[base+row*stride+index+1], mem[base+row*stride+index]},
                             {expect_mem[offset+row*stride+index+1],
                              expect_mem[offset+row*stride+index]}));
            end
          end
        end
      end
      if (mismatches == 0) $display("%0s of job %0d: %0d bytes match", kind, tag, rows * row_bytes);
      else fail($sformatf("%0s of job %0d: %0d of %0d words differ", kind, tag, mismatches, rows * row_bytes / 2));
    end
    $fclose(file);
    if (regions == 0) fail($sformatf("%0s names no map or histogram", path));
  endtask

  // Test sequence
  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;
    if (!$value$plusargs("xcheck_cycles=%d", xcheck_cycles)) xcheck_cycles = 64;
    if (!$value$plusargs("read_latency=%d", read_latency)) read_latency = 20;
    if (!$value$plusargs("write_latency=%d", write_latency)) write_latency = 20;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 80;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 0;
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 0;
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "";
    errors = 0;
    unknown_total = 0;
    xchecks_done = 0;
    read_bursts = 0;
    write_bursts = 0;
    random_state = 32'h2545_F491;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    arready = 1'b0;
    awready = 1'b0;
    wready = 1'b0;
    rvalid = 1'b0;
    bvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
    bid = '0;
    bresp = '0;
    for (int index = 0; index < MEM_BYTES; index++) mem[index] = 8'h00;
    if (vectors != "") begin
      $readmemh({vectors, "/mem.hex"}, mem);
      $readmemh({vectors, "/expect.hex"}, expect_mem);
    end
    $display("tb_gls: reset %0d cycles, X check %0d cycles, vectors '%0s'", reset_cycles, xcheck_cycles,
             vectors);

    reset_from_x();
    if (vectors != "") begin
      run_script({vectors, "/jobs.apb"});
      compare_results({vectors, "/checks.txt"});
      $display("[%0d] AXI: %0d read bursts, %0d write bursts", cycle, read_bursts, write_bursts);
    end
    if (unknown_total == 0 && errors == 0) $display("TEST PASSED at cycle %0d", cycle);
    else $display("TEST FAILED %0d errors, %0d unknown control values", errors, unknown_total);
    $finish;
  end

endmodule
