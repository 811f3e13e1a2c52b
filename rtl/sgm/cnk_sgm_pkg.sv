// cnk_sgm local widths, pipeline offsets and types
package cnk_sgm_pkg;

  import cnk_pkg::*;

  // Path buffer word layout. A bank word holds the 64 path costs of a group
  // in (39,32) SECDED granules, one per column of fakeram7_2048x39 macros.
  localparam int unsigned BUF_DATA_W = GROUP_DISP * PATH_W;
  localparam int unsigned GRANULE_W = 32;
  localparam int unsigned GRANULES = BUF_DATA_W / GRANULE_W;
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

  // Event counts of one path buffer in one cycle, one flag per granule
  localparam int unsigned BUF_FLAGS = MAX_GROUPS * GRANULES + 1;
  localparam int unsigned BUF_EVT_W = $clog2(BUF_FLAGS + 1);

  typedef logic [GROUP_DISP-1:0][PATH_W-1:0] cnk_sgm_vec_t;
  typedef logic [GROUP_DISP-1:0][COST_W-1:0] cnk_sgm_cost_t;

  // Per-group control carried along the pipeline
  typedef struct packed {
    logic valid;
    logic lane;
    cnk_row_t row;
    cnk_col_t col;
    logic [GROUP_W-1:0] group;
    cnk_start_t start;
    logic last;
    logic left_flag;
  } cnk_sgm_ctrl_t;

endpackage
