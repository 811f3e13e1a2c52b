// Post-processing and output of the disparity map. Each lane parks its pixels
// in an input buffer whose places are the lane's credits, until the left-right
// check has decided them against the lane's right-view winners. They are then
// packed into words of four and written to the row bank of row mod 4. One
// emitter per lane reads its rows back in order with their neighbour rows for
// the 3x3 median, or for the guide rule in the coarse pass of a 384-level job,
// so at most two rows are being emitted at once, and a round-robin picks
// between the two lanes. The input buffers and the left-right queues and rings
// of both lanes sit on two-port SECDED RAMs, and their ECC events count with
// those of the row array.
module cnk_post
  import cnk_pkg::*;
  import cnk_post_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    // The unit reads the size and the post-processing enables
    /* verilator lint_off UNUSEDSIGNAL */
    input cnk_desc_t i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      i_start,
    input logic      i_clear,
    input logic      i_coarse,

    input  cnk_disp_t             i_disp,
    input  cnk_rwin_t [LANES-1:0] i_rwin,
    output logic      [LANES-1:0] o_credit,

    output logic      o_opix_valid,
    input  logic      i_opix_ready,
    output cnk_opix_t o_opix,

    output cnk_ecc_evt_t o_ecc
);

  // Input side
  cnk_post_pix_t                                       in_pix;
  logic           [      CODE_W-1:0]                   in_code;
  logic           [       LANES-1:0]                   push;
  logic           [       LANES-1:0]                   claim;
  cnk_row_t       [       LANES-1:0]                   fill_row;
  logic           [       LANES-1:0]                   claim_ok;
  logic           [       LANES-1:0]                   fill_write;
  logic           [       LANES-1:0]                   fill_grant;
  logic           [       LANES-1:0][  BANK_SEL_W-1:0] fill_write_bank;
  cnk_post_addr_t [       LANES-1:0]                   fill_write_addr;
  cnk_post_word_t [       LANES-1:0]                   fill_write_data;
  logic           [       LANES-1:0][   LANE_RAMS-1:0] fill_corr;
  logic           [       LANES-1:0][   LANE_RAMS-1:0] fill_uncorr;

  // Banks
  logic                                                window_en;
  logic           [BANK_COUNT_W-1:0]                   words;
  logic           [       BANKS-1:0]                   bank_claim;
  logic           [       BANKS-1:0]                   bank_write;
  logic           [       BANKS-1:0]                   bank_release;
  logic           [       BANKS-1:0]                   bank_busy;
  cnk_row_t       [       BANKS-1:0]                   bank_row;
  logic           [       BANKS-1:0][BANK_COUNT_W-1:0] bank_written;
  cnk_post_word_t                                      rows_rdata;
  logic           [   ECC_EVT_W-1:0]                   rows_corr;
  logic           [   ECC_EVT_W-1:0]                   rows_uncorr;

  // Emitters
  logic           [       LANES-1:0]                   emit_read;
  logic           [       LANES-1:0]                   emit_grant;
  logic           [       LANES-1:0][  BANK_SEL_W-1:0] emit_read_bank;
  cnk_post_addr_t [       LANES-1:0]                   emit_read_addr;
  cnk_row_t       [       LANES-1:0]                   fetch_row;
  logic           [       LANES-1:0]                   emit_valid;
  logic           [       LANES-1:0]                   emit_ready;
  cnk_opix_t      [       LANES-1:0]                   emit_opix;

  // Output
  logic                                                pick;
  logic                                                skid_ready;
  logic                                                prefer_b_r;
  cnk_ecc_evt_t                                        ecc_r;

  // Codes, invalid codes carry a zero disparity field and a valid pixel's
  // confidence is 0 with CONF_EN clear
  assign in_code = ((i_disp.code < CODE_NO_MATCH) && !i_desc.conf_en) ? '0 : i_disp.code;
  assign in_pix = {in_code, (i_disp.code < CODE_NO_MATCH) ? i_disp.disp16 : DISP16_W'(0)};
  assign words = BANK_COUNT_W'(i_desc.width[COL_W-1:SLOT_W]);
  assign window_en = i_desc.median_en || i_coarse;

  // Lane input buffers, left-right check and word assembly
  for (genvar lane = 0; lane < LANES; lane++) begin : g_fill
    assign push[lane] = i_disp.valid && (i_disp.lane == lane[0]);
    assign claim_ok[lane] = !bank_busy[fill_row[lane][BANK_SEL_W-1:0]];

    cnk_post_fill #(
        .LANE(lane[0])
    ) u_fill (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_start      (i_start),
        .i_clear      (i_clear),
        .i_width      (i_desc.width),
        .i_height     (i_desc.height),
        .i_lr_en      (i_desc.lr_en),
        .i_lr_thresh  (i_desc.lr_thresh),
        .i_push       (push[lane]),
        .i_pix        (in_pix),
        .i_dint       (i_disp.dint),
        .i_row        (i_disp.row),
        .i_col        (i_disp.col),
        .i_rwin       (i_rwin[lane]),
        .o_credit     (o_credit[lane]),
        .o_claim      (claim[lane]),
        .o_row        (fill_row[lane]),
        .i_claim_ok   (claim_ok[lane]),
        .o_write      (fill_write[lane]),
        .i_write_grant(fill_grant[lane]),
        .o_write_bank (fill_write_bank[lane]),
        .o_write_addr (fill_write_addr[lane]),
        .o_write_data (fill_write_data[lane]),
        .o_corr       (fill_corr[lane]),
        .o_uncorr     (fill_uncorr[lane])
    );
  end

  // Row banks, bank b holds rows of lane b mod 2
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    localparam int unsigned OWNER = bank % LANES;
    localparam int unsigned OTHER = 1 - OWNER;

    cnk_row_t row;
    logic     done;
    logic     above_done;
    logic     below_done;

    assign bank_claim[bank] = claim[OWNER]
        && (fill_row[OWNER][BANK_SEL_W-1:0] == BANK_SEL_W'(unsigned'(bank)));
    assign bank_write[bank] = fill_grant[OWNER]
        && (fill_write_bank[OWNER] == BANK_SEL_W'(unsigned'(bank)));

    // Release once every row that reads the bank has fetched its last word:
    // the row itself and, with a 3x3 window, the rows above and below. The
    // emitters fetch their rows in order, so a lane's fetch row past a row
    // means that row is done.
    //
    // This wait cannot deadlock. Row q + 4 claims the bank of row q, which
    // frees once rows q - 1 to q + 1 are fetched, and those fetches need only
    // rows up to q + 2 written and the output draining. Each of those rows is
    // written without any later row, because cnk_sel drains a finished row's
    // winners by itself and the row's pixels sit ahead of row q + 4 in their
    // lane buffer. The credits held by row q + 4 therefore never block the rows
    // it waits for. With the check on, a pixel keeps its credit for up to R - 1
    // columns of winner wait plus the issue-to-post pipeline and packing. That
    // is about 400 columns in the fine pass of a 384-level job, so 512 credits
    // keep the slot scheduler running.
    assign row = bank_row[bank];
    assign done = fetch_row[OWNER] > row;
    assign above_done = (row == '0) || (fetch_row[OTHER] > row - cnk_row_t'(1));
    assign below_done = (row + cnk_row_t'(1) >= i_desc.height)
        || (fetch_row[OTHER] > row + cnk_row_t'(1));
    assign bank_release[bank] = bank_busy[bank] && done
        && (!window_en || (above_done && below_done));

    cnk_post_bank u_bank (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_start    (i_start),
        .i_clear    (i_clear),
        .i_words    (words),
        .i_claim    (bank_claim[bank]),
        .i_claim_row(fill_row[OWNER]),
        .i_write    (bank_write[bank]),
        .i_release  (bank_release[bank]),
        .o_busy     (bank_busy[bank]),
        .o_row      (bank_row[bank]),
        .o_written  (bank_written[bank])
    );
  end

  // Shared row array
  cnk_post_rows u_rows (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_write      (fill_write),
      .i_write_bank (fill_write_bank),
      .i_write_addr (fill_write_addr),
      .i_write_data (fill_write_data),
      .o_write_grant(fill_grant),
      .i_read       (emit_read),
      .i_read_bank  (emit_read_bank),
      .i_read_addr  (emit_read_addr),
      .o_read_grant (emit_grant),
      .o_rdata      (rows_rdata),
      .o_corr       (rows_corr),
      .o_uncorr     (rows_uncorr)
  );

  // Row emitters
  for (genvar lane = 0; lane < LANES; lane++) begin : g_emit
    assign emit_ready[lane] = skid_ready && (pick == lane[0]);

    cnk_post_emit #(
        .LANE(lane[0])
    ) u_emit (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_start        (i_start),
        .i_clear        (i_clear),
        .i_width        (i_desc.width),
        .i_height       (i_desc.height),
        .i_median_en    (i_desc.median_en),
        .i_coarse       (i_coarse),
        .i_dmin         (i_desc.dmin),
        .i_default_start(i_desc.default_start),
        .i_bank_busy    (bank_busy),
        .i_bank_row     (bank_row),
        .i_bank_written (bank_written),
        .o_read         (emit_read[lane]),
        .o_read_bank    (emit_read_bank[lane]),
        .o_read_addr    (emit_read_addr[lane]),
        .i_read_grant   (emit_grant[lane]),
        .i_rdata        (rows_rdata),
        .o_fetch_row    (fetch_row[lane]),
        .o_valid        (emit_valid[lane]),
        .i_ready        (emit_ready[lane]),
        .o_opix         (emit_opix[lane])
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

  // ECC events of the row array and of the six lane RAMs, one count per read
  function automatic logic [ECC_EVT_W-1:0] events(input logic [ECC_EVT_W-1:0] rows,
                                                  input logic [LANES*LANE_RAMS-1:0] lane_rams);
    logic [ECC_EVT_W-1:0] total = rows;
    for (int unsigned ram = 0; ram < LANES * LANE_RAMS; ram++) begin
      total = total + ECC_EVT_W'(lane_rams[ram]);
    end
    return total;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_r <= '0;
    end else begin
      ecc_r.corr   <= events(rows_corr, fill_corr);
      ecc_r.uncorr <= events(rows_uncorr, fill_uncorr);
    end
  end

  assign o_ecc = ecc_r;

  // Assertions
`ifndef SYNTHESIS
  a_lane_of_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_disp.valid |-> i_disp.row[0] == i_disp.lane);

  // Coarse results are integer disparities
  a_coarse_field_integer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_disp.valid && i_coarse && i_disp.code < CODE_NO_MATCH
                   |-> i_disp.disp16 == {i_disp.dint[DINT_W-1:0], 4'b0000}
                   && !i_disp.dint[WIDE_DINT_W-1]);

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_opix_valid && !i_opix_ready |=> o_opix_valid && $stable(
      o_opix
  ));

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_sva
    a_bank_holds_its_row :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                     bank_busy[bank] |-> 32'(bank_row[bank]) % BANKS == bank
                     && bank_row[bank] < i_desc.height);

    a_release_after_neighbours :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                     bank_release[bank] |-> fetch_row[bank%LANES] > bank_row[bank]
                     && (!window_en || bank_row[bank] + cnk_row_t'(1) >= i_desc.height
                     || fetch_row[1-bank%LANES] > bank_row[bank] + cnk_row_t'(1)));
  end
`endif

  // Cover points
`ifndef SYNTHESIS
  // A lane waits at its row end when the left-right check holds a pixel of the
  // row's last R columns, whose winner comes only with the row's end, and that
  // winner has not arrived
  logic [LANES-1:0] cov_row_end_wait;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_cover
    assign cov_row_end_wait[lane] = i_desc.lr_en
        && !g_fill[lane].u_fill.u_lr.pend_empty
        && g_fill[lane].u_fill.u_lr.pend_check
        && !g_fill[lane].u_fill.u_lr.present
        && (32'(g_fill[lane].u_fill.u_lr.dec_col_r) + 32'(i_desc.groups) * GROUP_DISP
            >= 32'(i_desc.width));
  end

  c_lr_wait_row_end_both_lanes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) &cov_row_end_wait);
`endif

endmodule
