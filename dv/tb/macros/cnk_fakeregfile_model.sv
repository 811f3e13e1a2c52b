// Behaviour shared by the models of the ASAP7 fakeregfile macros
module cnk_fakeregfile_model #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              wclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem_r[DEPTH];

  // Masked write
  // A set wmask_in bit writes its data bit. An unknown control on a possibly
  // enabled edge spoils the whole array, to keep gate-level runs from X honest.
  // The test is a reduction XOR because Icarus 13 takes $isunknown of a
  // concatenation as always true.
  always_ff @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if ((^{wen_in, waddr_in}) === 1'bx) begin
        for (int unsigned word = 0; word < DEPTH; word++) begin
          mem_r[word] <= 'x;
        end
      end else begin
        mem_r[waddr_in] <= (wdata_in & wmask_in) | (mem_r[waddr_in] & ~wmask_in);
      end
    end
  end

  // Read port
  // A read of the word written on the same edge returns the old word, because
  // the write lands after the edge. The liberty file does not define it and
  // cnk_ram_2p forbids it.
  always_ff @(posedge rclk) begin
    if (ren_in !== 1'b0) begin
      if ((^{ren_in, raddr_in}) === 1'bx) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= mem_r[raddr_in];
      end
    end
  end

endmodule
