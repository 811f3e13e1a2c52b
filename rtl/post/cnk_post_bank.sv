// One disparity row bank. It belongs to one row from the claim by the lane
// that writes the row until the emitter has read the row's last word, and it
// counts the words written so the emitter never reads a word this job has not
// written. A write takes the single port first and a read waits for a free cycle.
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

    input logic           i_write,
    input cnk_post_addr_t i_write_addr,
    input cnk_post_word_t i_write_data,

    input  logic           i_read,
    input  cnk_post_addr_t i_read_addr,
    output logic           o_read_grant,
    input  logic           i_release,

    output logic                        o_busy,
    output cnk_row_t                    o_row,
    output logic     [BANK_COUNT_W-1:0] o_written,

    output logic           o_rvalid,
    output cnk_post_word_t o_rdata,
    output logic           o_corr,
    output logic           o_uncorr
);

  logic                              busy_r;
  cnk_row_t                          row_r;
  logic           [BANK_COUNT_W-1:0] written_r;
  logic                              ram_req;
  cnk_post_addr_t                    ram_addr;
  cnk_post_bits_t                    ram_rdata;
  // The address of a failing word is not reported for these banks
  /* verilator lint_off UNUSEDSIGNAL */
  cnk_post_addr_t                    err_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  // Row ownership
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

  assign o_busy       = busy_r;
  assign o_row        = row_r;
  assign o_written    = written_r;
  assign o_read_grant = !i_write;

  // Array, cnk_ecc_ram itself ignores requests in reset
  assign ram_req      = i_write || i_read;
  assign ram_addr     = i_write ? i_write_addr : i_read_addr;

  cnk_ecc_ram #(
      .DEPTH (BANK_WORDS),
      .DATA_W(BANK_DATA_W)
  ) u_ram (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_req     (ram_req),
      .i_we      (i_write),
      .i_addr    (ram_addr),
      .i_wdata   (cnk_post_bits_t'(i_write_data)),
      .o_rvalid  (o_rvalid),
      .o_rdata   (ram_rdata),
      .o_corr    (o_corr),
      .o_uncorr  (o_uncorr),
      .o_err_addr(err_addr)
  );

  assign o_rdata = cnk_post_word_t'(ram_rdata);

  // Assertions
`ifndef SYNTHESIS
  logic [BANK_COUNT_W-1:0] sva_read_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start || i_claim) begin
      sva_read_r <= '0;
    end else if (i_read) begin
      sva_read_r <= sva_read_r + BANK_COUNT_W'(1'b1);
    end
  end

  a_one_port_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_read && i_write));

  a_claim_only_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_claim |-> !busy_r && !i_write);

  a_write_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_write |-> busy_r && 32'(i_write_addr) == 32'(written_r)
                   && written_r < i_words);

  a_read_only_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_read |-> busy_r && 32'(i_read_addr) == 32'(sva_read_r)
                   && 32'(i_read_addr) < 32'(written_r));

  a_release_after_last_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_release |-> busy_r && i_read && written_r == i_words
                   && 32'(i_read_addr) == 32'(i_words) - 1);
`endif

endmodule
