// Order and count of cnk_fifo, bound into every instance
module cnk_fifo_sva #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_clear,
    input logic                       i_push,
    input logic [          WIDTH-1:0] i_wdata,
    input logic                       o_full,
    input logic                       i_pop,
    input logic [          WIDTH-1:0] o_rdata,
    input logic                       o_empty,
    input logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic               push_ok;
  logic               pop_ok;
  logic [COUNT_W-1:0] model_count_r;
  logic               tracked_r;
  logic [COUNT_W-1:0] ahead_r;
  logic [  WIDTH-1:0] symbol_r;

  assign push_ok = i_push && (!o_full || i_pop);
  assign pop_ok  = i_pop && !o_empty;

  // Follow one entry at a time, the next one pushed once the last has left
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      model_count_r <= '0;
      tracked_r <= 1'b0;
      ahead_r <= '0;
    end else begin
      model_count_r <= model_count_r + COUNT_W'(push_ok) - COUNT_W'(pop_ok);
      if (!tracked_r && push_ok) begin
        tracked_r <= 1'b1;
        ahead_r   <= model_count_r - COUNT_W'(pop_ok);
        symbol_r  <= i_wdata;
      end else if (tracked_r && pop_ok) begin
        if (ahead_r == '0) begin
          tracked_r <= 1'b0;
        end else begin
          ahead_r <= ahead_r - COUNT_W'(1'b1);
        end
      end
    end
  end

  a_count_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_count == model_count_r && o_empty == (model_count_r == '0)
                   && o_full == (32'(model_count_r) == DEPTH));

  a_tracked_in_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracked_r |-> ahead_r < model_count_r);

  a_tracked_leaves_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   tracked_r && pop_ok && ahead_r == '0 |-> o_rdata == symbol_r);

endmodule

bind cnk_fifo cnk_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_sva (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_clear),
    .i_push (i_push),
    .i_wdata(i_wdata),
    .o_full (o_full),
    .i_pop  (i_pop),
    .o_rdata(o_rdata),
    .o_empty(o_empty),
    .o_count(o_count)
);
