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

  // Recurrence widths. A best term that comes from a side level alone can
  // reach 510 + P1, so it is one bit wider than a path cost.
  localparam int unsigned SIDE_W = PATH_W + 1;
  localparam int unsigned BEST_W = SIDE_W;
  localparam int unsigned AP_W = PATH_W + 2;
  localparam int unsigned AC_W = PATH_W + 1;

  // Pipeline offsets, in cycles after the group arrives on i_dsi. The
  // neighbour stage waits for the phase-2 word of the slot, which group 0
  // needs for level 64G - 1 when its window wraps.
  localparam int unsigned STAGE_NEAR = 3;
  localparam int unsigned STAGE_PRED = 4;
  localparam int unsigned STAGE_A = 5;
  localparam int unsigned STAGE_L = 6;
  localparam int unsigned STAGE_SUM = 7;
  localparam int unsigned STAGE_WRITE = 7;
  localparam int unsigned STAGE_MIN_WRITE = 13;
  localparam int unsigned CTRL_STAGES = STAGE_MIN_WRITE;

  // Path buffer reads are issued at offset 0, so the write-back distance is
  // STAGE_WRITE. It must be 1 modulo 3 to keep writes off the bank being read.
  // The row minimum is read with group 0 and written at STAGE_MIN_WRITE, which
  // must not be a multiple of 3 for the same reason.
  localparam int unsigned WRITE_DISTANCE = STAGE_WRITE;

  // Event counts of one path buffer in one cycle, one flag per granule
  localparam int unsigned BUF_FLAGS = MAX_GROUPS * GRANULES + 1;
  localparam int unsigned BUF_EVT_W = $clog2(BUF_FLAGS + 1);

  typedef logic [GROUP_DISP-1:0][PATH_W-1:0] cnk_sgm_vec_t;
  typedef logic [GROUP_DISP-1:0][BEST_W-1:0] cnk_sgm_best_t;
  typedef logic [GROUP_DISP-1:0][COST_W-1:0] cnk_sgm_cost_t;

  // Row-minimum word of one column, with the window start of its pixel
  typedef struct packed {
    cnk_start_t start;
    logic [PATH_W-1:0] min;
  } cnk_sgm_rowmin_t;

  localparam int unsigned ROWMIN_W = $bits(cnk_sgm_rowmin_t);

  // Whether a pixel of the given window searched an absolute group. The group
  // is one bit wider than cnk_agroup_t so that G + 1 of group 5 fits.
  function automatic logic in_window(cnk_start_t start, logic [GROUP_W-1:0] last_group,
                                     logic [AGROUP_W:0] level_group);
    return (level_group >= (AGROUP_W + 1)'(start))
        && (level_group <= (AGROUP_W + 1)'(start) + (AGROUP_W + 1)'(last_group));
  endfunction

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
