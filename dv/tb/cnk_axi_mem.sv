// AXI4 slave memory model with latency, backpressure, error ranges and checks
module cnk_axi_mem #(
    parameter int unsigned MEM_BYTES = 2 ** 26
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read address
    input  logic        i_arvalid,
    output logic        o_arready,
    input  logic [ 3:0] i_arid,
    input  logic [31:0] i_araddr,
    input  logic [ 7:0] i_arlen,
    input  logic [ 2:0] i_arsize,
    input  logic [ 1:0] i_arburst,

    // Read data
    output logic         o_rvalid,
    input  logic         i_rready,
    output logic [  3:0] o_rid,
    output logic [127:0] o_rdata,
    output logic [  1:0] o_rresp,
    output logic         o_rlast,

    // Write address
    input  logic        i_awvalid,
    output logic        o_awready,
    input  logic [ 3:0] i_awid,
    input  logic [31:0] i_awaddr,
    input  logic [ 7:0] i_awlen,
    input  logic [ 2:0] i_awsize,
    input  logic [ 1:0] i_awburst,

    // Write data
    input  logic         i_wvalid,
    output logic         o_wready,
    input  logic [127:0] i_wdata,
    input  logic [ 15:0] i_wstrb,
    input  logic         i_wlast,

    // Write response
    output logic       o_bvalid,
    input  logic       i_bready,
    output logic [3:0] o_bid,
    output logic [1:0] o_bresp
);

  localparam int unsigned BEAT_BYTES = 16;
  localparam longint unsigned MEM_SIZE = 64'(MEM_BYTES);
  localparam int unsigned INDEX_W = $clog2(MEM_BYTES);
  localparam int unsigned IDS = 16;
  localparam int unsigned MAX_LATENCY = 850;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [2:0] SIZE_16B = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef struct {
    logic [31:0] addr;
    int unsigned beats;
    int unsigned sent;
    longint unsigned due;
    bit held;
  } read_burst_t;

  typedef struct {
    logic [3:0] id;
    logic [31:0] addr;
    int unsigned beats;
    longint unsigned accepted;
    bit flagged;
    bit held;
  } write_addr_t;

  typedef struct {
    logic [127:0]    data;
    logic [15:0]     strb;
    logic            last;
    longint unsigned accepted;
  } write_beat_t;

  typedef struct {
    logic [3:0] id;
    logic [1:0] resp;
    longint unsigned due;
    bit held;
  } write_resp_t;

  // Error ranges answer reads, writes or both
  typedef enum int {
    ERROR_BOTH,
    ERROR_READS,
    ERROR_WRITES
  } error_dir_e;

  typedef struct {
    longint unsigned base;
    longint unsigned size;
    logic [1:0] resp;
    error_dir_e dir;
  } error_range_t;

  // Damage done to stored data once a number of write bursts of one ID have
  // their responses, or just before the first read of chosen IDs inside an
  // address range: two byte ranges swapped, or one bit flipped in one or
  // two places. A read flip leaves memory alone and changes one beat only
  // as the chosen read IDs receive it.
  typedef enum int {
    DAMAGE_SWAP,
    DAMAGE_FLIP,
    DAMAGE_READ_FLIP
  } damage_kind_e;

  typedef enum int {
    TRIGGER_RESPONSES,
    TRIGGER_READ
  } damage_trigger_e;

  typedef struct {
    damage_kind_e kind;
    damage_trigger_e trigger;
    longint unsigned first;
    longint unsigned second;
    int unsigned bytes;
    int unsigned bit_index;
    logic [3:0] write_id;
    int unsigned after_bursts;
    logic [15:0] read_ids;
    longint unsigned low;
    longint unsigned high;
    int unsigned responses;
    bit done;
    longint unsigned done_cycle;
  } damage_t;

  // Storage
  logic [7:0] mem[MEM_BYTES];

  // Output registers, VALID and READY gated with the reset
  logic arready_q;
  logic awready_q;
  logic wready_q;
  logic rvalid_q;
  logic [3:0] rid_q;
  logic [127:0] rdata_q;
  logic [1:0] rresp_q;
  logic rlast_q;
  logic bvalid_q;
  logic [3:0] bid_q;
  logic [1:0] bresp_q;

  assign o_arready = arready_q && i_rst_n;
  assign o_awready = awready_q && i_rst_n;
  assign o_wready = wready_q && i_rst_n;
  assign o_rvalid = rvalid_q && i_rst_n;
  assign o_rid = rid_q;
  assign o_rdata = rdata_q;
  assign o_rresp = rresp_q;
  assign o_rlast = rlast_q;
  assign o_bvalid = bvalid_q && i_rst_n;
  assign o_bid = bid_q;
  assign o_bresp = bresp_q;

  // State starts from declaration initializers, which take effect before any
  // initial block, so a test may call configure() at time zero.
  /* verilator lint_off PROCASSINIT */

  // Statistics read by tests
  int unsigned max_reads_outstanding = 0;
  int unsigned max_writes_outstanding = 0;
  int unsigned read_bursts = 0;
  int unsigned write_bursts = 0;
  int unsigned protocol_errors = 0;

  // Settings
  int unsigned rd_lat_min_q = 0;
  int unsigned rd_lat_max_q = 0;
  int unsigned wr_lat_min_q = 0;
  int unsigned wr_lat_max_q = 0;
  int unsigned ready_pct_q = 100;
  bit strict_q = 1'b1;
  bit expect_violations_q = 1'b0;
  logic [31:0] random_state = 32'h1234_5678;
  error_range_t error_ranges[$];
  damage_t damages[$];

  // Read IDs that must not be read while a damage is still to come
  logic [IDS-1:0] damage_guarded_ids = '0;

  // Read bursts sent back to back once started, in percent of bursts
  int unsigned stream_pct_q = 0;
  int stream_id_r = -1;

  // Long write stalls: AWREADY and WREADY are low before stall_until, and a
  // new random stall starts once open_until has passed
  int unsigned write_open_min_q = 0;
  int unsigned write_open_max_q = 0;
  int unsigned write_stall_min_q = 0;
  int unsigned write_stall_max_q = 0;
  longint unsigned write_stall_until = 0;
  longint unsigned write_open_until = 0;

  // Held responses: the R data of the chosen read burst, or the B response
  // of the chosen write burst, waits for a release. The countdown counts
  // address handshakes of the chosen IDs, and zero means nothing is armed.
  logic [IDS-1:0] read_hold_ids = '0;
  int unsigned read_hold_countdown = 0;
  logic [IDS-1:0] write_hold_ids = '0;
  int unsigned write_hold_countdown = 0;
  int unsigned read_bursts_held = 0;
  int unsigned write_bursts_held = 0;

  // Transactions in flight
  read_burst_t read_queue[IDS][$];
  write_addr_t write_addr_queue[$];
  write_beat_t write_beat_queue[$];
  write_resp_t write_resp_queue[$];
  int unsigned reads_in_flight = 0;
  int unsigned writes_in_flight = 0;
  longint unsigned cycle = 0;
  logic [3:0] read_id_r = '0;
  int resp_index_r = 0;

  // Previous cycle, for the stability checks
  logic ar_waiting_r = 1'b0;
  logic [48:0] ar_payload_r;
  logic aw_waiting_r = 1'b0;
  logic [48:0] aw_payload_r;
  logic w_waiting_r = 1'b0;
  logic [144:0] w_payload_r;
  /* verilator lint_on PROCASSINIT */

  // Test interface
  task automatic configure(input int unsigned rd_lat_min, input int unsigned rd_lat_max,
                           input int unsigned wr_lat_min, input int unsigned wr_lat_max,
                           input int unsigned ready_pct, input int unsigned seed);
    if (rd_lat_min > rd_lat_max || wr_lat_min > wr_lat_max || rd_lat_max > MAX_LATENCY ||
        wr_lat_max > MAX_LATENCY || ready_pct == 0 || ready_pct > 100) begin
      violation($sformatf(
                "configure(%0d, %0d, %0d, %0d, %0d) out of range",
                rd_lat_min,
                rd_lat_max,
                wr_lat_min,
                wr_lat_max,
                ready_pct
                ));
    end
    rd_lat_min_q = rd_lat_min;
    rd_lat_max_q = rd_lat_max;
    wr_lat_min_q = wr_lat_min;
    wr_lat_max_q = wr_lat_max;
    ready_pct_q  = ready_pct;
    random_state = (seed == 0) ? 32'h1234_5678 : seed ^ 32'h9E37_79B9;
    if (random_state == 0) begin
      random_state = 32'h1234_5678;
    end
  endtask

  // Random stretches of open_min..open_max cycles with normal write
  // backpressure, each followed by stall_min..stall_max cycles with AWREADY
  // and WREADY low. A stall_max of 0 turns the stretches off.
  task automatic configure_write_stalls(input int unsigned open_min, input int unsigned open_max,
                                        input int unsigned stall_min, input int unsigned stall_max);
    if (open_min > open_max || stall_min > stall_max) begin
      violation($sformatf(
                "configure_write_stalls(%0d, %0d, %0d, %0d) out of range",
                open_min,
                open_max,
                stall_min,
                stall_max
                ));
    end
    write_open_min_q  = open_min;
    write_open_max_q  = open_max;
    write_stall_min_q = stall_min;
    write_stall_max_q = stall_max;
    write_open_until  = cycle + 64'(pick_latency(open_min, open_max));
  endtask

  // One stall of AWREADY and WREADY from now, added to any stall under way
  function automatic void hold_writes(input int unsigned cycles);
    if (cycle + 64'(cycles) > write_stall_until) begin
      write_stall_until = cycle + 64'(cycles);
    end
  endfunction

  // Holds the R data of the nth read burst from now whose ID is in ids.
  // Later bursts of that ID wait behind it, as AXI ordering requires, and
  // other IDs pass it.
  task automatic hold_read_burst(input logic [IDS-1:0] ids, input int unsigned nth);
    if (ids == '0 || nth == 0) begin
      violation($sformatf("hold_read_burst(%h, %0d) out of range", ids, nth));
    end
    read_hold_ids = ids;
    read_hold_countdown = nth;
  endtask

  // Same for the B response of the nth write burst, counted at AW
  task automatic hold_write_burst(input logic [IDS-1:0] ids, input int unsigned nth);
    if (ids == '0 || nth == 0) begin
      violation($sformatf("hold_write_burst(%h, %0d) out of range", ids, nth));
    end
    write_hold_ids = ids;
    write_hold_countdown = nth;
  endtask

  // Lets the held bursts go, and gives how many there were
  function automatic int unsigned release_read_bursts();
    int unsigned released;
    released = read_bursts_held;
    for (int unsigned id = 0; id < IDS; id++) begin
      for (int index = 0; index < read_queue[id].size(); index++) begin
        read_queue[id][index].held = 1'b0;
      end
    end
    read_bursts_held = 0;
    read_hold_countdown = 0;
    return released;
  endfunction

  function automatic int unsigned release_write_bursts();
    int unsigned released;
    released = write_bursts_held;
    foreach (write_addr_queue[index]) write_addr_queue[index].held = 1'b0;
    foreach (write_resp_queue[index]) write_resp_queue[index].held = 1'b0;
    write_bursts_held = 0;
    write_hold_countdown = 0;
    return released;
  endfunction

  // One address handshake of ID id against an armed hold: true for the burst
  // the hold picks
  function automatic bit hold_this_burst(inout int unsigned countdown, input logic [IDS-1:0] ids,
                                         input logic [3:0] id);
    if (countdown == 0 || !ids[id]) return 1'b0;
    countdown--;
    return countdown == 0;
  endfunction

  // First write response that may go next: in order, except that one held
  // response keeps back only the later responses of its own ID
  function automatic int next_response();
    logic [IDS-1:0] blocked;
    blocked = '0;
    foreach (write_resp_queue[index]) begin
      if (!blocked[write_resp_queue[index].id] && !write_resp_queue[index].held) return index;
      blocked[write_resp_queue[index].id] = 1'b1;
    end
    return -1;
  endfunction

  task automatic strict_engine_rules(input bit on);
    strict_q = on;
  endtask

  // Only for the checker's own tests: violations are counted, not failed
  task automatic expect_violations(input bit on);
    expect_violations_q = on;
  endtask

  task automatic add_error(input longint unsigned base, input longint unsigned size,
                           input logic [1:0] resp);
    error_ranges.push_back('{base: base, size: size, resp: resp, dir: ERROR_BOTH});
  endtask

  // dir 0 answers reads and writes, 1 reads only, 2 writes only
  task automatic add_error_dir(input longint unsigned base, input longint unsigned size,
                               input logic [1:0] resp, input int dir);
    if (dir < 0 || dir > 2) begin
      violation($sformatf("add_error_dir direction %0d out of range", dir));
    end
    error_ranges.push_back('{base: base, size: size, resp: resp, dir: error_dir_e'(dir)});
  endtask

  // Swap bytes at first and second, or flip bit_index of the byte range at
  // first (and at second unless it is ~0), once after_bursts write bursts of
  // write_id have their responses. Reads of guarded_ids before then fail.
  task automatic add_damage(input bit flip, input longint unsigned first,
                            input longint unsigned second, input int unsigned bytes,
                            input int unsigned bit_index, input logic [3:0] write_id,
                            input int unsigned after_bursts, input logic [IDS-1:0] guarded_ids);
    damages.push_back('{kind: flip ? DAMAGE_FLIP : DAMAGE_SWAP, trigger: TRIGGER_RESPONSES,
                      first: first, second: second, bytes: bytes, bit_index: bit_index,
                      write_id: write_id, after_bursts: after_bursts, read_ids: '0, low: 0,
                      high: 0, responses: 0, done: 1'b0, done_cycle: 0});
    damage_guarded_ids = damage_guarded_ids | guarded_ids;
  endtask

  // Swap or flip as above, done in the cycle of the first AR handshake of
  // one of read_ids whose burst starts in [low, high)
  task automatic add_damage_at_read(input bit flip, input longint unsigned first,
                                    input longint unsigned second, input int unsigned bytes,
                                    input int unsigned bit_index, input logic [IDS-1:0] read_ids,
                                    input longint unsigned low, input longint unsigned high);
    damages.push_back('{kind: flip ? DAMAGE_FLIP : DAMAGE_SWAP, trigger: TRIGGER_READ,
                      first: first, second: second, bytes: bytes, bit_index: bit_index,
                      write_id: '0, after_bursts: 0, read_ids: read_ids, low: low, high: high,
                      responses: 0, done: 1'b0, done_cycle: 0});
  endtask

  // Bit bit_index of the beat at addr flipped in the data returned to one
  // of read_ids, the first time such a beat is sent
  task automatic add_read_flip(input longint unsigned addr, input int unsigned bit_index,
                               input logic [IDS-1:0] read_ids);
    damages.push_back('{kind: DAMAGE_READ_FLIP, trigger: TRIGGER_READ, first: addr,
                      second: ~64'd0, bytes: BEAT_BYTES, bit_index: bit_index, write_id: '0,
                      after_bursts: 0, read_ids: read_ids, low: addr, high: addr + BEAT_BYTES,
                      responses: 0, done: 1'b0, done_cycle: 0});
  endtask

  function automatic int unsigned damages_done();
    int unsigned count;
    count = 0;
    foreach (damages[index]) begin
      if (damages[index].done) count++;
    end
    return count;
  endfunction

  // Percent of read bursts whose beats follow each other without a gap
  task automatic configure_read_streams(input int unsigned pct);
    if (pct > 100) begin
      violation($sformatf("configure_read_streams(%0d) out of range", pct));
    end
    stream_pct_q = pct;
  endtask

  task automatic clear_errors();
    error_ranges.delete();
  endtask

  task automatic clear_statistics();
    max_reads_outstanding = 0;
    max_writes_outstanding = 0;
    read_bursts = 0;
    write_bursts = 0;
  endtask

  task automatic write_byte(input longint unsigned addr, input logic [7:0] value);
    if (addr < MEM_SIZE) begin
      mem[INDEX_W'(addr)] = value;
    end
  endtask

  function automatic logic [7:0] read_byte(input longint unsigned addr);
    return (addr < MEM_SIZE) ? mem[INDEX_W'(addr)] : 8'hxx;
  endfunction

  task automatic fill(input longint unsigned base, input longint unsigned size,
                      input logic [7:0] value);
    for (longint unsigned addr = base; addr < base + size && addr < MEM_SIZE; addr++) begin
      mem[INDEX_W'(addr)] = value;
    end
  endtask

  function automatic int unsigned reads_outstanding();
    return reads_in_flight;
  endfunction

  function automatic int unsigned writes_outstanding();
    return writes_in_flight;
  endfunction

  // Helpers
  function automatic void violation(input string message);
    protocol_errors++;
    if (expect_violations_q) begin
      $display("cnk_axi_mem %m cycle %0d: flagged as expected: %s", cycle, message);
    end else begin
      $display("TEST FAILED: cnk_axi_mem %m cycle %0d: %s", cycle, message);
      $error("AXI protocol violation");
    end
  endfunction

  function automatic logic [31:0] next_random();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    return random_state;
  endfunction

  function automatic bit chance();
    return (ready_pct_q >= 100) || ((next_random() % 100) < ready_pct_q);
  endfunction

  function automatic int unsigned pick_latency(input int unsigned low, input int unsigned high);
    return low + (next_random() % (high - low + 1));
  endfunction

  function automatic bit write_stalled();
    if (write_stall_max_q != 0 && cycle >= write_open_until && cycle >= write_stall_until) begin
      write_stall_until = cycle + 64'(pick_latency(write_stall_min_q, write_stall_max_q));
      write_open_until  = write_stall_until + 64'(pick_latency(write_open_min_q, write_open_max_q));
    end
    return cycle < write_stall_until;
  endfunction

  function automatic logic [1:0] response_for(input longint unsigned addr,
                                              input longint unsigned bytes, input bit write);
    if (addr + bytes > MEM_SIZE) begin
      return RESP_DECERR;
    end
    foreach (error_ranges[index]) begin
      if (error_ranges[index].dir == (write ? ERROR_READS : ERROR_WRITES)) begin
        continue;
      end
      if (addr < error_ranges[index].base + error_ranges[index].size &&
          error_ranges[index].base < addr + bytes) begin
        return error_ranges[index].resp;
      end
    end
    return RESP_OKAY;
  endfunction

  function automatic void check_address(input string channel, input logic [31:0] addr,
                                        input logic [7:0] len, input logic [2:0] size,
                                        input logic [1:0] burst);
    longint unsigned bytes;
    bytes = (longint'(len) + 1) * BEAT_BYTES;
    if (size != SIZE_16B) begin
      violation($sformatf("%s size %0d, expected 4", channel, size));
    end
    if (burst != BURST_INCR) begin
      violation($sformatf("%s burst type %0d, expected INCR", channel, burst));
    end
    if (addr[3:0] != 0) begin
      violation($sformatf("%s address 0x%08x not aligned to 16 bytes", channel, addr));
    end
    if (longint'(addr[11:0]) + bytes > 4096) begin
      violation($sformatf("%s burst 0x%08x len %0d crosses 4 KB", channel, addr, len));
    end
    if (strict_q && len >= 16) begin
      violation($sformatf(
                "%s burst 0x%08x has %0d beats, engine limit is 16", channel, addr, len + 1));
    end
    if (strict_q && longint'(addr[7:0]) + bytes > 256) begin
      violation($sformatf("%s burst 0x%08x len %0d crosses 256 bytes", channel, addr, len));
    end
  endfunction

  function automatic void note_outstanding();
    if (reads_in_flight > max_reads_outstanding) begin
      max_reads_outstanding = reads_in_flight;
    end
    if (writes_in_flight > max_writes_outstanding) begin
      max_writes_outstanding = writes_in_flight;
    end
  endfunction

  function automatic void apply_damage(input int index);
    damage_t damage;
    damage = damages[index];
    if (damage.first + damage.bytes > MEM_SIZE || damage.second != ~64'd0 &&
        damage.second + damage.bytes > MEM_SIZE) begin
      violation($sformatf("damage at 0x%08x outside the memory", damage.first));
      return;
    end
    if (damage.kind == DAMAGE_SWAP) begin
      for (int unsigned offset = 0; offset < damage.bytes; offset++) begin
        logic [7:0] held;
        held = mem[INDEX_W'(damage.first+64'(offset))];
        mem[INDEX_W'(damage.first+64'(offset))] = mem[INDEX_W'(damage.second+64'(offset))];
        mem[INDEX_W'(damage.second+64'(offset))] = held;
      end
      $display("cnk_axi_mem cycle %0d: %0d bytes at 0x%08x and 0x%08x swapped", cycle,
               damage.bytes, damage.first, damage.second);
    end else begin
      mem[INDEX_W'(damage.first+64'(damage.bit_index/8))] ^= 8'(1 << (damage.bit_index % 8));
      if (damage.second != ~64'd0) begin
        mem[INDEX_W'(damage.second+64'(damage.bit_index/8))] ^= 8'(1 << (damage.bit_index % 8));
      end
      $display("cnk_axi_mem cycle %0d: bit %0d flipped at 0x%08x%s", cycle, damage.bit_index,
               damage.first, damage.second != ~64'd0 ? $sformatf(" and 0x%08x", damage.second)
               : "");
    end
    damages[index].done = 1'b1;
    damages[index].done_cycle = cycle;
  endfunction

  // Counts a write response against the damages of its ID
  function automatic void count_damage_response(input logic [3:0] id);
    foreach (damages[index]) begin
      if (!damages[index].done && damages[index].trigger == TRIGGER_RESPONSES &&
          damages[index].write_id == id) begin
        damages[index].responses++;
        if (damages[index].responses >= damages[index].after_bursts) apply_damage(index);
      end
    end
  endfunction

  // Stored damage due at an AR of this ID and address
  function automatic void damage_at_read(input logic [3:0] id, input longint unsigned addr);
    foreach (damages[index]) begin
      if (!damages[index].done && damages[index].trigger == TRIGGER_READ &&
          damages[index].kind != DAMAGE_READ_FLIP && damages[index].read_ids[id] &&
          addr >= damages[index].low && addr < damages[index].high)
        apply_damage(index);
    end
  endfunction

  // Beat data as read ID id receives it
  function automatic logic [127:0] damage_read_beat(input logic [3:0] id,
                                                   input longint unsigned addr,
                                                   input logic [127:0] data);
    logic [127:0] beat;
    beat = data;
    foreach (damages[index]) begin
      if (!damages[index].done && damages[index].kind == DAMAGE_READ_FLIP &&
          damages[index].read_ids[id] && addr == damages[index].first) begin
        beat[damages[index].bit_index] = ~beat[damages[index].bit_index];
        damages[index].done = 1'b1;
        damages[index].done_cycle = cycle;
        $display("cnk_axi_mem cycle %0d: bit %0d of the beat at 0x%08x flipped for read ID %0d",
                 cycle, damages[index].bit_index, addr, id);
      end
    end
    return beat;
  endfunction

  function automatic bit damage_pending();
    foreach (damages[index]) begin
      if (!damages[index].done && damages[index].trigger == TRIGGER_RESPONSES) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Pairs complete W bursts with their AW in order and commits them
  function automatic void commit_writes();
    while (write_addr_queue.size() != 0) begin
      write_addr_t burst;
      int unsigned last_index;
      bit found;
      longint unsigned ready_at;
      logic [1:0] resp;
      burst = write_addr_queue[0];
      found = 1'b0;
      last_index = 0;
      foreach (write_beat_queue[index]) begin
        if (!found && write_beat_queue[index].last) begin
          found = 1'b1;
          last_index = index;
        end
      end
      // A missing WLAST is flagged once, then the burst waits for its WLAST
      if (!found) begin
        if (write_beat_queue.size() >= burst.beats && !burst.flagged) begin
          violation($sformatf(
                    "W burst for AW 0x%08x has no WLAST on beat %0d", burst.addr, burst.beats));
          burst.flagged = 1'b1;
          void'(write_addr_queue.pop_front());
          write_addr_queue.push_front(burst);
        end
        return;
      end
      if (last_index != burst.beats - 1 && !burst.flagged) begin
        violation($sformatf(
                  "W burst for AW 0x%08x has WLAST on beat %0d, AWLEN gives %0d beats",
                  burst.addr,
                  last_index + 1,
                  burst.beats
                  ));
      end
      resp = response_for(64'(burst.addr), 64'(burst.beats) * BEAT_BYTES, 1'b1);
      ready_at = burst.accepted;
      for (int unsigned beat = 0; beat <= last_index; beat++) begin
        if (write_beat_queue[0].accepted > ready_at) begin
          ready_at = write_beat_queue[0].accepted;
        end
        if (resp == RESP_OKAY) begin
          for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
            if (write_beat_queue[0].strb[lane]) begin
              mem[INDEX_W'(64'(burst.addr) + 64'(beat * BEAT_BYTES + lane))] =
                  write_beat_queue[0].data[8*lane+:8];
            end
          end
        end
        void'(write_beat_queue.pop_front());
      end
      void'(write_addr_queue.pop_front());
      write_resp_queue.push_back('{id: burst.id, resp: resp,
                                 due: ready_at + 64'(pick_latency(wr_lat_min_q, wr_lat_max_q)),
                                 held: burst.held});
    end
  endfunction

  // Bus process
  // The model keeps its queues and counters in blocking variables because the
  // tasks above read and write them between clock edges. Port outputs use
  // nonblocking assignments, so the engine samples them race-free.
  /* verilator lint_off BLKSEQ */
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned id = 0; id < IDS; id++) begin
        read_queue[id].delete();
      end
      write_addr_queue.delete();
      write_beat_queue.delete();
      write_resp_queue.delete();
      stream_id_r = -1;
      reads_in_flight = 0;
      writes_in_flight = 0;
      read_hold_countdown = 0;
      write_hold_countdown = 0;
      read_bursts_held = 0;
      write_bursts_held = 0;
      ar_waiting_r = 1'b0;
      aw_waiting_r = 1'b0;
      w_waiting_r = 1'b0;
      arready_q <= 1'b0;
      awready_q <= 1'b0;
      wready_q <= 1'b0;
      rvalid_q <= 1'b0;
      rid_q <= '0;
      rdata_q <= '0;
      rresp_q <= RESP_OKAY;
      rlast_q <= 1'b0;
      bvalid_q <= 1'b0;
      bid_q <= '0;
      bresp_q <= RESP_OKAY;
    end else begin
      logic rvalid_next;
      logic bvalid_next;
      cycle++;

      // Stability of raised VALIDs
      if (ar_waiting_r && (!i_arvalid ||
                           {i_arid, i_araddr, i_arlen, i_arsize, i_arburst} != ar_payload_r)) begin
        violation("ARVALID or AR payload changed before ARREADY");
      end
      if (aw_waiting_r && (!i_awvalid ||
                           {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst} != aw_payload_r)) begin
        violation("AWVALID or AW payload changed before AWREADY");
      end
      if (w_waiting_r && (!i_wvalid || {i_wdata, i_wstrb, i_wlast} != w_payload_r)) begin
        violation("WVALID or W payload changed before WREADY");
      end
      ar_waiting_r = i_arvalid && !o_arready;
      ar_payload_r = {i_arid, i_araddr, i_arlen, i_arsize, i_arburst};
      aw_waiting_r = i_awvalid && !o_awready;
      aw_payload_r = {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst};
      w_waiting_r  = i_wvalid && !o_wready;
      w_payload_r  = {i_wdata, i_wstrb, i_wlast};

      // Address and data handshakes
      if (i_arvalid && o_arready) begin
        bit held;
        check_address("AR", i_araddr, i_arlen, i_arsize, i_arburst);
        held = hold_this_burst(read_hold_countdown, read_hold_ids, i_arid);
        if (held) begin
          read_bursts_held++;
          $display("cnk_axi_mem cycle %0d: R data of the read burst at 0x%08x, ID %0d, held",
                   cycle, i_araddr, i_arid);
        end
        damage_at_read(i_arid, 64'(i_araddr));
        if (damage_guarded_ids[i_arid] && damage_pending()) begin
          violation(
              $sformatf(
              "AR ID %0d at 0x%08x before the write responses that precede it", i_arid, i_araddr));
        end
        read_queue[i_arid].push_back('{addr: i_araddr, beats: int'(i_arlen) + 1, sent: 0,
                                     due: cycle + 64'(pick_latency(rd_lat_min_q, rd_lat_max_q)),
                                     held: held});
        read_bursts++;
        reads_in_flight++;
      end
      if (i_awvalid && o_awready) begin
        bit held;
        check_address("AW", i_awaddr, i_awlen, i_awsize, i_awburst);
        held = hold_this_burst(write_hold_countdown, write_hold_ids, i_awid);
        if (held) begin
          write_bursts_held++;
          $display("cnk_axi_mem cycle %0d: B response of the write burst at 0x%08x, ID %0d, held",
                   cycle, i_awaddr, i_awid);
        end
        write_addr_queue.push_back('{id: i_awid, addr: i_awaddr, beats: int'(i_awlen) + 1,
                                   accepted: cycle, flagged: 1'b0, held: held});
        write_bursts++;
        writes_in_flight++;
      end
      if (i_wvalid && o_wready) begin
        write_beat_queue.push_back('{data: i_wdata, strb: i_wstrb, last: i_wlast,
                                   accepted: cycle});
      end
      commit_writes();
      note_outstanding();

      // Response handshakes
      rvalid_next = o_rvalid;
      if (o_rvalid && i_rready) begin
        read_burst_t head;
        rvalid_next = 1'b0;
        head = read_queue[read_id_r].pop_front();
        head.sent++;
        if (head.sent == head.beats) begin
          reads_in_flight--;
          stream_id_r = -1;
        end else begin
          read_queue[read_id_r].push_front(head);
        end
      end
      bvalid_next = o_bvalid;
      if (o_bvalid && i_bready) begin
        bvalid_next = 1'b0;
        write_resp_queue.delete(resp_index_r);
        writes_in_flight--;
        count_damage_response(bid_q);
      end

      // Next read beat, any ID whose head burst is due
      if (!rvalid_next) begin
        logic [3:0] due_ids[$];
        due_ids.delete();
        for (int unsigned id = 0; id < IDS; id++) begin
          if (read_queue[id].size() != 0 && read_queue[id][0].due <= cycle &&
              !read_queue[id][0].held) begin
            due_ids.push_back(4'(id));
          end
        end
        if (stream_id_r >= 0 && read_queue[stream_id_r].size() != 0) begin
          due_ids.delete();
          due_ids.push_back(4'(stream_id_r));
        end else begin
          stream_id_r = -1;
        end
        if (due_ids.size() != 0 && (stream_id_r >= 0 || chance())) begin
          logic [3:0] id;
          longint unsigned beat_addr;
          logic [127:0] data;
          id = due_ids[next_random()%due_ids.size()];
          if (stream_pct_q != 0 && read_queue[id][0].sent == 0 && read_queue[id][0].beats > 1 &&
              (next_random() % 100) < stream_pct_q) begin
            stream_id_r = int'(id);
          end
          beat_addr = longint'(read_queue[id][0].addr) + read_queue[id][0].sent * BEAT_BYTES;
          for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
            data[8*lane+:8] = (beat_addr + 64'(lane) < MEM_SIZE) ?
                mem[INDEX_W'(beat_addr+64'(lane))] : 8'h00;
          end
          data = damage_read_beat(id, beat_addr, data);
          read_id_r = id;
          rvalid_q <= 1'b1;
          rid_q <= id;
          rdata_q <= data;
          rresp_q <= response_for(beat_addr, 64'(BEAT_BYTES), 1'b0);
          rlast_q <= read_queue[id][0].sent + 1 == read_queue[id][0].beats;
        end else begin
          rvalid_q <= 1'b0;
        end
      end

      // Next write response, in order but for a held one
      if (!bvalid_next) begin
        int index;
        index = next_response();
        if (index >= 0 && write_resp_queue[index].due <= cycle && chance()) begin
          resp_index_r = index;
          bvalid_q <= 1'b1;
          bid_q <= write_resp_queue[index].id;
          bresp_q <= write_resp_queue[index].resp;
        end else begin
          bvalid_q <= 1'b0;
        end
      end

      // Address and data backpressure. The draws are made in a stall too, so
      // the random sequence does not depend on the stalls.
      begin
        bit stalled;
        bit awready_draw;
        bit wready_draw;
        arready_q <= chance();
        awready_draw = chance();
        wready_draw = chance();
        stalled = write_stalled();
        awready_q <= awready_draw && !stalled;
        wready_q  <= wready_draw && !stalled;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
