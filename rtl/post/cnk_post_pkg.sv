// cnk_post local widths and types
package cnk_post_pkg;

  import cnk_pkg::*;

  // Output pixel and row bank words
  localparam int unsigned OPIX_W = 16;
  localparam int unsigned WORD_PIXELS = 4;
  localparam int unsigned SLOT_W = $clog2(WORD_PIXELS);
  localparam int unsigned BANK_DATA_W = OPIX_W * WORD_PIXELS;
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_SEL_W = $clog2(BANKS);
  localparam int unsigned BANK_WORDS = MAX_WIDTH / WORD_PIXELS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS);
  localparam int unsigned BANK_COUNT_W = $clog2(BANK_WORDS + 1);

  // The four banks share one array, address {word, bank}, in SECDED granules
  // of two pixels, so each granule is a 1920 x 39 array
  localparam int unsigned ROWS_DEPTH = BANK_WORDS * BANKS;
  localparam int unsigned ROWS_ADDR_W = $clog2(ROWS_DEPTH);
  localparam int unsigned GRANULES = 2;
  localparam int unsigned GRANULE_W = BANK_DATA_W / GRANULES;

  // Per-lane input buffer, one place per credit
  localparam int unsigned INBUF_DEPTH = POST_CREDITS;
  localparam int unsigned INBUF_COUNT_W = $clog2(INBUF_DEPTH + 1);

  // Right-view winners kept per lane, indexed by column modulo RING
  localparam int unsigned RING = 512;
  localparam int unsigned RING_W = $clog2(RING);

  // Two-port SECDED RAMs of each lane, in the order of their ECC event bits:
  // input queue (512 x 16), left-right pending queue (512 x 10) and winner
  // ring (512 x 9), each a single granule
  localparam int unsigned LANE_RAM_INPUT = 0;
  localparam int unsigned LANE_RAM_PENDING = 1;
  localparam int unsigned LANE_RAM_RING = 2;
  localparam int unsigned LANE_RAMS = 3;

  // Words read ahead per row of the median window, and the read latency
  localparam int unsigned EMIT_DEPTH = 4;
  localparam int unsigned EMIT_COUNT_W = $clog2(EMIT_DEPTH + 1);
  localparam int unsigned READ_LATENCY = 2;

  // Median window rows and the median network
  localparam int unsigned PART_UP = 0;
  localparam int unsigned PART_MID = 1;
  localparam int unsigned PART_DOWN = 2;
  localparam int unsigned PARTS = 3;
  localparam int unsigned PART_W = 2;
  localparam int unsigned TAPS = 9;
  localparam int unsigned MEDIAN_STAGES = 4;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef logic [OPIX_W-1:0] cnk_post_pix_t;
  typedef logic [WORD_PIXELS-1:0][OPIX_W-1:0] cnk_post_word_t;
  typedef logic [BANK_DATA_W-1:0] cnk_post_bits_t;
  typedef logic [BANK_ADDR_W-1:0] cnk_post_addr_t;
  typedef logic [PARTS-1:0][OPIX_W-1:0] cnk_post_column_t;
  typedef logic [DISP16_W-1:0] cnk_post_value_t;

endpackage
