// Drain of cnk_wdma at its ports
module cnk_wdma_sva
  import cnk_pkg::*;
#(
    parameter int unsigned OUTSTANDING = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic o_awvalid,
    input logic i_awready,
    input logic o_wvalid,
    input logic i_wready,
    input logic o_wlast,
    input logic i_bvalid,
    input logic o_bready,
    input logic o_idle
);

  localparam int unsigned COUNT_W = $clog2(OUTSTANDING + 1);

  // Addresses and last data beats not yet answered by a response
  logic [COUNT_W-1:0] address_open_r;
  logic [COUNT_W-1:0] data_open_r;
  logic aw_fire;
  logic last_fire;
  logic b_fire;

  assign aw_fire = o_awvalid && i_awready;
  assign last_fire = o_wvalid && i_wready && o_wlast;
  assign b_fire = i_bvalid && o_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      address_open_r <= '0;
      data_open_r <= '0;
    end else begin
      address_open_r <= address_open_r + COUNT_W'(aw_fire) - COUNT_W'(b_fire);
      data_open_r <= data_open_r + COUNT_W'(last_fire) - COUNT_W'(b_fire);
    end
  end

  a_idle_all_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_idle |-> address_open_r == '0 && data_open_r == '0);

  a_write_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(address_open_r) <= OUTSTANDING);

endmodule

bind cnk_wdma cnk_wdma_sva #(
    .OUTSTANDING(OUTSTANDING)
) u_wdma_sva (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .o_awvalid(o_awvalid),
    .i_awready(i_awready),
    .o_wvalid (o_wvalid),
    .i_wready (i_wready),
    .o_wlast  (o_wlast),
    .i_bvalid (i_bvalid),
    .o_bready (o_bready),
    .o_idle   (o_idle)
);
