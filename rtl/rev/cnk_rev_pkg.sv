// cnk_rev local sizes and types
package cnk_rev_pkg;

  import cnk_pkg::*;

  // Record fields
  localparam int unsigned KB_W = 8;
  localparam int unsigned BIN_INDEX_W = 5;
  localparam int unsigned FINE_REACH = 2;
  localparam int unsigned FINE_MAX = (1 << REC_FINE_W) - 1;
  localparam int unsigned GROUP_BINS = GROUP_DISP / REC_BIN_DISP;
  localparam int unsigned OFFSET_W = 4;

  // The sums of the two bins that can hold the winner's neighbours
  localparam int unsigned BLOCK_SUMS = 2 * REC_BIN_DISP;

  // Argmin tree, four candidates folded per stage
  localparam int unsigned TREE_RADIX = 4;
  localparam int unsigned INDEX_W = $clog2(GROUP_DISP);

  // Record buffer of one lane
  localparam int unsigned RAM_RECORDS = 256;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_RECORDS);
  localparam int unsigned RAM_GRANULE_W = 32;
  localparam int unsigned REC_GRANULES = REC_W / RAM_GRANULE_W;
  localparam int unsigned READ_LATENCY = 2;
  localparam int unsigned BURST_RECORDS = MAX_BURST_BEATS;
  localparam int unsigned BEAT_INDEX_W = $clog2(BURST_RECORDS);
  localparam int unsigned RAM_BURSTS = RAM_RECORDS / BURST_RECORDS;
  localparam int unsigned SLOT_W = $clog2(RAM_BURSTS);
  localparam int unsigned OPEN_BURSTS = 2;
  localparam int unsigned HEAD_DEPTH = 4;
  localparam int unsigned HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);
  localparam int unsigned CREDIT_COUNT_W = $clog2(REV_CREDITS + 1);

  // Cycles from a record RAM write until its read could have reached the head
  localparam int unsigned LAND_DELAY = 2;

  typedef logic [SUM_W-1:0] rev_sum_t;
  typedef logic [KB_W-1:0] rev_kb_t;
  typedef logic [REC_BINS-1:0][SUM_W-1:0] rev_bins_t;
  typedef logic [REC_FINE-1:0][REC_FINE_W-1:0] rev_fine_t;

  // Argmin candidate
  typedef struct packed {
    rev_sum_t sum;
    logic [INDEX_W-1:0] index;
  } rev_cand_t;

  // Group control beside the encoder tree
  typedef struct packed {
    logic valid;
    logic lane;
    logic [GROUP_W-1:0] group;
    logic last;
    cnk_col_t col;
    cnk_row_t row;
  } rev_enc_ctrl_t;

  // Record fields as stored
  typedef struct packed {
    logic [REC_W-REC_USED_W-1:0] unused;
    logic [REC_BINS-1:0][REC_BIN_W-1:0] code;
    rev_fine_t fine;
    rev_sum_t sb;
    rev_kb_t kb;
  } rev_rec_fields_t;

endpackage
