// Ownership of one disparity row bank. A bank belongs to one row from the claim
// by the lane that writes the row until every row that reads it for the median
// has fetched its last word. It counts the words written, so no reader fetches
// a word this job has not written.
module cnk_post_bank
  import cnk_pkg::*;
  import cnk_post_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_start,
    input logic                    i_clear,
    input logic [BANK_COUNT_W-1:0] i_words,

    input logic     i_claim,
    input cnk_row_t i_claim_row,
    input logic     i_write,
    input logic     i_release,

    output logic                        o_busy,
    output cnk_row_t                    o_row,
    output logic     [BANK_COUNT_W-1:0] o_written
);

  logic                        busy_r;
  cnk_row_t                    row_r;
  logic     [BANK_COUNT_W-1:0] written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      busy_r    <= 1'b0;
      row_r     <= '0;
      written_r <= '0;
    end else begin
      if (i_claim) begin
        busy_r    <= 1'b1;
        row_r     <= i_claim_row;
        written_r <= '0;
      end else if (i_write) begin
        written_r <= written_r + BANK_COUNT_W'(1'b1);
      end
      if (i_release) begin
        busy_r <= 1'b0;
      end
    end
  end

  assign o_busy    = busy_r;
  assign o_row     = row_r;
  assign o_written = written_r;

  // Assertions
`ifndef SYNTHESIS
  a_claim_only_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_claim |-> !busy_r && !i_write);

  a_write_only_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_write |-> busy_r && written_r < i_words);

  a_release_after_all_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_release |-> busy_r && written_r == i_words && !i_claim);
`endif

endmodule
