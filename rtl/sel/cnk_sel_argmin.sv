// Pipelined 64-way argmin over the valid sums of one group. Each stage folds
// four candidates into one, and a candidate with a higher index wins only with
// a strictly smaller sum, so ties go to the lowest index.
module cnk_sel_argmin
  import cnk_pkg::*;
  import cnk_sel_pkg::*;
(
    input logic i_clk,

    input  logic          [GROUP_DISP-1:0][TSUM_W-1:0] i_sum,
    input  logic          [GROUP_DISP-1:0]             i_invalid,
    output cnk_sel_cand_t                              o_best
);

  localparam int unsigned STAGE1_NODES = GROUP_DISP / TREE_RADIX;
  localparam int unsigned STAGE2_NODES = STAGE1_NODES / TREE_RADIX;

  cnk_sel_cand_t [  GROUP_DISP-1:0] leaf;
  cnk_sel_cand_t [STAGE1_NODES-1:0] stage1;
  cnk_sel_cand_t [STAGE1_NODES-1:0] stage1_r;
  cnk_sel_cand_t [STAGE2_NODES-1:0] stage2;
  cnk_sel_cand_t [STAGE2_NODES-1:0] stage2_r;
  cnk_sel_cand_t                    stage3;
  cnk_sel_cand_t                    stage3_r;

  function automatic cnk_sel_cand_t pick(input cnk_sel_cand_t low, input cnk_sel_cand_t high);
    if (high.found && (!low.found || (high.cost < low.cost))) begin
      return high;
    end
    return low;
  endfunction

  function automatic cnk_sel_cand_t fold(input cnk_sel_cand_t [TREE_RADIX-1:0] quad);
    return pick(pick(quad[0], quad[1]), pick(quad[2], quad[3]));
  endfunction

  // Leaves
  always_comb begin
    for (int unsigned k = 0; k < GROUP_DISP; k++) begin
      leaf[k].found = !i_invalid[k];
      leaf[k].cost  = i_sum[k];
      leaf[k].index = INDEX_W'(k);
    end
  end

  // Stage 1
  always_comb begin
    for (int unsigned node = 0; node < STAGE1_NODES; node++) begin
      stage1[node] = fold(leaf[node*TREE_RADIX+:TREE_RADIX]);
    end
  end

  // Stage 2
  always_comb begin
    for (int unsigned node = 0; node < STAGE2_NODES; node++) begin
      stage2[node] = fold(stage1_r[node*TREE_RADIX+:TREE_RADIX]);
    end
  end

  // Stage 3
  assign stage3 = fold(stage2_r);

  // Pipeline registers, datapath only
  always_ff @(posedge i_clk) begin
    stage1_r <= stage1;
    stage2_r <= stage2;
    stage3_r <= stage3;
  end

  assign o_best = stage3_r;

endmodule
