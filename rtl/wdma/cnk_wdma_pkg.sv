// Write DMA local types
package cnk_wdma_pkg;
  import cnk_pkg::*;

  localparam int unsigned ASSEMBLERS = 2;
  localparam int unsigned ASSEMBLER_W = 1;
  localparam int unsigned HALVES = 2;
  localparam int unsigned BEAT_SHIFT = 4;
  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - BEAT_SHIFT;
  localparam int unsigned BURST_LEN_W = 4;
  localparam int unsigned BURST_BEATS_W = BURST_LEN_W + 1;
  localparam int unsigned BLOCK_SLOT_W = 4;

  // Map pixels
  localparam int unsigned OPIX_W = 16;
  localparam int unsigned PIXELS_PER_BEAT = AXI_DATA_W / OPIX_W;
  localparam int unsigned LANE_W = 3;
  localparam int unsigned DISP_INT_LSB = 4;
  localparam int unsigned CODE_INVALID_BIT = 15;

  // Histogram
  localparam int unsigned HIST_BIN_W = 32;
  localparam int unsigned HIST_INDEX_W = 8;
  localparam int unsigned BINS_PER_BEAT = AXI_DATA_W / HIST_BIN_W;
  localparam int unsigned HIST_BEATS = HIST_BINS / BINS_PER_BEAT;
  localparam int unsigned HIST_BEAT_W = 6;
  localparam int unsigned HIST_LEFT_W = HIST_BEAT_W + 1;

  // A complete burst waiting for its address and data phases
  typedef struct packed {
    logic [ASSEMBLER_W-1:0] assembler;
    logic half;
    logic [BURST_LEN_W-1:0] len;
    logic [BEAT_ADDR_W-1:0] beat_addr;
  } cnk_wdma_burst_t;

endpackage
