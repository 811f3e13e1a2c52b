// Four shadowed descriptors in flops. A push stores the staging registers and
// sends the new slot through the check pipeline. The head is offered only once
// its check result has come back, so the sequencer always sees a decided
// descriptor.
module cnk_csr_desc_queue
  import cnk_pkg::*;
#(
    parameter int unsigned DEPTH = DESC_QUEUE_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                            i_push,
    input  cnk_desc_t                       i_desc,
    output logic                            o_full,
    output logic      [$clog2(DEPTH+1)-1:0] o_count,

    output logic      o_head_valid,
    output cnk_desc_t o_head_desc,
    output logic      o_head_ok,
    input  logic      i_pop
);

  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(DEPTH - 1);

  cnk_desc_t               entry_r       [DEPTH];
  logic      [  DEPTH-1:0] checked_r;
  logic      [  DEPTH-1:0] ok_r;
  logic      [ SLOT_W-1:0] wr_ptr_r;
  logic      [ SLOT_W-1:0] rd_ptr_r;
  logic      [COUNT_W-1:0] count_r;
  logic                    push_ok;
  logic                    pop_ok;

  // Check pipeline feed
  logic                    check_valid_r;
  logic      [ SLOT_W-1:0] check_slot_r;
  logic                    result_valid;
  logic      [ SLOT_W-1:0] result_slot;
  logic                    result_ok;

  assign o_full = count_r == COUNT_W'(DEPTH);
  assign o_count = count_r;
  assign push_ok = i_push & ~o_full;
  assign pop_ok = i_pop & o_head_valid;

  // Head
  assign o_head_valid = (count_r != '0) & checked_r[rd_ptr_r];
  assign o_head_desc = entry_r[rd_ptr_r];
  assign o_head_ok = ok_r[rd_ptr_r];

  // Pointers and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push_ok) begin
        wr_ptr_r <= (wr_ptr_r == LAST_SLOT) ? '0 : wr_ptr_r + SLOT_W'(1);
      end
      if (pop_ok) begin
        rd_ptr_r <= (rd_ptr_r == LAST_SLOT) ? '0 : rd_ptr_r + SLOT_W'(1);
      end
      if (push_ok && !pop_ok) begin
        count_r <= count_r + COUNT_W'(1);
      end else if (pop_ok && !push_ok) begin
        count_r <= count_r - COUNT_W'(1);
      end
    end
  end

  // Shadow copies
  always_ff @(posedge i_clk) begin
    if (push_ok) begin
      entry_r[wr_ptr_r] <= i_desc;
    end
  end

  // Check state per slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checked_r <= '0;
      ok_r <= '0;
      check_valid_r <= 1'b0;
      check_slot_r <= '0;
    end else begin
      check_valid_r <= push_ok;
      check_slot_r  <= wr_ptr_r;
      if (push_ok) begin
        checked_r[wr_ptr_r] <= 1'b0;
      end
      if (result_valid) begin
        checked_r[result_slot] <= 1'b1;
        ok_r[result_slot] <= result_ok;
      end
      if (pop_ok) begin
        checked_r[rd_ptr_r] <= 1'b0;
      end
    end
  end

  cnk_csr_desc_check #(
      .SLOT_W(SLOT_W)
  ) u_check (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(check_valid_r),
      .i_slot (check_slot_r),
      .i_desc (entry_r[check_slot_r]),
      .o_valid(result_valid),
      .o_slot (result_slot),
      .o_ok   (result_ok)
  );

  // Assertions
`ifndef SYNTHESIS
  a_pop_needs_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid);

  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);

  // A result always lands on an occupied slot that is still waiting for it
  a_result_slot_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   result_valid |-> !checked_r[result_slot] && count_r != '0);

  a_head_checked_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_head_valid && !i_pop |=> o_head_valid);
`endif

endmodule
