// Proof harness of cnk_skid: one tracked beat with a free data value
module cnk_skid_formal #(
    parameter int unsigned WIDTH = 4
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_clear,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             i_ready,
    input logic             i_pick
);

  logic             ready;
  logic             valid;
  logic [WIDTH-1:0] data;

  cnk_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_valid(i_valid),
      .o_ready(ready),
      .i_data (i_data),
      .o_valid(valid),
      .i_ready(i_ready),
      .o_data (data)
  );

  // Reset in the first cycle, free afterwards
  logic first_cycle = 1'b1;
  always_ff @(posedge i_clk) first_cycle <= 1'b0;

  always_comb begin
    if (first_cycle) begin
      assume (!i_rst_n);
    end
  end

  // Reference count and tracked beat
  logic             in_fire;
  logic             out_fire;
  logic             pick;
  logic [WIDTH-1:0] symbol;
  logic [      1:0] model_count_r;
  logic             tracked_r;
  logic [      1:0] ahead_r;

  assign in_fire  = i_valid && ready;
  assign out_fire = valid && i_ready;

  // Free value that never changes, because the register has no reset
  always_ff @(posedge i_clk) symbol <= symbol;

  assign pick = in_fire && i_pick && (i_data == symbol) && !tracked_r && !i_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      model_count_r <= '0;
      tracked_r <= 1'b0;
      ahead_r <= '0;
    end else begin
      model_count_r <= model_count_r + 2'(in_fire) - 2'(out_fire);
      if (pick) begin
        tracked_r <= 1'b1;
        ahead_r   <= model_count_r - 2'(out_fire);
      end else if (tracked_r && out_fire) begin
        if (ahead_r == '0) begin
          tracked_r <= 1'b0;
        end else begin
          ahead_r <= ahead_r - 2'd1;
        end
      end
    end
  end

  // Beats leave in order with their values, and only what was taken
  always_comb begin
    if (i_rst_n && !first_cycle) begin
      a_count_range : assert (model_count_r <= 2'd2);
      a_valid : assert (valid == (model_count_r != '0));
      if (tracked_r) begin
        a_position : assert (ahead_r < model_count_r);
        if (ahead_r == '0) begin
          a_value : assert (data == symbol);
        end
      end
    end
  end

  // Induction helpers
  always_comb begin
    if (i_rst_n && !first_cycle) begin
      h_order : assert (!u_dut.skid_valid_r || u_dut.out_valid_r);
      h_count : assert (model_count_r == 2'(u_dut.out_valid_r) + 2'(u_dut.skid_valid_r));
      h_ready : assert (!u_dut.ready_r || !u_dut.skid_valid_r);
      if (tracked_r && ahead_r == 2'd1) begin
        h_stored : assert (u_dut.skid_data_r == symbol);
      end
    end
  end

endmodule
