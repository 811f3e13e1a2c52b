// Show-ahead queue of one cnk_post lane on the two-port SECDED RAM
// (cnk_ecc_ram_2p, one granule of WIDTH bits). Entries wait in the RAM in push
// order and are read ahead into a head queue of HEAD_DEPTH flops, whose first
// entry is the queue's head. A push goes straight into the head queue while
// the RAM holds nothing and no read is in flight, so a short queue shows its
// head in the cycle after the push, as a queue of flops does. A read is issued
// whenever the RAM holds an entry and the head queue has room for it and for
// every read in flight, so a queue popped in every cycle keeps an entry at its
// head across the two cycles of read latency. The RAM is never read at the
// word written in the same cycle, because an entry is read only from the cycle
// after its write and the queue never holds more than DEPTH entries. Reads in
// flight at a clear are dropped together with their ECC flags.
module cnk_post_queue #(
    parameter  int unsigned WIDTH   = 16,
    parameter  int unsigned DEPTH   = 512,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_clear,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_wdata,
    output logic               o_full,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_rdata,
    output logic               o_empty,
    output logic [COUNT_W-1:0] o_count,
    output logic               o_corr,
    output logic               o_uncorr
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned HEAD_DEPTH = 4;
  localparam int unsigned HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);
  localparam int unsigned READ_LATENCY = 2;
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  // RAM side
  logic [      ADDR_W-1:0] write_addr_r;
  logic [      ADDR_W-1:0] read_addr_r;
  logic [     COUNT_W-1:0] stored_r;
  logic [READ_LATENCY-1:0] reading_r;
  logic [     COUNT_W-1:0] count_r;
  logic                    direct;
  logic                    ram_write;
  logic                    ram_read;
  logic                    landing;
  logic [       WIDTH-1:0] ram_rdata;
  logic                    ram_corr;
  logic                    ram_uncorr;
  // Reads are tracked by reading_r, which a clear empties
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    ram_rvalid;
  /* verilator lint_on UNUSEDSIGNAL */

  // Head queue
  logic                    head_push;
  logic [       WIDTH-1:0] head_wdata;
  logic                    head_full;
  logic [HEAD_COUNT_W-1:0] head_count;
  logic [HEAD_COUNT_W-1:0] head_taken;

  // Path of a push, and reads ahead into the head queue. The head queue's room
  // counts the reads in flight, so a landing read always finds a place.
  assign landing = reading_r[READ_LATENCY-1];
  assign direct = (stored_r == '0) && (reading_r == '0) && !head_full;
  assign ram_write = i_push && !direct;
  assign head_taken = head_count + HEAD_COUNT_W'(reading_r[0]) + HEAD_COUNT_W'(reading_r[1]);
  assign ram_read = (stored_r != '0) && (head_taken < HEAD_COUNT_W'(HEAD_DEPTH));

  cnk_ecc_ram_2p #(
      .DEPTH (DEPTH),
      .DATA_W(WIDTH)
  ) u_ram (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_re    (ram_read),
      .i_raddr (read_addr_r),
      .o_rvalid(ram_rvalid),
      .o_rdata (ram_rdata),
      .o_corr  (ram_corr),
      .o_uncorr(ram_uncorr),
      .i_we    (ram_write),
      .i_waddr (write_addr_r),
      .i_wdata (i_wdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      write_addr_r <= '0;
      read_addr_r  <= '0;
      stored_r     <= '0;
      reading_r    <= '0;
      count_r      <= '0;
    end else begin
      if (ram_write) begin
        write_addr_r <= (write_addr_r == LAST_ADDR) ? '0 : write_addr_r + ADDR_W'(1);
      end
      if (ram_read) begin
        read_addr_r <= (read_addr_r == LAST_ADDR) ? '0 : read_addr_r + ADDR_W'(1);
      end
      if (ram_write && !ram_read) begin
        stored_r <= stored_r + COUNT_W'(1);
      end else if (ram_read && !ram_write) begin
        stored_r <= stored_r - COUNT_W'(1);
      end
      reading_r <= {reading_r[READ_LATENCY-2:0], ram_read};
      if (i_push && !i_pop) begin
        count_r <= count_r + COUNT_W'(1);
      end else if (i_pop && !i_push) begin
        count_r <= count_r - COUNT_W'(1);
      end
    end
  end

  // Head queue, fed by landing reads or by a push that finds the RAM empty,
  // never both in one cycle
  assign head_push  = landing || (i_push && direct);
  assign head_wdata = landing ? ram_rdata : i_wdata;

  cnk_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(HEAD_DEPTH)
  ) u_head (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push (head_push),
      .i_wdata(head_wdata),
      .o_full (head_full),
      .i_pop  (i_pop),
      .o_rdata(o_rdata),
      .o_empty(o_empty),
      .o_count(head_count)
  );

  assign o_full   = count_r == COUNT_W'(DEPTH);
  assign o_count  = count_r;
  assign o_corr   = landing && ram_corr;
  assign o_uncorr = landing && ram_uncorr;

  // Assertions
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push && o_full |-> i_pop);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);

  a_parts_add_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(count_r) == 32'(stored_r) + 32'(head_taken) && 32'(count_r) <= DEPTH);

  a_landing_finds_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) landing |-> !head_full && !(i_push && direct));

  a_ram_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(write_addr_r) == (32'(read_addr_r) + 32'(stored_r)) % DEPTH);
`endif

endmodule
