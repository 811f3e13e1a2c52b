// Proof harness of cnk_rdma: every issued read ID is answered before the unit
// reports idle, and the outstanding limit holds, in either pass and mode
module cnk_rdma_formal
  import cnk_pkg::*;
  import cnk_rdma_pkg::*;
#(
    parameter int unsigned OUTSTANDING  = 8,
    parameter int unsigned STREAM_DEPTH = 2
) (
    input logic                                              i_clk,
    input logic                                              i_rst_n,
    input cnk_desc_t                                         i_desc,
    input logic                                              i_start,
    input logic                                              i_clear,
    input logic                                              i_stop_issue,
    input logic                                              i_arready,
    input logic                                              i_rvalid,
    input logic        [  AXI_ID_W-1:0]                      i_rid,
    input logic        [AXI_DATA_W-1:0]                      i_rdata,
    input logic        [           1:0]                      i_rresp,
    input logic                                              i_rlast,
    input cnk_rowcnt_t                                       i_left_rows_allowed,
    input cnk_rowcnt_t                                       i_right_rows_allowed,
    input cnk_rowcnt_t                                       i_lmesh_rows_allowed,
    input cnk_rowcnt_t                                       i_rmesh_rows_allowed,
    input logic                                              i_rev,
    input logic                                              i_coarse,
    input logic        [     LANES-1:0][REC_BURST_CNT_W-1:0] i_rec_allowed,
    input logic        [     LANES-1:0][REC_BURST_CNT_W-1:0] i_guide_allowed
);

  localparam int unsigned COUNT_W = $clog2(OUTSTANDING + 1);

  logic                          arvalid;
  logic         [  AXI_ID_W-1:0] arid;
  logic         [AXI_ADDR_W-1:0] araddr;
  logic         [ AXI_LEN_W-1:0] arlen;
  logic         [           2:0] arsize;
  logic         [           1:0] arburst;
  logic                          rready;
  cnk_beat_t                     left_beat;
  cnk_beat_t                     right_beat;
  cnk_beat_t                     lmesh_beat;
  cnk_beat_t                     rmesh_beat;
  cnk_beat_t    [     LANES-1:0] rec_beat;
  logic                          idle;
  cnk_axi_err_t                  err;

  cnk_rdma #(
      .OUTSTANDING (OUTSTANDING),
      .STREAM_DEPTH(STREAM_DEPTH),
      .MESH_DEPTH  (STREAM_DEPTH)
  ) u_dut (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_desc              (i_desc),
      .i_start             (i_start),
      .i_clear             (i_clear),
      .i_stop_issue        (i_stop_issue),
      .i_rev               (i_rev),
      .i_coarse            (i_coarse),
      .o_arvalid           (arvalid),
      .i_arready           (i_arready),
      .o_arid              (arid),
      .o_araddr            (araddr),
      .o_arlen             (arlen),
      .o_arsize            (arsize),
      .o_arburst           (arburst),
      .i_rvalid            (i_rvalid),
      .o_rready            (rready),
      .i_rid               (i_rid),
      .i_rdata             (i_rdata),
      .i_rresp             (i_rresp),
      .i_rlast             (i_rlast),
      .o_left_beat         (left_beat),
      .i_left_rows_allowed (i_left_rows_allowed),
      .o_right_beat        (right_beat),
      .i_right_rows_allowed(i_right_rows_allowed),
      .o_lmesh_beat        (lmesh_beat),
      .i_lmesh_rows_allowed(i_lmesh_rows_allowed),
      .o_rmesh_beat        (rmesh_beat),
      .i_rmesh_rows_allowed(i_rmesh_rows_allowed),
      .o_rec_beat          (rec_beat),
      .i_rec_allowed       (i_rec_allowed),
      .i_guide_allowed     (i_guide_allowed),
      .o_idle              (idle),
      .o_err               (err)
  );

  // Reset in the first cycle, free afterwards
  logic first_cycle = 1'b1;
  always_ff @(posedge i_clk) first_cycle <= 1'b0;

  // Bursts per ID seen at the ports: AR handshakes less last R beats
  logic [STREAMS-1:0][COUNT_W-1:0] issued_r;
  logic ar_fire;
  logic r_fire;

  assign ar_fire = arvalid && i_arready;
  assign r_fire  = i_rvalid && rready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r <= '0;
    end else begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        issued_r[s] <= issued_r[s] + COUNT_W'(ar_fire && arid == AXI_ID_W'(s))
            - COUNT_W'(r_fire && i_rlast && i_rid == AXI_ID_W'(s));
      end
    end
  end

  // Contract of cnk_safe and of the memory
  always_comb begin
    if (first_cycle) begin
      assume (!i_rst_n);
    end
    assume (!i_start || idle);
    assume (!i_clear || idle);
    assume (!(i_start && i_clear));
    assume (!i_rvalid || (i_rid < AXI_ID_W'(STREAMS) && issued_r[i_rid[STREAM_W-1:0]] != '0));
  end

  // Every issued ID is answered once the unit is idle
  logic [31:0] on_bus;

  always_comb begin
    on_bus = '0;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      on_bus = on_bus + 32'(issued_r[s]);
    end
  end

  always_comb begin
    if (i_rst_n && !first_cycle) begin
      a_idle_all_answered : assert (!idle || issued_r == '0);
      a_outstanding_limit : assert (on_bus <= OUTSTANDING);
      a_known_ids : assert (!arvalid || arid < AXI_ID_W'(STREAMS));
    end
  end

  // Induction helpers: the unit's count against the bursts in the AR queue,
  // on the bus and in the R input stage
  logic [AXI_ID_W-1:0] out_id;
  logic [AXI_ID_W-1:0] skid_id;
  logic [31:0] in_queue;
  logic [31:0] in_stage;

  assign out_id   = AXI_ID_W'(u_dut.u_ar.out_data_r[u_dut.AR_W-1-:STREAM_W]);
  assign skid_id  = AXI_ID_W'(u_dut.u_ar.skid_data_r[u_dut.AR_W-1-:STREAM_W]);
  assign in_queue = 32'(u_dut.u_ar.out_valid_r) + 32'(u_dut.u_ar.skid_valid_r);
  assign in_stage = 32'(u_dut.in_valid_r && u_dut.in_last_r);

  always_comb begin
    if (i_rst_n && !first_cycle) begin
      h_total : assert (32'(u_dut.outstanding_r) == on_bus + in_queue + in_stage);
      h_limit : assert (32'(u_dut.outstanding_r) <= OUTSTANDING);
      h_stage_known : assert (!u_dut.in_valid_r || u_dut.in_id_r < AXI_ID_W'(STREAMS));
      h_queue_order : assert (!u_dut.u_ar.skid_valid_r || u_dut.u_ar.out_valid_r);
      h_queue_ids :
      assert ((!u_dut.u_ar.out_valid_r || out_id < AXI_ID_W'(STREAMS))
              && (!u_dut.u_ar.skid_valid_r || skid_id < AXI_ID_W'(STREAMS)));
      h_queue_ready : assert (!u_dut.u_ar.ready_r || !u_dut.u_ar.skid_valid_r);
      h_push_one : assert ((u_dut.push_r & (u_dut.push_r - STREAMS'(1'b1))) == '0);
      h_push_queued : assert (!(|u_dut.push_r) || u_dut.u_ar.out_valid_r);
    end
  end

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    logic [31:0] queued;
    logic [31:0] tracked;
    assign queued = 32'(u_dut.u_ar.out_valid_r && out_id == AXI_ID_W'(s))
        + 32'(u_dut.u_ar.skid_valid_r && skid_id == AXI_ID_W'(s))
        + 32'(u_dut.in_valid_r && u_dut.in_last_r && u_dut.in_id_r == AXI_ID_W'(s));
    if (s < ROW_STREAMS) begin : g_row
      assign tracked = 32'(u_dut.g_stream[s].u_tracker.count_r);
    end else begin : g_record
      assign tracked = 32'(u_dut.g_rec[s-ROW_STREAMS].u_tracker.count_r);
    end
    always_comb begin
      if (i_rst_n && !first_cycle) begin
        h_tracker : assert (tracked + 32'(u_dut.push_r[s]) == 32'(issued_r[s]) + queued);
        h_tracker_range : assert (tracked <= STREAM_DEPTH);
      end
    end
  end

endmodule
