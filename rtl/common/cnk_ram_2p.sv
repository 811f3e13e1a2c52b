// Two-port synchronous RAM wrapper, one read port and one write port on the
// same clock. The default is a behavioural model with random power-up
// contents and a flip_bit task in simulation. With CNK_RAM_MACROS defined, an
// array over FLOP_BITS_MAX bits becomes a tiling of ASAP7 fakeregfile macros
// (cnk_ram_2p_tiles) and a smaller one becomes flops. A read of the address
// written in the same cycle returns undefined data, so users must not rely on
// it, and read data is only promised for the cycle after a read.
module cnk_ram_2p #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     i_clk,
    input  logic                     i_re,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata
);

`ifdef CNK_RAM_MACROS
  localparam int unsigned FLOP_BITS_MAX = 4096;

  if (DEPTH * WIDTH > FLOP_BITS_MAX) begin : g_macro
    cnk_ram_2p_tiles #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tiles (
        .i_clk  (i_clk),
        .i_re   (i_re),
        .i_raddr(i_raddr),
        .o_rdata(o_rdata),
        .i_we   (i_we),
        .i_waddr(i_waddr),
        .i_wdata(i_wdata)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;
  end
`else
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // Array write
  // A plain always block is used on purpose, because the flip_bit task and the
  // power-up fill also write the array and always_ff forbids other writers.
  always @(posedge i_clk) begin
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata;
    end
  end

  // Read port
  always_ff @(posedge i_clk) begin
    if (i_re) begin
      rdata_r <= mem_r[i_raddr];
    end
  end

  assign o_rdata = rdata_r;

`ifndef SYNTHESIS
  // Random power-up contents
  initial begin
    logic [31:0] random_bits;
    for (int unsigned word = 0; word < DEPTH; word++) begin
      for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
        if (bit_index % 32 == 0) begin
          random_bits = $urandom;
        end
        mem_r[word][bit_index] = random_bits[bit_index%32];
      end
    end
  end

  // Error injection from the testbench
  task automatic flip_bit(input int unsigned addr, input int unsigned bit_index);
    assert (addr < DEPTH && bit_index < WIDTH)
    else $error("flip_bit(%0d, %0d) outside the %0d x %0d array", addr, bit_index, DEPTH, WIDTH);
    mem_r[addr][bit_index] = ~mem_r[addr][bit_index];
  endtask

  // Assertions
  a_raddr_in_range :
  assert property (@(posedge i_clk) i_re |-> 32'(i_raddr) < DEPTH);

  a_waddr_in_range :
  assert property (@(posedge i_clk) i_we |-> 32'(i_waddr) < DEPTH);

  a_no_read_of_written_word :
  assert property (@(posedge i_clk) i_re && i_we |-> i_raddr != i_waddr);
`endif
`endif

endmodule
