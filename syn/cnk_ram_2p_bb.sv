// Black-box view of cnk_ram_2p for the unit timing runs, pins sized as in
// cnk_ram_1p_bb.sv so that one liberty cell (cnk_ram_2p_bb.lib) times every shape
(* blackbox *)
module cnk_ram_2p #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_PINS = 16,
    localparam int unsigned DATA_PINS = 1024
) (
    input  logic                 i_clk,
    input  logic                 i_re,
    input  logic [ADDR_PINS-1:0] i_raddr,
    output logic [DATA_PINS-1:0] o_rdata,
    input  logic                 i_we,
    input  logic [ADDR_PINS-1:0] i_waddr,
    input  logic [DATA_PINS-1:0] i_wdata
);
endmodule
