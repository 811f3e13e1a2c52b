// Behaviour shared by the models of the ASAP7 fakeram7 macros
module cnk_fakeram_model #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem_r[DEPTH];

  // Access on the rising edge
  // The liberty file gives rd_out a clock arc on every enabled edge and no
  // value for a write, so a write leaves the output unknown. An unknown
  // control on a possibly enabled edge spoils the output, and the whole array
  // when it could be a write, to keep gate-level runs from X honest. The test
  // is a reduction XOR because Icarus 13 takes $isunknown of a concatenation
  // as always true.
  always_ff @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if ((^{ce_in, we_in, addr_in}) === 1'bx) begin
        rd_out <= 'x;
        if (we_in !== 1'b0) begin
          for (int unsigned word = 0; word < DEPTH; word++) begin
            mem_r[word] <= 'x;
          end
        end
      end else if (we_in) begin
        mem_r[addr_in] <= wd_in;
        rd_out <= 'x;
      end else begin
        rd_out <= mem_r[addr_in];
      end
    end
  end

endmodule
