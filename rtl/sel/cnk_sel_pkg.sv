// cnk_sel local widths and types
package cnk_sel_pkg;

  import cnk_pkg::*;

  // Argmin tree
  localparam int unsigned INDEX_W = $clog2(GROUP_DISP);
  localparam int unsigned LEVEL_W = GROUP_W + INDEX_W;
  localparam int unsigned TREE_RADIX = 4;
  localparam int unsigned TREE_STAGES = 3;

  // One candidate of the argmin, index within its group or over the range
  typedef struct packed {
    logic found;
    logic [SUM_W-1:0] cost;
    logic [INDEX_W-1:0] index;
  } cnk_sel_cand_t;

  // Group control that travels beside the tree
  typedef struct packed {
    logic valid;
    logic lane;
    cnk_row_t row;
    cnk_col_t col;
    logic [GROUP_W-1:0] group;
    logic left_flag;
  } cnk_sel_ctrl_t;

  // Running winner of the pixel whose groups are being merged
  typedef struct packed {
    logic found;
    logic [SUM_W-1:0] cost;
    logic [LEVEL_W-1:0] level;
  } cnk_sel_best_t;

  // Decided pixel before the codes are applied
  typedef struct packed {
    logic valid;
    logic lane;
    cnk_row_t row;
    cnk_col_t col;
    logic left_flag;
    logic found;
    logic [LEVEL_W-1:0] level;
  } cnk_sel_win_t;

endpackage
