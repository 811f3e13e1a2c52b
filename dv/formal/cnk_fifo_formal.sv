// Proof harness of cnk_fifo: one tracked entry with a free data value
module cnk_fifo_formal #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 4
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_clear,
    input logic             i_push,
    input logic [WIDTH-1:0] i_wdata,
    input logic             i_pop,
    input logic             i_pick
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic               full;
  logic               empty;
  logic [  WIDTH-1:0] rdata;
  logic [COUNT_W-1:0] count;

  cnk_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push (i_push),
      .i_wdata(i_wdata),
      .o_full (full),
      .i_pop  (i_pop),
      .o_rdata(rdata),
      .o_empty(empty),
      .o_count(count)
  );

  // Reset in the first cycle, free afterwards
  logic first_cycle = 1'b1;
  always_ff @(posedge i_clk) first_cycle <= 1'b0;

  // Contract of the users
  always_comb begin
    if (first_cycle) begin
      assume (!i_rst_n);
    end
    assume (!(i_push && full && !i_pop));
    assume (!(i_pop && empty));
  end

  // Reference count
  logic [  WIDTH-1:0] symbol;
  logic [COUNT_W-1:0] model_count_r;
  logic               tracked_r;
  logic [COUNT_W-1:0] ahead_r;
  logic               pick;

  // Free value that never changes, because the register has no reset
  always_ff @(posedge i_clk) symbol <= symbol;

  assign pick = i_push && i_pick && (i_wdata == symbol) && !tracked_r && !i_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      model_count_r <= '0;
      tracked_r <= 1'b0;
      ahead_r <= '0;
    end else begin
      model_count_r <= model_count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
      if (pick) begin
        tracked_r <= 1'b1;
        ahead_r   <= model_count_r - COUNT_W'(i_pop);
      end else if (tracked_r && i_pop) begin
        if (ahead_r == '0) begin
          tracked_r <= 1'b0;
        end else begin
          ahead_r <= ahead_r - COUNT_W'(1'b1);
        end
      end
    end
  end

  // The tracked entry leaves at its turn with its value
  always_comb begin
    if (i_rst_n && !first_cycle) begin
      a_count : assert (count == model_count_r);
      a_empty : assert (empty == (model_count_r == '0));
      a_full : assert (full == (32'(model_count_r) == DEPTH));
      if (tracked_r) begin
        a_position : assert (ahead_r < model_count_r);
        if (ahead_r == '0) begin
          a_value : assert (rdata == symbol);
        end
      end
    end
  end

  // Induction helpers
  logic [31:0] tracked_slot;
  assign tracked_slot = (32'(u_dut.rd_ptr_r) + 32'(ahead_r)) % DEPTH;
  always_comb begin
    if (i_rst_n && !first_cycle) begin
      h_range :
      assert (32'(u_dut.count_r) <= DEPTH && 32'(u_dut.rd_ptr_r) < DEPTH && 32'(u_dut.wr_ptr_r) < DEPTH);
      h_pointers :
      assert ((32'(u_dut.rd_ptr_r) + 32'(u_dut.count_r)) % DEPTH == 32'(u_dut.wr_ptr_r));
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        if (tracked_r && tracked_slot == slot) begin
          assert (u_dut.entry_r[slot] == symbol);
        end
      end
    end
  end

endmodule
