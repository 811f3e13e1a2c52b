// Order and count of cnk_skid, bound into every instance
module cnk_skid_sva #(
    parameter int unsigned WIDTH = 8
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_clear,
    input logic             i_valid,
    input logic             o_ready,
    input logic [WIDTH-1:0] i_data,
    input logic             o_valid,
    input logic             i_ready,
    input logic [WIDTH-1:0] o_data
);

  logic             in_fire;
  logic             out_fire;
  logic [      1:0] model_count_r;
  logic             tracked_r;
  logic [      1:0] ahead_r;
  logic [WIDTH-1:0] symbol_r;

  assign in_fire  = i_valid && o_ready;
  assign out_fire = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      model_count_r <= '0;
      tracked_r <= 1'b0;
      ahead_r <= '0;
    end else begin
      model_count_r <= model_count_r + 2'(in_fire) - 2'(out_fire);
      if (!tracked_r && in_fire) begin
        tracked_r <= 1'b1;
        ahead_r   <= model_count_r - 2'(out_fire);
        symbol_r  <= i_data;
      end else if (tracked_r && out_fire) begin
        if (ahead_r == '0) begin
          tracked_r <= 1'b0;
        end else begin
          ahead_r <= ahead_r - 2'd1;
        end
      end
    end
  end

  a_count_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   model_count_r <= 2'd2 && o_valid == (model_count_r != '0));

  a_tracked_in_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracked_r |-> ahead_r < model_count_r);

  a_tracked_leaves_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   tracked_r && out_fire && ahead_r == '0 |-> o_data == symbol_r);

endmodule

bind cnk_skid cnk_skid_sva #(
    .WIDTH(WIDTH)
) u_skid_sva (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_clear),
    .i_valid(i_valid),
    .o_ready(o_ready),
    .i_data (i_data),
    .o_valid(o_valid),
    .i_ready(i_ready),
    .o_data (o_data)
);
