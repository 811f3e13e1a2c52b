// Row store of one upper path: three group banks of one 576-bit word per
// column in (39,32) SECDED granules, and the row-minimum RAM of one (16,11)
// word per column with the pixel's window start. A path cost write
// is requested one cycle before it happens, so that each bank's write enable
// and address select leave a register towards the bank's 18 macros. The caller
// keeps reads and writes of one bank in different cycles, and does the same
// for the row-minimum RAM.
module cnk_sgm_pbuf
  import cnk_pkg::*;
  import cnk_sgm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Path costs
    input  logic                          i_rd_req,
    input  logic         [   GROUP_W-1:0] i_rd_bank,
    input  logic         [BUF_ADDR_W-1:0] i_rd_addr,
    input  logic                          i_wr_req,
    input  logic         [   GROUP_W-1:0] i_wr_bank,
    input  logic         [BUF_ADDR_W-1:0] i_wr_addr,
    input  cnk_sgm_vec_t                  i_wr_data,
    output cnk_sgm_vec_t [MAX_GROUPS-1:0] o_bank_data,

    // Row minimum
    input  logic                             i_min_rd_req,
    input  logic            [BUF_ADDR_W-1:0] i_min_rd_addr,
    input  logic                             i_min_wr_req,
    input  logic            [BUF_ADDR_W-1:0] i_min_wr_addr,
    input  cnk_sgm_rowmin_t                  i_min_wr_data,
    output cnk_sgm_rowmin_t                  o_min_data,

    // ECC events of the reads that completed this cycle, registered
    output logic [BUF_EVT_W-1:0] o_corr_count,
    output logic [BUF_EVT_W-1:0] o_uncorr_count
);

  logic [ BUF_FLAGS-1:0] corr;
  logic [ BUF_FLAGS-1:0] uncorr;
  logic [ BUF_EVT_W-1:0] corr_count_r;
  logic [ BUF_EVT_W-1:0] uncorr_count_r;
  logic [MAX_GROUPS-1:0] wr_bank_r;
  logic [BUF_ADDR_W-1:0] wr_addr_r;

  // Write request of the next cycle, decoded per bank
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wr_bank_r <= '0;
    end else begin
      for (int unsigned bank = 0; bank < MAX_GROUPS; bank++) begin
        wr_bank_r[bank] <= i_wr_req && (i_wr_bank == GROUP_W'(bank));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    wr_addr_r <= i_wr_addr;
  end

  // Group banks
  for (genvar bank = 0; bank < MAX_GROUPS; bank++) begin : g_bank
    logic                  bank_rd;
    logic                  bank_wr;
    logic [BUF_ADDR_W-1:0] bank_addr;
    logic [BUF_DATA_W-1:0] rdata;

    assign bank_rd   = i_rd_req && (i_rd_bank == GROUP_W'(unsigned'(bank)));
    assign bank_wr   = wr_bank_r[bank];
    assign bank_addr = bank_wr ? wr_addr_r : i_rd_addr;

    // The unit reports counts only, so the valid and the address go unused
    /* verilator lint_off UNUSEDSIGNAL */
    logic                  rvalid;
    logic [BUF_ADDR_W-1:0] err_addr;
    /* verilator lint_on UNUSEDSIGNAL */

    cnk_ecc_ram #(
        .DEPTH    (BUF_DEPTH),
        .DATA_W   (BUF_DATA_W),
        .GRANULE_W(GRANULE_W)
    ) u_ram (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_req     (bank_rd || bank_wr),
        .i_we      (bank_wr),
        .i_addr    (bank_addr),
        .i_wdata   (BUF_DATA_W'(i_wr_data)),
        .o_rvalid  (rvalid),
        .o_rdata   (rdata),
        .o_corr    (corr[bank*GRANULES+:GRANULES]),
        .o_uncorr  (uncorr[bank*GRANULES+:GRANULES]),
        .o_err_addr(err_addr)
    );

    assign o_bank_data[bank] = cnk_sgm_vec_t'(rdata);
  end

  // Row minimum
  logic                  min_rvalid;
  logic [BUF_ADDR_W-1:0] min_err_addr;
  logic                  unused_min;
  logic [  ROWMIN_W-1:0] min_rdata;

  cnk_ecc_ram #(
      .DEPTH (BUF_DEPTH),
      .DATA_W(ROWMIN_W)
  ) u_min_ram (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_req     (i_min_rd_req || i_min_wr_req),
      .i_we      (i_min_wr_req),
      .i_addr    (i_min_wr_req ? i_min_wr_addr : i_min_rd_addr),
      .i_wdata   (i_min_wr_data),
      .o_rvalid  (min_rvalid),
      .o_rdata   (min_rdata),
      .o_corr    (corr[BUF_FLAGS-1]),
      .o_uncorr  (uncorr[BUF_FLAGS-1]),
      .o_err_addr(min_err_addr)
  );

  assign o_min_data = cnk_sgm_rowmin_t'(min_rdata);
  assign unused_min = ^{min_rvalid, min_err_addr};

  // Event counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_count_r   <= '0;
      uncorr_count_r <= '0;
    end else begin
      corr_count_r   <= BUF_EVT_W'(unsigned'($countones(corr)));
      uncorr_count_r <= BUF_EVT_W'(unsigned'($countones(uncorr)));
    end
  end

  assign o_corr_count   = corr_count_r;
  assign o_uncorr_count = uncorr_count_r;

  // Assertions
`ifndef SYNTHESIS
  a_bank_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_rd_req && wr_bank_r[i_rd_bank]))
  else $error("path buffer bank %0d read and written in one cycle", i_rd_bank);

  a_min_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_min_rd_req && i_min_wr_req))
  else $error("row minimum read and written in one cycle");

  // A write requested in the cycle of a clear belongs to the ended job, so
  // it must not reach a bank
  a_clear_drops_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> wr_bank_r == '0)
  else $error("path buffer write lands after a clear");

  a_bank_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rd_req |-> 32'(i_rd_bank) < MAX_GROUPS) and (i_wr_req |-> 32'(i_wr_bank) < MAX_GROUPS));
`endif

endmodule
