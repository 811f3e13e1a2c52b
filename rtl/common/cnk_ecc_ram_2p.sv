// SECDED-protected two-port RAM with one read and one write port. Granules and
// codes are laid out as in cnk_ecc_ram, and a read returns its data and
// per-granule error flags exactly two cycles after the request. A read of the
// word written in the same cycle is not allowed, because the macros leave its
// data undefined.
module cnk_ecc_ram_2p #(
    parameter  int unsigned DEPTH     = 64,
    parameter  int unsigned DATA_W    = 64,
    parameter  int unsigned GRANULE_W = DATA_W,
    localparam int unsigned GRANULES  = DATA_W / GRANULE_W
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_re,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic                     o_rvalid,
    output logic [       DATA_W-1:0] o_rdata,
    output logic [     GRANULES-1:0] o_corr,
    output logic [     GRANULES-1:0] o_uncorr,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [       DATA_W-1:0] i_wdata
);

  localparam int unsigned GRANULE_CODE_W = GRANULE_W + cnk_secded_pkg::secded_check_width(
      GRANULE_W
  );
  localparam int unsigned CODE_W = GRANULES * GRANULE_CODE_W;

  logic [  CODE_W-1:0] write_code;
  logic [  CODE_W-1:0] read_code;
  logic [  DATA_W-1:0] decoded_data;
  logic [GRANULES-1:0] decoded_corr;
  logic [GRANULES-1:0] decoded_uncorr;
  logic                ram_re;
  logic                ram_we;

  logic                read_r;
  logic                rvalid_r;
  logic [  DATA_W-1:0] rdata_r;
  logic [GRANULES-1:0] corr_r;
  logic [GRANULES-1:0] uncorr_r;

  // No access in reset, because the requesting state is not yet defined then
  assign ram_re = i_re & i_rst_n;
  assign ram_we = i_we & i_rst_n;

  // Encode and decode per granule
  for (genvar granule = 0; granule < GRANULES; granule++) begin : g_granule
    cnk_secded_enc #(
        .DATA_W(GRANULE_W)
    ) u_enc (
        .i_data(i_wdata[granule*GRANULE_W+:GRANULE_W]),
        .o_code(write_code[granule*GRANULE_CODE_W+:GRANULE_CODE_W])
    );

    cnk_secded_dec #(
        .DATA_W(GRANULE_W)
    ) u_dec (
        .i_code  (read_code[granule*GRANULE_CODE_W+:GRANULE_CODE_W]),
        .o_data  (decoded_data[granule*GRANULE_W+:GRANULE_W]),
        .o_corr  (decoded_corr[granule]),
        .o_uncorr(decoded_uncorr[granule])
    );
  end

  // Array
  cnk_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(CODE_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (ram_re),
      .i_raddr(i_raddr),
      .o_rdata(read_code),
      .i_we   (ram_we),
      .i_waddr(i_waddr),
      .i_wdata(write_code)
  );

  // Read pipeline control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r   <= 1'b0;
      rvalid_r <= 1'b0;
      corr_r   <= '0;
      uncorr_r <= '0;
    end else begin
      read_r   <= ram_re;
      rvalid_r <= read_r;
      corr_r   <= read_r ? decoded_corr : '0;
      uncorr_r <= read_r ? decoded_uncorr : '0;
    end
  end

  // Read data
  always_ff @(posedge i_clk) begin
    if (read_r) begin
      rdata_r <= decoded_data;
    end
  end

  assign o_rvalid = rvalid_r;
  assign o_rdata  = rdata_r;
  assign o_corr   = corr_r;
  assign o_uncorr = uncorr_r;

  // Assertions
  if (GRANULES * GRANULE_W != DATA_W) begin : g_granule_check
    $error("DATA_W %0d is not a whole number of %0d-bit granules", DATA_W, GRANULE_W);
  end

`ifndef SYNTHESIS
  a_flags_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_corr != '0 || o_uncorr != '0) |-> o_rvalid);

  a_flags_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_corr & o_uncorr) == '0);

  a_no_read_of_written_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_re && i_we |-> i_raddr != i_waddr);
`endif

endmodule
