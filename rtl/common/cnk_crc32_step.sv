// Reflected CRC-32 (IEEE 802.3) advanced by i_count bytes, byte 0 first, with the
// initial value and final inversion left to the caller. Lanes at or above i_count
// are zeroed, one flat XOR network advances the state by all MAX_BYTES lanes, and
// a constant table indexed by i_count rewinds the zero bytes that were fed too many.
module cnk_crc32_step #(
    parameter int unsigned MAX_BYTES = 1
) (
    input  logic [                   31:0] i_crc,
    input  logic [        8*MAX_BYTES-1:0] i_data,
    input  logic [$clog2(MAX_BYTES+1)-1:0] i_count,
    output logic [                   31:0] o_crc
);

  localparam int unsigned CRC_W = 32;
  localparam int unsigned DATA_W = 8 * MAX_BYTES;
  localparam int unsigned COUNT_W = unsigned'($clog2(MAX_BYTES + 1));
  localparam int unsigned COUNT_VALUES = 2 ** COUNT_W;
  localparam logic [CRC_W-1:0] POLYNOMIAL = 32'hEDB8_8320;

  if (MAX_BYTES < 1) begin : g_bytes_check
    $error("cnk_crc32_step needs MAX_BYTES >= 1");
  end

  typedef logic [CRC_W-1:0][CRC_W-1:0] state_masks_t;
  typedef state_masks_t [COUNT_VALUES-1:0] rewind_table_t;

  // The constant tables are built symbolically. Row k of a state holds the
  // inputs whose XOR gives bit k, so a single pass of the bit-serial loop
  // yields the whole matrix.
  typedef logic [CRC_W+DATA_W-1:0] term_t;

  // Advance by every lane. Terms below CRC_W are state bits, the rest data bits.
  function automatic term_t [CRC_W-1:0] build_advance();
    term_t state[CRC_W];
    term_t feedback;
    term_t [CRC_W-1:0] rows;
    for (int unsigned row = 0; row < CRC_W; row++) begin
      state[row] = term_t'(1) << row;
    end
    for (int unsigned index = 0; index < DATA_W; index++) begin
      feedback = state[0] ^ (term_t'(1) << (CRC_W + index));
      for (int unsigned row = 0; row < CRC_W - 1; row++) begin
        state[row] = POLYNOMIAL[row] ? state[row+1] ^ feedback : state[row+1];
      end
      state[CRC_W-1] = feedback;
    end
    for (int unsigned row = 0; row < CRC_W; row++) begin
      rows[row] = state[row];
    end
    return rows;
  endfunction

  // Undo zero bytes. Bit 31 of the polynomial is set, so bit 31 of the later
  // state is the feedback bit of the step being undone. Counts above MAX_BYTES
  // rewind nothing, like a full count.
  function automatic rewind_table_t build_rewind_table();
    logic [CRC_W-1:0] state[CRC_W];
    logic [CRC_W-1:0] feedback;
    rewind_table_t table_out;
    for (int unsigned row = 0; row < CRC_W; row++) begin
      state[row] = 32'd1 << row;
    end
    for (int unsigned count = COUNT_VALUES; count > 0; count--) begin
      if (count - 1 < MAX_BYTES) begin
        for (int unsigned step = 0; step < 8; step++) begin
          feedback = state[CRC_W-1];
          for (int unsigned row = CRC_W - 1; row > 0; row--) begin
            state[row] = POLYNOMIAL[row-1] ? state[row-1] ^ feedback : state[row-1];
          end
          state[0] = feedback;
        end
      end
      for (int unsigned row = 0; row < CRC_W; row++) begin
        table_out[count-1][row] = state[row];
      end
    end
    return table_out;
  endfunction

  localparam term_t [CRC_W-1:0] ADVANCE_ROWS = build_advance();
  localparam rewind_table_t REWIND_TABLE = build_rewind_table();

  logic         [DATA_W-1:0] lane_data;
  logic         [ CRC_W-1:0] advanced;
  state_masks_t              rewind_masks;

  // Lane masking
  for (genvar lane = 0; lane < MAX_BYTES; lane++) begin : g_lane
    assign lane_data[8*lane+:8] = (COUNT_W'(unsigned'(lane)) < i_count) ? i_data[8*lane+:8] : 8'h00;
  end

  // Full advance
  for (genvar row = 0; row < CRC_W; row++) begin : g_advance
    assign advanced[row] = ^({lane_data, i_crc} & ADVANCE_ROWS[row]);
  end

  // Rewind of the unused lanes
  assign rewind_masks = REWIND_TABLE[i_count];

  for (genvar row = 0; row < CRC_W; row++) begin : g_rewind
    assign o_crc[row] = ^(advanced & rewind_masks[row]);
  end

endmodule
