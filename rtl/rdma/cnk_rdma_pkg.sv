// Read DMA local types
package cnk_rdma_pkg;
  import cnk_pkg::*;

  localparam int unsigned ROW_STREAMS = 4;
  localparam int unsigned STREAMS = ROW_STREAMS + LANES;
  localparam int unsigned STREAM_W = 3;
  localparam int unsigned BEAT_SHIFT = 4;
  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - BEAT_SHIFT;
  localparam int unsigned BURST_LEN_W = 4;
  localparam int unsigned BURST_BEATS_W = BURST_LEN_W + 1;
  localparam int unsigned BLOCK_SLOT_W = 4;

  // Mesh geometry
  localparam int unsigned MESH_SHIFT = 5;
  localparam int unsigned NODES_PER_BEAT = 4;
  localparam int unsigned NODES_PER_BEAT_SHIFT = 2;

  // Stream order, equal to the AXI read ID
  localparam int unsigned STREAM_LEFT = 0;
  localparam int unsigned STREAM_RIGHT = 1;
  localparam int unsigned STREAM_LMESH = 2;
  localparam int unsigned STREAM_RMESH = 3;
  localparam int unsigned STREAM_REC_A = 4;
  localparam int unsigned STREAM_REC_B = 5;

  // One burst as issued and then tracked until its last beat
  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] beat_addr;
    logic [BURST_LEN_W-1:0] len;
    cnk_row_t row;
    logic [WORD_W-1:0] word;
  } cnk_rdma_burst_t;

endpackage
