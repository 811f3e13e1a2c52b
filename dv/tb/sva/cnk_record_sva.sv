// Order of record writes and record reads of eight-path jobs at the AXI ports
// of cnk_top
module cnk_record_sva
  import cnk_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                o_axi_arvalid,
    input logic [AXI_ID_W-1:0] o_axi_arid,
    input logic                o_axi_awvalid,
    input logic                i_axi_awready,
    input logic [AXI_ID_W-1:0] o_axi_awid,
    input logic                i_axi_bvalid,
    input logic                o_axi_bready,
    input logic [AXI_ID_W-1:0] i_axi_bid,
    input logic                rev
);

  // Record writes from AW handshake to response
  logic [31:0] answers_due_r;
  logic aw_stalled_r;
  logic record_read;
  logic record_address;
  logic new_record_write;

  assign record_read = o_axi_arvalid && (o_axi_arid == RID_REC_A || o_axi_arid == RID_REC_B);
  assign record_address = o_axi_awvalid && o_axi_awid == WID_REC;
  assign new_record_write = record_address && !aw_stalled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      answers_due_r <= '0;
      aw_stalled_r  <= 1'b0;
    end else begin
      answers_due_r <= answers_due_r + 32'(record_address && i_axi_awready)
          - 32'(i_axi_bvalid && o_axi_bready && i_axi_bid == WID_REC);
      aw_stalled_r <= o_axi_awvalid && !i_axi_awready;
    end
  end

  // Record reads in the reverse pass are checked by
  // a_no_record_read_in_reverse of cnk_top_sva
  a_record_read_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   record_read |-> answers_due_r == '0 && !record_address);

  a_record_write_in_reverse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) new_record_write |-> rev);

endmodule

bind cnk_top cnk_record_sva u_record_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .o_axi_arvalid(o_axi_arvalid),
    .o_axi_arid   (o_axi_arid),
    .o_axi_awvalid(o_axi_awvalid),
    .i_axi_awready(i_axi_awready),
    .o_axi_awid   (o_axi_awid),
    .i_axi_bvalid (i_axi_bvalid),
    .o_axi_bready (o_axi_bready),
    .i_axi_bid    (i_axi_bid),
    .rev          (rev)
);
