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

  // Per-lane input buffer, one place per credit
  localparam int unsigned INBUF_DEPTH = POST_CREDITS;
  localparam int unsigned INBUF_COUNT_W = $clog2(INBUF_DEPTH + 1);

  // Words read ahead by one row emitter
  localparam int unsigned EMIT_DEPTH = 4;
  localparam int unsigned EMIT_COUNT_W = $clog2(EMIT_DEPTH + 1);
  localparam int unsigned READ_LATENCY = 2;

  typedef logic [OPIX_W-1:0] cnk_post_pix_t;
  typedef logic [WORD_PIXELS-1:0][OPIX_W-1:0] cnk_post_word_t;
  typedef logic [BANK_DATA_W-1:0] cnk_post_bits_t;
  typedef logic [BANK_ADDR_W-1:0] cnk_post_addr_t;

endpackage
