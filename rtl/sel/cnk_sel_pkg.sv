// cnk_sel local widths and types
package cnk_sel_pkg;

  import cnk_pkg::*;

  // Argmin tree
  localparam int unsigned INDEX_W = $clog2(GROUP_DISP);
  // Levels are absolute, 64G + k, so one width serves every mode
  localparam int unsigned LEVEL_W = AGROUP_W + INDEX_W;
  localparam int unsigned TREE_RADIX = 4;
  localparam int unsigned TREE_STAGES = 3;

  // Group delay line in front of the second pass. Group 0 of a three-group
  // pixel meets its winner on the last stage.
  localparam int unsigned DELAY_STAGES = TREE_STAGES + MAX_GROUPS;
  localparam int unsigned WINNER_TAPS = MAX_GROUPS;

  // Uniqueness, confidence and sub-pixel fit
  localparam int unsigned RATIO_W = 4;
  localparam int unsigned PRODUCT_W = TSUM_W + RATIO_W + 1;
  localparam int unsigned CONF_MAX = 7;
  localparam int unsigned CONF_W = 3;
  // Margin without a second cost. Four-path jobs keep the 11-bit value, so
  // their confidence codes do not change with the wider sum.
  localparam logic [TSUM_W-1:0] NO_SECOND_FOUR_PATH = TSUM_W'(SUM_MAX);
  localparam logic [TSUM_W-1:0] NO_SECOND_EIGHT_PATH = '1;
  localparam int unsigned DEN_W = TSUM_W + 1;
  localparam int unsigned DIVISOR_W = DEN_W + 1;
  localparam int unsigned NUMER_W = DEN_W + 6;
  localparam int unsigned QUOTIENT_W = 5;
  localparam int unsigned OFFSET_BIAS = 8;

  // Right-view winner window, one entry per level of the 384-level search
  localparam int unsigned WINDOW = WIDE_LEVELS;
  localparam int unsigned WIDE_DISP_LIMIT = 2 * DISP_LIMIT;
  localparam int unsigned POINTER_W = COL_W + 2;

  // One candidate of the argmin, index within its group or over the range
  typedef struct packed {
    logic found;
    logic [TSUM_W-1:0] cost;
    logic [INDEX_W-1:0] index;
  } cnk_sel_cand_t;

  // Group control that travels beside the tree. group is the phase of the
  // slot and agroup the absolute group of the sums.
  typedef struct packed {
    logic valid;
    logic lane;
    cnk_row_t row;
    cnk_col_t col;
    logic [GROUP_W-1:0] group;
    cnk_start_t start;
    cnk_agroup_t agroup;
    logic left_flag;
  } cnk_sel_ctrl_t;

  // One group with its sums in the delay line
  typedef struct packed {
    cnk_sel_ctrl_t ctrl;
    logic [GROUP_DISP-1:0][TSUM_W-1:0] sum;
    logic [GROUP_DISP-1:0] invalid;
  } cnk_sel_group_t;

  // Running winner of the pixel whose groups are being merged
  typedef struct packed {
    logic found;
    logic [TSUM_W-1:0] cost;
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
    logic [TSUM_W-1:0] cost;
    logic [LEVEL_W-1:0] level;
  } cnk_sel_win_t;

  // One sum that may be missing
  typedef struct packed {
    logic found;
    logic [TSUM_W-1:0] cost;
  } cnk_sel_cost_t;

  // Pixel after the second pass
  typedef struct packed {
    logic valid;
    logic lane;
    cnk_row_t row;
    cnk_col_t col;
    logic left_flag;
    logic found;
    logic [TSUM_W-1:0] best;
    logic [LEVEL_W-1:0] level;
    cnk_sel_cost_t second;
    cnk_sel_cost_t below;
    cnk_sel_cost_t above;
  } cnk_sel_pixel_t;

  // Pixel beside the divider
  typedef struct packed {
    logic valid;
    logic lane;
    cnk_row_t row;
    cnk_col_t col;
    logic [CODE_W-1:0] code;
    logic [WIDE_DINT_W-1:0] dint;
    logic fit;
  } cnk_sel_fit_t;

endpackage
