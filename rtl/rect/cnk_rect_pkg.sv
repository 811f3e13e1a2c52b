// Types and sizes local to cnk_rect
package cnk_rect_pkg;

  import cnk_pkg::*;

  // Line cache, banked by {row parity, word parity}
  localparam int unsigned BANKS = 4;
  localparam int unsigned SLOT_W = $clog2(CACHE_ROWS);
  localparam int unsigned ROW_WORDS = MAX_WIDTH / BEAT_BYTES;
  localparam int unsigned BANK_ROWS = CACHE_ROWS / 2;
  localparam int unsigned BANK_WORDS = ROW_WORDS / 2;
  localparam int unsigned BANK_DEPTH = BANK_ROWS * BANK_WORDS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned HALF_ROW_W = SLOT_W - 1;
  localparam int unsigned HALF_WORD_W = WORD_W - 1;
  localparam int unsigned BYTE_SEL_W = $clog2(BEAT_BYTES);

  // A half row starts at half_row * BANK_WORDS, taken as a power of two less a
  // smaller one (64 - 4 at 1920, 16 - 0 at 512) so the address needs no multiplier
  localparam int unsigned HALF_ROW_SHIFT = $clog2(BANK_WORDS);
  localparam int unsigned HALF_ROW_GAP = (1 << HALF_ROW_SHIFT) - BANK_WORDS;
  localparam int unsigned HALF_ROW_GAP_SHIFT = $clog2(HALF_ROW_GAP);

  // A bank word is a beat in four (39,32) SECDED granules, one per macro column
  localparam int unsigned GRANULE_W = 32;
  localparam int unsigned GRANULES = AXI_DATA_W / GRANULE_W;

  // Beat buffer, one burst plus the yield margin
  localparam int unsigned FILL_DEPTH = 24;
  localparam int unsigned FILL_COUNT_W = $clog2(FILL_DEPTH + 1);
  localparam int unsigned YIELD_LEVEL = FILL_DEPTH - 4;

  // Output queue, covers every pair between issue and output
  localparam int unsigned OUT_DEPTH = 10;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // Decimator of the coarse pass, one pair sum and its flag per row RAM word
  localparam int unsigned DECIM_DEPTH = MAX_WIDTH / 2;
  localparam int unsigned DECIM_ADDR_W = $clog2(DECIM_DEPTH);
  localparam int unsigned DECIM_SUM_W = PIX_W + 1;
  localparam int unsigned DECIM_WORD_W = DECIM_SUM_W + 1;
  localparam int unsigned DECIM_READ_LATENCY = 2;
  localparam int unsigned DECIM_OUT_DEPTH = 4;
  localparam int unsigned DECIM_COUNT_W = $clog2(DECIM_OUT_DEPTH + 1);

  localparam int unsigned FRAC_W = COORD_FRAC;
  localparam int unsigned WEIGHT_ONE = 16;

  // Signed whole-pixel row or column of a position, one bit wider for the far neighbour
  localparam int unsigned EDGE_W = COORD_W - COORD_FRAC + 1;
  typedef logic signed [EDGE_W-1:0] cnk_edge_t;

  typedef logic [BANKS-1:0] cnk_bank_mask_t;
  typedef logic [BANKS-1:0][BANK_ADDR_W-1:0] cnk_bank_addr_t;
  typedef logic [BANKS-1:0][GRANULES-1:0] cnk_bank_flags_t;

  // Beat waiting for its bank
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [WORD_W-1:0] word;
    logic row_end;
    logic [AXI_DATA_W-1:0] data;
  } cnk_fill_t;

  // One position after the window check
  typedef struct packed {
    logic flag;
    logic [FRAC_W-1:0] au;
    logic [FRAC_W-1:0] av;
    cnk_col_t ui;
    cnk_row_t vi;
  } cnk_rect_dec_t;

  // What the blend stage needs to pick a position's four pixels
  typedef struct packed {
    logic flag;
    logic [FRAC_W-1:0] au;
    logic [FRAC_W-1:0] av;
    logic [BYTE_SEL_W-1:0] byte_sel;
    logic row_parity;
    logic word_parity;
  } cnk_rect_tap_t;

  // Reads issued in one cycle, for one or both positions of a pair
  typedef struct packed {
    logic valid;
    logic [1:0] serves;
    cnk_rect_tap_t [1:0] tap;
  } cnk_rect_issue_t;

  // Bank index of a row parity and word parity
  function automatic int unsigned bank_of(logic row_parity, logic word_parity);
    return 32'({row_parity, word_parity});
  endfunction

  // Bank address of word half_word of half row half_row
  function automatic logic [BANK_ADDR_W-1:0] bank_addr_of(logic [HALF_ROW_W-1:0] half_row,
                                                          logic [HALF_WORD_W-1:0] half_word);
    logic [BANK_ADDR_W-1:0] base;
    base = BANK_ADDR_W'(half_row) << HALF_ROW_SHIFT;
    if (HALF_ROW_GAP != 0) begin
      base = base - (BANK_ADDR_W'(half_row) << HALF_ROW_GAP_SHIFT);
    end
    return base + BANK_ADDR_W'(half_word);
  endfunction

endpackage
