// Tiling of one two-port RAM onto ASAP7 fakeregfile macros, used by cnk_ram_2p
// in synthesis. As in cnk_ram_tiles, we pick the shape whose tiling has the
// smallest footprint including the placement halo, and select the read row
// with the registered upper read address bits.
module cnk_ram_2p_tiles #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 156
) (
    input  logic                     i_clk,
    input  logic                     i_re,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata
);

  // Macro shapes of the platform
  localparam int unsigned SHAPES = 3;
  localparam int unsigned SHAPE_128X64 = 0;
  localparam int unsigned SHAPE_64X64 = 1;
  localparam int unsigned SHAPE_32X46 = 2;

  typedef int unsigned shape_table_t[SHAPES];

  localparam shape_table_t SHAPE_DEPTH = '{128, 64, 32};
  localparam shape_table_t SHAPE_WIDTH = '{64, 64, 46};

  // Footprint in units of 0.01 um2 of the LEF outline grown by the 2 um
  // placement halo on every side
  localparam shape_table_t SHAPE_FOOTPRINT = '{46474, 39552, 20966};

  function automatic int unsigned tiles_of(int unsigned shape);
    return ((DEPTH + SHAPE_DEPTH[shape] - 1) / SHAPE_DEPTH[shape])
        * ((WIDTH + SHAPE_WIDTH[shape] - 1) / SHAPE_WIDTH[shape]);
  endfunction

  function automatic int unsigned best_shape();
    int unsigned best = 0;
    for (int unsigned shape = 1; shape < SHAPES; shape++) begin
      if (tiles_of(shape) * SHAPE_FOOTPRINT[shape] < tiles_of(best) * SHAPE_FOOTPRINT[best]) begin
        best = shape;
      end
    end
    return best;
  endfunction

  localparam int unsigned SHAPE = best_shape();
  localparam int unsigned MACRO_DEPTH = SHAPE_DEPTH[SHAPE];
  localparam int unsigned MACRO_WIDTH = SHAPE_WIDTH[SHAPE];
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned TILED_W = COLUMNS * MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [MACRO_ADDR_W-1:0]              macro_raddr;
  logic [MACRO_ADDR_W-1:0]              macro_waddr;
  logic [       ROW_W-1:0]              read_row;
  logic [       ROW_W-1:0]              write_row;
  logic [       ROW_W-1:0]              read_row_r;
  logic [     TILED_W-1:0]              wdata;
  logic [     TILED_W-1:0]              wmask;
  logic [        ROWS-1:0][TILED_W-1:0] row_rdata;

  // Address split and padded write data
  assign macro_raddr = MACRO_ADDR_W'(i_raddr);
  assign macro_waddr = MACRO_ADDR_W'(i_waddr);
  assign wdata = TILED_W'(i_wdata);
  assign wmask = '1;
  if (ROWS > 1) begin : g_rows
    assign read_row  = ROW_W'(i_raddr >> MACRO_ADDR_W);
    assign write_row = ROW_W'(i_waddr >> MACRO_ADDR_W);
  end else begin : g_one_row
    assign read_row  = '0;
    assign write_row = '0;
  end

  always_ff @(posedge i_clk) begin
    if (i_re) begin
      read_row_r <= read_row;
    end
  end

  // Macro array
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic read_enable;
    logic write_enable;

    assign read_enable  = i_re && (read_row == ROW_W'(r));
    assign write_enable = i_we && (write_row == ROW_W'(r));

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      if (SHAPE == SHAPE_128X64) begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (read_enable),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (write_enable),
            .waddr_in (macro_waddr),
            .wdata_in (wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (wmask[c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (SHAPE == SHAPE_64X64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (read_enable),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (write_enable),
            .waddr_in (macro_waddr),
            .wdata_in (wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (wmask[c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (SHAPE == SHAPE_32X46) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (read_enable),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (write_enable),
            .waddr_in (macro_waddr),
            .wdata_in (wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (wmask[c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

  // Read row select
  assign o_rdata = WIDTH'(row_rdata[read_row_r]);

endmodule
