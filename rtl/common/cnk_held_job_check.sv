// Held-descriptor rule of the block SDC. A unit whose paths from descriptor
// fields get two cycles instantiates this checker with those fields and with
// the outputs the paths end in: the fields must hold still from the cycle
// after i_start to the clear, and the outputs must stay low outside a job and
// in its start cycle.
module cnk_held_job_check #(
    parameter int unsigned HELD_W = 1
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_start,
    input logic              i_clear,
    input logic [HELD_W-1:0] i_held,
    input logic              i_active
);

`ifndef SYNTHESIS
  logic job_r;

  // Job from start to clear
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      job_r <= 1'b0;
    end else if (i_start) begin
      job_r <= 1'b1;
    end
  end

  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && job_r && !i_start |-> $stable(
      i_held
  ));

  a_idle_outside_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !job_r || i_start |-> !i_active);
`endif

endmodule
