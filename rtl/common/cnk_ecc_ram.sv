// SECDED-protected single-port RAM. Write data is encoded on its way into the
// array, and read data is decoded in the cycle after the array read and then
// registered, so a read returns its data, error flags and address exactly two
// cycles after the request. The stored word is not scrubbed on a corrected read.
module cnk_ecc_ram #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned DATA_W = 64
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_req,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [       DATA_W-1:0] i_wdata,
    output logic                     o_rvalid,
    output logic [       DATA_W-1:0] o_rdata,
    output logic                     o_corr,
    output logic                     o_uncorr,
    output logic [$clog2(DEPTH)-1:0] o_err_addr
);

  localparam int unsigned ADDR_W = unsigned'($clog2(DEPTH));
  localparam int unsigned CODE_W = DATA_W + cnk_secded_pkg::secded_check_width(DATA_W);

  logic [CODE_W-1:0] write_code;
  logic [CODE_W-1:0] read_code;
  logic [DATA_W-1:0] decoded_data;
  logic              decoded_corr;
  logic              decoded_uncorr;
  logic              read_req;

  logic              read_r;
  logic [ADDR_W-1:0] read_addr_r;
  logic              rvalid_r;
  logic              ram_req;
  logic [DATA_W-1:0] rdata_r;
  logic              corr_r;
  logic              uncorr_r;
  logic [ADDR_W-1:0] err_addr_r;

  // No access in reset, because the requesting state is not yet defined then
  assign ram_req  = i_req & i_rst_n;
  assign read_req = ram_req & ~i_we;

  // Encode
  cnk_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data(i_wdata),
      .o_code(write_code)
  );

  // Array
  cnk_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(CODE_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_req  (ram_req),
      .i_we   (i_we),
      .i_addr (i_addr),
      .i_wdata(write_code),
      .o_rdata(read_code)
  );

  // Decode
  cnk_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_code  (read_code),
      .o_data  (decoded_data),
      .o_corr  (decoded_corr),
      .o_uncorr(decoded_uncorr)
  );

  // Read pipeline control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r      <= 1'b0;
      read_addr_r <= '0;
      rvalid_r    <= 1'b0;
      corr_r      <= 1'b0;
      uncorr_r    <= 1'b0;
      err_addr_r  <= '0;
    end else begin
      read_r   <= read_req;
      rvalid_r <= read_r;
      corr_r   <= read_r & decoded_corr;
      uncorr_r <= read_r & decoded_uncorr;
      if (read_req) begin
        read_addr_r <= i_addr;
      end
      if (read_r) begin
        err_addr_r <= read_addr_r;
      end
    end
  end

  // Read data
  always_ff @(posedge i_clk) begin
    if (read_r) begin
      rdata_r <= decoded_data;
    end
  end

  assign o_rvalid = rvalid_r;
  assign o_rdata = rdata_r;
  assign o_corr = corr_r;
  assign o_uncorr = uncorr_r;
  assign o_err_addr = err_addr_r;

  // Assertions
`ifndef SYNTHESIS
  a_flags_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_corr || o_uncorr) |-> o_rvalid);

  a_flags_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_corr && o_uncorr));
`endif

endmodule
