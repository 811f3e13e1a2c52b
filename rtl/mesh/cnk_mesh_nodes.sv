// Node row store of cnk_mesh, four rows in flops with one read port per walker
module cnk_mesh_nodes
  import cnk_pkg::*;
  import cnk_mesh_pkg::*;
#(
    parameter int unsigned READS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input cnk_beat_t i_beat,

    input  logic      [READS-1:0][SLOT_W-1:0] i_slot,
    input  logic      [READS-1:0][NODE_W-1:0] i_index,
    output cnk_node_t [READS-1:0]             o_top,
    output cnk_node_t [READS-1:0]             o_bottom
);

  cnk_node_t              node_r     [NODE_SLOTS][MESH_MAX_COLS];
  logic      [SLOT_W-1:0] write_slot;

  assign write_slot = i_beat.row[SLOT_W-1:0];

  // Beat write, four nodes at a time
  always_ff @(posedge i_clk) begin
    if (i_beat.valid && i_rst_n) begin
      for (int unsigned lane = 0; lane < NODES_PER_BEAT; lane++) begin
        if (32'(i_beat.word) * NODES_PER_BEAT + lane < MESH_MAX_COLS) begin
          node_r[write_slot][32'(i_beat.word)*NODES_PER_BEAT+lane] <= i_beat.data[32*lane+:32];
        end
      end
    end
  end

  // Read ports, node i from the top row and node i from the row below it
  for (genvar port = 0; port < READS; port++) begin : g_read
    logic [SLOT_W-1:0] bottom_slot;
    assign bottom_slot = i_slot[port] + SLOT_W'(1'b1);
    assign o_top[port] = node_r[i_slot[port]][i_index[port]];
    assign o_bottom[port] = node_r[bottom_slot][i_index[port]];
  end

`ifndef SYNTHESIS
  for (genvar port = 0; port < READS; port++) begin : g_check
    a_index_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_index[port]) < MESH_MAX_COLS);
  end
`endif

endmodule
