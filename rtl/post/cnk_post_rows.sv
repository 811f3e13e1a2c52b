// Shared array of the four row banks. Bank b keeps word w at address 4w + b, so
// the four banks of up to 480 words fill one 1920-word array of two SECDED
// granules of two pixels each. The single port takes one access per cycle:
// word writes first, lane A before lane B, then the emitters' reads in turn.
// Read data returns READ_LATENCY cycles after the grant.
module cnk_post_rows
  import cnk_pkg::*;
  import cnk_post_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input  logic           [LANES-1:0]                 i_write,
    input  logic           [LANES-1:0][BANK_SEL_W-1:0] i_write_bank,
    input  cnk_post_addr_t [LANES-1:0]                 i_write_addr,
    input  cnk_post_word_t [LANES-1:0]                 i_write_data,
    output logic           [LANES-1:0]                 o_write_grant,

    input  logic           [LANES-1:0]                 i_read,
    input  logic           [LANES-1:0][BANK_SEL_W-1:0] i_read_bank,
    input  cnk_post_addr_t [LANES-1:0]                 i_read_addr,
    output logic           [LANES-1:0]                 o_read_grant,

    output cnk_post_word_t                 o_rdata,
    output logic           [ECC_EVT_W-1:0] o_corr,
    output logic           [ECC_EVT_W-1:0] o_uncorr
);

  logic                                              read_b_first_r;
  logic                                              any_write;
  logic                                              writer;
  logic                                              reader;
  logic                                              ram_req;
  logic                                              ram_we;
  logic           [ROWS_ADDR_W-1:0]                  ram_addr;
  cnk_post_bits_t                                    ram_wdata;
  cnk_post_bits_t                                    ram_rdata;
  logic           [   GRANULES-1:0]                  granule_corr;
  logic           [   GRANULES-1:0]                  granule_uncorr;
  // The failing address is not reported for the row array
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [   GRANULES-1:0]                  granule_rvalid;
  logic           [   GRANULES-1:0][ROWS_ADDR_W-1:0] granule_err_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  // Port arbitration
  assign any_write = |i_write;
  assign writer = !i_write[LANE_A];
  assign reader = i_read[LANE_B] && (!i_read[LANE_A] || read_b_first_r);

  always_comb begin
    o_write_grant = '0;
    o_read_grant  = '0;
    if (any_write) begin
      o_write_grant[writer] = 1'b1;
    end else if (|i_read) begin
      o_read_grant[reader] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      read_b_first_r <= 1'b0;
    end else if (|o_read_grant) begin
      read_b_first_r <= !reader;
    end
  end

  assign ram_req = any_write || (|i_read);
  assign ram_we = any_write;
  assign ram_addr = any_write ? {i_write_addr[writer], i_write_bank[writer]}
      : {i_read_addr[reader], i_read_bank[reader]};
  assign ram_wdata = cnk_post_bits_t'(i_write_data[writer]);

  // Granules, cnk_ecc_ram itself ignores requests in reset
  for (genvar granule = 0; granule < GRANULES; granule++) begin : g_granule
    cnk_ecc_ram #(
        .DEPTH (ROWS_DEPTH),
        .DATA_W(GRANULE_W)
    ) u_ram (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_req     (ram_req),
        .i_we      (ram_we),
        .i_addr    (ram_addr),
        .i_wdata   (ram_wdata[granule*GRANULE_W+:GRANULE_W]),
        .o_rvalid  (granule_rvalid[granule]),
        .o_rdata   (ram_rdata[granule*GRANULE_W+:GRANULE_W]),
        .o_corr    (granule_corr[granule]),
        .o_uncorr  (granule_uncorr[granule]),
        .o_err_addr(granule_err_addr[granule])
    );
  end

  assign o_rdata  = cnk_post_word_t'(ram_rdata);
  assign o_corr   = ECC_EVT_W'(granule_corr[0]) + ECC_EVT_W'(granule_corr[1]);
  assign o_uncorr = ECC_EVT_W'(granule_uncorr[0]) + ECC_EVT_W'(granule_uncorr[1]);

  // Assertions
`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({o_write_grant, o_read_grant}));

  a_address_in_array :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_req |-> 32'(ram_addr) < ROWS_DEPTH);

  a_write_waits_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_write[LANE_B] && !o_write_grant[LANE_B] |=> o_write_grant[LANE_B]);
`endif

endmodule
