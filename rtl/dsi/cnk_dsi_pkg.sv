// Window sizes and pipeline depth of cnk_dsi
package cnk_dsi_pkg;

  import cnk_pkg::*;

  // Slots
  localparam int unsigned SLOT_CYCLES = MAX_GROUPS;
  localparam int unsigned PHASE_W = 2;

  // Windows
  localparam int unsigned LEFT_COLS = SAD_SIZE;
  localparam int unsigned PRIME_COLS = SAD_SIZE - 1;
  // Layout builds can define CNK_LAYOUT_WINDOW_LEVELS to lay out one lane
  // window at a reduced size. The engine itself always has all 384 levels.
`ifdef CNK_LAYOUT_WINDOW_LEVELS
  localparam int unsigned WINDOW_LEVELS = `CNK_LAYOUT_WINDOW_LEVELS;
`else
  localparam int unsigned WINDOW_LEVELS = WIDE_LEVELS;
`endif
  localparam int unsigned RIGHT_CENTRE_COLS = WINDOW_LEVELS;
  localparam int unsigned RIGHT_SAD_COLS = WINDOW_LEVELS + SAD_SIZE - 1;
  localparam int unsigned GROUP_SAD_COLS = GROUP_DISP + SAD_SIZE - 1;

  // Issue to group 0 in the mux registers, then the cost leaf
  localparam int unsigned ISSUE_TO_MUX = SLOT_CYCLES + 1;
  localparam int unsigned PE_LATENCY = 5;
  localparam int unsigned DSI_LATENCY = ISSUE_TO_MUX + PE_LATENCY;

  // Guide buffer of one lane, two bursts of beats holding only the window
  // starts of their eight guide pixels
  localparam int unsigned GUIDE_BEATS = 2 * MAX_BURST_BEATS;
  localparam int unsigned GUIDE_BEAT_W = GUIDE_PER_BEAT * START_W;
  localparam int unsigned GUIDE_COUNT_W = $clog2(GUIDE_BEATS + 1);
  localparam int unsigned GUIDE_PIXEL_COLS = 2;
  localparam int unsigned BEAT_COLS = GUIDE_PER_BEAT * GUIDE_PIXEL_COLS;
  localparam int unsigned BEAT_COL_W = $clog2(BEAT_COLS);

  // Signed column, wide enough for x - DMIN - 128
  localparam int unsigned DCOL_W = COL_W + 2;

  typedef logic signed [DCOL_W-1:0] cnk_dcol_t;

  // Everything a lane holds for its current pixel
  typedef struct packed {
    cnk_row_t row;
    cnk_col_t col;
    logic left_flag;
    logic [CENSUS_W-1:0] left_census;
    cnk_sad_col_t [LEFT_COLS-1:0] left_columns;
    logic [PATHS-1:0][P2_IDX_W-1:0] p2_index;
  } cnk_dsi_pixel_t;

endpackage
