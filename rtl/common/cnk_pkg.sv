// Chinook-SGM shared types, limits and codes
// Every unit imports the whole package, so a constant that one unit leaves
// unused is not a fault.
/* verilator lint_off UNUSEDPARAM */
package cnk_pkg;

  // Image and search limits
  // Layout builds define CNK_LAYOUT_MAX_WIDTH to lay the engine out with
  // smaller RAMs. Every other build keeps the full width.
`ifdef CNK_LAYOUT_MAX_WIDTH
  localparam int unsigned MAX_WIDTH = `CNK_LAYOUT_MAX_WIDTH;
`else
  localparam int unsigned MAX_WIDTH = 1920;
`endif
  localparam int unsigned MAX_HEIGHT = 1280;
  localparam int unsigned MIN_WIDTH = 16;
  localparam int unsigned COL_W = 11;
  localparam int unsigned ROW_W = 11;
  localparam int unsigned ROWCNT_W = 12;
  localparam int unsigned GROUP_DISP = 64;
  localparam int unsigned MAX_GROUPS = 3;
  localparam int unsigned MAX_DISP = GROUP_DISP * MAX_GROUPS;
  localparam int unsigned DISP_LIMIT = 256;
  localparam int unsigned DINT_W = 8;
  localparam int unsigned DISP16_W = 12;
  localparam int unsigned CODE_W = 4;
  localparam int unsigned GROUP_W = 2;
  localparam int unsigned LANES = 2;
  localparam int unsigned LANE_A = 0;
  localparam int unsigned LANE_B = 1;

  // Cost and aggregation widths
  localparam int unsigned PIX_W = 8;
  localparam int unsigned CENSUS_W = 62;
  localparam int unsigned CENSUS_COLS = 9;
  localparam int unsigned CENSUS_ROWS = 7;
  localparam int unsigned SAD_SIZE = 5;
  localparam int unsigned COST_W = 8;
  localparam int unsigned COST_MAX = 255;
  localparam int unsigned PATH_W = 9;
  localparam int unsigned SUM_W = 11;
  localparam int unsigned PATHS = 4;
  localparam int unsigned P2_ENTRIES = 16;
  localparam int unsigned P2_IDX_W = 4;
  localparam int unsigned P2_PIXELS = 5;
  localparam int unsigned WEIGHT_W = 4;
  localparam int unsigned SHIFT_W = 4;

  // Eight-path mode: total sum into cnk_sel, record layout and record traffic
  localparam int unsigned TSUM_W = SUM_W + 1;
  localparam int unsigned SUM_MAX = (1 << SUM_W) - 1;
  localparam int unsigned REC_W = 128;
  localparam int unsigned REC_KB_LSB = 0;
  localparam int unsigned REC_SB_LSB = 8;
  localparam int unsigned REC_FINE = 4;
  localparam int unsigned REC_FINE_W = 6;
  localparam int unsigned REC_FINE_LSB = 19;
  localparam int unsigned REC_BINS = 24;
  localparam int unsigned REC_BIN_DISP = 8;
  localparam int unsigned REC_BIN_W = 3;
  localparam int unsigned REC_BIN_LSB = REC_FINE_LSB + REC_FINE * REC_FINE_W;
  localparam int unsigned REC_USED_W = REC_BIN_LSB + REC_BINS * REC_BIN_W;
  localparam int unsigned REC_CODES = 1 << REC_BIN_W;
  localparam logic [REC_CODES-1:0][SUM_W-1:0] REC_BIN_TABLE = {
    11'd512, 11'd256, 11'd128, 11'd64, 11'd32, 11'd16, 11'd8, 11'd0
  };
  localparam int unsigned REC_SUM_W = 64;
  localparam int unsigned REC_BURST_CNT_W = 17;
  localparam int unsigned REV_CREDITS = 16;
  localparam int unsigned REV_LATENCY = 3;

  // 384-level mode: absolute groups, window starts and guide pixels
  localparam int unsigned WIDE_GROUPS = 6;
  localparam int unsigned WIDE_LEVELS = GROUP_DISP * WIDE_GROUPS;
  localparam int unsigned AGROUP_W = 3;
  localparam int unsigned WIDE_LEVEL_W = 9;
  localparam int unsigned START_W = 2;
  localparam int unsigned MAX_START = WIDE_GROUPS - MAX_GROUPS;
  localparam int unsigned WIDE_DINT_W = 9;
  localparam int unsigned WIDE_DMIN_MAX = 128;
  localparam int unsigned GUIDE_MARGIN = 16;
  localparam int unsigned GUIDE_W = 16;
  localparam int unsigned GUIDE_START_LSB = 0;
  localparam int unsigned GUIDE_DINT_LSB = 4;
  localparam int unsigned GUIDE_CODE_LSB = 12;
  localparam int unsigned GUIDE_PER_BEAT = 128 / GUIDE_W;

  // Path indices, also the P2 index order
  localparam int unsigned PATH_LEFT = 0;
  localparam int unsigned PATH_UP_LEFT = 1;
  localparam int unsigned PATH_UP = 2;
  localparam int unsigned PATH_UP_RIGHT = 3;

  // P2 pixel order in a feature entry
  localparam int unsigned P2PIX_CENTRE = 0;
  localparam int unsigned P2PIX_LEFT = 1;
  localparam int unsigned P2PIX_UP_LEFT = 2;
  localparam int unsigned P2PIX_UP = 3;
  localparam int unsigned P2PIX_UP_RIGHT = 4;

  // Rectification
  localparam int unsigned MESH_SPACING = 32;
  localparam int unsigned MESH_MAX_COLS = MAX_WIDTH / MESH_SPACING + 1;
  localparam int unsigned MESH_MAX_ROWS = MAX_HEIGHT / MESH_SPACING + 1;
  localparam int unsigned MESH_ROW_W = 6;
  localparam int unsigned COORD_W = 16;
  localparam int unsigned COORD_FRAC = 4;
  localparam int unsigned CACHE_ROWS = 64;

  // Bus
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned BEAT_BYTES = 16;
  localparam int unsigned MAX_BURST_BEATS = 16;
  localparam int unsigned BURST_BOUNDARY = 256;
  localparam int unsigned WORD_W = 7;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Read stream identifiers, also the AXI read IDs
  localparam logic [AXI_ID_W-1:0] RID_LEFT = 4'd0;
  localparam logic [AXI_ID_W-1:0] RID_RIGHT = 4'd1;
  localparam logic [AXI_ID_W-1:0] RID_LMESH = 4'd2;
  localparam logic [AXI_ID_W-1:0] RID_RMESH = 4'd3;
  localparam logic [AXI_ID_W-1:0] RID_REC_A = 4'd4;
  localparam logic [AXI_ID_W-1:0] RID_REC_B = 4'd5;
  localparam logic [AXI_ID_W-1:0] WID_MAP = 4'd0;
  localparam logic [AXI_ID_W-1:0] WID_REC = 4'd1;
  localparam int unsigned RD_OUTSTANDING = 24;
  localparam int unsigned WR_OUTSTANDING = 24;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // Queues and credits
  localparam int unsigned DESC_QUEUE_DEPTH = 4;
  localparam int unsigned STAT_QUEUE_DEPTH = 4;
  localparam int unsigned POST_CREDITS = 512;
  localparam int unsigned POST_CREDIT_W = 10;
  localparam int unsigned DRAIN_LIMIT = 16384;
  localparam int unsigned HIST_BINS = 256;
  localparam int unsigned HIST_BYTES = HIST_BINS * 4;

  // Identification
  localparam logic [31:0] CNK_ID = 32'h434E_4B53;
  localparam logic [31:0] CNK_VERSION = 32'h0001_0002;

  // Output codes
  localparam logic [CODE_W-1:0] CODE_NO_MATCH = 4'd8;
  localparam logic [CODE_W-1:0] CODE_OUTSIDE = 4'd9;
  localparam logic [CODE_W-1:0] CODE_UNIQUE = 4'd10;
  localparam logic [CODE_W-1:0] CODE_LR = 4'd11;

  // Job end causes
  typedef enum logic [3:0] {
    CAUSE_OK = 4'd0,
    CAUSE_SLVERR = 4'd1,
    CAUSE_DECERR = 4'd2,
    CAUSE_WATCHDOG = 4'd3,
    CAUSE_BAD_DESC = 4'd4,
    CAUSE_ABORT = 4'd5,
    CAUSE_DRAIN_TIMEOUT = 4'd6,
    CAUSE_NOT_STARTED = 4'd7
  } cnk_cause_e;

  // Feature bits of the FEATURES register and the descriptor enables
  localparam int unsigned FEAT_SUBPIX = 0;
  localparam int unsigned FEAT_UNIQUE = 1;
  localparam int unsigned FEAT_LR = 2;
  localparam int unsigned FEAT_MEDIAN = 3;
  localparam int unsigned FEAT_CONF = 4;
  localparam int unsigned FEAT_EIGHT_PATH = 5;
  localparam int unsigned FEAT_COARSE_FINE = 6;
  localparam int unsigned FEAT_W = 7;
  localparam logic [FEAT_W-1:0] FEATURES_BUILT = 7'b1111111;

  // ECC event sources, one counter pair each
  localparam int unsigned ECC_RECT_L = 0;
  localparam int unsigned ECC_RECT_R = 1;
  localparam int unsigned ECC_COST = 2;
  localparam int unsigned ECC_SGM = 3;
  localparam int unsigned ECC_SEL = 4;
  localparam int unsigned ECC_POST = 5;
  localparam int unsigned ECC_MESH_L = 6;
  localparam int unsigned ECC_MESH_R = 7;
  localparam int unsigned ECC_HIST = 8;
  localparam int unsigned ECC_REV = 9;
  localparam int unsigned ECC_SOURCES = 10;
  localparam int unsigned ECC_EVT_W = 6;
  localparam int unsigned ECC_COUNT_W = 16;

  typedef logic [COL_W-1:0] cnk_col_t;
  typedef logic [ROW_W-1:0] cnk_row_t;
  typedef logic [ROWCNT_W-1:0] cnk_rowcnt_t;
  typedef logic [PIX_W-1:0] cnk_pix_t;
  typedef logic [AXI_ADDR_W-1:0] cnk_addr_t;
  typedef logic signed [COORD_W-1:0] cnk_coord_t;
  typedef logic [SAD_SIZE-1:0][PIX_W-1:0] cnk_sad_col_t;
  typedef logic [START_W-1:0] cnk_start_t;
  typedef logic [AGROUP_W-1:0] cnk_agroup_t;

  // Absolute group of a window issued at a phase. The window of start s holds
  // groups s to s + 2, one of each residue, and group G issues at phase G mod 3.
  function automatic cnk_agroup_t abs_group(cnk_start_t start, logic [GROUP_W-1:0] phase);
    return (AGROUP_W'(phase) >= AGROUP_W'(start)) ? AGROUP_W'(phase) : AGROUP_W'(phase) + 3'd3;
  endfunction

  // Job descriptor as staged in the registers
  typedef struct packed {
    logic [7:0] tag;
    cnk_col_t width;
    cnk_row_t height;
    logic [DINT_W-1:0] dmin;
    logic [GROUP_W-1:0] groups;
    logic subpix_en;
    logic uniq_en;
    logic lr_en;
    logic median_en;
    logic conf_en;
    logic [3:0] uniq_ratio;
    logic [1:0] lr_thresh;
    logic [3:0] conf_shift;
    logic [WEIGHT_W-1:0] weight_census;
    logic [WEIGHT_W-1:0] weight_sad;
    logic [SHIFT_W-1:0] cost_shift;
    logic [COST_W-1:0] p1;
    logic [P2_ENTRIES-1:0][COST_W-1:0] p2;
    cnk_addr_t left_base;
    cnk_addr_t left_stride;
    cnk_addr_t right_base;
    cnk_addr_t right_stride;
    cnk_addr_t lmesh_base;
    cnk_addr_t lmesh_stride;
    cnk_addr_t rmesh_base;
    cnk_addr_t rmesh_stride;
    cnk_addr_t map_base;
    cnk_addr_t map_stride;
    cnk_addr_t hist_base;
    logic [31:0] watchdog;
    logic eight_path;
    cnk_addr_t scratch_base;
    cnk_addr_t scratch_stride;
    logic coarse_fine;
    cnk_start_t default_start;
  } cnk_desc_t;

  // One status queue entry
  typedef struct packed {
    logic [7:0] tag;
    cnk_cause_e cause;
    logic corrupt;
    logic abort_applied;
    logic rec_mismatch;
    logic eight_path;
    logic coarse_fine;
    logic guide_mismatch;
    cnk_addr_t err_addr;
    logic [31:0] crc_left;
    logic [31:0] crc_right;
    logic [31:0] crc_map;
    logic [31:0] cycles;
  } cnk_status_t;

  // AXI error report from a DMA
  typedef struct packed {
    logic valid;
    logic [1:0] resp;
    cnk_addr_t addr;
  } cnk_axi_err_t;

  // Read beat from cnk_rdma to its consumer, never held back
  typedef struct packed {
    logic valid;
    cnk_row_t row;
    logic [WORD_W-1:0] word;
    logic [AXI_DATA_W-1:0] data;
  } cnk_beat_t;

  // Source-row bounds of one output row, from cnk_mesh to cnk_rect
  typedef struct packed {
    logic any;
    cnk_row_t lo;
    cnk_row_t hi;
  } cnk_bounds_t;

  // Source positions of output pixels 2k and 2k+1 of a row
  typedef struct packed {
    logic last;
    cnk_coord_t u0;
    cnk_coord_t v0;
    cnk_coord_t u1;
    cnk_coord_t v1;
  } cnk_pos_t;

  // Rectified pixels, raster order, one or two per beat
  typedef struct packed {
    logic two;
    logic flag0;
    cnk_pix_t pix0;
    logic flag1;
    cnk_pix_t pix1;
  } cnk_rpix_t;

  // Features of one pixel for one lane, from cnk_cost to cnk_dsi
  typedef struct packed {
    cnk_row_t row;
    cnk_col_t col;
    logic first;
    logic last;
    logic priming;
    logic [CENSUS_W-1:0] left_census;
    logic left_flag;
    cnk_sad_col_t left_column;
    logic [CENSUS_W-1:0] right_census;
    logic right_flag;
    cnk_sad_col_t right_column;
    logic [3:0][SAD_SIZE-1:0][PIX_W-1:0] left_prime;
    logic [3:0][SAD_SIZE-1:0][PIX_W-1:0] right_prime;
    logic [P2_PIXELS-1:0][PIX_W-1:0] p2_pixels;
  } cnk_feat_t;

  // One group of 64 costs, from cnk_dsi to cnk_sgm. The group field is the
  // phase of the slot, and abs_group(start, group) the absolute group.
  typedef struct packed {
    logic valid;
    logic lane;
    cnk_row_t row;
    cnk_col_t col;
    logic [GROUP_W-1:0] group;
    cnk_start_t start;
    logic left_flag;
    logic [GROUP_DISP-1:0][COST_W-1:0] cost;
    logic [GROUP_DISP-1:0] invalid;
    logic [PATHS-1:0][P2_IDX_W-1:0] p2_index;
  } cnk_dsi_out_t;

  // One group of 64 path sums, from cnk_sgm to cnk_sel
  typedef struct packed {
    logic valid;
    logic lane;
    cnk_row_t row;
    cnk_col_t col;
    logic [GROUP_W-1:0] group;
    cnk_start_t start;
    logic left_flag;
    logic [GROUP_DISP-1:0][SUM_W-1:0] sum;
    logic [GROUP_DISP-1:0] invalid;
  } cnk_sgm_out_t;

  // One group of 64 total sums, from cnk_rev to cnk_sel
  typedef struct packed {
    logic valid;
    logic lane;
    cnk_row_t row;
    cnk_col_t col;
    logic [GROUP_W-1:0] group;
    cnk_start_t start;
    logic left_flag;
    logic [GROUP_DISP-1:0][TSUM_W-1:0] sum;
    logic [GROUP_DISP-1:0] invalid;
  } cnk_tsum_out_t;

  // One record in image coordinates, from cnk_rev to cnk_wdma
  typedef struct packed {
    cnk_row_t row;
    cnk_col_t col;
    logic [REC_W-1:0] data;
  } cnk_rec_t;

  // Written-back progress of one lane, from cnk_sgm to cnk_dsi
  typedef struct packed {
    logic valid;
    cnk_row_t row;
    logic [COL_W:0] cols;
  } cnk_wb_t;

  // Left winner of one pixel, from cnk_sel to cnk_post. disp16 is the map's
  // disparity field, in 1/8 pixel in the fine pass of a 384-level job.
  typedef struct packed {
    logic valid;
    logic lane;
    cnk_row_t row;
    cnk_col_t col;
    logic [DISP16_W-1:0] disp16;
    logic [WIDE_DINT_W-1:0] dint;
    logic [CODE_W-1:0] code;
  } cnk_disp_t;

  // Right-view winner of one right pixel, from cnk_sel to cnk_post. Each lane
  // has its own port, gives every column of its row exactly once in increasing
  // order, at most one per cycle, and is never held back.
  typedef struct packed {
    logic valid;
    cnk_row_t row;
    cnk_col_t col;
    logic found;
    logic [WIDE_DINT_W-1:0] dint;
  } cnk_rwin_t;

  // Output pixel, from cnk_post to cnk_wdma
  typedef struct packed {
    cnk_row_t row;
    cnk_col_t col;
    logic last;
    logic [15:0] data;
  } cnk_opix_t;

  // ECC events of one unit in one cycle, counts of its RAM reads
  typedef struct packed {
    logic [ECC_EVT_W-1:0] corr;
    logic [ECC_EVT_W-1:0] uncorr;
  } cnk_ecc_evt_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
