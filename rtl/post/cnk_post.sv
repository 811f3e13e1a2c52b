// Post-processing and output of the disparity map. Each lane parks its pixels
// in an input buffer whose places are the lane's credits, packs them into
// words of four and writes them to the row bank of row mod 4. One emitter per
// lane reads its rows back in order and in column order, so at most two rows
// are being emitted at once, and a round-robin picks between the two lanes.
module cnk_post
  import cnk_pkg::*;
  import cnk_post_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    // Only the size is used while the filters are not built
    /* verilator lint_off UNUSEDSIGNAL */
    input cnk_desc_t i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      i_start,
    input logic      i_clear,

    // The disparity field is packed at the input, so dint is not needed yet
    /* verilator lint_off UNUSEDSIGNAL */
    input  cnk_disp_t             i_disp,
    input  cnk_rwin_t [LANES-1:0] i_rwin,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [LANES-1:0] o_credit,

    output logic      o_opix_valid,
    input  logic      i_opix_ready,
    output cnk_opix_t o_opix,

    output cnk_ecc_evt_t o_ecc
);

  // Input side
  cnk_post_pix_t                                       in_pix;
  logic           [       LANES-1:0]                   push;
  logic           [       LANES-1:0]                   claim;
  cnk_row_t       [       LANES-1:0]                   fill_row;
  logic           [       LANES-1:0]                   claim_ok;
  logic           [       LANES-1:0]                   fill_write;
  logic           [       LANES-1:0][  BANK_SEL_W-1:0] fill_write_bank;
  cnk_post_addr_t [       LANES-1:0]                   fill_write_addr;
  cnk_post_word_t [       LANES-1:0]                   fill_write_data;

  // Banks
  logic           [BANK_COUNT_W-1:0]                   words;
  logic           [       BANKS-1:0]                   bank_claim;
  logic           [       BANKS-1:0]                   bank_write;
  logic           [       BANKS-1:0]                   bank_read;
  logic           [       BANKS-1:0]                   bank_release;
  logic           [       BANKS-1:0]                   bank_grant;
  logic           [       BANKS-1:0]                   bank_busy;
  cnk_row_t       [       BANKS-1:0]                   bank_row;
  logic           [       BANKS-1:0][BANK_COUNT_W-1:0] bank_written;
  logic           [       BANKS-1:0]                   bank_rvalid;
  cnk_post_word_t [       BANKS-1:0]                   bank_rdata;
  logic           [       BANKS-1:0]                   bank_corr;
  logic           [       BANKS-1:0]                   bank_uncorr;

  // Emitters
  logic           [       LANES-1:0]                   emit_read;
  logic           [       LANES-1:0][  BANK_SEL_W-1:0] emit_read_bank;
  cnk_post_addr_t [       LANES-1:0]                   emit_read_addr;
  logic           [       LANES-1:0]                   emit_release;
  logic           [       LANES-1:0]                   emit_rvalid;
  cnk_post_word_t [       LANES-1:0]                   emit_rdata;
  logic           [       LANES-1:0]                   emit_valid;
  logic           [       LANES-1:0]                   emit_ready;
  cnk_opix_t      [       LANES-1:0]                   emit_opix;

  // Output
  logic                                                pick;
  logic                                                skid_ready;
  logic                                                prefer_b_r;
  cnk_ecc_evt_t                                        ecc_r;
  logic           [   ECC_EVT_W-1:0]                   corr_sum;
  logic           [   ECC_EVT_W-1:0]                   uncorr_sum;

  // Packing, invalid codes carry a zero disparity field
  assign in_pix = {i_disp.code, (i_disp.code < CODE_NO_MATCH) ? i_disp.disp16 : DISP16_W'(0)};
  assign words  = BANK_COUNT_W'(i_desc.width[COL_W-1:SLOT_W]);

  // Lane input buffers and word assembly
  for (genvar lane = 0; lane < LANES; lane++) begin : g_fill
    assign push[lane] = i_disp.valid && (i_disp.lane == lane[0]);
    assign claim_ok[lane] = !bank_busy[fill_row[lane][BANK_SEL_W-1:0]];

    cnk_post_fill #(
        .LANE(lane[0])
    ) u_fill (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_start     (i_start),
        .i_clear     (i_clear),
        .i_width     (i_desc.width),
        .i_height    (i_desc.height),
        .i_push      (push[lane]),
        .i_pix       (in_pix),
        .i_row       (i_disp.row),
        .i_col       (i_disp.col),
        .o_credit    (o_credit[lane]),
        .o_claim     (claim[lane]),
        .o_row       (fill_row[lane]),
        .i_claim_ok  (claim_ok[lane]),
        .o_write     (fill_write[lane]),
        .o_write_bank(fill_write_bank[lane]),
        .o_write_addr(fill_write_addr[lane]),
        .o_write_data(fill_write_data[lane])
    );
  end

  // Row banks, bank b holds rows of lane b mod 2
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    localparam int unsigned OWNER = bank % LANES;

    assign bank_claim[bank] = claim[OWNER]
        && (fill_row[OWNER][BANK_SEL_W-1:0] == BANK_SEL_W'(unsigned'(bank)));
    assign bank_write[bank] = fill_write[OWNER] && (fill_write_bank[OWNER] == BANK_SEL_W'(unsigned'(bank)));
    assign bank_read[bank] = emit_read[OWNER] && (emit_read_bank[OWNER] == BANK_SEL_W'(unsigned'(bank)));
    assign bank_release[bank] = emit_release[OWNER]
        && (emit_read_bank[OWNER] == BANK_SEL_W'(unsigned'(bank)));

    cnk_post_bank u_bank (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_start     (i_start),
        .i_clear     (i_clear),
        .i_words     (words),
        .i_claim     (bank_claim[bank]),
        .i_claim_row (fill_row[OWNER]),
        .i_write     (bank_write[bank]),
        .i_write_addr(fill_write_addr[OWNER]),
        .i_write_data(fill_write_data[OWNER]),
        .i_read      (bank_read[bank]),
        .i_read_addr (emit_read_addr[OWNER]),
        .o_read_grant(bank_grant[bank]),
        .i_release   (bank_release[bank]),
        .o_busy      (bank_busy[bank]),
        .o_row       (bank_row[bank]),
        .o_written   (bank_written[bank]),
        .o_rvalid    (bank_rvalid[bank]),
        .o_rdata     (bank_rdata[bank]),
        .o_corr      (bank_corr[bank]),
        .o_uncorr    (bank_uncorr[bank])
    );
  end

  // Row emitters
  for (genvar lane = 0; lane < LANES; lane++) begin : g_emit
    assign emit_rvalid[lane] = bank_rvalid[lane] || bank_rvalid[lane+LANES];
    assign emit_rdata[lane]  = bank_rvalid[lane] ? bank_rdata[lane] : bank_rdata[lane+LANES];
    assign emit_ready[lane]  = skid_ready && (pick == lane[0]);

    cnk_post_emit #(
        .LANE(lane[0])
    ) u_emit (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_start       (i_start),
        .i_clear       (i_clear),
        .i_width       (i_desc.width),
        .i_height      (i_desc.height),
        .i_bank_busy   (bank_busy),
        .i_bank_row    (bank_row),
        .i_bank_written(bank_written),
        .i_read_grant  (bank_grant),
        .o_read        (emit_read[lane]),
        .o_read_bank   (emit_read_bank[lane]),
        .o_read_addr   (emit_read_addr[lane]),
        .o_release     (emit_release[lane]),
        .i_rvalid      (emit_rvalid[lane]),
        .i_rdata       (emit_rdata[lane]),
        .o_valid       (emit_valid[lane]),
        .i_ready       (emit_ready[lane]),
        .o_opix        (emit_opix[lane])
    );
  end

  // Lane arbiter
  assign pick = emit_valid[LANE_B] && (!emit_valid[LANE_A] || prefer_b_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      prefer_b_r <= 1'b0;
    end else if (skid_ready && (|emit_valid)) begin
      prefer_b_r <= !pick;
    end
  end

  cnk_skid #(
      .WIDTH($bits(cnk_opix_t))
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_valid(|emit_valid),
      .o_ready(skid_ready),
      .i_data (emit_opix[pick]),
      .o_valid(o_opix_valid),
      .i_ready(i_opix_ready),
      .o_data (o_opix)
  );

  // ECC events
  always_comb begin
    corr_sum   = '0;
    uncorr_sum = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      corr_sum   = corr_sum + ECC_EVT_W'(bank_corr[bank]);
      uncorr_sum = uncorr_sum + ECC_EVT_W'(bank_uncorr[bank]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_r <= '0;
    end else begin
      ecc_r.corr   <= corr_sum;
      ecc_r.uncorr <= uncorr_sum;
    end
  end

  assign o_ecc = ecc_r;

  // Assertions
`ifndef SYNTHESIS
  a_lane_of_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_disp.valid |-> i_disp.row[0] == i_disp.lane);

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_opix_valid && !i_opix_ready |=> o_opix_valid && $stable(
      o_opix
  ));

  a_one_return_per_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(bank_rvalid[LANE_A] && bank_rvalid[LANE_A+LANES])
                   && !(bank_rvalid[LANE_B] && bank_rvalid[LANE_B+LANES]));
`endif

endmodule
