// Right-view winner window as cnk_sel drives it: the descriptor only changes
// with i_start, and the descriptor check passes ranges of one to three groups
// only. With no group, or a width that moves during a drain, the window would
// be indexed past its end, and the two copies of the miter would read
// different undefined bits there.
module cnk_rwin_groups_gate
  import cnk_pkg::*;
  import cnk_sel_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_start,
    input logic                   i_clear,
    input cnk_col_t               i_width,
    input logic     [ DINT_W-1:0] i_dmin,
    input logic     [GROUP_W-1:0] i_groups,
    input logic                   i_fine,

    input  logic           i_valid,
    input  cnk_sel_group_t i_group,
    output cnk_rwin_t      o_rwin
);

  cnk_col_t               width;
  logic     [ DINT_W-1:0] dmin;
  logic     [GROUP_W-1:0] groups;
  logic                   fine;
  cnk_col_t               width_r;
  logic     [ DINT_W-1:0] dmin_r;
  logic     [GROUP_W-1:0] groups_r;
  logic                   fine_r;

  // Descriptor held from one start to the next
  assign width  = i_start ? i_width : width_r;
  assign dmin   = i_start ? i_dmin : dmin_r;
  assign groups = i_start ? ((i_groups == '0) ? GROUP_W'(1) : i_groups) : groups_r;
  assign fine   = i_start ? i_fine : fine_r;

  always_ff @(posedge i_clk) begin
    width_r  <= width;
    dmin_r   <= dmin;
    groups_r <= (groups == '0) ? GROUP_W'(1) : groups;
    fine_r   <= fine;
  end

  cnk_sel_rwin u_rwin (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (i_start),
      .i_clear (i_clear),
      .i_width (width),
      .i_dmin  (dmin),
      .i_groups(groups),
      .i_fine  (fine),
      .i_valid (i_valid),
      .i_group (i_group),
      .o_rwin  (o_rwin)
  );

endmodule
