// Node row store of cnk_mesh. The four node rows sit in one SECDED RAM with
// the slot in the upper address bits and one beat of four nodes per word. The
// single port takes every beat write at once, because cnk_rdma cannot hold a
// beat back, and otherwise serves one walker's node pair as a top read and a
// bottom read in two port cycles, so a pair comes back in order per walker.
module cnk_mesh_nodes
  import cnk_pkg::*;
  import cnk_mesh_pkg::*;
#(
    parameter int unsigned READS = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input cnk_beat_t i_beat,

    // Node pair requests, one walker each
    input  logic          [READS-1:0]             i_req_valid,
    output logic          [READS-1:0]             o_req_ready,
    input  logic          [READS-1:0][SLOT_W-1:0] i_req_slot,
    input  logic          [READS-1:0][NODE_W-1:0] i_req_index,
    input  cnk_node_tag_t [READS-1:0]             i_req_tag,

    // Node pairs, no backpressure
    output logic          [READS-1:0] o_rsp_valid,
    output cnk_node_t                 o_rsp_top,
    output cnk_node_t                 o_rsp_bottom,
    output cnk_node_tag_t             o_rsp_tag,

    output cnk_ecc_evt_t o_ecc
);

  localparam int unsigned OWNER_W = (READS > 1) ? $clog2(READS) : 1;
  localparam int unsigned ADDR_W = SLOT_W + NODE_WORD_W;
  localparam int unsigned DATA_W = NODES_PER_BEAT * NODE_BITS;

  typedef logic [OWNER_W-1:0] owner_t;

  typedef struct packed {
    logic              valid;
    logic              bottom;
    owner_t            owner;
    logic [LANE_W-1:0] lane;
    cnk_node_tag_t     tag;
  } read_meta_t;

  // Port schedule
  logic                               write;
  logic                               any_req;
  owner_t                             pick;
  logic                               found;
  owner_t                             last_owner_r;
  logic                               top_read;
  logic                               bottom_pending_r;
  owner_t                             pair_owner_r;
  logic          [        SLOT_W-1:0] pair_slot_r;
  logic          [   NODE_WORD_W-1:0] pair_word_r;
  logic          [        LANE_W-1:0] pair_lane_r;
  cnk_node_tag_t                      pair_tag_r;
  logic                               ram_req;
  logic          [        ADDR_W-1:0] ram_addr;

  // Read return
  read_meta_t                         issue_meta;
  read_meta_t                         array_meta_r;
  read_meta_t                         data_meta_r;
  logic                               ram_rvalid;
  logic          [        DATA_W-1:0] ram_rdata;
  logic          [NODES_PER_BEAT-1:0] ram_corr;
  logic          [NODES_PER_BEAT-1:0] ram_uncorr;
  cnk_node_t                          lane_node;
  cnk_node_t                          top_r;

  // The event port carries counts only, so the error address stays here
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [        ADDR_W-1:0] err_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  // Writes first, then the bottom half of the open pair, then a new pair
  assign write   = i_beat.valid;
  assign any_req = |i_req_valid;

  // Round robin, starting after the last owner
  always_comb begin
    pick  = last_owner_r;
    found = 1'b0;
    for (int unsigned step = 1; step <= READS; step++) begin
      owner_t candidate;
      candidate = last_owner_r + owner_t'(step);
      if (!found && i_req_valid[candidate]) begin
        pick  = candidate;
        found = 1'b1;
      end
    end
  end

  assign top_read = !write && !bottom_pending_r && any_req;

  always_comb begin
    o_req_ready = '0;
    if (top_read) begin
      o_req_ready[pick] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      bottom_pending_r <= 1'b0;
      last_owner_r     <= '0;
    end else if (top_read) begin
      bottom_pending_r <= 1'b1;
      last_owner_r     <= pick;
    end else if (!write) begin
      bottom_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (top_read) begin
      pair_owner_r <= pick;
      pair_slot_r  <= i_req_slot[pick];
      pair_word_r  <= NODE_WORD_W'(i_req_index[pick] >> LANE_W);
      pair_lane_r  <= LANE_W'(i_req_index[pick]);
      pair_tag_r   <= i_req_tag[pick];
    end
  end

  // RAM port
  assign ram_req = write || bottom_pending_r || any_req;

  always_comb begin
    if (write) begin
      ram_addr = {SLOT_W'(i_beat.row), NODE_WORD_W'(i_beat.word)};
    end else if (bottom_pending_r) begin
      ram_addr = {pair_slot_r + SLOT_W'(1'b1), pair_word_r};
    end else begin
      ram_addr = {i_req_slot[pick], NODE_WORD_W'(i_req_index[pick] >> LANE_W)};
    end
  end

  cnk_ecc_ram #(
      .DEPTH    (NODE_RAM_DEPTH),
      .DATA_W   (DATA_W),
      .GRANULE_W(NODE_BITS)
  ) u_ram (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_req     (ram_req),
      .i_we      (write),
      .i_addr    (ram_addr),
      .i_wdata   (i_beat.data),
      .o_rvalid  (ram_rvalid),
      .o_rdata   (ram_rdata),
      .o_corr    (ram_corr),
      .o_uncorr  (ram_uncorr),
      .o_err_addr(err_addr)
  );

  // Read tracking, two cycles like the RAM
  always_comb begin
    issue_meta.valid = !write && (bottom_pending_r || any_req);
    issue_meta.bottom = bottom_pending_r;
    issue_meta.owner = bottom_pending_r ? pair_owner_r : pick;
    issue_meta.lane = bottom_pending_r ? pair_lane_r : LANE_W'(i_req_index[pick]);
    issue_meta.tag = bottom_pending_r ? pair_tag_r : i_req_tag[pick];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      array_meta_r <= '0;
      data_meta_r  <= '0;
    end else begin
      array_meta_r <= issue_meta;
      data_meta_r  <= array_meta_r;
    end
  end

  assign lane_node = ram_rdata[32'(data_meta_r.lane)*NODE_BITS+:NODE_BITS];

  always_ff @(posedge i_clk) begin
    if (data_meta_r.valid && !data_meta_r.bottom) begin
      top_r <= lane_node;
    end
  end

  always_comb begin
    o_rsp_valid = '0;
    if (data_meta_r.valid && data_meta_r.bottom) begin
      o_rsp_valid[data_meta_r.owner] = 1'b1;
    end
  end

  assign o_rsp_top = top_r;
  assign o_rsp_bottom = lane_node;
  assign o_rsp_tag = data_meta_r.tag;

  // Every granule of every read counts, the three unused lanes included
  always_comb begin
    o_ecc.corr   = '0;
    o_ecc.uncorr = '0;
    for (int unsigned lane = 0; lane < NODES_PER_BEAT; lane++) begin
      o_ecc.corr   = o_ecc.corr + ECC_EVT_W'(ram_corr[lane]);
      o_ecc.uncorr = o_ecc.uncorr + ECC_EVT_W'(ram_uncorr[lane]);
    end
  end

  // Assertions
  if (READS < 2 || READS != (1 << OWNER_W)) begin : g_reads_check
    $error("READS %0d must be a power of two from 2", READS);
  end

`ifndef SYNTHESIS
  logic [READS-1:0] sva_served_r;

  // Walker granted last
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sva_served_r <= '0;
    end else if (|o_req_ready) begin
      sva_served_r <= o_req_ready;
    end
  end

  // The walker served last must wait while another one asks. The rates do not
  // show a grant to the wrong walker, because every pair keeps its value and
  // only its cycle moves.
  a_round_robin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   |o_req_ready && |(i_req_valid & ~sva_served_r)
                   |-> (o_req_ready & sva_served_r) == '0);

  a_write_word_in_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat.valid |-> 32'(i_beat.word) < NODE_WORDS);

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_req_ready));

  a_grant_only_on_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_req_ready & ~i_req_valid) == '0);

  a_data_with_meta :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) data_meta_r.valid |-> ram_rvalid);

  a_bottom_follows_top :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   top_read |=> bottom_pending_r);

  for (genvar port = 0; port < READS; port++) begin : g_check
    a_index_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_req_valid[port] |-> 32'(i_req_index[port]) < MESH_MAX_COLS);

    a_request_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                     i_req_valid[port] && !o_req_ready[port] |=> i_req_valid[port] && $stable(
        i_req_slot[port]
    ) && $stable(
        i_req_index[port]
    ));
  end
`endif

endmodule
