// Tiling of one RAM onto ASAP7 fakeram macros, used by cnk_ram_1p in synthesis.
// We pick the macro shape whose tiling has the smallest footprint including
// the placement halo, split the depth into rows of macros and the width into
// columns, and select the read row with the registered upper address bits.
module cnk_ram_tiles #(
    parameter int unsigned DEPTH = 2048,
    parameter int unsigned WIDTH = 39
) (
    input  logic                     i_clk,
    input  logic                     i_req,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  // Macro shapes of the platform
  localparam int unsigned SHAPES = 9;
  localparam int unsigned SHAPE_2048X39 = 0;
  localparam int unsigned SHAPE_256X256 = 1;
  localparam int unsigned SHAPE_64X256 = 2;
  localparam int unsigned SHAPE_128X64 = 3;
  localparam int unsigned SHAPE_256X32 = 4;
  localparam int unsigned SHAPE_256X34 = 5;
  localparam int unsigned SHAPE_64X21 = 6;
  localparam int unsigned SHAPE_64X25 = 7;
  localparam int unsigned SHAPE_64X28 = 8;

  typedef int unsigned shape_table_t[SHAPES];

  localparam shape_table_t SHAPE_DEPTH = '{2048, 256, 64, 128, 256, 256, 64, 64, 64};
  localparam shape_table_t SHAPE_WIDTH = '{39, 256, 256, 64, 32, 34, 21, 25, 28};

  // Footprint in units of 0.01 um2 of the LEF outline grown by the 2 um
  // placement halo on every side, so that many small macros cost their halos
  localparam shape_table_t SHAPE_FOOTPRINT = '{
      415070,
      327800,
      189230,
      53040,
      56860,
      59480,
      14460,
      17110,
      18630
  };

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

  logic [MACRO_ADDR_W-1:0]              macro_addr;
  logic [       ROW_W-1:0]              row;
  logic [       ROW_W-1:0]              read_row_r;
  logic [     TILED_W-1:0]              wdata;
  logic [        ROWS-1:0][TILED_W-1:0] row_rdata;

  // Address split and padded write data
  assign macro_addr = MACRO_ADDR_W'(i_addr);
  assign wdata = TILED_W'(i_wdata);
  if (ROWS > 1) begin : g_rows
    assign row = ROW_W'(i_addr >> MACRO_ADDR_W);
  end else begin : g_one_row
    assign row = '0;
  end

  always_ff @(posedge i_clk) begin
    if (i_req && !i_we) begin
      read_row_r <= row;
    end
  end

  // Macro array
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic enable;

    assign enable = i_req && (row == ROW_W'(r));

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      if (SHAPE == SHAPE_2048X39) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (i_clk),
            .ce_in  (enable),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (SHAPE == SHAPE_256X256) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (enable),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (SHAPE == SHAPE_64X256) begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (i_clk),
            .ce_in  (enable),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (SHAPE == SHAPE_128X64) begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (i_clk),
            .ce_in  (enable),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (SHAPE == SHAPE_256X32) begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (i_clk),
            .ce_in  (enable),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (SHAPE == SHAPE_256X34) begin : g_256x34
        fakeram7_256x34 u_macro (
            .clk    (i_clk),
            .ce_in  (enable),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (SHAPE == SHAPE_64X21) begin : g_64x21
        fakeram7_64x21 u_macro (
            .clk    (i_clk),
            .ce_in  (enable),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (SHAPE == SHAPE_64X25) begin : g_64x25
        fakeram7_64x25 u_macro (
            .clk    (i_clk),
            .ce_in  (enable),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (SHAPE == SHAPE_64X28) begin : g_64x28
        fakeram7_64x28 u_macro (
            .clk    (i_clk),
            .ce_in  (enable),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

  // Read row select
  assign o_rdata = WIDTH'(row_rdata[read_row_r]);

endmodule
