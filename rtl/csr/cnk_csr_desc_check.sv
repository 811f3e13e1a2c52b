// Descriptor check in three stages, one descriptor accepted per cycle. The
// first stage evaluates the field limits and splits each region's
// stride x (rows - 1) into two 16 x 11 products, the second adds them to the
// region's base and row bytes, and the third compares every end address with
// the top of the address space and, in eight-path and 384-level mode, the
// scratch span with every other span. The slot index travels with the
// descriptor.
module cnk_csr_desc_check
  import cnk_pkg::*;
#(
    parameter int unsigned SLOT_W = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                   i_valid,
    input logic      [SLOT_W-1:0] i_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    input cnk_desc_t              i_desc,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic              o_valid,
    output logic [SLOT_W-1:0] o_slot,
    output logic              o_ok
);

  localparam int unsigned REGIONS = 6;
  localparam int unsigned REGION_LEFT = 0;
  localparam int unsigned REGION_RIGHT = 1;
  localparam int unsigned REGION_LMESH = 2;
  localparam int unsigned REGION_RMESH = 3;
  localparam int unsigned REGION_MAP = 4;
  localparam int unsigned REGION_SCRATCH = 5;
  localparam int unsigned OTHER_SPANS = 6;
  localparam int unsigned SPAN_HIST = 5;
  localparam int unsigned HALF_W = AXI_ADDR_W / 2;
  localparam int unsigned FACTOR_W = ROW_W;
  localparam int unsigned HALF_PRODUCT_W = HALF_W + FACTOR_W;
  localparam int unsigned PRODUCT_W = AXI_ADDR_W + FACTOR_W;
  localparam int unsigned END_W = PRODUCT_W + 1;
  localparam int unsigned SPAN_W = AXI_ADDR_W + 1;
  localparam int unsigned ROW_BYTES_W = COL_W + 4;
  localparam int unsigned MESH_COL_W = COL_W - 4;
  localparam int unsigned ALIGN_BITS = 4;
  localparam int unsigned SCRATCH_ALIGN_BITS = 8;
  localparam int unsigned RECORD_BYTES_SHIFT = 4;
  localparam logic [END_W-1:0] ADDR_SPACE = END_W'(64'h1_0000_0000);
  localparam int unsigned DISP_SUM_W = DINT_W + 2;
  localparam int unsigned WIDE_WIDTH_BITS = 5;

  typedef struct packed {
    cnk_addr_t base;
    cnk_addr_t stride;
    logic [FACTOR_W-1:0] rows_minus_one;
    logic [ROW_BYTES_W-1:0] row_bytes;
  } region_t;

  // Derived sizes
  logic      [    MESH_COL_W-1:0]                     mesh_cols;
  logic      [    MESH_COL_W-1:0]                     mesh_beats;
  logic      [   ROW_BYTES_W-1:0]                     image_row_bytes;
  logic      [   ROW_BYTES_W-1:0]                     map_row_bytes;
  logic      [   ROW_BYTES_W-1:0]                     mesh_row_bytes;
  logic      [   ROW_BYTES_W-1:0]                     record_row_bytes;
  logic      [      FACTOR_W-1:0]                     image_rows_minus_one;
  logic      [      FACTOR_W-1:0]                     mesh_rows_minus_one;
  logic      [      FACTOR_W-1:0]                     guide_rows_minus_one;
  logic                                               scratch_used;
  region_t   [       REGIONS-1:0]                     region;

  // Field limits
  logic                                               size_ok;
  logic                                               range_ok;
  logic                                               feature_ok;
  logic                                               align_ok;
  logic                                               stride_ok;
  logic                                               watchdog_ok;
  logic                                               scratch_ok;
  logic                                               wide_ok;
  logic      [    DISP_SUM_W-1:0]                     disp_end;
  logic      [        FEAT_W-1:0]                     feature_enables;
  cnk_addr_t [              10:0]                     aligned_field;
  logic      [REGION_SCRATCH-1:0]                     stride_fits;
  logic      [    AXI_ADDR_W : 0]                     hist_end;
  cnk_addr_t [   OTHER_SPANS-1:0]                     span_base;

  // Stage 1 registers
  logic                                               s1_valid_r;
  logic      [        SLOT_W-1:0]                     s1_slot_r;
  logic                                               s1_rules_ok_r;
  logic                                               s1_scratch_used_r;
  logic                                               s1_scratch_ok_r;
  logic      [    AXI_ADDR_W : 0]                     s1_hist_end_r;
  logic      [       REGIONS-1:0][HALF_PRODUCT_W-1:0] s1_low_product_r;
  logic      [       REGIONS-1:0][HALF_PRODUCT_W-1:0] s1_high_product_r;
  logic      [       REGIONS-1:0][    AXI_ADDR_W : 0] s1_base_end_r;
  cnk_addr_t [   OTHER_SPANS-1:0]                     s1_span_base_r;
  cnk_addr_t                                          s1_scratch_base_r;

  // Stage 2 registers
  logic                                               s2_valid_r;
  logic      [        SLOT_W-1:0]                     s2_slot_r;
  logic                                               s2_rules_ok_r;
  logic                                               s2_scratch_used_r;
  logic                                               s2_scratch_ok_r;
  logic      [    AXI_ADDR_W : 0]                     s2_hist_end_r;
  logic      [       REGIONS-1:0][         END_W-1:0] s2_end_r;
  logic      [       REGIONS-1:0][         END_W-1:0] region_end;
  cnk_addr_t [   OTHER_SPANS-1:0]                     s2_span_base_r;
  cnk_addr_t                                          s2_scratch_base_r;

  // Stage 3
  logic      [       REGIONS-1:0]                     region_fits;
  logic                                               hist_fits;
  logic      [   OTHER_SPANS-1:0][        SPAN_W-1:0] span_end;
  logic      [        SPAN_W-1:0]                     scratch_end;
  logic      [   OTHER_SPANS-1:0]                     overlap;
  logic                                               four_path_ok;
  logic                                               scratch_fits_ok;

  // Mesh geometry: NC = ceil(W / 32) + 1, a mesh row is ceil(NC / 4) beats
  assign mesh_cols = MESH_COL_W'(({1'b0, i_desc.width} + (COL_W + 1)'(MESH_SPACING - 1)) >> 5) +
      MESH_COL_W'(1);
  assign mesh_beats = (mesh_cols + MESH_COL_W'(3)) >> 2;
  assign mesh_row_bytes = ROW_BYTES_W'(mesh_beats) << 4;
  assign mesh_rows_minus_one = FACTOR_W'(
      ({1'b0, i_desc.height} + (ROW_W + 1)'(MESH_SPACING - 1)) >> 5);
  assign image_row_bytes = ROW_BYTES_W'(i_desc.width);
  assign map_row_bytes = ROW_BYTES_W'(i_desc.width) << 1;
  assign record_row_bytes = ROW_BYTES_W'(i_desc.width) << RECORD_BYTES_SHIFT;
  assign image_rows_minus_one = i_desc.height - ROW_W'(1);
  assign guide_rows_minus_one = (i_desc.height >> 1) - ROW_W'(1);
  assign scratch_used = i_desc.eight_path | i_desc.coarse_fine;

  // Region table
  assign region[REGION_LEFT] = '{
          base: i_desc.left_base,
          stride: i_desc.left_stride,
          rows_minus_one: image_rows_minus_one,
          row_bytes: image_row_bytes
      };
  assign region[REGION_RIGHT] = '{
          base: i_desc.right_base,
          stride: i_desc.right_stride,
          rows_minus_one: image_rows_minus_one,
          row_bytes: image_row_bytes
      };
  assign region[REGION_LMESH] = '{
          base: i_desc.lmesh_base,
          stride: i_desc.lmesh_stride,
          rows_minus_one: mesh_rows_minus_one,
          row_bytes: mesh_row_bytes
      };
  assign region[REGION_RMESH] = '{
          base: i_desc.rmesh_base,
          stride: i_desc.rmesh_stride,
          rows_minus_one: mesh_rows_minus_one,
          row_bytes: mesh_row_bytes
      };
  assign region[REGION_MAP] = '{
          base: i_desc.map_base,
          stride: i_desc.map_stride,
          rows_minus_one: image_rows_minus_one,
          row_bytes: map_row_bytes
      };
  // Records of eight-path mode, guide rows of 384-level mode
  assign region[REGION_SCRATCH] = '{
          base: i_desc.scratch_base,
          stride: i_desc.scratch_stride,
          rows_minus_one: i_desc.coarse_fine ? guide_rows_minus_one : image_rows_minus_one,
          row_bytes: i_desc.coarse_fine ? image_row_bytes : record_row_bytes
      };

  // Size, range and features
  assign size_ok = (i_desc.width[3:0] == '0) &&
      (i_desc.width >= COL_W'(MIN_WIDTH)) &&
      (i_desc.width <= COL_W'(MAX_WIDTH)) &&
      (i_desc.height != '0) &&
      (i_desc.height <= ROW_W'(MAX_HEIGHT));

  assign disp_end = DISP_SUM_W'(i_desc.dmin) + (DISP_SUM_W'(i_desc.groups) << 6);
  assign range_ok = (i_desc.groups != '0) &&
      (i_desc.coarse_fine || (disp_end <= DISP_SUM_W'(DISP_LIMIT)));

  assign feature_enables[FEAT_SUBPIX] = i_desc.subpix_en;
  assign feature_enables[FEAT_UNIQUE] = i_desc.uniq_en;
  assign feature_enables[FEAT_LR] = i_desc.lr_en;
  assign feature_enables[FEAT_MEDIAN] = i_desc.median_en;
  assign feature_enables[FEAT_CONF] = i_desc.conf_en;
  assign feature_enables[FEAT_EIGHT_PATH] = i_desc.eight_path;
  assign feature_enables[FEAT_COARSE_FINE] = i_desc.coarse_fine;
  assign feature_ok = (feature_enables & ~FEATURES_BUILT) == '0;

  assign watchdog_ok = i_desc.watchdog != '0;

  // Alignment of every base and stride
  assign aligned_field = {
    i_desc.left_base,
    i_desc.left_stride,
    i_desc.right_base,
    i_desc.right_stride,
    i_desc.lmesh_base,
    i_desc.lmesh_stride,
    i_desc.rmesh_base,
    i_desc.rmesh_stride,
    i_desc.map_base,
    i_desc.map_stride,
    i_desc.hist_base
  };

  always_comb begin
    align_ok = 1'b1;
    for (int index = 0; index < 11; index++) begin
      if (aligned_field[index][ALIGN_BITS-1:0] != '0) begin
        align_ok = 1'b0;
      end
    end
  end

  // 384-level mode replaces the range rule by an even DMIN up to 128
  assign wide_ok = !i_desc.coarse_fine || (
      !i_desc.eight_path &&
      (i_desc.groups == GROUP_W'(MAX_GROUPS)) &&
      !i_desc.dmin[0] &&
      (i_desc.dmin <= DINT_W'(WIDE_DMIN_MAX)) &&
      (i_desc.width[WIDE_WIDTH_BITS-1:0] == '0) &&
      !i_desc.height[0]);

  // Stride against row bytes
  for (genvar r = 0; r < REGION_SCRATCH; r++) begin : g_stride
    assign stride_fits[r] = region[r].stride >= AXI_ADDR_W'(region[r].row_bytes);
  end
  assign stride_ok = &stride_fits;

  // Scratch fields count in eight-path and 384-level mode only
  assign scratch_ok = (i_desc.scratch_base[SCRATCH_ALIGN_BITS-1:0] == '0) &&
      (i_desc.scratch_stride[SCRATCH_ALIGN_BITS-1:0] == '0) &&
      (i_desc.scratch_stride >= AXI_ADDR_W'(region[REGION_SCRATCH].row_bytes));

  assign hist_end = {1'b0, i_desc.hist_base} + (AXI_ADDR_W + 1)'(HIST_BYTES);

  // Spans the scratch region must not touch
  assign span_base[REGION_LEFT] = i_desc.left_base;
  assign span_base[REGION_RIGHT] = i_desc.right_base;
  assign span_base[REGION_LMESH] = i_desc.lmesh_base;
  assign span_base[REGION_RMESH] = i_desc.rmesh_base;
  assign span_base[REGION_MAP] = i_desc.map_base;
  assign span_base[SPAN_HIST] = i_desc.hist_base;

  // Stage 1: limits, split products, base plus row bytes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_slot_r <= i_slot;
    s1_rules_ok_r <= size_ok & range_ok & wide_ok & feature_ok & align_ok & stride_ok & watchdog_ok;
    s1_scratch_used_r <= scratch_used;
    s1_scratch_ok_r <= scratch_ok;
    s1_hist_end_r <= hist_end;
    s1_span_base_r <= span_base;
    s1_scratch_base_r <= i_desc.scratch_base;
    for (int r = 0; r < REGIONS; r++) begin
      s1_low_product_r[r] <= HALF_PRODUCT_W'(region[r].stride[HALF_W-1:0]) *
          HALF_PRODUCT_W'(region[r].rows_minus_one);
      s1_high_product_r[r] <= HALF_PRODUCT_W'(region[r].stride[AXI_ADDR_W-1:HALF_W]) *
          HALF_PRODUCT_W'(region[r].rows_minus_one);
      s1_base_end_r[r] <= {1'b0, region[r].base} + (AXI_ADDR_W + 1)'(region[r].row_bytes);
    end
  end

  // Stage 2: end address of each region
  for (genvar r = 0; r < REGIONS; r++) begin : g_end
    assign region_end[r] = END_W'(s1_low_product_r[r]) +
        (END_W'(s1_high_product_r[r]) << HALF_W) +
        END_W'(s1_base_end_r[r]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_slot_r <= s1_slot_r;
    s2_rules_ok_r <= s1_rules_ok_r;
    s2_scratch_used_r <= s1_scratch_used_r;
    s2_scratch_ok_r <= s1_scratch_ok_r;
    s2_hist_end_r <= s1_hist_end_r;
    s2_end_r <= region_end;
    s2_span_base_r <= s1_span_base_r;
    s2_scratch_base_r <= s1_scratch_base_r;
  end

  // Stage 3: wrap compare
  for (genvar r = 0; r < REGIONS; r++) begin : g_fits
    assign region_fits[r] = s2_end_r[r] <= ADDR_SPACE;
  end
  assign hist_fits = END_W'(s2_hist_end_r) <= ADDR_SPACE;

  // Overlap with the scratch span. Ends are cut to 33 bits, which is exact
  // whenever every region fits, and a descriptor with a region that does not
  // fit fails on that rule anyway.
  for (genvar r = 0; r < REGION_SCRATCH; r++) begin : g_span_end
    assign span_end[r] = s2_end_r[r][SPAN_W-1:0];
  end
  assign span_end[SPAN_HIST] = s2_hist_end_r;
  assign scratch_end = s2_end_r[REGION_SCRATCH][SPAN_W-1:0];

  for (genvar r = 0; r < OTHER_SPANS; r++) begin : g_overlap
    assign overlap[r] = (SPAN_W'(s2_scratch_base_r) < span_end[r]) &&
        (SPAN_W'(s2_span_base_r[r]) < scratch_end);
  end

  assign four_path_ok = s2_rules_ok_r & hist_fits & (&region_fits[REGION_SCRATCH-1:0]);
  assign scratch_fits_ok = s2_scratch_ok_r & region_fits[REGION_SCRATCH] & ~(|overlap);

  assign o_valid = s2_valid_r;
  assign o_slot = s2_slot_r;
  assign o_ok = four_path_ok & (~s2_scratch_used_r | scratch_fits_ok);

  // Fields without a limit
  logic unused_fields;
  assign unused_fields = ^{
    i_desc.tag,
    i_desc.uniq_ratio,
    i_desc.lr_thresh,
    i_desc.conf_shift,
    i_desc.weight_census,
    i_desc.weight_sad,
    i_desc.cost_shift,
    i_desc.p1,
    i_desc.p2,
    i_desc.default_start
  };

endmodule
