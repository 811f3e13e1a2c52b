// Register offsets and field positions of the APB register map
package cnk_csr_pkg;

  import cnk_pkg::*;

  localparam int unsigned WORD_ADDR_W = APB_ADDR_W - 2;

  typedef logic [WORD_ADDR_W-1:0] cnk_word_addr_t;

  // Identification and control
  localparam cnk_word_addr_t REG_ID = cnk_word_addr_t'(12'h000 >> 2);
  localparam cnk_word_addr_t REG_VERSION = cnk_word_addr_t'(12'h004 >> 2);
  localparam cnk_word_addr_t REG_FEATURES = cnk_word_addr_t'(12'h008 >> 2);
  localparam cnk_word_addr_t REG_CTRL = cnk_word_addr_t'(12'h00C >> 2);
  localparam cnk_word_addr_t REG_STATUS = cnk_word_addr_t'(12'h010 >> 2);
  localparam cnk_word_addr_t REG_IRQ_STATUS = cnk_word_addr_t'(12'h014 >> 2);
  localparam cnk_word_addr_t REG_IRQ_ENABLE = cnk_word_addr_t'(12'h018 >> 2);
  localparam cnk_word_addr_t REG_ABORT = cnk_word_addr_t'(12'h01C >> 2);
  localparam cnk_word_addr_t REG_ERR_CAUSE = cnk_word_addr_t'(12'h020 >> 2);
  localparam cnk_word_addr_t REG_ERR_ADDR = cnk_word_addr_t'(12'h024 >> 2);
  localparam cnk_word_addr_t REG_ERR_CLEAR = cnk_word_addr_t'(12'h028 >> 2);

  // Descriptor staging
  localparam cnk_word_addr_t REG_D_TAG = cnk_word_addr_t'(12'h040 >> 2);
  localparam cnk_word_addr_t REG_D_SIZE = cnk_word_addr_t'(12'h044 >> 2);
  localparam cnk_word_addr_t REG_D_DISP = cnk_word_addr_t'(12'h048 >> 2);
  localparam cnk_word_addr_t REG_D_MODE = cnk_word_addr_t'(12'h04C >> 2);
  localparam cnk_word_addr_t REG_D_COST = cnk_word_addr_t'(12'h050 >> 2);
  localparam cnk_word_addr_t REG_D_P1 = cnk_word_addr_t'(12'h054 >> 2);
  localparam cnk_word_addr_t REG_D_P2_0 = cnk_word_addr_t'(12'h058 >> 2);
  localparam cnk_word_addr_t REG_D_P2_1 = cnk_word_addr_t'(12'h05C >> 2);
  localparam cnk_word_addr_t REG_D_P2_2 = cnk_word_addr_t'(12'h060 >> 2);
  localparam cnk_word_addr_t REG_D_P2_3 = cnk_word_addr_t'(12'h064 >> 2);
  localparam cnk_word_addr_t REG_D_LEFT_BASE = cnk_word_addr_t'(12'h068 >> 2);
  localparam cnk_word_addr_t REG_D_LEFT_STRIDE = cnk_word_addr_t'(12'h06C >> 2);
  localparam cnk_word_addr_t REG_D_RIGHT_BASE = cnk_word_addr_t'(12'h070 >> 2);
  localparam cnk_word_addr_t REG_D_RIGHT_STRIDE = cnk_word_addr_t'(12'h074 >> 2);
  localparam cnk_word_addr_t REG_D_LMESH_BASE = cnk_word_addr_t'(12'h078 >> 2);
  localparam cnk_word_addr_t REG_D_LMESH_STRIDE = cnk_word_addr_t'(12'h07C >> 2);
  localparam cnk_word_addr_t REG_D_RMESH_BASE = cnk_word_addr_t'(12'h080 >> 2);
  localparam cnk_word_addr_t REG_D_RMESH_STRIDE = cnk_word_addr_t'(12'h084 >> 2);
  localparam cnk_word_addr_t REG_D_MAP_BASE = cnk_word_addr_t'(12'h088 >> 2);
  localparam cnk_word_addr_t REG_D_MAP_STRIDE = cnk_word_addr_t'(12'h08C >> 2);
  localparam cnk_word_addr_t REG_D_HIST_BASE = cnk_word_addr_t'(12'h090 >> 2);
  localparam cnk_word_addr_t REG_D_WATCHDOG = cnk_word_addr_t'(12'h094 >> 2);
  localparam cnk_word_addr_t REG_D_SCRATCH_BASE = cnk_word_addr_t'(12'h098 >> 2);
  localparam cnk_word_addr_t REG_D_SCRATCH_STRIDE = cnk_word_addr_t'(12'h09C >> 2);
  localparam cnk_word_addr_t REG_D_PUSH = cnk_word_addr_t'(12'h0A0 >> 2);

  // Status queue head
  localparam cnk_word_addr_t REG_S_WORD = cnk_word_addr_t'(12'h100 >> 2);
  localparam cnk_word_addr_t REG_S_ERR_ADDR = cnk_word_addr_t'(12'h104 >> 2);
  localparam cnk_word_addr_t REG_S_CRC_LEFT = cnk_word_addr_t'(12'h108 >> 2);
  localparam cnk_word_addr_t REG_S_CRC_RIGHT = cnk_word_addr_t'(12'h10C >> 2);
  localparam cnk_word_addr_t REG_S_CRC_MAP = cnk_word_addr_t'(12'h110 >> 2);
  localparam cnk_word_addr_t REG_S_CYCLES = cnk_word_addr_t'(12'h114 >> 2);
  localparam cnk_word_addr_t REG_S_POP = cnk_word_addr_t'(12'h118 >> 2);

  // ECC counters, two words per source from 0x200
  localparam cnk_word_addr_t REG_ECC_FIRST = cnk_word_addr_t'(12'h200 >> 2);
  localparam cnk_word_addr_t REG_ECC_LAST = cnk_word_addr_t'((32'h200 + 8 * ECC_SOURCES - 4) >> 2);
  localparam cnk_word_addr_t REG_ECC_CLEAR = cnk_word_addr_t'(12'h280 >> 2);

  // CTRL and STATUS fields
  localparam int unsigned CTRL_STOP = 0;
  localparam int unsigned STATUS_BUSY = 0;
  localparam int unsigned STATUS_IDLE = 1;
  localparam int unsigned STATUS_HALTED = 2;
  localparam int unsigned STATUS_DESC_COUNT_LSB = 4;
  localparam int unsigned STATUS_STAT_COUNT_LSB = 8;
  localparam int unsigned STATUS_RUN_TAG_LSB = 16;
  localparam int unsigned QUEUE_COUNT_W = 3;

  // Interrupt bits
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned IRQ_FATAL = 2;
  localparam int unsigned IRQ_OVERFLOW = 3;
  localparam int unsigned IRQ_ECC = 4;
  localparam int unsigned IRQ_W = 5;

  // Error log and status word fields
  localparam int unsigned ERR_CAUSE_TAG_LSB = 8;
  localparam int unsigned ERR_CAUSE_VALID = 31;
  localparam int unsigned S_WORD_CAUSE_LSB = 8;
  localparam int unsigned S_WORD_CORRUPT = 12;
  localparam int unsigned S_WORD_ABORTED = 13;
  localparam int unsigned S_WORD_REC_MISMATCH = 14;
  localparam int unsigned S_WORD_EIGHT_PATH = 15;
  localparam int unsigned S_WORD_COARSE_FINE = 16;
  localparam int unsigned S_WORD_GUIDE_MISMATCH = 17;
  localparam int unsigned S_WORD_VALID = 31;

  // Staging field positions
  localparam int unsigned SIZE_HEIGHT_LSB = 16;
  localparam int unsigned DISP_GROUPS_LSB = 16;
  localparam int unsigned DISP_DEFAULT_START_LSB = 20;
  localparam int unsigned MODE_SUBPIX = 0;
  localparam int unsigned MODE_UNIQ = 1;
  localparam int unsigned MODE_LR = 2;
  localparam int unsigned MODE_MEDIAN = 3;
  localparam int unsigned MODE_CONF = 4;
  localparam int unsigned MODE_EIGHT_PATH = 5;
  localparam int unsigned MODE_COARSE_FINE = 6;
  localparam int unsigned MODE_UNIQ_RATIO_LSB = 8;
  localparam int unsigned MODE_LR_THRESH_LSB = 12;
  localparam int unsigned MODE_CONF_SHIFT_LSB = 16;
  localparam int unsigned COST_WS_LSB = 4;
  localparam int unsigned COST_SHIFT_LSB = 8;
  localparam int unsigned P2_PER_REG = 4;

endpackage
