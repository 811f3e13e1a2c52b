// Order of record writes and record reads of eight-path jobs, and of guide
// writes and guide reads of 384-level jobs, at the AXI ports of cnk_top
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
    input logic                rev,
    input logic                coarse,
    input logic                coarse_fine,
    input logic                start,
    input logic                map_done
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

  // Guide writes are the map writes first presented in the coarse pass. The
  // responses of one ID come in order, so while guide writes are due the
  // next map response is one of theirs.
  logic [31:0] guide_due_r;
  logic aw_guide;
  logic aw_guide_r;
  logic guide_address;
  logic guide_read;
  logic guide_done_r;

  assign aw_guide = aw_stalled_r ? aw_guide_r : coarse;
  assign guide_address = o_axi_awvalid && o_axi_awid == WID_MAP && aw_guide;
  assign guide_read = record_read && coarse_fine;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      guide_due_r <= '0;
      aw_guide_r  <= 1'b0;
    end else begin
      guide_due_r <= guide_due_r + 32'(guide_address && i_axi_awready)
          - 32'(i_axi_bvalid && o_axi_bready && i_axi_bid == WID_MAP && guide_due_r != '0);
      aw_guide_r <= aw_guide;
    end
  end

  // Done from cnk_wdma in the coarse pass of the job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (start && coarse)) begin
      guide_done_r <= 1'b0;
    end else if (coarse && map_done) begin
      guide_done_r <= 1'b1;
    end
  end

  a_guide_read_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   guide_read |-> guide_due_r == '0 && !guide_address);

  a_guide_read_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) guide_read |-> guide_done_r);

  a_no_guide_read_in_coarse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) guide_read |-> !coarse);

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
    .rev          (rev),
    .coarse       (coarse),
    .coarse_fine  (desc.coarse_fine),
    .start        (start),
    .map_done     (map_done)
);
