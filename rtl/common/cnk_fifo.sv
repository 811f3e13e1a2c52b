// Flop-based show-ahead FIFO of any depth
module cnk_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_clear,
    input  logic                       i_push,
    input  logic [          WIDTH-1:0] i_wdata,
    output logic                       o_full,
    input  logic                       i_pop,
    output logic [          WIDTH-1:0] o_rdata,
    output logic                       o_empty,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? unsigned'($clog2(DEPTH)) : 1;
  localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1));
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [PTR_W-1:0] PTR_STEP = 1;
  localparam logic [COUNT_W-1:0] COUNT_STEP = 1;

  if (DEPTH < 1) begin : g_depth_check
    $error("cnk_fifo needs DEPTH >= 1");
  end

  logic [  WIDTH-1:0] entry_r    [DEPTH];
  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] wr_ptr_nxt;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               push_ok;
  logic               pop_ok;

  // Status
  assign o_full  = count_r == COUNT_W'(DEPTH);
  assign o_empty = count_r == '0;
  assign o_count = count_r;
  assign o_rdata = entry_r[rd_ptr_r];

  // Accepted operations
  assign pop_ok  = i_pop & ~o_empty;
  assign push_ok = i_push & (~o_full | i_pop);

  // Pointers and count
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt  = count_r;
    if (push_ok) begin
      wr_ptr_nxt = (wr_ptr_r == LAST_PTR) ? '0 : wr_ptr_r + PTR_STEP;
    end
    if (pop_ok) begin
      rd_ptr_nxt = (rd_ptr_r == LAST_PTR) ? '0 : rd_ptr_r + PTR_STEP;
    end
    if (push_ok && !pop_ok) begin
      count_nxt = count_r + COUNT_STEP;
    end else if (pop_ok && !push_ok) begin
      count_nxt = count_r - COUNT_STEP;
    end
    if (i_clear) begin
      wr_ptr_nxt = '0;
      rd_ptr_nxt = '0;
      count_nxt  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // Storage
  always_ff @(posedge i_clk) begin
    if (push_ok) begin
      entry_r[wr_ptr_r] <= i_wdata;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push && o_full |-> i_pop);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);

  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);

  a_pointers_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(wr_ptr_r) < DEPTH && 32'(rd_ptr_r) < DEPTH);
`endif

endmodule
