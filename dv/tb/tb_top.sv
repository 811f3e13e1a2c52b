// Top-level testbench: whole jobs through the APB driver, checked at the ports
module tb_top;
  import cnk_pkg::*;

  localparam int unsigned MEM_BYTES = 2 ** 24;
  localparam int unsigned EXPECT_BYTES = 2 ** 22;
  localparam int unsigned READ_IDS = 6;
  localparam int unsigned WRITE_IDS = 2;
  localparam int unsigned IMAGE_IDS = 4;
  localparam int unsigned REC_BURST_BYTES = REC_W / 8 * MAX_BURST_BEATS;
  localparam int unsigned REC_BEAT_BYTES = REC_W / 8;
  localparam int unsigned GUIDE_LANES = 2;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned APB_WAIT_LIMIT = 16;
  localparam int unsigned IDLE_WAIT_LIMIT = 20000;
  localparam int unsigned MAX_ERRORS_SHOWN = 20;
  localparam int unsigned MEM_ADDR_W = $clog2(MEM_BYTES);
  localparam int unsigned EXPECT_ADDR_W = $clog2(EXPECT_BYTES);

  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_FEATURES = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_ABORT = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_CAUSE = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_CLEAR = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_D_TAG = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_S_ERR_ADDR = 12'h104;
  localparam logic [APB_ADDR_W-1:0] REG_S_CRC_LEFT = 12'h108;
  localparam logic [APB_ADDR_W-1:0] REG_S_CRC_RIGHT = 12'h10C;
  localparam logic [APB_ADDR_W-1:0] REG_S_CRC_MAP = 12'h110;
  localparam logic [APB_ADDR_W-1:0] REG_S_CYCLES = 12'h114;
  localparam logic [APB_ADDR_W-1:0] REG_S_POP = 12'h118;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_FIRST = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_CLEAR = 12'h280;
  localparam logic [APB_ADDR_W-1:0] REG_STAGE_FIRST = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_STAGE_LAST = 12'h094;
  localparam logic [APB_ADDR_W-1:0] REG_D_PUSH = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] REG_S_WORD = 12'h100;
  localparam logic [APB_DATA_W-1:0] STATUS_RESET = 32'h0000_0002;
  localparam logic [APB_DATA_W-1:0] STATUS_QUEUES_MASK = 32'h0000_0777;
  localparam logic [APB_DATA_W-1:0] STATUS_IDLE = 32'h0000_0002;
  localparam logic [APB_DATA_W-1:0] S_WORD_VALID = 32'h8000_0000;
  localparam logic [APB_DATA_W-1:0] IRQ_ECC = 32'h0000_0010;
  localparam logic [APB_DATA_W-1:0] IRQ_ALL = 32'h0000_001F;
  localparam logic [APB_DATA_W-1:0] IRQ_OVERFLOW = 32'h0000_0008;
  localparam logic [APB_DATA_W-1:0] IRQ_DONE_ERROR = 32'h0000_0003;
  localparam logic [APB_DATA_W-1:0] ERR_CAUSE_VALID = 32'h8000_0000;

  // Same-cycle sweeps: delays tried after the STOP release, and the queue depth
  localparam int unsigned MEET_DELAYS = 16;
  localparam int unsigned MEET_SETTLE = 64;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int MEET_PUSH_LEAD = 2;

  // Event checks: the longest time from an event to its status, the
  // requirements' bound from an event to the start of the next queued job,
  // the spec's drain limit, and the spec's bound from an event to the last
  // new AR or AW
  localparam longint EVENT_TO_STATUS_LIMIT = 4000;
  localparam longint EVENT_TO_NEXT_START_LIMIT = 4000;
  localparam longint DRAIN_TIMEOUT_CYCLES = 16384;
  localparam longint ISSUE_STOP_LIMIT = 3;
  localparam int unsigned JOB_WAIT_LIMIT = 400000;
  localparam int unsigned W_BEAT_WAIT_LIMIT = 5000;
  localparam int unsigned B_HOLD_CYCLES = 64;
  localparam int unsigned RACE_BEATS_LEFT = 64;
  localparam int TAKE_FIRST_DELAY = 48;
  localparam int IRQ_LATENCY = 2;

  // Bits flipped in a stored word, below the narrowest data width (9)
  localparam int FLIP_BIT_SINGLE = 3;
  localparam int FLIP_BIT_SECOND = 6;
  localparam int FLIP_TARGETS = 12;
  localparam int FLIP_REC_FIRST = 10;

  localparam logic [2:0] AXI_SIZE_16 = 3'd4;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;

  // One job of the test, from the check list, with what we saw of it. Lint
  // reports every class member as unused, so it is silenced for the class.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  class job_record;
    int tag;
    int width;
    int height;
    int groups;
    longint region_low[READ_IDS];
    longint region_high[READ_IDS];
    longint map_base;
    longint map_stride;
    longint hist_base;
    int expected_write_beats;
    bit eight_path;
    longint scratch_base;
    longint scratch_stride;
    bit expect_start;
    bit expect_status;
    int expected_cause;

    int starts;
    int pushes;
    int cause;
    longint desc_write;
    longint start_cycle;
    longint first_ar;
    longint first_mesh_beat;
    longint first_image_beat;
    longint last_image_beat;
    longint first_aw;
    longint hist_aw;
    longint last_b;
    longint push_cycle;
    longint take_cycle;
    int read_bursts;
    int write_bursts;
    int write_beats;
    longint next_read_addr[READ_IDS];
    longint row_next_addr[int];
    int rows_open;
    longint map_bytes;

    // Eight-path passes: the cycle the reverse pass ended, record bursts
    // written and answered, record beats read, and the last image row
    // address of each stream in the reverse pass
    longint switch_cycle;
    longint first_rec_ar;
    int rec_bursts_written;
    int rec_responses;
    int rec_beats_written;
    int rec_beats_read;
    bit rec_burst_seen[longint];
    longint reverse_row[IMAGE_IDS];
    longint reverse_next[IMAGE_IDS];

    // 384-level passes: the fine pass starts at switch_cycle. Guide bursts
    // are written and answered in the coarse pass, and each lane reads
    // every guide beat in the fine pass.
    bit coarse_fine;
    longint first_guide_aw;
    longint last_guide_aw;
    longint first_guide_ar;
    int guide_bursts_written;
    int guide_responses;
    int guide_beats_written;
    int guide_beats_read[GUIDE_LANES];
    longint guide_row_next[int];
    int guide_rows_open;

    // Events that end the job early
    bit race;
    longint abort_cycle;
    longint error_cycle;
    longint watchdog_limit;

    function new(int job_tag);
      tag = job_tag;
      expected_cause = -1;
      desc_write = -1;
      start_cycle = -1;
      first_ar = -1;
      first_mesh_beat = -1;
      first_image_beat = -1;
      last_image_beat = -1;
      first_aw = -1;
      hist_aw = -1;
      last_b = -1;
      push_cycle = -1;
      take_cycle = -1;
      race = 1'b0;
      abort_cycle = -1;
      error_cycle = -1;
      watchdog_limit = 0;
      eight_path = 1'b0;
      scratch_base = 0;
      scratch_stride = 0;
      switch_cycle = -1;
      first_rec_ar = -1;
      rec_bursts_written = 0;
      rec_responses = 0;
      rec_beats_written = 0;
      rec_beats_read = 0;
      coarse_fine = 1'b0;
      first_guide_aw = -1;
      last_guide_aw = -1;
      first_guide_ar = -1;
      guide_bursts_written = 0;
      guide_responses = 0;
      guide_beats_written = 0;
      guide_rows_open = 0;
      for (int lane = 0; lane < GUIDE_LANES; lane++) guide_beats_read[lane] = 0;
      for (int id = 0; id < READ_IDS; id++) begin
        region_low[id] = 0;
        region_high[id] = 0;
        next_read_addr[id] = 0;
      end
      for (int id = 0; id < IMAGE_IDS; id++) begin
        reverse_row[id]  = -1;
        reverse_next[id] = 0;
      end
    endfunction
  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

  typedef struct {
    int tag;
    longint base;
    longint stride;
    int width;
    int height;
    longint offset;
    int pixel_bytes;
    bit guide;
  } map_check_t;

  typedef struct {
    int tag;
    longint base;
    longint offset;
  } hist_check_t;

  typedef struct {
    longint base;
    longint size;
    logic [1:0] resp;
    int dir;
  } error_range_t;

  // Damage to the scratch region between the passes, applied by the memory
  typedef struct {
    bit flip;
    longint first;
    longint second;
    int bytes;
    int bit_index;
    int after_bursts;
  } damage_plan_t;

  // Damage to the scratch region that reads trigger: swapped or flipped in
  // memory at the first read of lane A or B in a range, or one bit flipped
  // in the beat that lane B receives. The guide damage of 384-level jobs
  // uses it, and eight-path jobs check it on records.
  typedef enum int {
    READ_SWAP,
    READ_FLIP,
    READ_FLIP_LANE_B
  } read_damage_e;

  typedef struct {
    read_damage_e kind;
    longint first;
    longint second;
    int bytes;
    int bit_index;
    longint low;
    longint high;
  } read_damage_t;

  // One planned bit flip in a stored RAM word. The flip goes into the word
  // of a write seen at the wrapper's ports, and counts only once that word
  // is read before it is written again.
  typedef enum int {
    FLIP_ARMED,
    FLIP_PENDING,
    FLIP_SET,
    FLIP_READ,
    FLIP_DONE
  } flip_state_e;

  typedef struct {
    int tag;
    int target;
    int bits;
    int skip;
    int writes;
    flip_state_e state;
    int addr;
    int reads;
    int lost;
    bit checked;
  } flip_plan_t;

  // Clock, resets and selection
  logic selected;
  logic clk;
  logic rst_n;
  logic host_rst_n;
  logic mem_rst_n;
  longint cycle;
  longint max_cycles;

  // APB, from the host or driven here
  logic apb_direct;
  logic direct_psel;
  logic direct_penable;
  logic direct_pwrite;
  logic [APB_ADDR_W-1:0] direct_paddr;
  logic [APB_DATA_W-1:0] direct_pwdata;
  logic [2:0] direct_pprot;
  logic host_psel;
  logic host_penable;
  logic host_pwrite;
  logic [APB_ADDR_W-1:0] host_paddr;
  logic [APB_DATA_W-1:0] host_pwdata;
  logic [3:0] host_pstrb;
  logic [2:0] host_pprot;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic apb_done_q;
  logic [APB_DATA_W-1:0] apb_rdata_q;
  logic apb_slverr_q;

  // AXI
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic rvalid;
  logic rready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic awvalid;
  logic awready;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic wvalid;
  logic wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic irq;

  // Channel holds between the memory and the engine. A hold hides a valid
  // from one side and the ready from the other, so neither sees a handshake.
  logic hold_aw;
  logic hold_r;
  logic hold_b;
  logic mem_awvalid;
  logic mem_awready;
  logic mem_rvalid;
  logic mem_rready;
  logic mem_bvalid;
  logic mem_bready;

  // Test state
  string vectors;
  int error_count;
  string first_error;
  logic [7:0] expected[EXPECT_BYTES];
  job_record jobs_by_tag[int];
  job_record start_order[$];
  map_check_t map_checks[$];
  hist_check_t hist_checks[$];
  int expected_read_bursts;
  int expected_write_bursts;
  int next_start;
  job_record running;
  longint desc_writes[$];
  longint pop_cycles[$];
  bit staging_open;
  longint staging_first;
  real max_cycles_per_pixel;
  bit apb_log;
  bit err_checks;
  error_range_t error_ranges[$];
  damage_plan_t damage_plans[$];
  read_damage_t read_damages[$];
  flip_plan_t flips[$];
  logic rev_q;
  longint last_abort_cycle;
  int last_abort_tag;
  longint ar_presented;
  longint aw_presented;
  bit quiet_at_access;
  int row_end_stall;

  // Queue pops, status pushes and the last APB access, for the same-cycle sweeps
  bit meet_armed;
  longint meet_pops[$];
  longint meet_pushes[$];
  longint last_access_cycle;

  // Cycles from a job's last write response to its status push and to the
  // take behind it, learned by the first D_PUSH trial, and the trials that
  // aimed a write at one of them and met it
  int meet_lags[2];
  int meet_push_aimed;
  int meet_push_hits;

  // Aborts placed around the completion of their job: cycles from the last
  // write response to the status push of a job that completes, and trials
  // whose abort landed in the push cycle and in the cycle after it
  int race_lag;
  int race_hits[2];

  // Aborts placed around the take of their job: cycles from the previous
  // job's last write response to the take, and trials at offsets -1, 0, +1
  int take_lag;
  int take_hits[3];

  // o_irq held at a level every cycle: -1 off, 0 low, 1 high, 2 low until
  // the drain time-out status and high from IRQ_LATENCY cycles after it
  int irq_watch;
  longint irq_halt_cycle;

  // Queues and STOP as software sees them, and the event waiting for the
  // next job to be taken
  int staged_tag;
  int queued_tags[$];
  int statuses_queued;
  bit stop_set;
  bit restart_armed;
  bit restart_late;
  int restart_tag;
  int restart_cause;
  longint restart_event;
  longint restart_taken;
  int restart_next_tag;
  int restarts_measured;
  longint restart_max;
  int restarts_empty;
  int restarts_stopped;
  int restarts_full;
  int restarts_halted;

  // Port monitor counters
  int reads_open[READ_IDS];
  int read_bursts_total;
  int write_bursts_total;
  int aw_count;
  int wlast_count;
  int b_count;
  int w_beat_in_burst;
  logic rst_q;
  int reset_edges;
  int rec_reads_open;

  // Outstanding bursts per ID and their peaks over the whole test. The mix is
  // the count of each ID in the cycle the total first reached its peak. A wait
  // is a cycle with AxVALID high and AxREADY low on the engine's side.
  int writes_open[WRITE_IDS];
  int read_peak;
  int read_peak_with_records;
  int write_peak;
  longint read_peak_cycle;
  longint write_peak_cycle;
  int read_peak_by_id[READ_IDS];
  int write_peak_by_id[WRITE_IDS];
  int read_mix_at_peak[READ_IDS];
  int write_mix_at_peak[WRITE_IDS];
  longint ar_waits;
  longint aw_waits;

  assign mem_awvalid = awvalid & ~hold_aw;
  assign awready = mem_awready & ~hold_aw;
  assign rvalid = mem_rvalid & ~hold_r;
  assign mem_rready = rready & ~hold_r;
  assign bvalid = mem_bvalid & ~hold_b;
  assign mem_bready = bready & ~hold_b;

  assign apb_psel = apb_direct ? direct_psel : host_psel;
  assign apb_penable = apb_direct ? direct_penable : host_penable;
  assign apb_pwrite = apb_direct ? direct_pwrite : host_pwrite;
  assign apb_paddr = apb_direct ? direct_paddr : host_paddr;
  assign apb_pwdata = apb_direct ? direct_pwdata : host_pwdata;
  assign apb_pstrb = apb_direct ? 4'hF : host_pstrb;
  assign apb_pprot = apb_direct ? direct_pprot : host_pprot;

  cnk_top u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_apb_psel   (apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite (apb_pwrite),
      .i_apb_paddr  (apb_paddr),
      .i_apb_pwdata (apb_pwdata),
      .i_apb_pstrb  (apb_pstrb),
      .i_apb_pprot  (apb_pprot),
      .o_apb_prdata (apb_prdata),
      .o_apb_pready (apb_pready),
      .o_apb_pslverr(apb_pslverr),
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

  // The memory is reset with the engine, except in the test of an engine
  // reset while idle, so a reset in mid-frame drops its transactions too.
  cnk_axi_mem #(
      .MEM_BYTES(MEM_BYTES)
  ) u_mem (
      .i_clk    (clk),
      .i_rst_n  (mem_rst_n),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .i_arid   (arid),
      .i_araddr (araddr),
      .i_arlen  (arlen),
      .i_arsize (arsize),
      .i_arburst(arburst),
      .o_rvalid (mem_rvalid),
      .i_rready (mem_rready),
      .o_rid    (rid),
      .o_rdata  (rdata),
      .o_rresp  (rresp),
      .o_rlast  (rlast),
      .i_awvalid(mem_awvalid),
      .o_awready(mem_awready),
      .i_awid   (awid),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (awsize),
      .i_awburst(awburst),
      .i_wvalid (wvalid),
      .o_wready (wready),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (wlast),
      .o_bvalid (mem_bvalid),
      .i_bready (mem_bready),
      .o_bid    (bid),
      .o_bresp  (bresp)
  );

  // Burst rules and outstanding peaks, seen from the engine's side of the holds
  cnk_axi_burst_monitor u_burst_monitor (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_cycle  (cycle),
      .i_arvalid(arvalid),
      .i_arready(arready),
      .i_rvalid (rvalid),
      .i_rready (rready),
      .i_rlast  (rlast),
      .i_awvalid(awvalid),
      .i_awready(awready),
      .i_wvalid (wvalid),
      .i_wready (wready),
      .i_wlast  (wlast),
      .i_bvalid (bvalid),
      .i_bready (bready)
  );

  cnk_apb_host u_apb (
      .i_clk    (clk),
      .i_rst_n  (host_rst_n),
      .o_psel   (host_psel),
      .o_penable(host_penable),
      .o_pwrite (host_pwrite),
      .o_paddr  (host_paddr),
      .o_pwdata (host_pwdata),
      .o_pstrb  (host_pstrb),
      .o_pprot  (host_pprot),
      .i_prdata (apb_prdata),
      .i_pready (apb_pready),
      .i_pslverr(apb_pslverr)
  );

  // Error collection
  function automatic void fail(string message);
    if (error_count == 0) first_error = message;
    if (error_count < MAX_ERRORS_SHOWN) $display("[%0d] ERROR %s", cycle, message);
    error_count++;
  endfunction

  function automatic job_record job_for_tag(int tag);
    if (!jobs_by_tag.exists(tag)) jobs_by_tag[tag] = new(tag);
    return jobs_by_tag[tag];
  endfunction

  // APB capture, so a task reads what the engine presented before the edge
  always @(posedge clk) begin
    apb_done_q   <= apb_psel & apb_penable & apb_pready;
    apb_rdata_q  <= apb_prdata;
    apb_slverr_q <= apb_pslverr;
  end

  // APB trace with +apb_log
  always @(posedge clk) begin
    if (apb_log && apb_psel) begin
      $display("[%0d] APB %s %s %h %h ready %b slverr %b rdata %h", cycle,
               apb_direct ? "tb" : "host", apb_penable ? (apb_pwrite ? "write" : "read") : "setup",
               apb_paddr, apb_pwdata, apb_pready, apb_pslverr, apb_prdata);
    end
  end

  // Cycle count and watchdog
  always @(posedge clk) begin
    cycle <= host_rst_n ? cycle + 1 : 0;
    if (max_cycles > 0 && cycle >= max_cycles) begin
      $display("TEST FAILED cycle watchdog: no end after %0d cycles (vectors %s)", cycle, vectors);
      $finish;
    end
  end

  // Reset behaviour at the ports
  always @(posedge clk) begin
    rst_q <= rst_n;
    reset_edges <= rst_n ? 0 : reset_edges + 1;
    if (!rst_n && !rst_q) begin
      if (apb_pready !== 1'b0) fail("o_apb_pready not low in reset");
      if (arvalid !== 1'b0 || awvalid !== 1'b0 || wvalid !== 1'b0)
        fail("an AXI valid output is not low in reset");
      if (rready !== 1'b0 || bready !== 1'b0) fail("o_axi_rready or o_axi_bready not low in reset");
      if (irq !== 1'b0) fail("o_irq not low in reset");
    end
    if (rst_n && rst_q) begin
      if (rready !== 1'b1 || bready !== 1'b1)
        fail($sformatf("rready %b bready %b, both must be high out of reset", rready, bready));
      if (apb_psel && apb_penable && apb_pready !== 1'b1)
        fail("APB access phase without pready, the spec allows no wait state");
    end
  end

  // Port monitor. Records and counters are updated with blocking assignments
  // because the checks of one edge read what the earlier checks of the same
  // edge recorded.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    monitor_descriptor_writes();
    monitor_axi();
    monitor_ecc();
    monitor_jobs();
    monitor_irq();
    if (apb_psel && apb_penable && apb_pready) begin
      quiet_at_access   = bus_quiet();
      last_access_cycle = cycle;
    end
    if (meet_armed && rst_n && u_dut.head_pop) meet_pops.push_back(cycle);
    if (meet_armed && rst_n && u_dut.stat_push) meet_pushes.push_back(cycle);
  end
  /* verilator lint_on BLKSEQ */

  // Descriptor writes, for the cycle count from the first one
  function automatic void monitor_descriptor_writes();
    if (!rst_n) begin
      staging_open = 1'b0;
      staged_tag   = 0;
      queued_tags.delete();
      statuses_queued = 0;
      stop_set = 1'b0;
      restart_armed = 1'b0;
    end else if (apb_psel && apb_penable && apb_pready && apb_pwrite) begin
      // Byte 0 holds both STOP and the tag, and address bits 1:0 are ignored
      if (apb_paddr[APB_ADDR_W-1:2] == REG_CTRL[APB_ADDR_W-1:2] && apb_pstrb[0])
        stop_set = apb_pwdata[0];
      if (apb_paddr[APB_ADDR_W-1:2] == REG_D_TAG[APB_ADDR_W-1:2] && apb_pstrb[0])
        staged_tag = int'(apb_pwdata[7:0]);
      if (apb_paddr == REG_S_POP && !apb_pslverr) statuses_queued--;
      if (apb_paddr == REG_ABORT) begin
        last_abort_cycle = cycle;
        last_abort_tag   = int'(apb_pwdata[7:0]);
        if (running != null && running.tag == last_abort_tag && running.abort_cycle < 0) begin
          running.abort_cycle = cycle;
          $display(
              "[%0d] abort of job %0d: %0d write beats so far, reads %s, AW %0d, B %0d, %s pass",
              cycle, running.tag, running.write_beats, reads_text(), aw_count, b_count,
              u_dut.rev ? "reverse" : "forward");
        end else if (running == null && u_dut.start && int'(u_dut.desc.tag) == last_abort_tag) begin
          // A job runs from the cycle its descriptor is taken, and the start
          // net follows that cycle, so an abort seen with the start net
          // applies to the job that starts
          job_record taken;
          taken = job_for_tag(last_abort_tag);
          if (taken.abort_cycle < 0) begin
            taken.abort_cycle = cycle;
            $display("[%0d] abort of job %0d in the cycle after its take", cycle, taken.tag);
          end
        end
      end
      if (apb_paddr == REG_D_PUSH) begin
        if (!apb_pslverr) begin
          queued_tags.push_back(staged_tag);
          desc_writes.push_back(staging_open ? staging_first : cycle);
          staging_open = 1'b0;
        end
      end else if (apb_paddr >= REG_STAGE_FIRST && apb_paddr <= REG_STAGE_LAST && !staging_open) begin
        staging_open  = 1'b1;
        staging_first = cycle;
      end
    end
  endfunction

  // Job start and status push, seen on the top-level nets
  function automatic void monitor_jobs();
    longint taken_cycle;
    if (rst_n && u_dut.head_pop) begin
      int taken_tag;
      pop_cycles.push_back(cycle);
      taken_tag = (queued_tags.size() > 0) ? queued_tags.pop_front() : -1;
      if (taken_tag >= 0) begin
        job_record taken_job;
        taken_job = job_for_tag(taken_tag);
        taken_job.take_cycle = cycle;
      end
      if (restart_armed && restart_taken < 0) begin
        restart_taken = cycle;
        restart_next_tag = taken_tag;
      end
    end

    // The forward pass of the running eight-path job starts again, with rev
    // low, and so does the fine pass of a 384-level job
    if (rst_n && u_dut.start && running != null && running.eight_path && !u_dut.rev &&
        int'(u_dut.desc.tag) == running.tag) begin
      $display("[%0d] job %0d: forward pass starts", cycle, running.tag);
    end else if (rst_n && u_dut.start && running != null && running.coarse_fine &&
                 running.switch_cycle < 0 && int'(u_dut.desc.tag) == running.tag) begin
      start_fine_pass();
    end else if (rst_n && u_dut.start) begin
      job_record job;
      int tag;
      if (restart_armed) measure_restart(cycle, "started");
      tag = int'(u_dut.desc.tag);
      job = job_for_tag(tag);
      job.starts++;
      job.start_cycle = cycle;
      job.watchdog_limit = longint'(u_dut.desc.watchdog);
      if (running != null) fail($sformatf("job %0d starts while job %0d runs", tag, running.tag));
      if (!job.expect_start) fail($sformatf("job %0d starts but must not", tag));
      else if (job.starts > 1) fail($sformatf("job %0d starts %0d times", tag, job.starts));
      arm_record_flips(job);
      if (next_start < start_order.size() && start_order[next_start] != job)
        fail($sformatf("job %0d starts, expected job %0d first", tag, start_order[next_start].tag));
      next_start++;
      for (int id = 0; id < READ_IDS; id++) begin
        if (reads_open[id] != 0)
          fail($sformatf(
               "job %0d starts with %0d reads of ID %0d outstanding", tag, reads_open[id], id));
      end
      if (aw_count != b_count || wlast_count != b_count || w_beat_in_burst != 0)
        fail($sformatf(
             "job %0d starts with writes outstanding (AW %0d, W bursts %0d, B %0d, beats %0d)",
             tag,
             aw_count,
             wlast_count,
             b_count,
             w_beat_in_burst
             ));
      running = job;
    end

    if (rst_n) monitor_passes();

    if (rst_n && u_dut.stat_push) begin
      job_record job;
      int tag;
      tag = int'(u_dut.stat_entry.tag);
      job = job_for_tag(tag);
      job.pushes++;
      job.cause = int'(u_dut.stat_entry.cause);
      job.push_cycle = cycle;
      if (job.race)
        job.expected_cause = (job.abort_cycle >= 0) ? int'(CAUSE_ABORT) : int'(CAUSE_OK);
      statuses_queued++;
      taken_cycle = -1;
      if (restart_armed && restart_taken >= 0 && job.starts == 0)
        measure_restart(restart_taken, "refused");
      if (err_checks) check_event_status(job);
      finish_flips(job);
      // S_CYCLES may count the pop cycle or not, so one cycle either way is accepted
      if (pop_cycles.size() > 0) begin
        longint pop_cycle;
        longint counted;
        pop_cycle = pop_cycles.pop_front();
        taken_cycle = pop_cycle;
        counted = longint'(u_dut.stat_entry.cycles);
        if (counted < cycle - pop_cycle - 1 || counted > cycle - pop_cycle + 1)
          fail($sformatf(
               "job %0d: S_CYCLES %0d, but %0d cycles passed from the pop to the push",
               tag,
               counted,
               cycle - pop_cycle
               ));
      end else begin
        fail($sformatf("status of job %0d pushed with no descriptor taken", tag));
      end
      if (desc_writes.size() > 0) job.desc_write = desc_writes.pop_front();
      else fail($sformatf("status of job %0d pushed with no descriptor pushed", tag));
      if (!job.expect_status) fail($sformatf("unexpected status for job %0d", tag));
      else if (job.pushes > 1) fail($sformatf("job %0d gets %0d statuses", tag, job.pushes));
      if (job.expected_cause >= 0 && job.cause != job.expected_cause)
        fail($sformatf(
             "job %0d ends with cause %0d, expected %0d", tag, job.cause, job.expected_cause));
      if (running != null && running != job)
        fail($sformatf("status of job %0d pushed while job %0d runs", tag, running.tag));
      if (job.starts > 0 && job.cause == int'(CAUSE_OK)) begin
        if (job.write_beats != job.expected_write_beats)
          fail($sformatf(
               "job %0d wrote %0d beats, expected %0d",
               tag,
               job.write_beats,
               job.expected_write_beats
               ));
        for (int id = 0; id < READ_IDS; id++) begin
          if (reads_open[id] != 0)
            fail($sformatf(
                 "job %0d done with %0d reads of ID %0d outstanding", tag, reads_open[id], id));
        end
        if (aw_count != b_count || wlast_count != b_count)
          fail($sformatf("job %0d done with writes outstanding", tag));
        if (job.eight_path) check_record_traffic(job);
        if (job.coarse_fine) check_guide_traffic(job);
      end
      if (job.starts > 0) report_job(job);
      // A refused descriptor is its own event, taken in the cycle of its pop
      if (err_checks && job.starts == 0 && job.cause == int'(CAUSE_BAD_DESC) && taken_cycle >= 0)
        arm_restart(job, taken_cycle);
      running = null;
    end
    if (rst_n) check_restart_pending();
  endfunction

  // Reverse pass of an eight-path job, seen on the top-level rev net. At its
  // end every record burst must have its response, and the image and mesh
  // streams start again from their first row.
  function automatic void monitor_passes();
    if (running != null && u_dut.rev && !running.eight_path)
      fail($sformatf("job %0d: reverse pass in a four-path job", running.tag));
    if (running != null && rev_q && !u_dut.rev && running.eight_path) begin
      running.switch_cycle = cycle;
      $display("[%0d] job %0d: reverse pass ends, %0d record bursts written, %0d answered", cycle,
               running.tag, running.rec_bursts_written, running.rec_responses);
      if (job_event_cycle(running) < 0 && running.rec_responses != record_bursts(running))
        fail($sformatf(
             "job %0d: reverse pass ends with %0d of %0d record bursts answered",
             running.tag,
             running.rec_responses,
             record_bursts(
                 running
             )
             ));
      if (aw_count != b_count || wlast_count != b_count)
        fail($sformatf("job %0d: reverse pass ends with writes outstanding", running.tag));
      for (int id = 0; id < READ_IDS; id++) begin
        if (reads_open[id] != 0)
          fail($sformatf(
               "job %0d: reverse pass ends with %0d reads of ID %0d outstanding",
               running.tag,
               reads_open[id],
               id
               ));
      end
      for (int id = 0; id < IMAGE_IDS; id++) running.next_read_addr[id] = 0;
    end
    rev_q = u_dut.rev;
  endfunction

  function automatic int record_bursts(job_record job);
    return job.width / int'(MAX_BURST_BEATS) * job.height;
  endfunction

  // Guide beats of a 384-level job: H / 2 rows of W bytes
  function automatic int guide_beats(job_record job);
    return job.width / int'(BEAT_BYTES) * (job.height / 2);
  endfunction

  // The coarse pass ends with every guide burst answered and nothing
  // outstanding, and the image and mesh streams start again from row 0
  function automatic void start_fine_pass();
    running.switch_cycle = cycle;
    $display("[%0d] job %0d: fine pass starts, %0d guide bursts written, %0d answered", cycle,
             running.tag, running.guide_bursts_written, running.guide_responses);
    // An event in the cycle of the switch meets it, and the order is free
    if (job_event_cycle(running) >= 0 && job_event_cycle(running) < cycle)
      fail($sformatf("job %0d: fine pass starts after an event", running.tag));
    if (running.guide_beats_written != guide_beats(running) ||
        running.guide_responses != running.guide_bursts_written)
      fail($sformatf(
           "job %0d: fine pass starts with %0d of %0d guide beats written, %0d of %0d bursts answered",
           running.tag,
           running.guide_beats_written,
           guide_beats(running),
           running.guide_responses,
           running.guide_bursts_written
           ));
    if (aw_count != b_count || wlast_count != b_count)
      fail($sformatf("job %0d: fine pass starts with writes outstanding", running.tag));
    for (int id = 0; id < READ_IDS; id++) begin
      if (reads_open[id] != 0)
        fail($sformatf(
             "job %0d: fine pass starts with %0d reads of ID %0d outstanding",
             running.tag,
             reads_open[id],
             id
             ));
    end
    for (int id = 0; id < IMAGE_IDS; id++) running.next_read_addr[id] = 0;
  endfunction

  // Every guide beat written once and read once by each lane
  function automatic void check_guide_traffic(job_record job);
    if (job.switch_cycle < 0) fail($sformatf("job %0d: 384-level job without a fine pass", job.tag));
    if (job.guide_beats_written != guide_beats(job) ||
        job.guide_responses != job.guide_bursts_written || job.guide_rows_open != 0)
      fail($sformatf(
           "job %0d: %0d guide beats written in %0d bursts, %0d answered, %0d rows open, expected %0d beats",
           job.tag,
           job.guide_beats_written,
           job.guide_bursts_written,
           job.guide_responses,
           job.guide_rows_open,
           guide_beats(job)
           ));
    for (int lane = 0; lane < GUIDE_LANES; lane++) begin
      if (job.guide_beats_read[lane] != guide_beats(job))
        fail($sformatf(
             "job %0d: lane %0d read %0d guide beats, expected %0d",
             job.tag,
             lane,
             job.guide_beats_read[lane],
             guide_beats(job)
             ));
    end
  endfunction

  // Every record written once and read once in a job that completed
  function automatic void check_record_traffic(job_record job);
    if (job.switch_cycle < 0)
      fail($sformatf("job %0d: eight-path job without a reverse pass", job.tag));
    if (job.rec_bursts_written != record_bursts(job) || job.rec_responses != record_bursts(job))
      fail($sformatf(
           "job %0d: %0d record bursts written and %0d answered, expected %0d",
           job.tag,
           job.rec_bursts_written,
           job.rec_responses,
           record_bursts(
               job
           )
           ));
    if (job.rec_beats_read != job.width * job.height)
      fail($sformatf(
           "job %0d: %0d record beats read, expected %0d",
           job.tag,
           job.rec_beats_read,
           job.width * job.height
           ));
  endfunction

  function automatic string reads_text();
    string text;
    text = "";
    for (int id = 0; id < READ_IDS; id++)
    text = {text, (id == 0) ? "" : "/", $sformatf("%0d", reads_open[id])};
    return text;
  endfunction

  function automatic int reads_total();
    int total;
    total = 0;
    for (int id = 0; id < READ_IDS; id++) total += reads_open[id];
    return total;
  endfunction

  // o_irq against the level the script holds it at
  function automatic void monitor_irq();
    logic expected;
    if (!rst_n || irq_watch < 0) return;
    if (irq_watch == 2 && irq_halt_cycle < 0 && u_dut.stat_push &&
        int'(u_dut.stat_entry.cause) == int'(CAUSE_DRAIN_TIMEOUT))
      irq_halt_cycle = cycle;
    if (irq_watch == 2 && irq_halt_cycle >= 0 && cycle <= irq_halt_cycle + IRQ_LATENCY) return;
    expected = (irq_watch == 1 || (irq_watch == 2 && irq_halt_cycle >= 0)) ? 1'b1 : 1'b0;
    if (irq !== expected) begin
      fail($sformatf("o_irq %b, held at %b since the last irq_watch", irq, expected));
      irq_watch = -1;
    end
  endfunction

  // Event to next start. After an event's status push the next queued
  // descriptor must be taken within the requirements' bound, counted from
  // the event. It is measured only when the spec lets the engine take one
  // at once: a descriptor is queued, STOP is clear, the status queue has
  // room and the engine is not halted.
  function automatic void arm_restart(job_record job, longint event_cycle);
    string reason;
    reason = "";
    if (restart_armed)
      fail($sformatf(
           "job %0d: status pushed while job %0d still waits for the next start",
           job.tag,
           restart_tag
           ));
    if (job.cause == int'(CAUSE_DRAIN_TIMEOUT)) begin
      reason = "the engine is halted";
      restarts_halted++;
    end else if (queued_tags.size() == 0) begin
      reason = "no descriptor queued";
      restarts_empty++;
    end else if (stop_set) begin
      reason = "CTRL.STOP set";
      restarts_stopped++;
    end else if (statuses_queued >= int'(STAT_QUEUE_DEPTH)) begin
      reason = "status queue full";
      restarts_full++;
    end
    if (reason != "") begin
      $display("[%0d] NEXT_START tag=%0d cause=%0d not measured: %s", cycle, job.tag, job.cause,
               reason);
      return;
    end
    restart_armed = 1'b1;
    restart_late = 1'b0;
    restart_tag = job.tag;
    restart_cause = job.cause;
    restart_event = event_cycle;
    restart_taken = -1;
    restart_next_tag = -1;
  endfunction

  // The start net follows the queue pop by a cycle. A descriptor that fails
  // the check never starts, so it is measured to its pop instead.
  function automatic void measure_restart(longint at, string how);
    longint delay;
    longint taken;
    delay = at - restart_event;
    taken = relative(restart_taken, restart_event);
    restart_armed = 1'b0;
    restarts_measured++;
    if (delay > restart_max) restart_max = delay;
    $display("[%0d] NEXT_START tag=%0d cause=%0d next=%0d %s event_to_take=%0d event_to_start=%0d",
             cycle, restart_tag, restart_cause, restart_next_tag, how, taken, delay);
    if (delay > EVENT_TO_NEXT_START_LIMIT)
      fail($sformatf(
           "job %0d: next queued job %s %0d cycles after the event, the limit is %0d",
           restart_tag,
           how,
           delay,
           EVENT_TO_NEXT_START_LIMIT
           ));
  endfunction

  // Fails as soon as the bound passes, so a hang is not left to the watchdog.
  // Software may set STOP while it waits, which the spec lets hold the queue.
  function automatic void check_restart_pending();
    if (!restart_armed) return;
    if (stop_set && restart_taken < 0) begin
      $display("[%0d] NEXT_START tag=%0d cause=%0d not measured: CTRL.STOP set before the start",
               cycle, restart_tag, restart_cause);
      restart_armed = 1'b0;
      restarts_stopped++;
      return;
    end
    if (!restart_late && cycle - restart_event > EVENT_TO_NEXT_START_LIMIT) begin
      restart_late = 1'b1;
      fail($sformatf(
           "job %0d: no queued job started within %0d cycles of the event",
           restart_tag,
           EVENT_TO_NEXT_START_LIMIT
           ));
    end
  endfunction

  // AXI transfers against the running job
  function automatic void monitor_axi();
    if (!host_rst_n) begin
      read_bursts_total  = 0;
      write_bursts_total = 0;
    end
    if (!rst_n) begin
      for (int id = 0; id < READ_IDS; id++) reads_open[id] = 0;
      for (int id = 0; id < WRITE_IDS; id++) writes_open[id] = 0;
      rev_q           = 1'b0;
      aw_count        = 0;
      wlast_count     = 0;
      b_count         = 0;
      w_beat_in_burst = 0;
      ar_presented    = -1;
      aw_presented    = -1;
    end else begin
      check_issue_after_event();
      if (arvalid && arready) begin
        read_bursts_total++;
        check_read_address();
        if (int'(arid) < READ_IDS) reads_open[arid]++;
      end
      if (rvalid && rready) begin
        if (int'(rid) >= READ_IDS || reads_open[rid] == 0)
          fail($sformatf("read beat with ID %0d, which has no burst outstanding", rid));
        else if (rlast) reads_open[rid]--;
        if (running != null && (rid == RID_REC_A || rid == RID_REC_B)) running.rec_beats_read++;
        if (running != null && running.coarse_fine && (rid == RID_REC_A || rid == RID_REC_B))
          running.guide_beats_read[int'(rid)-int'(RID_REC_A)]++;
        if (running != null && rresp != AXI_RESP_OKAY && running.error_cycle < 0)
          running.error_cycle = cycle;
        if (running != null) begin
          if ((rid == RID_LMESH || rid == RID_RMESH) && running.first_mesh_beat < 0)
            running.first_mesh_beat = cycle;
          if ((rid == RID_LEFT || rid == RID_RIGHT) && running.first_image_beat < 0)
            running.first_image_beat = cycle;
          if (rid == RID_LEFT || rid == RID_RIGHT) running.last_image_beat = cycle;
        end
      end
      if (awvalid && awready) begin
        write_bursts_total++;
        check_write_address();
        aw_count++;
        if (int'(awid) < WRITE_IDS) writes_open[awid]++;
      end
      if (wvalid && wready) begin
        if (wstrb !== '1) fail($sformatf("W beat with strobe %h", wstrb));
        if (running != null) running.write_beats++;
        else fail("W beat while no job runs");
        if (running != null && u_dut.rev) running.rec_beats_written++;
        if (running != null && running.coarse_fine && running.switch_cycle < 0)
          running.guide_beats_written++;
        if (wlast) begin
          wlast_count++;
          w_beat_in_burst = 0;
        end else begin
          w_beat_in_burst++;
        end
      end
      if (bvalid && bready) begin
        if (bid != WID_MAP && bid != WID_REC) fail($sformatf("write response with ID %0d", bid));
        if (running != null && bid == WID_REC) running.rec_responses++;
        if (running != null && running.coarse_fine && running.switch_cycle < 0 && bid == WID_MAP)
          running.guide_responses++;
        if (b_count >= aw_count || b_count >= wlast_count)
          fail("write response with no write burst outstanding");
        b_count++;
        if (int'(bid) < WRITE_IDS && writes_open[bid] > 0) writes_open[bid]--;
        if (running != null) running.last_b = cycle;
        if (running != null && bresp != AXI_RESP_OKAY && running.error_cycle < 0)
          running.error_cycle = cycle;
      end
      track_outstanding();
    end
  endfunction

  // Peaks of outstanding bursts, after this cycle's handshakes
  function automatic void track_outstanding();
    int reads;
    int writes;
    reads  = 0;
    writes = 0;
    if (arvalid && !arready) ar_waits++;
    if (awvalid && !awready) aw_waits++;
    for (int id = 0; id < READ_IDS; id++) begin
      reads += reads_open[id];
      if (reads_open[id] > read_peak_by_id[id]) read_peak_by_id[id] = reads_open[id];
    end
    for (int id = 0; id < WRITE_IDS; id++) begin
      writes += writes_open[id];
      if (writes_open[id] > write_peak_by_id[id]) write_peak_by_id[id] = writes_open[id];
    end
    if (reads_open[RID_REC_A] + reads_open[RID_REC_B] > 0 && reads > read_peak_with_records)
      read_peak_with_records = reads;
    if (reads > read_peak) begin
      read_peak = reads;
      read_peak_cycle = cycle;
      read_mix_at_peak = reads_open;
    end
    if (writes > write_peak) begin
      write_peak = writes;
      write_peak_cycle = cycle;
      write_mix_at_peak = writes_open;
    end
  endfunction

  function automatic string id_counts(input int counts[]);
    string text;
    text = $sformatf("0:%0d", counts[0]);
    for (int id = 1; id < counts.size(); id++) text = {text, $sformatf(",%0d:%0d", id, counts[id])};
    return text;
  endfunction

  // One line per side, with the per-ID peaks that show which stream sets the
  // total. The read line adds the peak over the cycles with a record read
  // outstanding, which is the forward pass of an eight-path job.
  function automatic void report_outstanding();
    $write("OUTSTANDING reads peak=%0d at_cycle=%0d mix_at_peak=%s", read_peak, read_peak_cycle,
           id_counts(read_mix_at_peak));
    $display(" peak_by_id=%s with_record_reads=%0d ar_waits=%0d", id_counts(read_peak_by_id),
             read_peak_with_records, ar_waits);
    $display("OUTSTANDING writes peak=%0d at_cycle=%0d mix_at_peak=%s peak_by_id=%s aw_waits=%0d",
             write_peak, write_peak_cycle, id_counts(write_mix_at_peak), id_counts(write_peak_by_id
             ), aw_waits);
  endfunction

  // Held VALID keeps its payload
  logic [AXI_ID_W+AXI_ADDR_W+AXI_LEN_W-1:0] read_address_payload;
  logic [AXI_ADDR_W+AXI_LEN_W-1:0] write_address_payload;
  logic [AXI_DATA_W:0] write_data_payload;

  assign read_address_payload  = {arid, araddr, arlen};
  assign write_address_payload = {awaddr, awlen};
  assign write_data_payload    = {wdata, wlast};

  property stable_read_address;
    @(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
        read_address_payload
    );
  endproperty

  property stable_write_address;
    @(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
        write_address_payload
    );
  endproperty

  property stable_write_data;
    @(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
        write_data_payload
    );
  endproperty

  assert property (stable_read_address)
  else fail("AR valid or payload changed before its handshake");
  assert property (stable_write_address)
  else fail("AW valid or payload changed before its handshake");
  assert property (stable_write_data)
  else fail("W valid or payload changed before its handshake");

  function automatic string burst_shape_error(logic [7:0] offset, logic [AXI_LEN_W-1:0] len,
                                              logic [2:0] size, logic [1:0] burst);
    int beats;
    beats = int'(len) + 1;
    if (size != AXI_SIZE_16) return $sformatf("size %0d", size);
    if (burst != AXI_BURST_INCR) return $sformatf("burst type %0d", burst);
    if (beats > int'(MAX_BURST_BEATS)) return $sformatf("%0d beats", beats);
    if (offset[3:0] != 4'd0) return "unaligned address";
    if (int'(offset) + beats * int'(BEAT_BYTES) > int'(BURST_BOUNDARY))
      return "a 256-byte boundary is crossed";
    return "";
  endfunction

  function automatic void check_read_address();
    string problem;
    longint low;
    longint high;
    int id;
    id = int'(arid);
    problem = burst_shape_error(araddr[7:0], arlen, arsize, arburst);
    if (problem != "") fail($sformatf("AR at %h: %s", araddr, problem));
    if (arlock != 1'b0 || arcache != AXI_CACHE_MODIFIABLE || arprot != 3'b000 || arqos != 4'b0000)
      fail($sformatf(
           "AR at %h with lock/cache/prot/qos %b/%b/%b/%b", araddr, arlock, arcache, arprot, arqos
           ));
    if (running == null) begin
      fail($sformatf("AR at %h while no job runs", araddr));
      return;
    end
    running.read_bursts++;
    if (running.first_ar < 0) running.first_ar = cycle;
    if (id >= READ_IDS) begin
      fail($sformatf("AR with ID %0d", id));
      return;
    end
    low  = longint'(araddr);
    high = low + (longint'(arlen) + 1) * BEAT_BYTES;
    if (id >= int'(IMAGE_IDS) && running.coarse_fine) check_guide_read(low, high);
    else if (id >= int'(IMAGE_IDS)) check_record_read(low, high);
    if (u_dut.rev && id < int'(IMAGE_IDS)) begin
      check_reverse_read(id, low, high);
      return;
    end
    if (low < running.region_low[id] || high > running.region_high[id])
      fail($sformatf(
           "job %0d: AR ID %0d at %h..%h outside its region %h..%h",
           running.tag,
           id,
           low,
           high,
           running.region_low[id],
           running.region_high[id]
           ));
    if (low < running.next_read_addr[id])
      fail($sformatf("job %0d: AR ID %0d at %h goes backwards or repeats", running.tag, id, low));
    running.next_read_addr[id] = high;
  endfunction

  // Image and mesh rows of the reverse pass come in decreasing row order,
  // each row in increasing address order
  function automatic void check_reverse_read(int id, longint low, longint high);
    longint row;
    longint stride;
    if (low < running.region_low[id] || high > running.region_high[id])
      fail($sformatf(
           "job %0d: reverse pass AR ID %0d at %h..%h outside its region %h..%h",
           running.tag,
           id,
           low,
           high,
           running.region_low[id],
           running.region_high[id]
           ));
    stride = image_stride(id);
    if (stride <= 0) return;
    row = (low - running.region_low[id]) / stride;
    if (running.reverse_row[id] >= 0 && (row > running.reverse_row[id] ||
        row == running.reverse_row[id] && low < running.reverse_next[id]))
      fail($sformatf(
           "job %0d: reverse pass AR ID %0d at %h (row %0d) after row %0d up to %h",
           running.tag,
           id,
           low,
           row,
           running.reverse_row[id],
           running.reverse_next[id]
           ));
    running.reverse_row[id]  = row;
    running.reverse_next[id] = high;
  endfunction

  // Row distance of a read stream, from the span of its region
  function automatic longint image_stride(int id);
    longint rows;
    longint row_bytes;
    rows = (id < 2) ? longint'(running.height) : longint'((running.height + 31) / 32 + 1);
    row_bytes = (id < 2) ? longint'(running.width) :
        16 * longint'(((running.width + 31) / 32 + 1 + 3) / 4);
    if (rows <= 1) return 0;
    return (running.region_high[id] - running.region_low[id] - row_bytes) / (rows - 1);
  endfunction

  // Record reads: forward pass only, after every record write response, even
  // rows on ID 4 and odd rows on ID 5, inside the records of a row
  function automatic void check_record_read(longint low, longint high);
    longint row;
    longint column_byte;
    if (!running.eight_path) begin
      fail($sformatf("job %0d: record read at %h in a four-path job", running.tag, low));
      return;
    end
    if (running.first_rec_ar < 0) running.first_rec_ar = cycle;
    if (u_dut.rev)
      fail($sformatf("job %0d: record read at %h in the reverse pass", running.tag, low));
    if (running.rec_responses != record_bursts(running))
      fail($sformatf(
           "job %0d: record read at %h with %0d of %0d record write responses in",
           running.tag,
           low,
           running.rec_responses,
           record_bursts(
               running
           )
           ));
    if (low < running.scratch_base || running.scratch_stride <= 0) return;
    row = (low - running.scratch_base) / running.scratch_stride;
    column_byte = (low - running.scratch_base) % running.scratch_stride;
    if (row >= longint'(running.height) ||
        column_byte + high - low > longint'(REC_BEAT_BYTES) * longint'(running.width))
      fail($sformatf("job %0d: record read at %h outside the records", running.tag, low));
    if (int'(row % 2) != int'(arid) - int'(RID_REC_A))
      fail($sformatf("job %0d: record row %0d read on ID %0d", running.tag, row, arid));
  endfunction

  // Guide reads: fine pass only, after every guide write response, lane A
  // on ID 4 and lane B on ID 5, each inside the guide rows. The region and
  // order checks of the caller cover the rest.
  function automatic void check_guide_read(longint low, longint high);
    longint row;
    longint column_byte;
    if (running.first_guide_ar < 0) running.first_guide_ar = cycle;
    if (running.switch_cycle < 0)
      fail($sformatf("job %0d: guide read at %h in the coarse pass", running.tag, low));
    if (running.guide_responses != running.guide_bursts_written ||
        running.guide_beats_written != guide_beats(running))
      fail($sformatf(
           "job %0d: guide read at %h with %0d of %0d guide beats written and %0d of %0d bursts answered",
           running.tag,
           low,
           running.guide_beats_written,
           guide_beats(running),
           running.guide_responses,
           running.guide_bursts_written
           ));
    if (low < running.scratch_base || running.scratch_stride <= 0) return;
    row = (low - running.scratch_base) / running.scratch_stride;
    column_byte = (low - running.scratch_base) % running.scratch_stride;
    if (row >= longint'(running.height / 2) || column_byte + high - low > longint'(running.width))
      fail($sformatf("job %0d: guide read at %h outside the guide rows", running.tag, low));
  endfunction

  // Guide bursts: coarse pass only, ID 0, each guide row once in increasing
  // address order, with at most two rows in progress
  function automatic void check_guide_write(longint low, longint high);
    longint row;
    longint column_byte;
    if (running.first_guide_aw < 0) running.first_guide_aw = cycle;
    running.last_guide_aw = cycle;
    running.guide_bursts_written++;
    if (low < running.scratch_base || running.scratch_stride <= 0) begin
      fail($sformatf("job %0d: coarse pass write at %h below the guide rows", running.tag, low));
      return;
    end
    row = (low - running.scratch_base) / running.scratch_stride;
    column_byte = (low - running.scratch_base) % running.scratch_stride;
    if (row >= longint'(running.height / 2) || column_byte + high - low > longint'(running.width))
    begin
      fail($sformatf("job %0d: coarse pass write at %h outside the guide rows", running.tag, low));
      return;
    end
    if (!running.guide_row_next.exists(int'(row))) begin
      running.guide_row_next[int'(row)] = running.scratch_base + row * running.scratch_stride;
      running.guide_rows_open++;
      if (running.guide_rows_open > 2)
        fail($sformatf(
             "job %0d: %0d guide rows in progress at once", running.tag, running.guide_rows_open));
    end
    if (low != running.guide_row_next[int'(row)])
      fail($sformatf(
           "job %0d: guide row %0d written at %h, expected the next column at %h",
           running.tag,
           row,
           low,
           running.guide_row_next[int'(row)]
           ));
    running.guide_row_next[int'(row)] = high;
    if (high - running.scratch_base - row * running.scratch_stride == longint'(running.width))
      running.guide_rows_open--;
  endfunction

  // Record bursts: reverse pass only, ID 1, 16 beats at a burst of the
  // records, each written once
  function automatic void check_record_write(longint low, longint high);
    longint row;
    longint column_byte;
    if (!running.eight_path) begin
      fail($sformatf("job %0d: record write at %h in a four-path job", running.tag, low));
      return;
    end
    // The pass may end during the drain of an event, with a record AW still waiting
    if (!u_dut.rev && job_event_cycle(running) < 0)
      fail($sformatf("job %0d: record write at %h in the forward pass", running.tag, low));
    running.rec_bursts_written++;
    if (high - low != longint'(REC_BURST_BYTES))
      fail($sformatf("job %0d: record burst at %h of %0d bytes", running.tag, low, high - low));
    if (low < running.scratch_base || running.scratch_stride <= 0) begin
      fail($sformatf("job %0d: record write at %h below the scratch region", running.tag, low));
      return;
    end
    row = (low - running.scratch_base) / running.scratch_stride;
    column_byte = (low - running.scratch_base) % running.scratch_stride;
    if (row >= longint'(running.height) || column_byte % longint'(REC_BURST_BYTES) != 0 ||
        column_byte + longint'(REC_BURST_BYTES) > longint'(REC_BEAT_BYTES) * longint'(running.width))
      fail($sformatf("job %0d: record write at %h outside the records", running.tag, low));
    if (running.rec_burst_seen.exists(low))
      fail($sformatf("job %0d: record burst at %h written twice", running.tag, low));
    running.rec_burst_seen[low] = 1'b1;
  endfunction

  function automatic void check_write_address();
    string  problem;
    longint low;
    longint high;
    longint row;
    longint column_byte;
    problem = burst_shape_error(awaddr[7:0], awlen, awsize, awburst);
    if (problem != "") fail($sformatf("AW at %h: %s", awaddr, problem));
    if (awid != WID_MAP && awid != WID_REC) fail($sformatf("AW with ID %0d", awid));
    if (awlock != 1'b0 || awcache != AXI_CACHE_MODIFIABLE || awprot != 3'b000 || awqos != 4'b0000)
      fail($sformatf(
           "AW at %h with lock/cache/prot/qos %b/%b/%b/%b", awaddr, awlock, awcache, awprot, awqos
           ));
    if (running == null) begin
      fail($sformatf("AW at %h while no job runs", awaddr));
      return;
    end
    running.write_bursts++;
    low  = longint'(awaddr);
    high = low + (longint'(awlen) + 1) * BEAT_BYTES;
    if (awid == WID_REC) begin
      check_record_write(low, high);
      return;
    end
    if (u_dut.rev)
      fail($sformatf("job %0d: map or histogram write at %h in the reverse pass", running.tag, low
           ));
    if (running.coarse_fine && running.switch_cycle < 0) begin
      check_guide_write(low, high);
      return;
    end
    if (running.first_aw < 0) running.first_aw = cycle;
    if (low >= running.hist_base && high <= running.hist_base + longint'(HIST_BYTES)) begin
      if (running.hist_aw < 0) running.hist_aw = cycle;
      if (running.map_bytes != 2 * longint'(running.width) * longint'(running.height))
        fail($sformatf(
             "job %0d: histogram written after %0d of %0d map bytes",
             running.tag,
             running.map_bytes,
             2 * running.width * running.height
             ));
      return;
    end
    if (low < running.map_base || running.map_stride <= 0) begin
      fail($sformatf("job %0d: AW at %h outside the map and histogram", running.tag, low));
      return;
    end
    row = (low - running.map_base) / running.map_stride;
    column_byte = (low - running.map_base) % running.map_stride;
    if (row >= longint'(running.height) || column_byte + (high - low) > 2 * longint'(running.width)) begin
      fail($sformatf("job %0d: AW at %h outside the map and histogram", running.tag, low));
      return;
    end
    if (running.hist_aw >= 0)
      fail($sformatf("job %0d: map written after the histogram", running.tag));
    if (!running.row_next_addr.exists(int'(row))) begin
      running.row_next_addr[int'(row)] = running.map_base + row * running.map_stride;
      running.rows_open++;
      if (running.rows_open > 2)
        fail($sformatf("job %0d: %0d map rows in progress at once", running.tag, running.rows_open
             ));
    end
    if (low != running.row_next_addr[int'(row)])
      fail($sformatf(
           "job %0d: map row %0d written at %h, expected the next column at %h",
           running.tag,
           row,
           low,
           running.row_next_addr[int'(row)]
           ));
    running.row_next_addr[int'(row)] = high;
    running.map_bytes += high - low;
    if (high - running.map_base - row * running.map_stride == 2 * running.width) begin
      running.rows_open--;
      if (row_end_stall > 0 && row % 2 == 1) u_mem.hold_writes(row_end_stall);
    end
  endfunction

  function automatic void report_job(job_record job);
    longint pixels;
    longint from_write;
    real per_pixel;
    pixels = longint'(job.width) * longint'(job.height);
    from_write = job.push_cycle - job.desc_write;
    per_pixel = (pixels > 0) ? real'(from_write) / real'(pixels) : 0.0;
    $write("PERF tag=%0d width=%0d height=%0d groups=%0d cause=%0d", job.tag, job.width,
           job.height, job.groups, job.cause);
    $write(" cycles=%0d cycles_per_pixel=%.4f push_after_start=%0d", from_write, per_pixel,
           job.push_cycle - job.start_cycle);
    $write(" start=%0d", relative(job.start_cycle, job.desc_write));
    $write(" first_ar=%0d", relative(job.first_ar, job.desc_write));
    $write(" first_mesh_beat=%0d", relative(job.first_mesh_beat, job.desc_write));
    $write(" first_image_beat=%0d", relative(job.first_image_beat, job.desc_write));
    $write(" last_image_beat=%0d", relative(job.last_image_beat, job.desc_write));
    $write(" first_aw=%0d", relative(job.first_aw, job.desc_write));
    $write(" hist_aw=%0d", relative(job.hist_aw, job.desc_write));
    $write(" last_b=%0d", relative(job.last_b, job.desc_write));
    if (job.eight_path)
      $write(
          " eight_path=1 switch=%0d first_rec_ar=%0d record_bursts=%0d",
          relative(
              job.switch_cycle, job.desc_write
          ),
          relative(
              job.first_rec_ar, job.desc_write
          ),
          job.rec_bursts_written
      );
    if (job.coarse_fine)
      $write(
          " coarse_fine=1 first_guide_aw=%0d last_guide_aw=%0d switch=%0d first_guide_ar=%0d guide_bursts=%0d",
          relative(
              job.first_guide_aw, job.desc_write
          ),
          relative(
              job.last_guide_aw, job.desc_write
          ),
          relative(
              job.switch_cycle, job.desc_write
          ),
          relative(
              job.first_guide_ar, job.desc_write
          ),
          job.guide_bursts_written
      );
    $display(" push=%0d read_bursts=%0d write_bursts=%0d", from_write, job.read_bursts,
             job.write_bursts);
    if (max_cycles_per_pixel > 0.0 && job.cause == int'(CAUSE_OK) && per_pixel > max_cycles_per_pixel)
      fail($sformatf(
           "job %0d: %.4f cycles per pixel, the limit is %.2f",
           job.tag,
           per_pixel,
           max_cycles_per_pixel
           ));
  endfunction

  function automatic longint relative(longint event_cycle, longint origin);
    return (event_cycle < 0) ? -1 : event_cycle - origin;
  endfunction

  // Direct APB accesses that fail on PSLVERR
  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    logic slverr;
    apb_access(1'b0, addr, '0, data, slverr);
    if (slverr) fail($sformatf("read of %h got PSLVERR", addr));
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] value);
    logic [APB_DATA_W-1:0] unused;
    logic slverr;
    apb_access(1'b1, addr, value, unused, slverr);
    if (slverr) fail($sformatf("write of %h got PSLVERR", addr));
  endtask

  // Nothing outstanding and no valid raised
  function automatic bit bus_quiet();
    return reads_total() == 0 &&
        aw_count == b_count && wlast_count == b_count && w_beat_in_burst == 0 &&
        !arvalid && !awvalid && !wvalid;
  endfunction

  // Earliest event of a job seen so far, -1 if none. The watchdog expires
  // D_WATCHDOG cycles after the descriptor is taken, and start is seen one
  // cycle after that.
  function automatic longint job_event_cycle(job_record job);
    longint first;
    longint expiry;
    first  = -1;
    expiry = job.start_cycle - 1 + job.watchdog_limit;
    if (job.error_cycle >= 0) first = job.error_cycle;
    if (job.abort_cycle >= 0 && (first < 0 || job.abort_cycle < first)) first = job.abort_cycle;
    if (job.watchdog_limit > 0 && job.start_cycle >= 0 && cycle >= expiry &&
        (first < 0 || expiry < first))
      first = expiry;
    return first;
  endfunction

  // No AR or AW may be presented later than the spec's bound after an event,
  // except one read burst queued behind an AR that waits for ARREADY. That
  // one comes in the cycle after the waiting AR's handshake.
  longint ar_accepted_at = -1;
  longint ar_accepted_presented = -1;

  function automatic void check_issue_after_event();
    longint event_cycle;
    bit queued_read;
    if (arvalid && ar_presented < 0) ar_presented = cycle;
    if (awvalid && aw_presented < 0) aw_presented = cycle;
    event_cycle = (running != null) ? job_event_cycle(running) : -1;
    if (err_checks && event_cycle >= 0) begin
      queued_read = ar_presented == ar_accepted_at + 1 &&
          ar_accepted_presented <= event_cycle + ISSUE_STOP_LIMIT;
      if (arvalid && arready && ar_presented > event_cycle + ISSUE_STOP_LIMIT && !queued_read)
        fail($sformatf(
             "job %0d: AR at %h presented %0d cycles after the event",
             running.tag,
             araddr,
             ar_presented - event_cycle
             ));
      if (awvalid && awready && aw_presented > event_cycle + ISSUE_STOP_LIMIT)
        fail($sformatf(
             "job %0d: AW at %h presented %0d cycles after the event",
             running.tag,
             awaddr,
             aw_presented - event_cycle
             ));
    end
    if (arvalid && arready) begin
      ar_accepted_at = cycle;
      ar_accepted_presented = ar_presented;
      ar_presented = -1;
    end
    if (awvalid && awready) aw_presented = -1;
  endfunction

  // Status of a job against the event that ended it
  function automatic void check_event_status(job_record job);
    longint event_cycle;
    bit aborted;
    if (job.starts == 0) return;
    aborted = u_dut.stat_entry.abort_applied;
    if (aborted != (job.abort_cycle >= 0))
      fail($sformatf(
           "job %0d: ABORTED is %0b, but an abort with its tag was%s written while it ran",
           job.tag,
           aborted,
           job.abort_cycle >= 0 ? "" : " not"
           ));
    case (job.cause)
      int'(CAUSE_SLVERR), int'(CAUSE_DECERR): event_cycle = job.error_cycle;
      int'(CAUSE_WATCHDOG):
      event_cycle = (job.watchdog_limit > 0) ? job.start_cycle + job.watchdog_limit : -1;
      int'(CAUSE_ABORT): event_cycle = job.abort_cycle;
      int'(CAUSE_DRAIN_TIMEOUT): event_cycle = job_event_cycle(job);
      default: return;
    endcase
    if (event_cycle < 0 || event_cycle > cycle) begin
      fail($sformatf("job %0d ends with cause %0d, but no such event was seen", job.tag, job.cause
           ));
      return;
    end
    $display("[%0d] EVENT tag=%0d cause=%0d event_to_status=%0d", cycle, job.tag, job.cause,
             cycle - event_cycle);
    if (job.cause == int'(CAUSE_DRAIN_TIMEOUT)) begin
      if (cycle - event_cycle < DRAIN_TIMEOUT_CYCLES)
        fail($sformatf(
             "job %0d: drain time-out %0d cycles after the event, the limit is %0d",
             job.tag,
             cycle - event_cycle,
             DRAIN_TIMEOUT_CYCLES
             ));
      arm_restart(job, event_cycle);
      return;
    end
    if (cycle - event_cycle > EVENT_TO_STATUS_LIMIT)
      fail($sformatf(
           "job %0d: status %0d cycles after the event, the limit is %0d",
           job.tag,
           cycle - event_cycle,
           EVENT_TO_STATUS_LIMIT
           ));
    // The expiry counts from the take, a cycle before the start net, as in
    // job_event_cycle
    arm_restart(job, job.cause == int'(CAUSE_WATCHDOG) ? event_cycle - 1 : event_cycle);
    if (!bus_quiet())
      fail($sformatf(
           "job %0d: status pushed with reads %s, AW %0d, W bursts %0d, B %0d, W beat %0d, AR/AW/W valid %b%b%b",
           job.tag,
           reads_text(),
           aw_count,
           wlast_count,
           b_count,
           w_beat_in_burst,
           arvalid,
           awvalid,
           wvalid
           ));
  endfunction

  // RAM instances that take flips, by target number
  function automatic string flip_target_name(int target);
    case (target)
      0: return "rect line cache (left, bank 0)";
      1: return "cost line buffer (left, slot 3)";
      2: return "path buffer (buffer 2, bank 0, granule 0)";
      3: return "row minimum (buffer 2)";
      4: return "post row array (granule 0)";
      5: return "post row array (granule 1)";
      6: return "mesh node RAM (left, granule 0)";
      7: return "mesh node RAM (right, granule 0)";
      8: return "histogram bins (granule 0)";
      9: return "rect line cache (right, bank 0)";
      10: return "record buffer (lane 0)";
      11: return "record buffer (lane 1)";
      default: return "unknown";
    endcase
  endfunction

  function automatic int flip_source(int target);
    case (target)
      0: return ECC_RECT_L;
      1: return ECC_COST;
      2, 3: return ECC_SGM;
      6: return ECC_MESH_L;
      7: return ECC_MESH_R;
      8: return ECC_HIST;
      9: return ECC_RECT_R;
      10, 11: return ECC_REV;
      default: return ECC_POST;
    endcase
  endfunction

  function automatic void flip_port(input int target, output bit req, output bit we,
                                    output int addr);
    case (target)
      0: begin
        req  = u_dut.u_rect_left.u_cache.g_bank[0].u_bank.i_req;
        we   = u_dut.u_rect_left.u_cache.g_bank[0].u_bank.i_we;
        addr = int'(u_dut.u_rect_left.u_cache.g_bank[0].u_bank.i_addr);
      end
      1: begin
        req  = u_dut.u_cost.u_left_buffer.g_slot[3].u_ram.i_req;
        we   = u_dut.u_cost.u_left_buffer.g_slot[3].u_ram.i_we;
        addr = int'(u_dut.u_cost.u_left_buffer.g_slot[3].u_ram.i_addr);
      end
      2: begin
        req  = u_dut.u_sgm.g_buf[2].u_pbuf.g_bank[0].u_ram.i_req;
        we   = u_dut.u_sgm.g_buf[2].u_pbuf.g_bank[0].u_ram.i_we;
        addr = int'(u_dut.u_sgm.g_buf[2].u_pbuf.g_bank[0].u_ram.i_addr);
      end
      3: begin
        req  = u_dut.u_sgm.g_buf[2].u_pbuf.u_min_ram.i_req;
        we   = u_dut.u_sgm.g_buf[2].u_pbuf.u_min_ram.i_we;
        addr = int'(u_dut.u_sgm.g_buf[2].u_pbuf.u_min_ram.i_addr);
      end
      5: begin
        req  = u_dut.u_post.u_rows.g_granule[1].u_ram.i_req;
        we   = u_dut.u_post.u_rows.g_granule[1].u_ram.i_we;
        addr = int'(u_dut.u_post.u_rows.g_granule[1].u_ram.i_addr);
      end
      6: begin
        req  = u_dut.u_mesh_left.u_nodes.u_ram.i_req;
        we   = u_dut.u_mesh_left.u_nodes.u_ram.i_we;
        addr = int'(u_dut.u_mesh_left.u_nodes.u_ram.i_addr);
      end
      7: begin
        req  = u_dut.u_mesh_right.u_nodes.u_ram.i_req;
        we   = u_dut.u_mesh_right.u_nodes.u_ram.i_we;
        addr = int'(u_dut.u_mesh_right.u_nodes.u_ram.i_addr);
      end
      8: hist_flip_port(req, we, addr);
      9: begin
        req  = u_dut.u_rect_right.u_cache.g_bank[0].u_bank.i_req;
        we   = u_dut.u_rect_right.u_cache.g_bank[0].u_bank.i_we;
        addr = int'(u_dut.u_rect_right.u_cache.g_bank[0].u_bank.i_addr);
      end
      default: begin
        req  = u_dut.u_post.u_rows.g_granule[0].u_ram.i_req;
        we   = u_dut.u_post.u_rows.g_granule[0].u_ram.i_we;
        addr = int'(u_dut.u_post.u_rows.g_granule[0].u_ram.i_addr);
      end
    endcase
  endfunction

  // Histogram RAM ports
  // The RAM has a read and a write port, but the monitor takes one access per
  // cycle. We report the read when it is of a word that holds a flip, else the
  // write. The RAM never reads the word it writes in the same cycle.
  function automatic void hist_flip_port(output bit req, output bit we, output int addr);
    bit read_planned;
    read_planned = 1'b0;
    foreach (flips[index]) begin
      if (flips[index].target == 8 && (flips[index].state == FLIP_SET ||
          flips[index].state == FLIP_READ) &&
          flips[index].addr == int'(u_dut.u_wdma.u_hist.u_ram.i_raddr))
        read_planned = 1'b1;
    end
    if (u_dut.u_wdma.u_hist.u_ram.i_re && (read_planned || !u_dut.u_wdma.u_hist.u_ram.i_we)) begin
      req  = 1'b1;
      we   = 1'b0;
      addr = int'(u_dut.u_wdma.u_hist.u_ram.i_raddr);
    end else begin
      req  = u_dut.u_wdma.u_hist.u_ram.i_we;
      we   = 1'b1;
      addr = int'(u_dut.u_wdma.u_hist.u_ram.i_waddr);
    end
  endfunction

  task automatic flip_stored_bit(input int target, input int addr, input int bit_index);
    case (target)
      0: u_dut.u_rect_left.u_cache.g_bank[0].u_bank.u_ram.flip_bit(addr, bit_index);
      1: u_dut.u_cost.u_left_buffer.g_slot[3].u_ram.u_ram.flip_bit(addr, bit_index);
      2: u_dut.u_sgm.g_buf[2].u_pbuf.g_bank[0].u_ram.u_ram.flip_bit(addr, bit_index);
      3: u_dut.u_sgm.g_buf[2].u_pbuf.u_min_ram.u_ram.flip_bit(addr, bit_index);
      5: u_dut.u_post.u_rows.g_granule[1].u_ram.u_ram.flip_bit(addr, bit_index);
      6: u_dut.u_mesh_left.u_nodes.u_ram.u_ram.flip_bit(addr, bit_index);
      7: u_dut.u_mesh_right.u_nodes.u_ram.u_ram.flip_bit(addr, bit_index);
      8: u_dut.u_wdma.u_hist.u_ram.u_ram.flip_bit(addr, bit_index);
      9: u_dut.u_rect_right.u_cache.g_bank[0].u_bank.u_ram.flip_bit(addr, bit_index);
      default: u_dut.u_post.u_rows.g_granule[0].u_ram.u_ram.flip_bit(addr, bit_index);
    endcase
  endtask

  // Accesses of the planned words, at the clock edge
  function automatic void monitor_ecc();
    bit req;
    bit we;
    int addr;
    if (!rst_n || running == null) return;
    foreach (flips[index]) begin
      if (flips[index].tag == running.tag && flips[index].state != FLIP_DONE &&
          flips[index].state != FLIP_PENDING && flips[index].target < FLIP_REC_FIRST) begin
        flip_port(flips[index].target, req, we, addr);
        if (req) begin
          case (flips[index].state)
            FLIP_ARMED: begin
              if (we) begin
                flips[index].writes++;
                if (flips[index].writes > flips[index].skip) begin
                  flips[index].addr  = addr;
                  flips[index].state = FLIP_PENDING;
                end
              end
            end
            FLIP_SET: begin
              if (addr == flips[index].addr) begin
                if (we) begin
                  flips[index].lost++;
                  flips[index].state = FLIP_PENDING;
                end else begin
                  flips[index].reads++;
                  flips[index].state = FLIP_READ;
                end
              end
            end
            default: begin
              if (addr == flips[index].addr) begin
                if (we) flips[index].state = FLIP_DONE;
                else flips[index].reads++;
              end
            end
          endcase
        end
      end
    end
  endfunction

  // Flips are made between edges, after the write that stored the word
  /* verilator lint_off BLKSEQ */
  always @(negedge clk) begin
    foreach (flips[index]) begin
      if (flips[index].state == FLIP_PENDING && flips[index].target < FLIP_REC_FIRST) begin
        flip_stored_bit(flips[index].target, flips[index].addr, FLIP_BIT_SINGLE);
        if (flips[index].bits == 2)
          flip_stored_bit(flips[index].target, flips[index].addr, FLIP_BIT_SECOND);
        flips[index].state = FLIP_SET;
        if (flips[index].lost == 0)
          $display(
              "[%0d] ECC: %0d bit(s) flipped in %s, word %0d, job %0d",
              cycle,
              flips[index].bits,
              flip_target_name(
                  flips[index].target
              ),
              flips[index].addr,
              flips[index].tag
          );
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Record buffer flips are placed by the probes bound into the RAMs, armed
  // when their job starts
  function automatic void arm_record_flips(job_record job);
    foreach (flips[index]) begin
      if (flips[index].tag == job.tag && flips[index].target >= FLIP_REC_FIRST) begin
        int lane;
        lane = flips[index].target - FLIP_REC_FIRST;
        if (!cnk_rec_ram_probe_pkg::present[lane])
          fail($sformatf("job %0d: no record buffer RAM of lane %0d to flip bits in", job.tag, lane
               ));
        cnk_rec_ram_probe_pkg::arm(lane, flips[index].bits, flips[index].skip);
      end
    end
  endfunction

  function automatic void collect_record_flip(int index);
    int lane;
    lane = flips[index].target - FLIP_REC_FIRST;
    flips[index].writes = cnk_rec_ram_probe_pkg::writes[lane];
    flips[index].addr = cnk_rec_ram_probe_pkg::addr[lane];
    flips[index].reads = cnk_rec_ram_probe_pkg::reads[lane];
    flips[index].lost = cnk_rec_ram_probe_pkg::lost[lane];
    case (cnk_rec_ram_probe_pkg::state[lane])
      cnk_rec_ram_probe_pkg::PROBE_READ, cnk_rec_ram_probe_pkg::PROBE_DONE:
      flips[index].state = FLIP_READ;
      default: flips[index].state = FLIP_ARMED;
    endcase
    cnk_rec_ram_probe_pkg::state[lane] = cnk_rec_ram_probe_pkg::PROBE_IDLE;
  endfunction

  // A flip counts once its word was read before the job ended
  function automatic void finish_flips(job_record job);
    foreach (flips[index]) begin
      if (flips[index].tag == job.tag && flips[index].target >= FLIP_REC_FIRST &&
          flips[index].state != FLIP_DONE)
        collect_record_flip(index);
      if (flips[index].tag == job.tag && flips[index].state != FLIP_DONE) begin
        if (flips[index].state != FLIP_READ) begin
          fail($sformatf(
               "job %0d: flip in %s could not be placed (%0d writes seen, %0d flips overwritten before a read)",
               job.tag,
               flip_target_name(
                   flips[index].target
               ),
               flips[index].writes,
               flips[index].lost
               ));
          flips[index].reads = 0;
        end
        $display("ECC: job %0d, %s word %0d read %0d times after the flip, %0d flips overwritten",
                 job.tag, flip_target_name(flips[index].target), flips[index].addr,
                 flips[index].reads, flips[index].lost);
        flips[index].state = FLIP_DONE;
      end
    end
  endfunction

  // ECC counters and IRQ_STATUS.ECC against the flips placed since the last
  // check, then both are cleared. A corrected word may be read several times,
  // so a counter lies between the number of flips and the reads of them.
  task automatic check_ecc_counters();
    int corr_low[ECC_SOURCES];
    int corr_high[ECC_SOURCES];
    int uncorr_low[ECC_SOURCES];
    int uncorr_high[ECC_SOURCES];
    bit any;
    logic [APB_DATA_W-1:0] data;
    any = 1'b0;
    for (int source = 0; source < ECC_SOURCES; source++) begin
      corr_low[source] = 0;
      corr_high[source] = 0;
      uncorr_low[source] = 0;
      uncorr_high[source] = 0;
    end
    foreach (flips[index]) begin
      if (flips[index].state == FLIP_DONE && !flips[index].checked && flips[index].reads > 0) begin
        logic [$clog2(ECC_SOURCES)-1:0] source;
        source = $clog2(ECC_SOURCES)'(flip_source(flips[index].target));
        any = 1'b1;
        if (flips[index].bits == 1) begin
          corr_low[source]++;
          corr_high[source] += flips[index].reads;
        end else begin
          uncorr_low[source]++;
          uncorr_high[source] += flips[index].reads;
        end
      end
      if (flips[index].state == FLIP_DONE) flips[index].checked = 1'b1;
    end
    for (int source = 0; source < ECC_SOURCES; source++) begin
      apb_read(REG_ECC_FIRST + APB_ADDR_W'(8 * source), data);
      if (data[31:16] != 0) fail($sformatf("ECC_CORR_%0d reserved bits read %h", source, data));
      if (int'(data[15:0]) < corr_low[source] || int'(data[15:0]) > corr_high[source])
        fail($sformatf(
             "ECC_CORR_%0d is %0d, expected %0d to %0d",
             source,
             data[15:0],
             corr_low[source],
             corr_high[source]
             ));
      apb_read(REG_ECC_FIRST + APB_ADDR_W'(8 * source + 4), data);
      if (data[31:16] != 0) fail($sformatf("ECC_UNCORR_%0d reserved bits read %h", source, data));
      if (int'(data[15:0]) < uncorr_low[source] || int'(data[15:0]) > uncorr_high[source])
        fail($sformatf(
             "ECC_UNCORR_%0d is %0d, expected %0d to %0d",
             source,
             data[15:0],
             uncorr_low[source],
             uncorr_high[source]
             ));
    end
    apb_expect(REG_IRQ_STATUS, IRQ_ECC, any ? IRQ_ECC : '0, "IRQ_STATUS.ECC");
    apb_write(REG_ECC_CLEAR, 32'h1);
    apb_write(REG_IRQ_STATUS, IRQ_ECC);
    for (int source = 0; source < ECC_SOURCES; source++) begin
      apb_expect(REG_ECC_FIRST + APB_ADDR_W'(8 * source), 32'hFFFF, '0, "ECC_CORR after ECC_CLEAR");
      apb_expect(REG_ECC_FIRST + APB_ADDR_W'(8 * source + 4), 32'hFFFF, '0,
                 "ECC_UNCORR after ECC_CLEAR");
    end
  endtask

  // Waits until the job with this tag runs and reaches a point:
  //   started   it has started
  //   reads     its first image beat arrived and no AW was accepted yet
  //   writes    a write burst is outstanding and many beats are still to come
  //   traffic   reads and writes are outstanding together
  //   event     an error response, abort or watchdog expiry has happened
  //   early     such an event has happened in its reverse or coarse pass
  //   reverse   its reverse pass has record bursts outstanding
  //   forward   its forward pass has read a record beat
  //   coarse    its coarse pass has guide bursts outstanding
  //   fine      its fine pass has read a guide beat
  task automatic wait_job(input int tag, input string point, output bit reached);
    int waited;
    waited  = 0;
    reached = 1'b0;
    while (!reached && waited < JOB_WAIT_LIMIT) begin
      if (jobs_by_tag.exists(tag) && jobs_by_tag[tag].pushes > 0) break;
      if (running != null && running.tag == tag) begin
        case (point)
          "started": reached = 1'b1;
          "reads": reached = running.first_image_beat >= 0;
          "event": reached = job_event_cycle(running) >= 0;
          "early":
          reached = job_event_cycle(running) >= 0 && running.switch_cycle < 0 &&
              (running.coarse_fine || running.eight_path && u_dut.rev);
          "reverse": reached = u_dut.rev && running.rec_bursts_written >= 2 && aw_count > b_count;
          "forward": reached = running.switch_cycle >= 0 && running.rec_beats_read > 0;
          "coarse":
          reached = running.coarse_fine && running.switch_cycle < 0 &&
              running.guide_bursts_written >= 2 && aw_count > b_count;
          "fine":
          reached = running.coarse_fine && running.switch_cycle >= 0 &&
              running.guide_beats_read[0] + running.guide_beats_read[1] > 0;
          "writes":
          reached = aw_count > b_count &&
              running.write_beats + int'(RACE_BEATS_LEFT) <= running.expected_write_beats;
          default: reached = aw_count > b_count && reads_total() != 0;
        endcase
        if (reached && point == "reads" && running.first_aw >= 0)
          fail($sformatf("job %0d: writes started before its first image beat", tag));
      end
      if (!reached) begin
        @(negedge clk);
        waited++;
      end
    end
    if (!reached) fail($sformatf("could not place: job %0d never reached '%s'", tag, point));
    else $display("[%0d] job %0d reached '%s'", cycle, tag, point);
  endtask

  // Lets W beats be taken while AW is held
  task automatic wait_w_beats(int count);
    int stalled;
    int waited;
    int seen;
    stalled = 0;
    waited  = 0;
    seen    = -1;
    while (running != null && running.write_beats < count && stalled < int'(W_BEAT_WAIT_LIMIT) &&
           waited < int'(JOB_WAIT_LIMIT)) begin
      @(negedge clk);
      waited++;
      if (running == null) break;
      if (!awvalid || running.write_beats != seen) stalled = 0;
      else stalled++;
      seen = running.write_beats;
    end
    if (running == null) fail("the job ended while AWREADY was held low");
    else if (running.write_beats < count)
      $display(
          "[%0d] NOTE job %0d: %0d W beats taken in %0d cycles with AWREADY held low and AWVALID raised",
          cycle,
          running.tag,
          running.write_beats,
          stalled
      );
    else
      $display(
          "[%0d] job %0d: %0d W beats taken with AWREADY held low, AWVALID %b",
          cycle,
          running.tag,
          running.write_beats,
          awvalid
      );
  endtask

  // Holds the write responses once every W beat of a job is out, and gives
  // how many are held
  task automatic hold_responses(input job_record job, input string label, output int pending,
                                output bit held);
    int waited;
    held   = 1'b0;
    waited = 0;
    while (job.write_beats < job.expected_write_beats && job.pushes == 0 &&
           waited < int'(JOB_WAIT_LIMIT)) begin
      @(negedge clk);
      waited++;
    end
    if (job.pushes != 0 || job.write_beats < job.expected_write_beats) begin
      fail($sformatf("%s: job %0d never sent its last W beat", label, job.tag));
      return;
    end
    hold_b = 1'b1;
    wait_cycles(B_HOLD_CYCLES);
    pending = aw_count - b_count;
    if (pending < 1 || !mem_bvalid || job.pushes != 0)
      fail($sformatf(
           "%s: job %0d, %0d responses held, memory BVALID %b, status pushed %0d",
           label,
           job.tag,
           pending,
           mem_bvalid,
           job.pushes
           ));
    held = 1'b1;
  endtask

  // Releases the held responses and writes ABORT so that it lands target
  // cycles after the last response is taken. Release at negedge r takes the
  // last response at edge r + pending, and a write started at negedge a lands
  // at edge a + 2
  task automatic release_then_abort(input int pending, input int target, input int tag);
    int release_at;
    int write_at;
    release_at = (pending + target - 2 < 0) ? 2 - pending - target : 0;
    write_at   = release_at + pending + target - 2;
    fork
      begin
        wait_cycles(release_at);
        hold_b = 1'b0;
      end
      begin
        wait_cycles(write_at);
        apb_write(REG_ABORT, APB_DATA_W'(tag));
      end
    join
  endtask

  task automatic wait_push(input job_record job);
    int waited;
    waited = 0;
    while (job.pushes == 0 && waited < int'(JOB_WAIT_LIMIT)) begin
      @(negedge clk);
      waited++;
    end
  endtask

  // A job completes with its write responses held and then released, and
  // the cycles from its last response to its status push are learned for
  // abort_race
  task automatic race_learn(input int tag);
    job_record job;
    bit reached;
    bit held;
    int pending;
    wait_job(tag, "started", reached);
    if (!reached) return;
    job = jobs_by_tag[tag];
    hold_responses(job, "abort race", pending, held);
    hold_b = 1'b0;
    if (!held) return;
    wait_push(job);
    if (job.pushes == 0 || job.last_b < 0) begin
      fail($sformatf("abort race: job %0d got no status", tag));
      return;
    end
    race_lag = int'(job.push_cycle - job.last_b);
    $display("[%0d] abort race: job %0d pushed its status %0d cycles after its last response", cycle,
             tag, race_lag);
  endtask

  // The abort meets the job's completion at a given offset from the cycle of
  // its status push, as learned by race_learn. The responses are held once
  // every W beat is out, then released so that the last one is taken exactly
  // that many cycles before the abort write lands.
  task automatic abort_race(input int tag, input int offset, input logic [31:0] crc_left,
                            input logic [31:0] crc_right, input logic [31:0] crc_map);
    job_record job;
    bit reached;
    bit held;
    int pending;
    int target;
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] word;
    bit aborted;

    if (race_lag < 0) begin
      fail("abort race: no completion learned before the trial");
      return;
    end
    target = race_lag + offset;
    wait_job(tag, "started", reached);
    if (!reached) return;
    job = jobs_by_tag[tag];
    job.race = 1'b1;
    hold_responses(job, "abort race", pending, held);
    if (!held) return;
    release_then_abort(pending, target, tag);

    wait_push(job);
    if (job.pushes == 0) begin
      fail($sformatf("abort race: job %0d got no status", tag));
      return;
    end
    if (last_abort_cycle - job.last_b != longint'(target))
      fail($sformatf(
           "abort race: abort landed %0d cycles from the last response, wanted %0d",
           last_abort_cycle - job.last_b,
           target
           ));
    aborted = job.abort_cycle >= 0;
    if (last_abort_cycle == job.push_cycle) race_hits[0]++;
    if (last_abort_cycle == job.push_cycle + 1) race_hits[1]++;
    $display(
        "abort race: offset %0d, abort %0d cycles after the last response and %0d from the status push, abort %s, cause %0d",
        offset, last_abort_cycle - job.last_b, last_abort_cycle - job.push_cycle,
        aborted ? "applied" : "ignored", job.cause);

    // The status registers say the same
    poll_status();
    apb_read(REG_S_WORD, word);
    data = S_WORD_VALID | APB_DATA_W'(tag) |
        (APB_DATA_W'(aborted ? CAUSE_ABORT : CAUSE_OK) << 8) | (APB_DATA_W'(aborted) << 13);
    if (word != data)
      fail($sformatf("abort race offset %0d: S_WORD %h, expected %h", offset, word, data));
    apb_expect(REG_S_ERR_ADDR, '1, '0, "S_ERR_ADDR after an abort race");
    if (!aborted) begin
      apb_expect(REG_S_CRC_LEFT, '1, crc_left, "S_CRC_LEFT after an ignored abort");
      apb_expect(REG_S_CRC_RIGHT, '1, crc_right, "S_CRC_RIGHT after an ignored abort");
      apb_expect(REG_S_CRC_MAP, '1, crc_map, "S_CRC_MAP after an ignored abort");
    end
    apb_write(REG_S_POP, 32'h1);
  endtask

  // An abort with the tag of a queued job, placed around the cycle in which
  // that job is taken behind the previous one. The previous job's write
  // responses are held and released as in abort_race, so its status push and
  // the take that follows land on known cycles. The first trial learns the
  // cycles from the last response to the take, later trials aim the abort at
  // offset cycles from the take. The outcome follows from the offset seen:
  // up to the take cycle the job was not running and the abort is ignored,
  // from the next cycle on the job runs and the abort ends it.
  task automatic abort_take(input int prev_tag, input int tag, input int offset,
                            input logic [31:0] crc_prev[3], input logic [31:0] crc[3]);
    job_record prev;
    job_record job;
    bit reached;
    bit held;
    bit applied;
    int pending;
    int target;
    int lag;
    longint seen;
    logic [APB_DATA_W-1:0] word;

    wait_job(prev_tag, "started", reached);
    if (!reached) return;
    prev = jobs_by_tag[prev_tag];
    job = job_for_tag(tag);
    job.race = 1'b1;
    hold_responses(prev, "abort take", pending, held);
    if (!held) return;
    if (job.take_cycle >= 0)
      fail($sformatf("abort take: job %0d taken while job %0d had its responses held", tag, prev_tag
           ));

    // Cycles from the last response to the abort write
    target = (take_lag >= 0) ? take_lag + offset : TAKE_FIRST_DELAY;
    release_then_abort(pending, target, tag);

    wait_push(job);
    if (job.pushes == 0 || job.take_cycle < 0 || prev.last_b < 0) begin
      fail($sformatf("abort take: job %0d was not taken or got no status", tag));
      return;
    end
    lag = int'(job.take_cycle - prev.last_b);
    if (take_lag < 0) take_lag = lag;
    else if (lag != take_lag)
      $display(
          "[%0d] NOTE abort take: job %0d taken %0d cycles after the last response, %0d before",
          cycle,
          tag,
          lag,
          take_lag
      );
    seen = last_abort_cycle - job.take_cycle;
    applied = seen >= 1;
    if (seen >= -1 && seen <= 1) take_hits[int'(seen)+1]++;
    $display(
        "abort take: job %0d, abort %0d cycles from its take, %0d from the last response (aimed at %0d), previous status %0d cycles before the take, cause %0d, %s",
        tag, seen, last_abort_cycle - prev.last_b, target, job.take_cycle - prev.push_cycle,
        job.cause, applied ? "abort applies" : "abort ignored");

    // The previous job completes untouched
    poll_status();
    apb_expect(REG_S_WORD, '1, S_WORD_VALID | APB_DATA_W'(prev_tag), "abort take: previous S_WORD");
    apb_expect(REG_S_ERR_ADDR, '1, '0, "abort take: previous S_ERR_ADDR");
    apb_expect(REG_S_CRC_LEFT, '1, crc_prev[0], "abort take: previous S_CRC_LEFT");
    apb_expect(REG_S_CRC_RIGHT, '1, crc_prev[1], "abort take: previous S_CRC_RIGHT");
    apb_expect(REG_S_CRC_MAP, '1, crc_prev[2], "abort take: previous S_CRC_MAP");
    apb_write(REG_S_POP, 32'h1);

    // The job itself, aborted or bit-exact by the offset alone
    poll_status();
    apb_read(REG_S_WORD, word);
    if (word != (S_WORD_VALID | APB_DATA_W'(tag) |
                 (APB_DATA_W'(applied ? CAUSE_ABORT : CAUSE_OK) << 8) | (APB_DATA_W'(applied) << 13)))
      fail($sformatf("abort take at offset %0d: S_WORD %h", seen, word));
    apb_expect(REG_S_ERR_ADDR, '1, '0, "abort take: S_ERR_ADDR");
    if (!applied) begin
      apb_expect(REG_S_CRC_LEFT, '1, crc[0], "abort take: S_CRC_LEFT after an ignored abort");
      apb_expect(REG_S_CRC_RIGHT, '1, crc[1], "abort take: S_CRC_RIGHT after an ignored abort");
      apb_expect(REG_S_CRC_MAP, '1, crc[2], "abort take: S_CRC_MAP after an ignored abort");
    end
    apb_write(REG_S_POP, 32'h1);
    apb_expect(REG_IRQ_STATUS, IRQ_DONE_ERROR, applied ? IRQ_DONE_ERROR : 32'h1,
               "abort take: IRQ_STATUS");
    apb_expect(REG_ERR_CAUSE, '1,
               applied ? (ERR_CAUSE_VALID | APB_DATA_W'(tag) << 8 | APB_DATA_W'(CAUSE_ABORT)) : '0,
               "abort take: ERR_CAUSE");
    apb_write(REG_IRQ_STATUS, IRQ_DONE_ERROR);
    apb_write(REG_ERR_CLEAR, 32'h1);
  endtask

  // Length of a finished job's reverse pass, counted from its take, plus
  // delta, or -1 when the job has no reverse pass end
  function automatic longint switch_cycles(input string command, input int tag, input int delta);
    job_record job;
    job = job_for_tag(tag);
    if (job.switch_cycle < 0 || job.take_cycle < 0) begin
      fail($sformatf("%s: job %0d has no reverse pass end to measure", command, tag));
      return -1;
    end
    return job.switch_cycle - job.take_cycle + longint'(delta);
  endfunction

  // Register write of that length
  task automatic write_switch_cycles(input logic [APB_ADDR_W-1:0] addr, input int tag,
                                     input int delta);
    longint value;
    value = switch_cycles("w_switch", tag, delta);
    if (value < 0) return;
    $display("[%0d] reverse pass of job %0d took %0d cycles, register %h set to %0d", cycle, tag,
             value - longint'(delta), addr, value);
    apb_write(addr, APB_DATA_W'(value));
  endtask

  // Wait of that length
  task automatic wait_switch_cycles(input int tag, input int delta);
    longint value;
    value = switch_cycles("wait_switch", tag, delta);
    if (value < 0) return;
    $display("[%0d] reverse pass of job %0d took %0d cycles, waiting %0d", cycle, tag,
             value - longint'(delta), value);
    wait_cycles(int'(value));
  endtask

  // Beats the first pass writes, and how many it has written so far: the
  // records of an eight-path job or the guide rows of a 384-level job
  function automatic int first_pass_beats(job_record job);
    return job.coarse_fine ? guide_beats(job) : job.width * job.height;
  endfunction

  function automatic int first_pass_written(job_record job);
    return job.coarse_fine ? job.guide_beats_written : job.rec_beats_written;
  endfunction

  // Every record or guide burst of the job is out and the last responses
  // are held, so the job waits at the end of its first pass when the abort
  // lands
  task automatic abort_at_switch(input int tag);
    job_record job;
    bit reached;
    int waited;
    wait_job(tag, "started", reached);
    if (!reached) return;
    job = jobs_by_tag[tag];
    waited = 0;
    while (first_pass_written(job) < first_pass_beats(job) && job.pushes == 0 &&
           waited < int'(JOB_WAIT_LIMIT)) begin
      @(negedge clk);
      waited++;
    end
    if (first_pass_written(job) < first_pass_beats(job) || job.pushes != 0) begin
      fail($sformatf("abort at the switch: job %0d never sent its last first-pass beat", tag));
      return;
    end
    hold_b = 1'b1;
    wait_cycles(B_HOLD_CYCLES);
    if (job.switch_cycle >= 0 || !job.coarse_fine && !u_dut.rev)
      fail($sformatf("abort at the switch: job %0d left its first pass with responses held", tag));
    if (job.coarse_fine)
      $display("[%0d] abort at the switch: job %0d, %0d of %0d guide responses taken", cycle, tag,
               job.guide_responses, job.guide_bursts_written);
    else
      $display("[%0d] abort at the switch: job %0d, %0d of %0d record responses taken", cycle,
               tag, job.rec_responses, record_bursts(job));
    apb_write(REG_ABORT, APB_DATA_W'(tag));
    wait_cycles(B_HOLD_CYCLES);
    hold_b = 1'b0;
  endtask

  // The abort lands while the memory holds WREADY low in the middle of the
  // last record burst, so the drain must finish that burst
  task automatic abort_in_record_burst(input int tag);
    job_record job;
    bit reached;
    int waited;
    int target;
    wait_job(tag, "started", reached);
    if (!reached) return;
    job = jobs_by_tag[tag];
    target = job.width * job.height - int'(MAX_BURST_BEATS) / 2;
    waited = 0;
    while (job.rec_beats_written < target && job.pushes == 0 && waited < int'(JOB_WAIT_LIMIT)) begin
      @(negedge clk);
      waited++;
    end
    if (job.rec_beats_written < target || job.pushes != 0) begin
      fail($sformatf("abort in the last record burst: job %0d never got there", tag));
      return;
    end
    u_mem.hold_writes(4 * B_HOLD_CYCLES);
    wait_cycles(2);
    $display("[%0d] abort in the last record burst: job %0d, %0d of %0d record beats out", cycle,
             tag, job.rec_beats_written, job.width * job.height);
    if (job.rec_beats_written >= job.width * job.height || w_beat_in_burst == 0)
      fail($sformatf("abort in the last record burst: job %0d is not inside its last burst", tag));
    apb_write(REG_ABORT, APB_DATA_W'(tag));
  endtask

  task automatic poll_status();
    logic [APB_DATA_W-1:0] data;
    int polls;
    polls = 0;
    do begin
      apb_read(REG_S_WORD, data);
      polls++;
    end while ((data & S_WORD_VALID) == 0 && polls < int'(JOB_WAIT_LIMIT / 4));
    if ((data & S_WORD_VALID) == 0) fail("no status arrived");
  endtask

  // STATUS.IDLE may only be read as set with nothing outstanding
  task automatic wait_idle();
    logic [APB_DATA_W-1:0] data;
    int polls;
    polls = 0;
    do begin
      apb_read(REG_STATUS, data);
      polls++;
      if ((data & STATUS_IDLE) != 0 && !quiet_at_access)
        fail($sformatf("STATUS %h reads IDLE with transactions outstanding", data));
    end while ((data & STATUS_IDLE) == 0 && polls < int'(JOB_WAIT_LIMIT / 4));
    if ((data & STATUS_IDLE) == 0) fail("STATUS.IDLE never rose");
    else $display("[%0d] STATUS %h after %0d polls", cycle, data, polls);
  endtask

  // Register write of S_CYCLES x numerator / denominator + delta, taken
  // from the status at the head of the queue
  task automatic write_from_cycles(input logic [APB_ADDR_W-1:0] addr, input int numerator,
                                   input int denominator, input int delta);
    logic [APB_DATA_W-1:0] data;
    longint value;
    apb_read(REG_S_CYCLES, data);
    value = longint'(data) * longint'(numerator) / longint'(denominator) + longint'(delta);
    $display("[%0d] S_CYCLES %0d, register %h set to %0d", cycle, data, addr, value);
    apb_write(addr, APB_DATA_W'(value));
  endtask

  // Check list written by the generator. A start line holds the tag, width,
  // height, groups, the (low, high) read region of each ID in ID order, the
  // map base and stride, the histogram base and the expected write beats.
  task automatic read_checks(string path);
    int fd;
    string kind;
    longint value[16];
    int count;
    job_record job;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    expected_read_bursts  = -1;
    expected_write_bursts = -1;
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      if (kind == "start") begin
        count = 0;
        for (int field = 0; field < 16; field++) count += $fscanf(fd, "%d", value[field]);
        if (count != 16) begin
          fail($sformatf("%s: short start line", path));
          break;
        end
        job = job_for_tag(int'(value[0]));
        job.expect_start = 1'b1;
        job.width = int'(value[1]);
        job.height = int'(value[2]);
        job.groups = int'(value[3]);
        for (int id = 0; id < IMAGE_IDS; id++) begin
          job.region_low[id]  = value[4+2*id];
          job.region_high[id] = value[5+2*id];
        end
        job.map_base = value[12];
        job.map_stride = value[13];
        job.hist_base = value[14];
        job.expected_write_beats = int'(value[15]);
        start_order.push_back(job);
      end else if (kind == "status") begin
        count = $fscanf(fd, "%d %d", value[0], value[1]);
        if (count != 2) begin
          fail($sformatf("%s: short status line", path));
          break;
        end
        job = job_for_tag(int'(value[0]));
        job.expect_status = 1'b1;
        job.expected_cause = int'(value[1]);
      end else if (kind == "map") begin
        map_check_t check;
        count = $fscanf(fd, "%d %d %d %d %d %d", value[0], value[1], value[2], value[3], value[4],
                        value[5]);
        if (count != 6) begin
          fail($sformatf("%s: short map line", path));
          break;
        end
        check.tag = int'(value[0]);
        check.base = value[1];
        check.stride = value[2];
        check.width = int'(value[3]);
        check.height = int'(value[4]);
        check.offset = value[5];
        check.pixel_bytes = 2;
        check.guide = 1'b0;
        map_checks.push_back(check);
      end else if (kind == "guide") begin
        // Guide rows left in the scratch region, checked like a map
        map_check_t check;
        count = $fscanf(fd, "%d %d %d %d %d %d", value[0], value[1], value[2], value[3], value[4],
                        value[5]);
        if (count != 6) begin
          fail($sformatf("%s: short guide line", path));
          break;
        end
        check.tag = int'(value[0]);
        check.base = value[1];
        check.stride = value[2];
        check.width = int'(value[3]);
        check.height = int'(value[4]);
        check.offset = value[5];
        check.pixel_bytes = 2;
        check.guide = 1'b1;
        map_checks.push_back(check);
      end else if (kind == "eight") begin
        // Scratch region of an eight-path job: tag, base, stride
        count = $fscanf(fd, "%d %d %d", value[0], value[1], value[2]);
        if (count != 3) begin
          fail($sformatf("%s: short eight line", path));
          break;
        end
        job = job_for_tag(int'(value[0]));
        job.eight_path = 1'b1;
        job.scratch_base = value[1];
        job.scratch_stride = value[2];
        for (int id = int'(IMAGE_IDS); id < READ_IDS; id++) begin
          job.region_low[id] = value[1];
          job.region_high[id] = value[1] + value[2] * longint'(job.height - 1) +
              longint'(REC_BEAT_BYTES) * longint'(job.width);
        end
      end else if (kind == "coarse") begin
        // Guide region of a 384-level job: tag, base, stride
        count = $fscanf(fd, "%d %d %d", value[0], value[1], value[2]);
        if (count != 3) begin
          fail($sformatf("%s: short coarse line", path));
          break;
        end
        job = job_for_tag(int'(value[0]));
        job.coarse_fine = 1'b1;
        job.scratch_base = value[1];
        job.scratch_stride = value[2];
        for (int id = int'(IMAGE_IDS); id < READ_IDS; id++) begin
          job.region_low[id] = value[1];
          job.region_high[id] = value[1] + value[2] * longint'(job.height / 2 - 1) +
              longint'(job.width);
        end
      end else if (kind == "read_damage") begin
        // kind (0 swap, 1 flip, 2 flip seen by lane B), first, second (-1
        // for none), bytes, bit, and the region whose first read triggers it
        read_damage_t plan;
        count = 0;
        for (int field = 0; field < 7; field++) count += $fscanf(fd, "%d", value[field]);
        if (count != 7 || value[0] < 0 || value[0] > 2) begin
          fail($sformatf("%s: bad read_damage line", path));
          break;
        end
        plan = '{
            kind: read_damage_e'(value[0]),
            first: value[1],
            second: value[2],
            bytes: int'(value[3]),
            bit_index: int'(value[4]),
            low: value[5],
            high: value[6]
        };
        read_damages.push_back(plan);
      end else if (kind == "rec") begin
        // Records left in the scratch region, checked like a map
        map_check_t check;
        count = $fscanf(fd, "%d %d %d %d %d %d", value[0], value[1], value[2], value[3], value[4],
                        value[5]);
        if (count != 6) begin
          fail($sformatf("%s: short rec line", path));
          break;
        end
        check.tag = int'(value[0]);
        check.base = value[1];
        check.stride = value[2];
        check.width = int'(value[3]);
        check.height = int'(value[4]);
        check.offset = value[5];
        check.pixel_bytes = int'(REC_BEAT_BYTES);
        check.guide = 1'b0;
        map_checks.push_back(check);
      end else if (kind == "damage") begin
        // flip, first, second (-1 for none), bytes, bit, record bursts before it
        damage_plan_t plan;
        count = $fscanf(fd, "%d %d %d %d %d %d", value[0], value[1], value[2], value[3], value[4],
                        value[5]);
        if (count != 6) begin
          fail($sformatf("%s: short damage line", path));
          break;
        end
        plan = '{
            flip: value[0] != 0,
            first: value[1],
            second: value[2],
            bytes: int'(value[3]),
            bit_index: int'(value[4]),
            after_bursts: int'(value[5])
        };
        damage_plans.push_back(plan);
      end else if (kind == "error_dir") begin
        // An error range that answers reads (1) or writes (2) only
        error_range_t range;
        count = $fscanf(fd, "%d %d %d %d", value[0], value[1], value[2], value[3]);
        if (count != 4 || value[3] < 1 || value[3] > 2) begin
          fail($sformatf("%s: bad error_dir line", path));
          break;
        end
        range.base = value[0];
        range.size = value[1];
        range.resp = 2'(value[2]);
        range.dir  = int'(value[3]);
        error_ranges.push_back(range);
      end else if (kind == "hist") begin
        hist_check_t check;
        count = $fscanf(fd, "%d %d %d", value[0], value[1], value[2]);
        if (count != 3) begin
          fail($sformatf("%s: short hist line", path));
          break;
        end
        check.tag = int'(value[0]);
        check.base = value[1];
        check.offset = value[2];
        hist_checks.push_back(check);
      end else if (kind == "error") begin
        error_range_t range;
        count = $fscanf(fd, "%d %d %d", value[0], value[1], value[2]);
        if (count != 3) begin
          fail($sformatf("%s: short error line", path));
          break;
        end
        range.base = value[0];
        range.size = value[1];
        range.resp = 2'(value[2]);
        range.dir  = 0;
        error_ranges.push_back(range);
      end else if (kind == "ecc") begin
        flip_plan_t plan;
        count = $fscanf(fd, "%d %d %d %d", value[0], value[1], value[2], value[3]);
        if (count != 4 || value[1] < 0 || value[1] >= longint'(FLIP_TARGETS) || value[2] < 1 ||
            value[2] > 2)
        begin
          fail($sformatf("%s: bad ecc line", path));
          break;
        end
        plan = '{
            tag: int'(value[0]),
            target: int'(value[1]),
            bits: int'(value[2]),
            skip: int'(value[3]),
            writes: 0,
            state: FLIP_ARMED,
            addr: 0,
            reads: 0,
            lost: 0,
            checked: 1'b0
        };
        flips.push_back(plan);
      end else if (kind == "race") begin
        count = $fscanf(fd, "%d", value[0]);
        if (count != 1) begin
          fail($sformatf("%s: short race line", path));
          break;
        end
        job = job_for_tag(int'(value[0]));
        job.race = 1'b1;
      end else if (kind == "traffic") begin
        count = $fscanf(fd, "%d %d", value[0], value[1]);
        if (count != 2) begin
          fail($sformatf("%s: short traffic line", path));
          break;
        end
        expected_read_bursts  = int'(value[0]);
        expected_write_bursts = int'(value[1]);
      end else begin
        fail($sformatf("%s: unknown line '%s'", path, kind));
        break;
      end
    end
    $fclose(fd);
    if (start_order.size() == 0 && jobs_by_tag.size() == 0)
      fail($sformatf("%s lists no job", path));
  endtask

  function automatic bit file_exists(string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    $fclose(fd);
    return 1'b1;
  endfunction

  // Direct APB, driven on the falling edge
  task automatic apb_access(input bit write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [APB_DATA_W-1:0] write_data,
                            output logic [APB_DATA_W-1:0] read_data, output logic slverr);
    int waits;
    direct_psel    = 1'b1;
    direct_penable = 1'b0;
    direct_pwrite  = write;
    direct_paddr   = addr;
    direct_pwdata  = write_data;
    @(negedge clk);
    direct_penable = 1'b1;
    waits = 0;
    do begin
      @(negedge clk);
      waits++;
    end while (!apb_done_q && waits < APB_WAIT_LIMIT);
    if (!apb_done_q) fail($sformatf("APB access to %h not completed", addr));
    read_data      = apb_rdata_q;
    slverr         = apb_slverr_q;
    direct_psel    = 1'b0;
    direct_penable = 1'b0;
  endtask

  task automatic apb_expect(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] mask,
                            input logic [APB_DATA_W-1:0] value, input string what);
    logic [APB_DATA_W-1:0] data;
    logic slverr;
    apb_access(1'b0, addr, '0, data, slverr);
    if (slverr) fail($sformatf("%s: read of %h got PSLVERR", what, addr));
    if ((data & mask) != value)
      fail($sformatf(
           "%s: register %h expected %h (mask %h), got %h", what, addr, value, mask, data & mask));
  endtask

  // Script of a test's first steps, one command a line, numbers in hex:
  //   w <addr> <data>                 APB write
  //   r <addr> <mask> <value>         APB read and compare
  //   poll <addr> <mask> <value>      read until it matches
  //   wait <cycles>
  //   wait_start                      until the next job starts
  //   wait_traffic                    until reads and writes are outstanding
  //   reset_all | reset_engine [<cycles>]   reset with or without the memory,
  //                                   RESET_CYCLES rising edges unless given
  //   status <word> <err_addr>        wait for a status and compare its head
  //   wait_job <tag> <point>          see wait_job for the points
  //   wait_idle                       poll STATUS.IDLE, nothing outstanding when set
  //   hold_aw | release_aw | hold_r   hold AW, or R until the next reset
  //   hold_rburst <ids> <n>           hold the R data of the nth read burst from
  //                                   now with an ID in mask ids
  //   hold_bburst <ids> <n>           hold the B response of the nth write burst
  //   release_rburst | release_bburst let the held burst go, fails if none was held
  //   wait_wbeats <count>             W beats taken while AW is held
  //   race_learn <tag>                cycles from the last response to the push
  //   abort_race <tag> <offset> <crc_left> <crc_right> <crc_map>
  //   abort_race_hits                 aborts in the push cycle and the next each met
  //   w_cycles <addr> <num> <den> <delta>   write S_CYCLES x num / den + delta
  //   ecc_check                       ECC counters against the flips, then clear
  //   we <addr> <data>                APB write that must get PSLVERR
  //   rnz <addr> <mask>               APB read that must not be zero under mask
  //   irq <level>                     o_irq must be at this level two cycles on
  //   meet <rule> <first tag>         same-cycle sweep, see meet_sweep
  //   meet_push_full <running tag> <first tag> learn|push|take   see meet_push_full
  //   meet_push_hits <count>          that many aimed trials, each one met
  //   abort_take <prev tag> <tag> <offset> <3 CRCs of prev> <3 CRCs of tag>
  //   abort_take_hits                 offsets -1, 0 and +1 each met once
  //   irq_watch off|0|1|fatal         o_irq held every cycle, see monitor_irq
  //   statusm <word> <mask> <err_addr>  status head compared under a mask
  //   w_switch <addr> <tag> <delta>   write the cycles from the take of job tag
  //                                   to the end of its reverse pass, plus delta
  //   wait_switch <tag> <delta>       wait as many cycles, plus delta
  //   abort_switch <tag>              abort while the last record or guide response is held
  //   abort_rec_burst <tag>           abort while the last record burst is stalled
  task automatic run_apb_script(string path);
    int fd;
    int fields;
    int polls;
    int count;
    int numerator;
    int denominator;
    int delta;
    bit reached;
    string kind;
    string point;
    logic [31:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic [31:0] read_data;
    logic [31:0] crc[3];
    logic [31:0] crc_prev[3];
    logic slverr;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      fields = 0;
      case (kind)
        "w": begin
          fields = $fscanf(fd, "%h %h", addr, data);
          if (fields == 2) begin
            apb_access(1'b1, addr[APB_ADDR_W-1:0], data, read_data, slverr);
            if (slverr) fail($sformatf("%s: write of %h got PSLVERR (%h)", path, addr, read_data));
          end
        end
        "r": begin
          fields = $fscanf(fd, "%h %h %h", addr, mask, data) - 1;
          if (fields == 2) apb_expect(addr[APB_ADDR_W-1:0], mask, data, path);
        end
        "poll": begin
          fields = $fscanf(fd, "%h %h %h", addr, mask, data) - 1;
          polls  = 0;
          do begin
            apb_access(1'b0, addr[APB_ADDR_W-1:0], '0, read_data, slverr);
            polls++;
          end while ((read_data & mask) != data && polls < IDLE_WAIT_LIMIT);
          if ((read_data & mask) != data)
            fail($sformatf("%s: register %h never matched %h under mask %h", path, addr, data, mask
                 ));
        end
        "wait": begin
          fields = $fscanf(fd, "%h", data) + 1;
          wait_cycles(int'(data));
        end
        "wait_start": begin
          fields = 2;
          wait_for_start();
        end
        "wait_traffic": begin
          fields = 2;
          wait_for_traffic();
        end
        "reset_all": begin
          fields = read_reset_cycles(fd, count);
          if (fields == 2) reset_engine("mid-frame, memory model too", 1'b1, count);
        end
        "reset_engine": begin
          fields = read_reset_cycles(fd, count);
          if (fields == 2) reset_engine("engine alone", 1'b0, count);
        end
        "status": begin
          fields = $fscanf(fd, "%h %h", data, addr);
          if (fields == 2) begin
            poll_status();
            apb_expect(REG_S_WORD, '1, data, {path, ": S_WORD"});
            apb_expect(REG_S_ERR_ADDR, '1, addr, {path, ": S_ERR_ADDR"});
          end
        end
        "wait_job": begin
          fields = $fscanf(fd, "%h %s", data, point);
          if (fields == 2) begin
            wait_job(int'(data), point, reached);
            // The rest of the script assumes the point was reached
            if (!reached) break;
          end
        end
        "wait_idle": begin
          fields = 2;
          wait_idle();
        end
        "hold_aw": begin
          fields = 2;
          while (awvalid) @(negedge clk);
          hold_aw = 1'b1;
          $display("[%0d] AWREADY held low", cycle);
        end
        "release_aw": begin
          fields  = 2;
          hold_aw = 1'b0;
          $display("[%0d] AWREADY released", cycle);
        end
        "hold_r": begin
          fields = 2;
          hold_r = 1'b1;
          $display("[%0d] R channel held", cycle);
        end
        "hold_rburst": begin
          fields = $fscanf(fd, "%h %d", mask, count);
          if (fields == 2 && (mask[31:16] != 0 || mask[15:0] == 0 || count < 1)) fields = 0;
          if (fields == 2) begin
            u_mem.hold_read_burst(mask[15:0], count);
            $display("[%0d] R data of read burst %0d with an ID in %h to be held", cycle, count,
                     mask[15:0]);
          end
        end
        "hold_bburst": begin
          fields = $fscanf(fd, "%h %d", mask, count);
          if (fields == 2 && (mask[31:16] != 0 || mask[15:0] == 0 || count < 1)) fields = 0;
          if (fields == 2) begin
            u_mem.hold_write_burst(mask[15:0], count);
            $display("[%0d] B response of write burst %0d with an ID in %h to be held", cycle,
                     count, mask[15:0]);
          end
        end
        "release_rburst": begin
          fields = 2;
          count  = int'(u_mem.release_read_bursts());
          $display("[%0d] %0d held read bursts released", cycle, count);
          if (count == 0) fail($sformatf("%s: release_rburst found no read burst held", path));
        end
        "release_bburst": begin
          fields = 2;
          count  = int'(u_mem.release_write_bursts());
          $display("[%0d] %0d held write responses released", cycle, count);
          if (count == 0) fail($sformatf("%s: release_bburst found no write response held", path));
        end
        "wait_wbeats": begin
          fields = $fscanf(fd, "%d", count) + 1;
          if (fields == 2) wait_w_beats(count);
        end
        "race_learn": begin
          fields = $fscanf(fd, "%h", data) + 1;
          if (fields == 2) race_learn(int'(data));
        end
        "abort_race": begin
          fields = $fscanf(fd, "%h %d %h %h %h", data, delta, crc[0], crc[1], crc[2]) - 3;
          if (fields == 2) abort_race(int'(data), delta, crc[0], crc[1], crc[2]);
        end
        "abort_race_hits": begin
          fields = 2;
          $display("[%0d] abort race: aborts in the push cycle %0d, in the cycle after %0d", cycle,
                   race_hits[0], race_hits[1]);
          if (race_hits[0] == 0 || race_hits[1] == 0)
            fail("abort race: no abort landed in the status push cycle or in the cycle after it");
        end
        "w_cycles": begin
          fields = $fscanf(fd, "%h %d %d %d", addr, numerator, denominator, delta) - 2;
          if (fields == 2 && denominator > 0)
            write_from_cycles(addr[APB_ADDR_W-1:0], numerator, denominator, delta);
          else fields = 0;
        end
        "ecc_check": begin
          fields = 2;
          check_ecc_counters();
        end
        "we": begin
          fields = $fscanf(fd, "%h %h", addr, data);
          if (fields == 2) begin
            apb_access(1'b1, addr[APB_ADDR_W-1:0], data, read_data, slverr);
            if (!slverr) fail($sformatf("%s: write of %h to %h got no PSLVERR", path, data, addr));
          end
        end
        "rnz": begin
          fields = $fscanf(fd, "%h %h", addr, mask);
          if (fields == 2) begin
            apb_access(1'b0, addr[APB_ADDR_W-1:0], '0, read_data, slverr);
            if (slverr) fail($sformatf("%s: read of %h got PSLVERR", path, addr));
            if ((read_data & mask) == 0)
              fail($sformatf(
                   "%s: register %h reads %h, zero under mask %h", path, addr, read_data, mask));
          end
        end
        "irq": begin
          fields = $fscanf(fd, "%h", data) + 1;
          // The spec gives o_irq no latency, so two cycles are allowed for it
          wait_cycles(2);
          if (fields == 2 && irq !== data[0])
            fail($sformatf("%s: o_irq %b, expected %b", path, irq, data[0]));
        end
        "meet": begin
          fields = $fscanf(fd, "%s %h", point, data);
          if (fields == 2) meet_sweep(point, int'(data));
        end
        "meet_push_full": begin
          fields = $fscanf(fd, "%h %h %s", addr, data, point) - 1;
          if (fields == 2) meet_push_full(int'(addr), int'(data), point);
        end
        "abort_take": begin
          fields = $fscanf(
              fd,
              "%h %h %d %h %h %h %h %h %h",
              addr,
              data,
              delta,
              crc_prev[0],
              crc_prev[1],
              crc_prev[2],
              crc[0],
              crc[1],
              crc[2]
          ) - 7;
          if (fields == 2) abort_take(int'(addr), int'(data), delta, crc_prev, crc);
        end
        "abort_take_hits": begin
          fields = 2;
          $display("[%0d] abort take: offsets -1, 0 and +1 met in %0d, %0d and %0d trials", cycle,
                   take_hits[0], take_hits[1], take_hits[2]);
          if (take_hits[0] == 0 || take_hits[1] == 0 || take_hits[2] == 0)
            fail("abort take: offsets -1, 0 and +1 from the take were not all met");
        end
        "irq_watch": begin
          fields = $fscanf(fd, "%s", point) + 1;
          if (fields == 2) begin
            irq_halt_cycle = -1;
            case (point)
              "off": irq_watch = -1;
              "0": irq_watch = 0;
              "1": irq_watch = 1;
              "fatal": irq_watch = 2;
              default: fields = 0;
            endcase
            $display("[%0d] o_irq watch %s", cycle, point);
          end
        end
        "statusm": begin
          fields = $fscanf(fd, "%h %h %h", data, mask, addr) - 1;
          if (fields == 2) begin
            poll_status();
            apb_expect(REG_S_WORD, mask, data & mask, {path, ": S_WORD"});
            apb_expect(REG_S_ERR_ADDR, '1, addr, {path, ": S_ERR_ADDR"});
          end
        end
        "w_switch": begin
          fields = $fscanf(fd, "%h %h %d", addr, data, delta) - 1;
          if (fields == 2) write_switch_cycles(addr[APB_ADDR_W-1:0], int'(data), delta);
        end
        "wait_switch": begin
          fields = $fscanf(fd, "%h %d", data, delta);
          if (fields == 2) wait_switch_cycles(int'(data), delta);
        end
        "abort_switch": begin
          fields = $fscanf(fd, "%h", data) + 1;
          if (fields == 2) abort_at_switch(int'(data));
        end
        "abort_rec_burst": begin
          fields = $fscanf(fd, "%h", data) + 1;
          if (fields == 2) abort_in_record_burst(int'(data));
        end
        "meet_push_hits": begin
          fields = $fscanf(fd, "%d", count) + 1;
          $display("[%0d] meet push_full: %0d of %0d aimed trials met their cycle", cycle,
                   meet_push_hits, meet_push_aimed);
          if (fields == 2 && (meet_push_aimed != count || meet_push_hits != count))
            fail($sformatf("meet push_full: %0d trials aimed and %0d met, expected %0d each",
                           meet_push_aimed, meet_push_hits, count));
        end
        default: fields = 0;
      endcase
      if (fields != 2) begin
        fail($sformatf("%s: cannot parse a '%s' line", path, kind));
        break;
      end
    end
    $fclose(fd);
  endtask

  // Same-cycle rules. Each trial holds descriptors that fail the check (all
  // staging fields zero but the tag) behind CTRL.STOP, releases STOP and
  // makes one access a number of cycles later. The outcome must follow from
  // the order of that access and the queue pops or status pushes seen on the
  // top-level nets, and the sweep must put the access on such a cycle at
  // least once.
  task automatic meet_stage_clear();
    for (logic [APB_ADDR_W-1:0] addr = REG_STAGE_FIRST; addr <= REG_STAGE_LAST; addr += 4)
      apb_write(addr, '0);
  endtask

  task automatic meet_push(input int tag, output logic slverr);
    logic [APB_DATA_W-1:0] data;
    job_record job;
    apb_write(REG_D_TAG, APB_DATA_W'(tag));
    apb_access(1'b1, REG_D_PUSH, 32'h1, data, slverr);
    if (!slverr) begin
      job = job_for_tag(tag);
      job.expect_status = 1'b1;
      job.expected_cause = int'(CAUSE_BAD_DESC);
    end
  endtask

  task automatic meet_pop(input int tag);
    poll_status();
    apb_expect(REG_S_WORD, '1, S_WORD_VALID | (APB_DATA_W'(CAUSE_BAD_DESC) << 8) | APB_DATA_W'(tag),
               "meet: S_WORD");
    apb_write(REG_S_POP, 32'h1);
  endtask

  function automatic int meet_count_before(longint events[$], longint access);
    int count;
    count = 0;
    foreach (events[index]) if (events[index] < access) count++;
    return count;
  endfunction

  // Releases STOP, waits delay cycles and makes one access, with the cycle
  // of its access phase
  task automatic meet_access(input int delay, input logic [APB_ADDR_W-1:0] addr,
                             input logic [APB_DATA_W-1:0] value, output logic slverr,
                             output longint access);
    logic [APB_DATA_W-1:0] data;
    meet_pops.delete();
    meet_pushes.delete();
    meet_armed = 1'b1;
    apb_write(REG_CTRL, '0);
    wait_cycles(delay);
    apb_access(1'b1, addr, value, data, slverr);
    access = last_access_cycle;
    wait_cycles(MEET_SETTLE);
    meet_armed = 1'b0;
  endtask

  // D_PUSH into a full queue at the end of a running job. A STOP release or
  // an S_POP lets the take follow in the next cycle, which no APB access can
  // meet, so the queue is filled behind a running job instead. Its write
  // responses are held once its last W beat is out and then let through one
  // a cycle, the last one on a chosen cycle, so its status push and the take
  // behind it land a fixed number of cycles later. The learning trial measures
  // those lags. Every later trial aims one write of a train of D_PUSH writes,
  // two cycles apart, at the status push or at the take, and fails if it
  // misses. The train goes on until a write is taken, and a write is refused
  // exactly when no pop came before its cycle.
  task automatic meet_push_full(input int running_tag, input int first_tag, input string aim);
    job_record job;
    bit reached;
    bit held;
    bit aimed;
    bit met;
    int pending;
    int lag;
    int event_index;
    longint base;
    longint release_cycle;
    longint train_cycle;
    longint target;
    longint event_cycle;
    longint accesses[$];
    logic slverr;

    case (aim)
      "learn": event_index = -1;
      "push": event_index = 0;
      "take": event_index = 1;
      default: begin
        fail($sformatf("meet push_full: unknown aim %s", aim));
        return;
      end
    endcase
    aimed = event_index >= 0;
    if (aimed && meet_lags[event_index] < 0) begin
      fail("meet push_full: an aimed trial before the learning trial");
      return;
    end
    lag = aimed ? meet_lags[event_index] : 0;

    wait_job(running_tag, "started", reached);
    if (!reached) return;
    job = jobs_by_tag[running_tag];
    meet_stage_clear();
    for (int index = 0; index < int'(QUEUE_DEPTH); index++) begin
      meet_push(first_tag + index, slverr);
      if (slverr) fail($sformatf("meet push_full: push %0d of %0d refused", index, QUEUE_DEPTH));
    end
    apb_write(REG_IRQ_STATUS, IRQ_ALL);
    apb_write(REG_D_TAG, APB_DATA_W'(first_tag + int'(QUEUE_DEPTH)));

    // Every response but the last, one a cycle
    hold_responses(job, "meet push_full", pending, held);
    if (!held) return;
    for (int index = 0; index < pending - 1; index++) begin
      wait_memory_response();
      hold_b = 1'b0;
      @(negedge clk);
      hold_b = 1'b1;
    end
    wait_memory_response();
    if (aw_count - b_count != 1 || job.pushes != 0) begin
      fail($sformatf("meet push_full: job %0d, %0d responses left after the release, status %0d",
                     running_tag, aw_count - b_count, job.pushes));
      hold_b = 1'b0;
      return;
    end

    // Release at the negedge before edge r takes the last response at edge
    // r, and a write started at the negedge before edge a lands at edge a + 1
    base = cycle;
    release_cycle = base + ((2 * MEET_PUSH_LEAD + 1 > lag) ? 2 * MEET_PUSH_LEAD + 1 - lag : 0);
    target = release_cycle + lag;
    train_cycle = target - 1 - 2 * MEET_PUSH_LEAD;
    meet_pops.delete();
    meet_pushes.delete();
    meet_armed = 1'b1;
    fork
      begin
        wait_cycles(int'(release_cycle - base));
        hold_b = 1'b0;
      end
      begin
        wait_cycles(int'(train_cycle - base));
        meet_push_train(accesses, slverr);
      end
    join
    meet_armed = 1'b0;
    if (!slverr) begin
      job_record pushed;
      pushed = job_for_tag(first_tag + int'(QUEUE_DEPTH));
      pushed.expect_status = 1'b1;
      pushed.expected_cause = int'(CAUSE_BAD_DESC);
    end else begin
      fail($sformatf("meet push_full: no D_PUSH taken in %0d writes", accesses.size()));
    end

    // Lags learned or met
    if (job.last_b != release_cycle)
      fail($sformatf("meet push_full: last response of job %0d at %0d, released for %0d",
                     running_tag, job.last_b, release_cycle));
    if (meet_pushes.size() == 0 || meet_pops.size() == 0 || meet_pushes[0] != job.push_cycle) begin
      fail($sformatf("meet push_full: job %0d, %0d status pushes and %0d pops seen", running_tag,
                     meet_pushes.size(), meet_pops.size()));
    end else if (!aimed) begin
      meet_lags[0] = int'(job.push_cycle - job.last_b);
      meet_lags[1] = int'(meet_pops[0] - job.last_b);
      $display("[%0d] meet push_full: job %0d pushed its status %0d cycles and the take followed %0d cycles after its last response",
               cycle, running_tag, meet_lags[0], meet_lags[1]);
    end else begin
      event_cycle = (event_index == 0) ? job.push_cycle : meet_pops[0];
      met = 1'b0;
      foreach (accesses[index]) if (accesses[index] == event_cycle) met = 1'b1;
      meet_push_aimed++;
      if (met) begin
        meet_push_hits++;
        $display("[%0d] meet push_full: job %0d, D_PUSH met the %s at cycle %0d, write %0d of %0d",
                 cycle, running_tag, aim, event_cycle, MEET_PUSH_LEAD + 1, accesses.size());
      end else begin
        fail($sformatf(
             "meet push_full: job %0d, %s at cycle %0d (%0d after the last response, learned %0d), D_PUSH writes at %0d to %0d",
             running_tag, aim, event_cycle, event_cycle - job.last_b, lag, accesses[0],
             accesses[$]));
      end
    end

    // Statuses of the job and of every descriptor that was queued
    apb_expect(REG_IRQ_STATUS, IRQ_OVERFLOW, IRQ_OVERFLOW, "meet: OVERFLOW after refused pushes");
    poll_status();
    apb_expect(REG_S_WORD, '1, S_WORD_VALID | APB_DATA_W'(running_tag), "meet: S_WORD");
    apb_write(REG_S_POP, 32'h1);
    for (int index = 0; index < int'(QUEUE_DEPTH); index++) meet_pop(first_tag + index);
    if (!slverr) meet_pop(first_tag + int'(QUEUE_DEPTH));
    apb_expect(REG_S_WORD, '1, '0, "meet: S_WORD after the trial");
    apb_write(REG_IRQ_STATUS, IRQ_ALL);
    apb_write(REG_ERR_CLEAR, 32'h1);
  endtask

  // D_PUSH writes two cycles apart until one is taken, with the cycle of each
  task automatic meet_push_train(output longint accesses[$], output logic slverr);
    logic [APB_DATA_W-1:0] data;
    int prior;
    accesses.delete();
    do begin
      apb_access(1'b1, REG_D_PUSH, 32'h1, data, slverr);
      accesses.push_back(last_access_cycle);
      prior = meet_count_before(meet_pops, last_access_cycle);
      if (slverr != (prior == 0))
        fail($sformatf(
             "meet push_full: D_PUSH at cycle %0d after %0d pops got PSLVERR %b",
             last_access_cycle,
             prior,
             slverr
             ));
    end while (slverr && accesses.size() < int'(JOB_WAIT_LIMIT / 2));
  endtask

  // Until the memory presents a write response, while the engine sees none
  task automatic wait_memory_response();
    int waited;
    waited = 0;
    while (!mem_bvalid && waited < int'(W_BEAT_WAIT_LIMIT)) begin
      @(negedge clk);
      waited++;
    end
    if (!mem_bvalid) fail("no write response from the memory while responses were held");
  endtask

  //   pop_empty  S_POP of an empty queue while a status is pushed
  //   w1c        IRQ_STATUS write-one-to-clear and a new DONE and ERROR
  //   err_clear  ERR_CLEAR and a new error entry
  task automatic meet_sweep(input string rule, input int first_tag);
    int tag;
    int hits;
    int prior;
    logic slverr;
    logic expect_refused;
    longint access;
    logic [APB_DATA_W-1:0] expected;
    tag  = first_tag;
    hits = 0;
    meet_stage_clear();
    for (int delay = 0; delay < int'(MEET_DELAYS); delay++) begin
      apb_write(REG_CTRL, 32'h1);
      apb_write(REG_IRQ_STATUS, IRQ_ALL);
      apb_write(REG_ERR_CLEAR, 32'h1);
      case (rule)
        "pop_empty": begin
          meet_push(tag, slverr);
          meet_access(delay, REG_S_POP, 32'h1, slverr, access);
          prior = meet_count_before(meet_pushes, access);
          expect_refused = (prior == 0);
          if (meet_pushes.size() > 0 && meet_pushes[0] == access) hits++;
          if (slverr != expect_refused)
            fail($sformatf(
                 "meet %s delay %0d: S_POP at cycle %0d after %0d pushes got PSLVERR %b",
                 rule,
                 delay,
                 access,
                 prior,
                 slverr
                 ));
          apb_expect(REG_IRQ_STATUS, IRQ_OVERFLOW, slverr ? IRQ_OVERFLOW : '0,
                     "meet: IRQ_STATUS.OVERFLOW after S_POP");
          if (slverr) meet_pop(tag);
          apb_expect(REG_S_WORD, '1, '0, "meet: S_WORD after the trial");
          tag++;
        end
        "w1c": begin
          meet_push(tag, slverr);
          meet_access(delay, REG_IRQ_STATUS, IRQ_DONE_ERROR, slverr, access);
          if (meet_pushes.size() != 1)
            fail($sformatf("meet %s delay %0d: %0d status pushes", rule, delay, meet_pushes.size()
                 ));
          else begin
            if (meet_pushes[0] == access) hits++;
            expected = (meet_pushes[0] >= access) ? IRQ_DONE_ERROR : '0;
            apb_expect(
                REG_IRQ_STATUS, IRQ_DONE_ERROR, expected, $sformatf(
                "meet %s delay %0d, clear at %0d, push at %0d", rule, delay, access, meet_pushes[0]
                ));
          end
          meet_pop(tag);
          tag++;
        end
        "err_clear": begin
          meet_push(tag, slverr);
          meet_push(tag + 1, slverr);
          meet_access(delay, REG_ERR_CLEAR, 32'h1, slverr, access);
          if (meet_pushes.size() != 2)
            fail($sformatf("meet %s delay %0d: %0d status pushes", rule, delay, meet_pushes.size()
                 ));
          else begin
            if (meet_pushes[0] == access || meet_pushes[1] == access) hits++;
            if (access <= meet_pushes[0]) expected = APB_DATA_W'(tag);
            else if (access <= meet_pushes[1]) expected = APB_DATA_W'(tag + 1);
            else expected = '0;
            if (expected != '0)
              expected = ERR_CAUSE_VALID | (expected << 8) | APB_DATA_W'(CAUSE_BAD_DESC);
            apb_expect(REG_ERR_CAUSE, '1, expected, $sformatf(
                       "meet %s delay %0d, clear at %0d, pushes at %0d and %0d",
                       rule,
                       delay,
                       access,
                       meet_pushes[0],
                       meet_pushes[1]
                       ));
          end
          meet_pop(tag);
          meet_pop(tag + 1);
          tag += 2;
        end
        default: begin
          fail($sformatf("meet: unknown rule %s", rule));
          return;
        end
      endcase
    end
    apb_write(REG_CTRL, '0);
    apb_write(REG_IRQ_STATUS, IRQ_ALL);
    apb_write(REG_ERR_CLEAR, 32'h1);
    $display("[%0d] meet %s: the access met the event in %0d of %0d trials", cycle, rule, hits,
             MEET_DELAYS);
    if (hits == 0) fail($sformatf("meet %s: no trial put the access on the event cycle", rule));
  endtask

  task automatic wait_for_start();
    int waited;
    int started_before;
    started_before = next_start;
    waited = 0;
    while (next_start == started_before && waited < IDLE_WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (next_start == started_before) fail("no job started");
  endtask

  task automatic wait_for_traffic();
    int waited;
    waited = 0;
    while ((reads_total() == 0 || aw_count == b_count) && waited < IDLE_WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (reads_total() == 0 || aw_count == b_count)
      fail("never saw reads and writes outstanding together");
    $display("[%0d] reads outstanding %s, write bursts %0d", cycle, reads_text(),
             aw_count - b_count);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Length of a scripted reset: the rest of the line holds nothing, or one
  // hex count of rising edges
  function automatic int read_reset_cycles(input int fd, output int count);
    string line;
    string word;
    int words;
    bit hex;
    bit space;
    void'($fgets(line, fd));
    word  = "";
    words = 0;
    hex   = 1'b1;
    space = 1'b1;
    for (int index = 0; index < line.len(); index++) begin
      if (line[index] inside {" ", "\t", "\r", "\n"}) begin
        space = 1'b1;
      end else begin
        if (space) words++;
        space = 1'b0;
        word  = {word, line.substr(index, index)};
        if (!(line[index] inside {["0" : "9"], ["a" : "f"], ["A" : "F"]})) hex = 1'b0;
      end
    end
    count = int'(RESET_CYCLES);
    if (words == 0) return 2;
    if (words > 1 || !hex || word.len() > 7 || word.atohex() < 1) return 0;
    count = word.atohex();
    return 2;
  endfunction

  // Engine reset for a number of rising edges, with the memory in the same
  // cycles when asked. The first access after it starts its setup phase in
  // the first cycle out of reset.
  task automatic reset_engine(string why, bit with_memory, int cycles);
    logic [APB_DATA_W-1:0] data;
    logic slverr;
    $display("[%0d] reset: %s, %0d cycles", cycle, why, cycles);
    rst_n     = 1'b0;
    mem_rst_n = !with_memory;
    running   = null;
    hold_aw   = 1'b0;
    hold_r    = 1'b0;
    hold_b    = 1'b0;
    desc_writes.delete();
    pop_cycles.delete();
    // A reset already under way, as at power-up, counts its earlier edges
    while (reset_edges < cycles) @(negedge clk);
    rst_n = 1'b1;
    mem_rst_n = 1'b1;
    apb_access(1'b0, REG_ID, '0, data, slverr);
    if (data != CNK_ID || slverr)
      fail($sformatf("first access after reset: ID %h, slverr %b", data, slverr));
    apb_expect(REG_STATUS, '1, STATUS_RESET, "STATUS after reset");
    apb_expect(REG_IRQ_STATUS, '1, '0, "IRQ_STATUS after reset");
    apb_expect(REG_S_WORD, '1, '0, "S_WORD after reset");
  endtask

  task automatic wait_for_quiet();
    int waited;
    waited = 0;
    while (waited < IDLE_WAIT_LIMIT && (reads_total() != 0 ||
           aw_count != b_count || wlast_count != b_count || arvalid || awvalid || wvalid)) begin
      @(negedge clk);
      waited++;
    end
    for (int id = 0; id < READ_IDS; id++) begin
      if (reads_open[id] != 0)
        fail($sformatf("%0d reads of ID %0d never answered", reads_open[id], id));
    end
    if (aw_count != b_count || wlast_count != b_count)
      fail($sformatf(
           "writes never answered: AW %0d, W bursts %0d, B %0d", aw_count, wlast_count, b_count));
    if (arvalid || awvalid || wvalid) fail("an AXI valid is still raised after the last job");
  endtask

  function automatic logic [7:0] memory_byte(longint address);
    if (address < 0 || address >= longint'(MEM_BYTES)) begin
      fail($sformatf("address %h is outside the memory model", address));
      return '0;
    end
    return u_mem.mem[MEM_ADDR_W'(address)];
  endfunction

  // Map and histogram regions, byte for byte
  task automatic compare_memory();
    foreach (map_checks[index]) begin
      map_check_t check;
      int wrong_pixels;
      int wrong_codes[16][16];
      longint span;
      string what;
      int step;
      check = map_checks[index];
      step  = check.pixel_bytes;
      what  = check.guide ? "guide" : (step == 2) ? "map" : "records";
      if (jobs_by_tag.exists(
              check.tag
          ) && jobs_by_tag[check.tag].race && jobs_by_tag[check.tag].cause != int'(CAUSE_OK)) begin
        $display("%s of job %0d: not compared, the abort won the race", what, check.tag);
        continue;
      end
      wrong_pixels = 0;
      foreach (wrong_codes[want_code, got_code]) wrong_codes[want_code][got_code] = 0;
      for (longint y = 0; y < longint'(check.height); y++) begin
        span = (y == longint'(check.height) - 1) ? longint'(step) * longint'(check.width) :
            check.stride;
        for (longint column = 0; column < span; column += longint'(step)) begin
          longint address;
          longint slot;
          logic [REC_W-1:0] got;
          logic [REC_W-1:0] want;
          address = check.base + y * check.stride + column;
          slot = check.offset + y * check.stride + column;
          got = '0;
          want = '0;
          for (int part = 0; part < step; part++) begin
            got[8*part+:8]  = memory_byte(address + longint'(part));
            want[8*part+:8] = expected[EXPECT_ADDR_W'(slot+longint'(part))];
          end
          if (got !== want) begin
            if (column >= longint'(step) * longint'(check.width)) begin
              fail($sformatf(
                   "%s of job %0d: stride gap after row %0d, byte offset %0d, expected %s got %s (must be untouched)",
                   what,
                   check.tag,
                   y,
                   column,
                   (step == 2) ? $sformatf(
                       "%h", want[15:0]
                   ) : $sformatf(
                       "%h", want
                   ),
                   (step == 2) ? $sformatf(
                       "%h", got[15:0]
                   ) : $sformatf(
                       "%h", got
                   )
                   ));
            end else begin
              if (wrong_pixels == 0)
                fail($sformatf(
                     "%s of job %0d: x %0d y %0d expected %s got %s",
                     what,
                     check.tag,
                     column / longint'(step),
                     y,
                     (step == 2) ? $sformatf(
                         "%h", want[15:0]
                     ) : $sformatf(
                         "%h", want
                     ),
                     (step == 2) ? $sformatf(
                         "%h", got[15:0]
                     ) : $sformatf(
                         "%h", got
                     )
                     ));
              wrong_pixels++;
              if (step == 2) wrong_codes[want[15:12]][got[15:12]]++;
            end
          end
        end
      end

      // Summary by code pair, to tell one systematic fault from many
      if (wrong_pixels == 0) begin
        $display("%s of job %0d: %0dx%0d match", what, check.tag, check.width, check.height);
      end else begin
        $display("%s of job %0d: %0d of %0d pixels wrong", what, check.tag, wrong_pixels,
                 check.width * check.height);
        foreach (wrong_codes[want_code, got_code]) begin
          if (wrong_codes[want_code][got_code] != 0)
            $display(
                "  expected code %0d, got code %0d: %0d pixels",
                want_code,
                got_code,
                wrong_codes[want_code][got_code]
            );
        end
      end
    end
    foreach (hist_checks[index]) begin
      hist_check_t check;
      bit reported;
      check = hist_checks[index];
      reported = 1'b0;
      if (jobs_by_tag.exists(
              check.tag
          ) && jobs_by_tag[check.tag].race && jobs_by_tag[check.tag].cause != int'(CAUSE_OK))
        continue;
      for (int bin = 0; bin < HIST_BINS && !reported; bin++) begin
        logic [31:0] got;
        logic [31:0] want;
        for (int part = 0; part < 4; part++) begin
          got[8*part+:8]  = memory_byte(check.base + longint'(4 * bin) + longint'(part));
          want[8*part+:8] = expected[EXPECT_ADDR_W'(check.offset+longint'(4*bin)+longint'(part))];
        end
        if (got !== want) begin
          fail($sformatf(
               "histogram of job %0d: bin %0d expected %0d got %0d", check.tag, bin, want, got));
          reported = 1'b1;
        end
      end
      if (!reported) $display("histogram of job %0d: match", check.tag);
    end
  endtask

  // Map regions as the engine left them, one row of 16-bit words a line
  task automatic dump_maps(string path);
    int fd;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      fail($sformatf("cannot write %s", path));
      return;
    end
    foreach (map_checks[index]) begin
      map_check_t check;
      check = map_checks[index];
      if (check.pixel_bytes != 2 || check.guide) continue;
      $fdisplay(fd, "map %0d %0d %0d", check.tag, check.width, check.height);
      for (longint y = 0; y < longint'(check.height); y++) begin
        string line;
        line = "";
        for (longint x = 0; x < longint'(check.width); x++) begin
          longint address;
          address = check.base + y * check.stride + 2 * x;
          line = {line, $sformatf(" %h", {memory_byte(address + 1), memory_byte(address)})};
        end
        $fdisplay(fd, "%s", line.substr(1, line.len() - 1));
      end
    end
    $fclose(fd);
  endtask

  // o_irq against the two registers it is made of
  task automatic check_interrupt();
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] enable;
    logic slverr;
    apb_access(1'b0, REG_IRQ_STATUS, '0, status, slverr);
    if (slverr) fail("IRQ_STATUS read got PSLVERR");
    apb_access(1'b0, REG_IRQ_ENABLE, '0, enable, slverr);
    if (slverr) fail("IRQ_ENABLE read got PSLVERR");
    @(negedge clk);
    if (irq !== |(status & enable))
      fail($sformatf("o_irq %b with IRQ_STATUS %h and IRQ_ENABLE %h", irq, status, enable));
  endtask

  task automatic check_job_counts();
    foreach (jobs_by_tag[tag]) begin
      job_record job;
      job = jobs_by_tag[tag];
      if (job.expect_status && job.pushes == 0) fail($sformatf("job %0d got no status", tag));
      if (job.expect_start && job.starts == 0) fail($sformatf("job %0d never started", tag));
    end
    if (expected_read_bursts >= 0 && read_bursts_total != expected_read_bursts)
      fail($sformatf("%0d read bursts, expected %0d", read_bursts_total, expected_read_bursts));
    if (expected_write_bursts >= 0 && write_bursts_total != expected_write_bursts)
      fail($sformatf("%0d write bursts, expected %0d", write_bursts_total, expected_write_bursts));
  endtask

  // One line a test for the summary of the next-start figure
  function automatic void report_restarts();
    if (restart_armed)
      fail($sformatf("job %0d: the job queued behind its event was never taken", restart_tag));
    if (queued_tags.size() != 0 || statuses_queued != 0)
      fail($sformatf(
           "testbench queue counts %0d descriptors and %0d statuses at the end, expected none",
           queued_tags.size(),
           statuses_queued
           ));
    $write("NEXT_START SUMMARY measured=%0d", restarts_measured);
    if (restarts_measured > 0) $write(" max=%0d", restart_max);
    else $write(" max=none");
    $display(" limit=%0d not_measured: no_queue=%0d stop=%0d status_full=%0d halted=%0d",
             EVENT_TO_NEXT_START_LIMIT, restarts_empty, restarts_stopped, restarts_full,
             restarts_halted);
  endfunction

  task automatic run_test();
    string directory;
    string pre_script;
    logic [APB_DATA_W-1:0] features;
    logic [APB_DATA_W-1:0] need_features;
    logic slverr;
    int rd_lat_min;
    int rd_lat_max;
    int wr_lat_min;
    int wr_lat_max;
    int ready_pct;
    int mem_seed;
    int sequence_errors;
    string dump_path;
    string burst_problem;
    int power_up_cycles;
    int write_stall_min;
    int write_stall_max;
    int write_open_min;
    int write_open_max;
    int read_stream_pct;

    // Options
    if (!$value$plusargs("vectors=%s", vectors)) begin
      $display("TEST FAILED no +vectors=<folder> given");
      $finish;
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    if (!$value$plusargs("rd_lat_min=%d", rd_lat_min)) rd_lat_min = 20;
    if (!$value$plusargs("rd_lat_max=%d", rd_lat_max)) rd_lat_max = rd_lat_min;
    if (!$value$plusargs("wr_lat_min=%d", wr_lat_min)) wr_lat_min = 20;
    if (!$value$plusargs("wr_lat_max=%d", wr_lat_max)) wr_lat_max = wr_lat_min;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("mem_seed=%d", mem_seed)) mem_seed = 1;
    if (!$value$plusargs("max_cpp=%f", max_cycles_per_pixel)) max_cycles_per_pixel = 0.0;
    if (!$value$plusargs("need_features=%h", need_features)) need_features = '0;
    if (!$value$plusargs("pre_apb=%s", pre_script)) pre_script = "";
    if (!$value$plusargs("wr_stall_min=%d", write_stall_min)) write_stall_min = 0;
    if (!$value$plusargs("wr_stall_max=%d", write_stall_max)) write_stall_max = write_stall_min;
    if (!$value$plusargs("wr_open_min=%d", write_open_min)) write_open_min = 0;
    if (!$value$plusargs("wr_open_max=%d", write_open_max)) write_open_max = write_open_min;
    if (!$value$plusargs("wr_stall_row_end=%d", row_end_stall)) row_end_stall = 0;
    if (!$value$plusargs("apb_pprot=%d", direct_pprot)) direct_pprot = 3'b000;
    if (!$value$plusargs("r_stream_pct=%d", read_stream_pct)) read_stream_pct = 0;
    // The engine is in reset from time 0, so by default the power-up reset
    // has one rising edge more than a scripted one
    if (!$value$plusargs("power_up_reset=%d", power_up_cycles)) power_up_cycles = RESET_CYCLES + 1;
    if (power_up_cycles < 1) fail("+power_up_reset must be at least 1");
    apb_log = $test$plusargs("apb_log");
    err_checks = $test$plusargs("err_checks");
    $display(
        "tb_top: vectors %s, read latency %0d..%0d, write latency %0d..%0d, ready %0d%%, seed %0d",
        vectors, rd_lat_min, rd_lat_max, wr_lat_min, wr_lat_max, ready_pct, mem_seed);

    // Power-up reset, then the first access in the first cycle out of it
    apb_direct = 1'b1;
    direct_psel = 1'b0;
    direct_penable = 1'b0;
    host_rst_n = 1'b0;
    @(negedge clk);
    host_rst_n = 1'b1;
    reset_engine("power-up", 1'b1, power_up_cycles);

    // Descriptor enables the jobs use, which the build must implement
    apb_access(1'b0, REG_FEATURES, '0, features, slverr);
    if (slverr) fail("FEATURES read got PSLVERR");
    if ((features & need_features) != need_features)
      fail($sformatf("FEATURES %h lacks bits %h that the jobs enable", features, need_features));
    directory = vectors;
    if (!file_exists(
            {directory, "/mem.hex"}
        ) || !file_exists(
            {directory, "/expect.hex"}
        ) || !file_exists(
            {directory, "/checks.txt"}
        ) || !file_exists(
            {directory, "/jobs.txt"}
        )) begin
      $display("TEST FAILED %s lacks mem.hex, expect.hex, checks.txt or jobs.txt", directory);
      $finish;
    end
    $readmemh({directory, "/mem.hex"}, u_mem.mem);
    $readmemh({directory, "/expect.hex"}, expected);
    read_checks({directory, "/checks.txt"});
    u_mem.configure(rd_lat_min, rd_lat_max, wr_lat_min, wr_lat_max, ready_pct, mem_seed);
    if (write_stall_max > 0) begin
      u_mem.configure_write_stalls(write_open_min, write_open_max, write_stall_min,
                                   write_stall_max);
      $display("AWREADY and WREADY low for %0d..%0d cycles after every %0d..%0d open cycles",
               write_stall_min, write_stall_max, write_open_min, write_open_max);
    end
    foreach (error_ranges[index]) begin
      u_mem.add_error_dir(64'(error_ranges[index].base), 64'(error_ranges[index].size),
                          error_ranges[index].resp, error_ranges[index].dir);
      $display(
          "memory error %0d at %h, %0d bytes, %s", error_ranges[index].resp,
          error_ranges[index].base, error_ranges[index].size,
          error_ranges[index].dir == 1 ? "reads" : error_ranges[index].dir == 2 ? "writes" : "reads and writes");
    end
    foreach (damage_plans[index]) begin
      u_mem.add_damage(damage_plans[index].flip, 64'(damage_plans[index].first),
                       (damage_plans[index].second < 0) ? ~64'd0 : 64'(damage_plans[index].second),
                       damage_plans[index].bytes, damage_plans[index].bit_index, WID_REC,
                       damage_plans[index].after_bursts,
                       16'(1 << int'(RID_REC_A)) | 16'(1 << int'(RID_REC_B)));
    end
    foreach (read_damages[index]) begin
      read_damage_t plan;
      plan = read_damages[index];
      if (plan.kind == READ_FLIP_LANE_B)
        u_mem.add_read_flip(64'(plan.first), plan.bit_index, 16'(1 << int'(RID_REC_B)));
      else
        u_mem.add_damage_at_read(plan.kind == READ_FLIP, 64'(plan.first),
                                 (plan.second < 0) ? ~64'd0 : 64'(plan.second), plan.bytes,
                                 plan.bit_index,
                                 16'(1 << int'(RID_REC_A)) | 16'(1 << int'(RID_REC_B)),
                                 64'(plan.low), 64'(plan.high));
    end
    if (read_stream_pct > 0) begin
      u_mem.configure_read_streams(read_stream_pct);
      $display("%0d%% of read bursts sent back to back", read_stream_pct);
    end

    // First steps that the C sequence cannot take, such as a reset in mid-frame
    if (pre_script != "") run_apb_script({directory, "/", pre_script});

    // The jobs, through the C driver
    apb_direct = 1'b0;
    u_apb.run_sequence("run_jobs", {directory, "/jobs.txt"}, sequence_errors);
    if (sequence_errors != 0) fail($sformatf("run_jobs reported %0d errors", sequence_errors));

    // The host returns on a rising edge, so the bus changes hands on the
    // falling edge to keep the engine from seeing both requesters at once
    @(negedge clk);
    apb_direct = 1'b1;

    // Nothing left behind
    wait_for_quiet();
    if (jobs_by_tag.size() > 0)
      apb_expect(REG_STATUS, STATUS_QUEUES_MASK, STATUS_RESET, "STATUS at the end");
    check_job_counts();
    if (err_checks) report_restarts();
    check_interrupt();
    compare_memory();
    if ($value$plusargs("map_dump=%s", dump_path)) dump_maps(dump_path);
    $display(
        "AXI: %0d read bursts, %0d write bursts, memory model peak outstanding reads %0d, writes %0d",
        read_bursts_total, write_bursts_total, u_mem.max_reads_outstanding,
        u_mem.max_writes_outstanding);

    if (u_mem.damages_done() != damage_plans.size() + read_damages.size())
      fail($sformatf(
           "%0d of %0d planned scratch damages were applied",
           u_mem.damages_done(),
           damage_plans.size() + read_damages.size()
           ));

    report_outstanding();
    burst_problem = u_burst_monitor.report();
    if (burst_problem != "") fail(burst_problem);

    if (error_count == 0) $display("TEST PASSED top %s", vectors);
    else $display("TEST FAILED top %s: %s (%0d errors)", vectors, first_error, error_count);
    $finish;
  endtask

  initial begin
    string bench;
    selected = 1'b0;
    if ($value$plusargs("bench=%s", bench) && bench == "top") selected = 1'b1;
    if (selected) begin
      clk = 1'b0;
      error_count = 0;
      apb_log = 1'b0;
      next_start = 0;
      running = null;
      err_checks = 1'b0;
      hold_aw = 1'b0;
      hold_r = 1'b0;
      hold_b = 1'b0;
      last_abort_cycle = -1;
      last_abort_tag = -1;
      ar_presented = -1;
      aw_presented = -1;
      quiet_at_access = 1'b0;
      row_end_stall = 0;
      meet_armed = 1'b0;
      last_access_cycle = -1;
      meet_lags = '{-1, -1};
      meet_push_aimed = 0;
      meet_push_hits = 0;
      race_lag = -1;
      race_hits = '{0, 0};
      take_lag = -1;
      take_hits = '{0, 0, 0};
      irq_watch = -1;
      irq_halt_cycle = -1;
      staged_tag = 0;
      statuses_queued = 0;
      stop_set = 1'b0;
      restart_armed = 1'b0;
      restart_late = 1'b0;
      restart_tag = -1;
      restart_cause = -1;
      restart_event = -1;
      restart_taken = -1;
      restart_next_tag = -1;
      restarts_measured = 0;
      restart_max = -1;
      restarts_empty = 0;
      restarts_stopped = 0;
      restarts_full = 0;
      restarts_halted = 0;
      read_peak = 0;
      read_peak_with_records = 0;
      write_peak = 0;
      read_peak_cycle = -1;
      write_peak_cycle = -1;
      read_peak_by_id = '{default: 0};
      write_peak_by_id = '{default: 0};
      read_mix_at_peak = '{default: 0};
      write_mix_at_peak = '{default: 0};
      ar_waits = 0;
      aw_waits = 0;
      direct_pprot = 3'b000;
      rst_n = 1'b0;
      rst_q = 1'b1;
      reset_edges = 0;
      mem_rst_n = 1'b0;
      host_rst_n = 1'b0;
      apb_direct = 1'b1;
      direct_psel = 1'b0;
      direct_penable = 1'b0;
      direct_pwrite = 1'b0;
      direct_paddr = '0;
      direct_pwdata = '0;
      fork
        forever #1 clk = ~clk;
      join_none
      run_test();
    end
  end

endmodule
