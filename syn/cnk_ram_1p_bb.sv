// Black-box view of cnk_ram_1p for the unit timing runs
// Every shape gets the same pins, sized for the largest RAM in the design, so
// one liberty cell (cnk_ram_1p_bb.lib) times them all. Unused pins stay open.
(* blackbox *)
module cnk_ram_1p #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_PINS = 16,
    localparam int unsigned DATA_PINS = 1024
) (
    input  logic                 i_clk,
    input  logic                 i_req,
    input  logic                 i_we,
    input  logic [ADDR_PINS-1:0] i_addr,
    input  logic [DATA_PINS-1:0] i_wdata,
    output logic [DATA_PINS-1:0] o_rdata
);
endmodule
