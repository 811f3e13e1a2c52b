// cnk_sgm local widths, pipeline offsets and types
package cnk_sgm_pkg;

  import cnk_pkg::*;

  // Path buffer word layout
  localparam int unsigned GRANULES = 8;
  localparam int unsigned GRANULE_COSTS = GROUP_DISP / GRANULES;
  localparam int unsigned GRANULE_W = GRANULE_COSTS * PATH_W;
  localparam int unsigned BUF_DEPTH = MAX_WIDTH;
  localparam int unsigned BUF_ADDR_W = $clog2(BUF_DEPTH);

  // Recurrence widths
  localparam int unsigned SIDE_W = PATH_W + 1;
  localparam int unsigned AP_W = PATH_W + 2;
  localparam int unsigned AC_W = PATH_W + 1;

  // Pipeline offsets, in cycles after the group arrives on i_dsi
  localparam int unsigned STAGE_PRED = 3;
  localparam int unsigned STAGE_A = 4;
  localparam int unsigned STAGE_L = 5;
  localparam int unsigned STAGE_SUM = 6;
  localparam int unsigned STAGE_WRITE = 7;
  localparam int unsigned STAGE_MIN_WRITE = 11;
  localparam int unsigned CTRL_STAGES = STAGE_MIN_WRITE;

  // Path buffer reads are issued at offset 0, so the write-back distance is
  // STAGE_WRITE. It must be 1 modulo 3 to keep writes off the bank being read.
  localparam int unsigned WRITE_DISTANCE = STAGE_WRITE;

  // Event counts of one path buffer in one cycle
  localparam int unsigned BUF_RAMS = MAX_GROUPS * GRANULES + 1;
  localparam int unsigned BUF_EVT_W = $clog2(BUF_RAMS + 1);

  typedef logic [GROUP_DISP-1:0][PATH_W-1:0] cnk_sgm_vec_t;
  typedef logic [GROUP_DISP-1:0][COST_W-1:0] cnk_sgm_cost_t;

  // Per-group control carried along the pipeline
  typedef struct packed {
    logic valid;
    logic lane;
    cnk_row_t row;
    cnk_col_t col;
    logic [GROUP_W-1:0] group;
    logic last;
    logic left_flag;
  } cnk_sgm_ctrl_t;

endpackage
