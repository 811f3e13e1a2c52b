// Chinook-SGM stereo depth engine. The registers queue job descriptors, the
// sequencer in cnk_safe runs one job at a time, and the datapath streams both
// images from memory through rectification, cost, aggregation and selection
// into the output map. Every unit sees the active descriptor, a start pulse and
// a one-cycle clear that returns it to idle at the end of each job.
module cnk_top
  import cnk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,

    // AXI4 master, read address
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [ AXI_LEN_W-1:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic                  o_axi_arlock,
    output logic [           3:0] o_axi_arcache,
    output logic [           2:0] o_axi_arprot,
    output logic [           3:0] o_axi_arqos,

    // AXI4 master, read data
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

    // AXI4 master, write address
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic                  o_axi_awlock,
    output logic [           3:0] o_axi_awcache,
    output logic [           2:0] o_axi_awprot,
    output logic [           3:0] o_axi_awqos,

    // AXI4 master, write data
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,

    // AXI4 master, write response
    input  logic                i_axi_bvalid,
    output logic                o_axi_bready,
    input  logic [AXI_ID_W-1:0] i_axi_bid,
    input  logic [         1:0] i_axi_bresp,

    output logic o_irq
);

  // Queue and sequencer
  logic                                                 head_valid;
  cnk_desc_t                                            head_desc;
  logic                                                 head_ok;
  logic                                                 head_pop;
  logic                                                 stop;
  logic                                                 abort_req;
  logic          [            7:0]                      abort_tag;
  logic                                                 stat_room;
  logic                                                 stat_push;
  cnk_status_t                                          stat_entry;
  logic                                                 busy;
  logic                                                 idle;
  logic                                                 halted;
  logic          [            7:0]                      run_tag;
  logic          [ECC_SOURCES-1:0][    ECC_COUNT_W-1:0] ecc_corr_count;
  logic          [ECC_SOURCES-1:0][    ECC_COUNT_W-1:0] ecc_uncorr_count;
  logic                                                 ecc_clear;
  logic                                                 ecc_event;
  cnk_ecc_evt_t  [ECC_SOURCES-1:0]                      ecc;

  // Job control
  cnk_desc_t                                            desc;
  logic                                                 start;
  logic                                                 clear;
  logic                                                 stop_issue;
  logic                                                 rev;
  cnk_desc_t                                            core_desc;
  logic                                                 coarse;

  // DMA state
  logic                                                 rd_idle;
  cnk_axi_err_t                                         rd_err;
  logic                                                 wr_idle;
  cnk_axi_err_t                                         wr_err;
  logic                                                 map_done;

  // Read streams
  cnk_beat_t                                            left_beat;
  cnk_beat_t                                            right_beat;
  cnk_beat_t                                            lmesh_beat;
  cnk_beat_t                                            rmesh_beat;
  cnk_rowcnt_t                                          left_rows_allowed;
  cnk_rowcnt_t                                          right_rows_allowed;
  cnk_rowcnt_t                                          lmesh_rows_allowed;
  cnk_rowcnt_t                                          rmesh_rows_allowed;
  cnk_beat_t     [      LANES-1:0]                      rec_beat;
  logic          [      LANES-1:0][REC_BURST_CNT_W-1:0] rec_allowed;
  logic          [      LANES-1:0][REC_BURST_CNT_W-1:0] guide_allowed;
  cnk_beat_t     [      LANES-1:0]                      record_beat;
  cnk_beat_t     [      LANES-1:0]                      guide_beat;

  // Rectification
  logic                                                 left_bounds_valid;
  logic                                                 left_bounds_ready;
  cnk_bounds_t                                          left_bounds;
  logic                                                 left_pos_valid;
  logic                                                 left_pos_ready;
  cnk_pos_t                                             left_pos;
  logic                                                 right_bounds_valid;
  logic                                                 right_bounds_ready;
  cnk_bounds_t                                          right_bounds;
  logic                                                 right_pos_valid;
  logic                                                 right_pos_ready;
  cnk_pos_t                                             right_pos;
  logic                                                 left_pix_valid;
  logic                                                 left_pix_ready;
  cnk_rpix_t                                            left_pix;
  logic                                                 right_pix_valid;
  logic                                                 right_pix_ready;
  cnk_rpix_t                                            right_pix;

  // Matching core
  logic          [      LANES-1:0]                      feat_valid;
  logic          [      LANES-1:0]                      feat_ready;
  cnk_feat_t     [      LANES-1:0]                      feat;
  cnk_wb_t       [      LANES-1:0]                      wb;
  logic          [      LANES-1:0]                      post_credit;
  cnk_dsi_out_t                                         dsi;
  cnk_sgm_out_t                                         sgm;
  cnk_tsum_out_t                                        tsum;
  logic          [      LANES-1:0]                      rev_credit;
  logic          [      LANES-1:0]                      burst_valid;
  cnk_row_t      [      LANES-1:0]                      burst_row;
  cnk_col_t      [      LANES-1:0]                      burst_col;
  logic          [      LANES-1:0]                      burst_take;
  logic          [      LANES-1:0]                      beat_valid;
  logic          [      LANES-1:0][          REC_W-1:0] beat;
  logic          [      LANES-1:0]                      beat_pop;
  logic                                                 rec_mismatch;
  cnk_disp_t                                            disp;
  cnk_rwin_t     [      LANES-1:0]                      rwin;
  logic                                                 opix_valid;
  logic                                                 opix_ready;
  cnk_opix_t                                            opix;

  // Fixed AXI attributes
  assign o_axi_arlock  = 1'b0;
  assign o_axi_arcache = 4'b0011;
  assign o_axi_arprot  = 3'b000;
  assign o_axi_arqos   = 4'b0000;
  assign o_axi_awlock  = 1'b0;
  assign o_axi_awcache = 4'b0011;
  assign o_axi_awprot  = 3'b000;
  assign o_axi_awqos   = 4'b0000;

  cnk_csr u_csr (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_psel            (i_apb_psel),
      .i_penable         (i_apb_penable),
      .i_pwrite          (i_apb_pwrite),
      .i_paddr           (i_apb_paddr),
      .i_pwdata          (i_apb_pwdata),
      .i_pstrb           (i_apb_pstrb),
      .i_pprot           (i_apb_pprot),
      .o_prdata          (o_apb_prdata),
      .o_pready          (o_apb_pready),
      .o_pslverr         (o_apb_pslverr),
      .o_head_valid      (head_valid),
      .o_head_desc       (head_desc),
      .o_head_ok         (head_ok),
      .i_head_pop        (head_pop),
      .o_stop            (stop),
      .o_abort_req       (abort_req),
      .o_abort_tag       (abort_tag),
      .o_stat_room       (stat_room),
      .i_stat_push       (stat_push),
      .i_stat_entry      (stat_entry),
      .i_busy            (busy),
      .i_idle            (idle),
      .i_halted          (halted),
      .i_run_tag         (run_tag),
      .i_ecc_corr_count  (ecc_corr_count),
      .i_ecc_uncorr_count(ecc_uncorr_count),
      .i_ecc_event       (ecc_event),
      .o_ecc_clear       (ecc_clear),
      .o_irq             (o_irq)
  );

  cnk_safe u_safe (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_head_valid      (head_valid),
      .i_head_desc       (head_desc),
      .i_head_ok         (head_ok),
      .o_head_pop        (head_pop),
      .i_stop            (stop),
      .i_abort_req       (abort_req),
      .i_abort_tag       (abort_tag),
      .i_stat_room       (stat_room),
      .o_stat_push       (stat_push),
      .o_stat_entry      (stat_entry),
      .o_busy            (busy),
      .o_idle            (idle),
      .o_halted          (halted),
      .o_run_tag         (run_tag),
      .o_desc            (desc),
      .o_start           (start),
      .o_clear           (clear),
      .o_stop_issue      (stop_issue),
      .o_rev             (rev),
      .o_core_desc       (core_desc),
      .o_coarse          (coarse),
      .i_rd_idle         (rd_idle),
      .i_rd_err          (rd_err),
      .i_wr_idle         (wr_idle),
      .i_wr_err          (wr_err),
      .i_map_done        (map_done),
      .i_ecc             (ecc),
      .i_ecc_clear       (ecc_clear),
      .o_ecc_corr_count  (ecc_corr_count),
      .o_ecc_uncorr_count(ecc_uncorr_count),
      .o_ecc_event       (ecc_event),
      .i_rect_left_fire  (left_pix_valid & left_pix_ready),
      .i_rect_left_pix   (left_pix),
      .i_rect_right_fire (right_pix_valid & right_pix_ready),
      .i_rect_right_pix  (right_pix),
      .i_opix_fire       (opix_valid & opix_ready),
      .i_opix            (opix),
      .i_rec_mismatch    (rec_mismatch),
      .i_rec_beat        (rec_beat)
  );

  cnk_rdma u_rdma (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_desc              (desc),
      .i_start             (start),
      .i_clear             (clear),
      .i_stop_issue        (stop_issue),
      .i_rev               (rev),
      .i_coarse            (coarse),
      .o_arvalid           (o_axi_arvalid),
      .i_arready           (i_axi_arready),
      .o_arid              (o_axi_arid),
      .o_araddr            (o_axi_araddr),
      .o_arlen             (o_axi_arlen),
      .o_arsize            (o_axi_arsize),
      .o_arburst           (o_axi_arburst),
      .i_rvalid            (i_axi_rvalid),
      .o_rready            (o_axi_rready),
      .i_rid               (i_axi_rid),
      .i_rdata             (i_axi_rdata),
      .i_rresp             (i_axi_rresp),
      .i_rlast             (i_axi_rlast),
      .o_left_beat         (left_beat),
      .i_left_rows_allowed (left_rows_allowed),
      .o_right_beat        (right_beat),
      .i_right_rows_allowed(right_rows_allowed),
      .o_lmesh_beat        (lmesh_beat),
      .i_lmesh_rows_allowed(lmesh_rows_allowed),
      .o_rmesh_beat        (rmesh_beat),
      .i_rmesh_rows_allowed(rmesh_rows_allowed),
      .o_rec_beat          (rec_beat),
      .i_rec_allowed       (rec_allowed),
      .i_guide_allowed     (guide_allowed),
      .o_idle              (rd_idle),
      .o_err               (rd_err)
  );

  cnk_mesh u_mesh_left (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_desc        (desc),
      .i_start       (start),
      .i_clear       (clear),
      .i_rev         (rev),
      .i_beat        (lmesh_beat),
      .o_rows_allowed(lmesh_rows_allowed),
      .o_bounds_valid(left_bounds_valid),
      .i_bounds_ready(left_bounds_ready),
      .o_bounds      (left_bounds),
      .o_pos_valid   (left_pos_valid),
      .i_pos_ready   (left_pos_ready),
      .o_pos         (left_pos),
      .o_ecc         (ecc[ECC_MESH_L])
  );

  cnk_mesh u_mesh_right (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_desc        (desc),
      .i_start       (start),
      .i_clear       (clear),
      .i_rev         (rev),
      .i_beat        (rmesh_beat),
      .o_rows_allowed(rmesh_rows_allowed),
      .o_bounds_valid(right_bounds_valid),
      .i_bounds_ready(right_bounds_ready),
      .o_bounds      (right_bounds),
      .o_pos_valid   (right_pos_valid),
      .i_pos_ready   (right_pos_ready),
      .o_pos         (right_pos),
      .o_ecc         (ecc[ECC_MESH_R])
  );

  cnk_rect u_rect_left (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_desc        (desc),
      .i_start       (start),
      .i_clear       (clear),
      .i_rev         (rev),
      .i_coarse      (coarse),
      .i_beat        (left_beat),
      .o_rows_allowed(left_rows_allowed),
      .i_bounds_valid(left_bounds_valid),
      .o_bounds_ready(left_bounds_ready),
      .i_bounds      (left_bounds),
      .i_pos_valid   (left_pos_valid),
      .o_pos_ready   (left_pos_ready),
      .i_pos         (left_pos),
      .o_pix_valid   (left_pix_valid),
      .i_pix_ready   (left_pix_ready),
      .o_pix         (left_pix),
      .o_ecc         (ecc[ECC_RECT_L])
  );

  cnk_rect u_rect_right (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_desc        (desc),
      .i_start       (start),
      .i_clear       (clear),
      .i_rev         (rev),
      .i_coarse      (coarse),
      .i_beat        (right_beat),
      .o_rows_allowed(right_rows_allowed),
      .i_bounds_valid(right_bounds_valid),
      .o_bounds_ready(right_bounds_ready),
      .i_bounds      (right_bounds),
      .i_pos_valid   (right_pos_valid),
      .o_pos_ready   (right_pos_ready),
      .i_pos         (right_pos),
      .o_pix_valid   (right_pix_valid),
      .i_pix_ready   (right_pix_ready),
      .o_pix         (right_pix),
      .o_ecc         (ecc[ECC_RECT_R])
  );

  cnk_cost u_cost (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_desc       (core_desc),
      .i_start      (start),
      .i_clear      (clear),
      .i_rev        (rev),
      .i_left_valid (left_pix_valid),
      .o_left_ready (left_pix_ready),
      .i_left_pix   (left_pix),
      .i_right_valid(right_pix_valid),
      .o_right_ready(right_pix_ready),
      .i_right_pix  (right_pix),
      .o_feat_valid (feat_valid),
      .i_feat_ready (feat_ready),
      .o_feat       (feat),
      .o_ecc        (ecc[ECC_COST])
  );

  // Read IDs 4 and 5 carry records in eight-path jobs and guide beats in
  // 384-level jobs, so each consumer sees the beats of its own mode only.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_beat_split
    assign record_beat[lane] = '{
            valid: rec_beat[lane].valid & core_desc.eight_path,
            row: rec_beat[lane].row,
            word: rec_beat[lane].word,
            data: rec_beat[lane].data
        };
    assign guide_beat[lane] = '{
            valid: rec_beat[lane].valid & core_desc.coarse_fine,
            row: rec_beat[lane].row,
            word: rec_beat[lane].word,
            data: rec_beat[lane].data
        };
  end

  cnk_dsi u_dsi (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_desc         (core_desc),
      .i_start        (start),
      .i_clear        (clear),
      .i_rev          (rev),
      .i_feat_valid   (feat_valid),
      .o_feat_ready   (feat_ready),
      .i_feat         (feat),
      .i_wb           (wb),
      .i_post_credit  (post_credit),
      .i_rev_credit   (rev_credit),
      .i_guide_beat   (guide_beat),
      .o_guide_allowed(guide_allowed),
      .o_dsi          (dsi)
  );

  cnk_sgm u_sgm (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_desc (core_desc),
      .i_start(start),
      .i_clear(clear),
      .i_dsi  (dsi),
      .o_sgm  (sgm),
      .o_wb   (wb),
      .o_ecc  (ecc[ECC_SGM])
  );

  cnk_rev u_rev (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_desc        (core_desc),
      .i_start       (start),
      .i_clear       (clear),
      .i_rev         (rev),
      .i_sgm         (sgm),
      .o_sum         (tsum),
      .o_credit      (rev_credit),
      .o_burst_valid (burst_valid),
      .o_burst_row   (burst_row),
      .o_burst_col   (burst_col),
      .i_burst_take  (burst_take),
      .o_beat_valid  (beat_valid),
      .o_beat        (beat),
      .i_beat_pop    (beat_pop),
      .i_rec_beat    (record_beat),
      .o_rec_allowed (rec_allowed),
      .o_rec_mismatch(rec_mismatch),
      .o_ecc         (ecc[ECC_REV])
  );

  cnk_sel u_sel (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_desc (core_desc),
      .i_start(start),
      .i_clear(clear),
      .i_sum  (tsum),
      .o_disp (disp),
      .o_rwin (rwin),
      .o_ecc  (ecc[ECC_SEL])
  );

  cnk_post u_post (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_desc      (core_desc),
      .i_start     (start),
      .i_clear     (clear),
      .i_coarse    (coarse),
      .i_disp      (disp),
      .i_rwin      (rwin),
      .o_credit    (post_credit),
      .o_opix_valid(opix_valid),
      .i_opix_ready(opix_ready),
      .o_opix      (opix),
      .o_ecc       (ecc[ECC_POST])
  );

  cnk_wdma u_wdma (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_desc       (core_desc),
      .i_start      (start),
      .i_clear      (clear),
      .i_stop_issue (stop_issue),
      .i_rev        (rev),
      .i_coarse     (coarse),
      .i_opix_valid (opix_valid),
      .o_opix_ready (opix_ready),
      .i_opix       (opix),
      .i_burst_valid(burst_valid),
      .i_burst_row  (burst_row),
      .i_burst_col  (burst_col),
      .o_burst_take (burst_take),
      .i_beat_valid (beat_valid),
      .i_beat       (beat),
      .o_beat_pop   (beat_pop),
      .o_awvalid    (o_axi_awvalid),
      .i_awready    (i_axi_awready),
      .o_awid       (o_axi_awid),
      .o_awaddr     (o_axi_awaddr),
      .o_awlen      (o_axi_awlen),
      .o_awsize     (o_axi_awsize),
      .o_awburst    (o_axi_awburst),
      .o_wvalid     (o_axi_wvalid),
      .i_wready     (i_axi_wready),
      .o_wdata      (o_axi_wdata),
      .o_wstrb      (o_axi_wstrb),
      .o_wlast      (o_axi_wlast),
      .i_bvalid     (i_axi_bvalid),
      .o_bready     (o_axi_bready),
      .i_bid        (i_axi_bid),
      .i_bresp      (i_axi_bresp),
      .o_idle       (wr_idle),
      .o_done       (map_done),
      .o_err        (wr_err),
      .o_ecc        (ecc[ECC_HIST])
  );

`ifndef SYNTHESIS
  for (genvar lane = 0; lane < LANES; lane++) begin : g_beat_mode
    a_beat_in_mode :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     rec_beat[lane].valid |-> core_desc.eight_path || core_desc.coarse_fine);
  end
`endif

endmodule
