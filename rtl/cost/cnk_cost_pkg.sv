// Line-buffer geometry, window types and the census function of cnk_cost
package cnk_cost_pkg;

  import cnk_pkg::*;

  // Line buffers
  localparam int unsigned LB_SLOTS = 10;
  localparam int unsigned LB_SLOT_W = $clog2(LB_SLOTS);
  localparam int unsigned WORD_PIX = 8;
  localparam int unsigned WORD_PIX_W = $clog2(WORD_PIX);
  localparam int unsigned LB_PIX_W = PIX_W + 1;
  localparam int unsigned LB_DATA_W = WORD_PIX * LB_PIX_W;
  localparam int unsigned LB_DEPTH = MAX_WIDTH / WORD_PIX;
  localparam int unsigned LB_ADDR_W = $clog2(LB_DEPTH);
  localparam int unsigned LB_ROWS_AHEAD = LB_SLOTS - CENSUS_ROWS / 2;

  // Access schedule, one read phase per lane and two write phases per image
  localparam int unsigned LB_PHASES = 4;
  localparam int unsigned LB_PHASE_W = $clog2(LB_PHASES);

  // Census half sizes
  localparam int unsigned HALF_ROWS = CENSUS_ROWS / 2;
  localparam int unsigned HALF_COLS = CENSUS_COLS / 2;
  localparam int unsigned SAD_HALF = SAD_SIZE / 2;

  // Per-lane fetch and feature queues
  localparam int unsigned WORD_FIFO_DEPTH = 2;
  localparam int unsigned FEAT_FIFO_DEPTH = 4;

  // Signed column arithmetic wide enough for -DMIN - 4 and W + 4
  localparam int unsigned SCOL_W = COL_W + 2;

  typedef logic [LB_SLOT_W-1:0] cnk_lb_slot_t;
  typedef logic [LB_ADDR_W-1:0] cnk_lb_addr_t;
  typedef logic [LB_DATA_W-1:0] cnk_lb_word_t;
  typedef logic signed [SCOL_W-1:0] cnk_scol_t;

  // Seven rows of one line-buffer word, row y - 3 first
  typedef cnk_lb_word_t [CENSUS_ROWS-1:0] cnk_lb_stack_t;

  // One window column, row y - 3 first
  typedef logic [CENSUS_ROWS-1:0][PIX_W-1:0] cnk_column_t;

  // A 9x7 window, column x - 4 first
  typedef cnk_column_t [CENSUS_COLS-1:0] cnk_window_t;

  // Read request of one lane to one image
  typedef struct packed {
    logic req;
    cnk_lb_addr_t word;
    cnk_lb_slot_t [CENSUS_ROWS-1:0] slot;
  } cnk_lb_read_t;

  // Bit b is set when neighbour b, in raster order without the centre, is
  // darker than the centre.
  function automatic logic [CENSUS_W-1:0] census_9x7(input cnk_window_t window);
    logic [CENSUS_W-1:0] bits;
    int unsigned b;
    b = 0;
    bits = '0;
    for (int unsigned row = 0; row < CENSUS_ROWS; row++) begin
      for (int unsigned col = 0; col < CENSUS_COLS; col++) begin
        if (row != HALF_ROWS || col != HALF_COLS) begin
          bits[b] = window[col][row] < window[HALF_COLS][HALF_ROWS];
          b++;
        end
      end
    end
    return bits;
  endfunction

  // Slot of a row given the slot of a nearby row and the distance to it
  function automatic cnk_lb_slot_t slot_offset(input cnk_lb_slot_t slot, input int signed offset);
    int signed sum;
    sum = int'(slot) + offset;
    if (sum < 0) begin
      sum += int'(LB_SLOTS);
    end else if (sum >= int'(LB_SLOTS)) begin
      sum -= int'(LB_SLOTS);
    end
    return LB_SLOT_W'(unsigned'(sum));
  endfunction

endpackage
