// Types and widths local to cnk_mesh
package cnk_mesh_pkg;

  import cnk_pkg::*;

  // Node row storage
  localparam int unsigned NODE_SLOTS = 4;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned NODE_W = 6;
  localparam int unsigned NODES_PER_BEAT = AXI_DATA_W / 32;
  localparam int unsigned NODE_BITS = 32;
  localparam int unsigned LANE_W = $clog2(NODES_PER_BEAT);
  localparam int unsigned NODE_WORDS = (MESH_MAX_COLS + NODES_PER_BEAT - 1) / NODES_PER_BEAT;
  localparam int unsigned NODE_WORD_W = (NODE_WORDS > 1) ? $clog2(NODE_WORDS) : 1;

  // A slot spans a power-of-two number of words, so the slot can sit in the
  // upper address bits. At 512 a row of 17 nodes fills five of eight words.
  localparam int unsigned NODE_SLOT_WORDS = 1 << NODE_WORD_W;
  localparam int unsigned NODE_RAM_DEPTH = NODE_SLOTS * NODE_SLOT_WORDS;

  // Interpolation widths: node in 1/16, vertical in 1/512, horizontal in 1/16384 pixel
  localparam int unsigned VERT_W = COORD_W + 5;
  localparam int unsigned DIFF_W = VERT_W + 1;
  localparam int unsigned ACC_W = VERT_W + 7;
  localparam int unsigned SPAN_PAIRS = MESH_SPACING / 2;
  localparam int unsigned PAIR_W = 4;
  localparam int unsigned FRAC_W = 5;

  // How far the scan may run ahead of the node fetch of the send walker, in rows
  localparam int unsigned SCAN_AHEAD = 4;
  localparam int unsigned BOUNDS_DEPTH = 4;

  typedef struct packed {
    cnk_coord_t v;
    cnk_coord_t u;
  } cnk_node_t;

  // Walker context that travels with a node pair read
  typedef struct packed {
    logic [FRAC_W-1:0] frac;
    logic              first;
    logic              last;
    logic              tail;
  } cnk_node_tag_t;

  typedef struct packed {
    logic signed [ACC_W-1:0]  start_u;
    logic signed [DIFF_W-1:0] step_u;
    logic signed [ACC_W-1:0]  start_v;
    logic signed [DIFF_W-1:0] step_v;
    logic                     last;
    logic [PAIR_W-1:0]        pairs_minus1;
  } cnk_span_t;

endpackage
