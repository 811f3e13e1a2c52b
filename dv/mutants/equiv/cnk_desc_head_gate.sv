// Descriptor queue with its head flag seen as the sequencer sees it. cnk_safe
// reads i_head_ok only in the launch term, which is qualified by i_head_valid,
// so the miter compares the two together.
module cnk_desc_head_gate
  import cnk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                                       i_push,
    input  cnk_desc_t                                  i_desc,
    output logic                                       o_full,
    output logic      [$clog2(DESC_QUEUE_DEPTH+1)-1:0] o_count,

    output logic      o_head_valid,
    output cnk_desc_t o_head_desc,
    output logic      o_head_launch_ok,
    input  logic      i_pop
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
      .i_pop       (i_pop)
  );

  assign o_head_launch_ok = o_head_valid & head_ok;

endmodule
