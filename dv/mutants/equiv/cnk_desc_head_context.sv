// Descriptor queue and job sequencer wired as in cnk_top, so that a queue
// output read only by the sequencer can be compared where it is used
module cnk_desc_head_context
  import cnk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Queue input
    input  logic                                       i_push,
    input  cnk_desc_t                                  i_desc,
    output logic                                       o_full,
    output logic      [$clog2(DESC_QUEUE_DEPTH+1)-1:0] o_count,

    // Head as seen by the registers
    output logic      o_head_valid,
    output cnk_desc_t o_head_desc,
    output logic      o_head_pop,

    // Sequencer
    input  logic                                            i_stop,
    input  logic                                            i_abort_req,
    input  logic         [            7:0]                  i_abort_tag,
    input  logic                                            i_stat_room,
    output logic                                            o_stat_push,
    output cnk_status_t                                     o_stat_entry,
    output logic                                            o_busy,
    output logic                                            o_idle,
    output logic                                            o_halted,
    output logic         [            7:0]                  o_run_tag,
    output cnk_desc_t                                       o_desc,
    output logic                                            o_start,
    output logic                                            o_clear,
    output logic                                            o_stop_issue,
    input  logic                                            i_rd_idle,
    input  cnk_axi_err_t                                    i_rd_err,
    input  logic                                            i_wr_idle,
    input  cnk_axi_err_t                                    i_wr_err,
    input  logic                                            i_map_done,
    input  cnk_ecc_evt_t [ECC_SOURCES-1:0]                  i_ecc,
    input  logic                                            i_ecc_clear,
    output logic         [ECC_SOURCES-1:0][ECC_COUNT_W-1:0] o_ecc_corr_count,
    output logic         [ECC_SOURCES-1:0][ECC_COUNT_W-1:0] o_ecc_uncorr_count,
    output logic                                            o_ecc_event,
    input  logic                                            i_rect_left_fire,
    input  cnk_rpix_t                                       i_rect_left_pix,
    input  logic                                            i_rect_right_fire,
    input  cnk_rpix_t                                       i_rect_right_pix,
    input  logic                                            i_opix_fire,
    input  cnk_opix_t                                       i_opix
);

  logic head_ok;

  cnk_csr_desc_queue #(
      .DEPTH(DESC_QUEUE_DEPTH)
  ) u_desc_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (i_push),
      .i_desc      (i_desc),
      .o_full      (o_full),
      .o_count     (o_count),
      .o_head_valid(o_head_valid),
      .o_head_desc (o_head_desc),
      .o_head_ok   (head_ok),
      .i_pop       (o_head_pop)
  );

  cnk_safe u_safe (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_head_valid      (o_head_valid),
      .i_head_desc       (o_head_desc),
      .i_head_ok         (head_ok),
      .o_head_pop        (o_head_pop),
      .i_stop            (i_stop),
      .i_abort_req       (i_abort_req),
      .i_abort_tag       (i_abort_tag),
      .i_stat_room       (i_stat_room),
      .o_stat_push       (o_stat_push),
      .o_stat_entry      (o_stat_entry),
      .o_busy            (o_busy),
      .o_idle            (o_idle),
      .o_halted          (o_halted),
      .o_run_tag         (o_run_tag),
      .o_desc            (o_desc),
      .o_start           (o_start),
      .o_clear           (o_clear),
      .o_stop_issue      (o_stop_issue),
      .i_rd_idle         (i_rd_idle),
      .i_rd_err          (i_rd_err),
      .i_wr_idle         (i_wr_idle),
      .i_wr_err          (i_wr_err),
      .i_map_done        (i_map_done),
      .i_ecc             (i_ecc),
      .i_ecc_clear       (i_ecc_clear),
      .o_ecc_corr_count  (o_ecc_corr_count),
      .o_ecc_uncorr_count(o_ecc_uncorr_count),
      .o_ecc_event       (o_ecc_event),
      .i_rect_left_fire  (i_rect_left_fire),
      .i_rect_left_pix   (i_rect_left_pix),
      .i_rect_right_fire (i_rect_right_fire),
      .i_rect_right_pix  (i_rect_right_pix),
      .i_opix_fire       (i_opix_fire),
      .i_opix            (i_opix)
  );

endmodule
