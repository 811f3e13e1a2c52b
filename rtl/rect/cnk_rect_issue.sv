// Front of the cnk_rect sampler. Each position pair is checked against the image
// and the window, turned into one read per line-cache bank, and issued in one
// cycle when the two positions agree on every bank they share, or over two
// cycles otherwise. Issue also gives way to the beat buffer when it nears full.
// The window arrives as a range of image rows, so the check is the same in
// both passes.
module cnk_rect_issue
  import cnk_pkg::*;
  import cnk_rect_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input cnk_col_t i_width,
    input cnk_row_t i_height,
    // Only the assertions read the pass
    /* verilator lint_off UNUSEDSIGNAL */
    input logic     i_rev,
    /* verilator lint_on UNUSEDSIGNAL */

    // Positions from cnk_mesh
    input  logic     i_pos_valid,
    output logic     o_pos_ready,
    input  cnk_pos_t i_pos,

    // Row window
    input  logic      i_row_ready,
    input  logic      i_row_tag,
    input  cnk_edge_t i_window_low,
    input  cnk_edge_t i_window_high,
    output logic      o_row_end,
    output logic      o_old_pending,

    // Issue control
    input  logic           i_hold,
    input  logic           i_yield,
    input  cnk_bank_mask_t i_fill_bank,
    input  cnk_rowcnt_t    i_rows_written,
    output logic           o_pair_start,

    // Bank reads
    output cnk_bank_mask_t  o_req,
    output cnk_bank_addr_t  o_addr,
    output cnk_rect_issue_t o_issue
);

  typedef struct packed {
    cnk_bank_mask_t need;
    cnk_bank_addr_t addr;
    cnk_rect_tap_t  tap;
    cnk_row_t       low_row;
    cnk_row_t       high_row;
  } read_t;

  // Input skid
  logic                 skid_valid;
  cnk_pos_t             skid_pos;
  logic                 take;

  // Decode stage
  logic                 dec_valid_r;
  cnk_rect_dec_t  [1:0] dec_r;
  logic                 dec_tag_r;
  logic                 dec_move;
  logic                 dec_free;

  // Address stage
  read_t          [1:0] read_in;
  logic                 conflict_in;
  logic                 addr_valid_r;
  read_t          [1:0] read_r;
  logic                 conflict_r;
  logic                 addr_tag_r;
  logic                 addr_move;
  logic                 addr_free;

  // Issue stage
  logic                 issue_valid_r;
  read_t          [1:0] issue_r;
  logic                 issue_conflict_r;
  logic                 issue_tag_r;
  logic                 second_r;
  cnk_bank_mask_t       phase_need;
  cnk_bank_addr_t       phase_addr;
  logic                 blocked;
  logic                 fire;
  logic                 done;
  logic                 issue_free;

  cnk_skid #(
      .WIDTH($bits(cnk_pos_t))
  ) u_pos_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_valid(i_pos_valid),
      .o_ready(o_pos_ready),
      .i_data (i_pos),
      .o_valid(skid_valid),
      .i_ready(take),
      .o_data (skid_pos)
  );

  // Image and window check of one position
  function automatic cnk_rect_dec_t decode(cnk_coord_t qu, cnk_coord_t qv, cnk_col_t width,
                                           cnk_row_t height, cnk_edge_t window_low,
                                           cnk_edge_t window_high);
    logic signed   [EDGE_W-1:0] u_int;
    logic signed   [EDGE_W-1:0] v_int;
    logic signed   [EDGE_W-1:0] u_far;
    logic signed   [EDGE_W-1:0] v_far;
    logic                       in_image;
    logic                       in_window;
    cnk_rect_dec_t              result;
    u_int = EDGE_W'(qu >>> COORD_FRAC);
    v_int = EDGE_W'(qv >>> COORD_FRAC);
    u_far = u_int + $signed(EDGE_W'(qu[COORD_FRAC-1:0] != '0));
    v_far = v_int + $signed(EDGE_W'(qv[COORD_FRAC-1:0] != '0));
    in_image = (u_int >= 0) && (v_int >= 0) && (u_far < $signed({2'b00, width})) &&
        (v_far < $signed({2'b00, height}));
    in_window = (v_int >= window_low) && (v_far <= window_high);
    result.flag = !(in_image && in_window);
    result.au = $unsigned(qu[COORD_FRAC-1:0]);
    result.av = $unsigned(qv[COORD_FRAC-1:0]);
    result.ui = COL_W'($unsigned(u_int));
    result.vi = ROW_W'($unsigned(v_int));
    return result;
  endfunction

  // Bank reads of one decoded position
  function automatic read_t bank_reads(cnk_rect_dec_t position);
    logic     [       1:0]             need_row;
    logic     [       1:0]             need_word;
    cnk_row_t [       1:0]             row;
    logic     [       1:0][WORD_W-1:0] word;
    logic     [WORD_W-1:0]             first_word;
    logic                              straddle;
    read_t                             result;
    first_word = position.ui[COL_W-1:BYTE_SEL_W];
    straddle   = (position.au != '0) && (position.ui[BYTE_SEL_W-1:0] == '1);
    for (int parity = 0; parity < 2; parity++) begin
      need_row[parity] = !position.flag && ((position.vi[0] == parity[0]) || (position.av != '0));
      need_word[parity] = !position.flag && ((first_word[0] == parity[0]) || straddle);
      row[parity] = (position.vi[0] == parity[0]) ? position.vi : position.vi + ROW_W'(1'b1);
      word[parity] = (first_word[0] == parity[0]) ? first_word : first_word + WORD_W'(1'b1);
    end
    for (int row_parity = 0; row_parity < 2; row_parity++) begin
      for (int word_parity = 0; word_parity < 2; word_parity++) begin
        logic [ HALF_ROW_W-1:0] half_row;
        logic [HALF_WORD_W-1:0] half_word;
        half_row = row[row_parity][SLOT_W-1:1];
        half_word = word[word_parity][WORD_W-1:1];
        result.need[bank_of(row_parity[0], word_parity[0])] = need_row[row_parity] &&
            need_word[word_parity];
        result.addr[bank_of(row_parity[0], word_parity[0])] = bank_addr_of(half_row, half_word);
      end
    end
    result.tap.flag = position.flag;
    result.tap.au = position.au;
    result.tap.av = position.av;
    result.tap.byte_sel = position.ui[BYTE_SEL_W-1:0];
    result.tap.row_parity = position.vi[0];
    result.tap.word_parity = first_word[0];
    result.low_row = position.vi;
    result.high_row = position.vi + ROW_W'(position.av != '0);
    return result;
  endfunction

  // Stage handshakes
  assign issue_free = !issue_valid_r || done;
  assign addr_move = addr_valid_r && issue_free;
  assign addr_free = !addr_valid_r || issue_free;
  assign dec_move = dec_valid_r && addr_free;
  assign dec_free = !dec_valid_r || addr_free;
  assign take = skid_valid && i_row_ready && dec_free;
  assign o_row_end = take && skid_pos.last;

  // Decode
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      dec_valid_r <= 1'b0;
      dec_tag_r   <= 1'b0;
    end else if (dec_free) begin
      dec_valid_r <= take;
      if (take) begin
        dec_tag_r <= i_row_tag;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      dec_r[0] <= decode(skid_pos.u0, skid_pos.v0, i_width, i_height, i_window_low, i_window_high);
      dec_r[1] <= decode(skid_pos.u1, skid_pos.v1, i_width, i_height, i_window_low, i_window_high);
    end
  end

  // Addresses and the pair conflict
  assign read_in[0] = bank_reads(dec_r[0]);
  assign read_in[1] = bank_reads(dec_r[1]);

  always_comb begin
    conflict_in = 1'b0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (read_in[0].need[bank] && read_in[1].need[bank]
          && read_in[0].addr[bank] != read_in[1].addr[bank]) begin
        conflict_in = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      addr_valid_r <= 1'b0;
      addr_tag_r   <= 1'b0;
    end else if (addr_free) begin
      addr_valid_r <= dec_move;
      if (dec_move) begin
        addr_tag_r <= dec_tag_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (dec_move) begin
      read_r     <= read_in;
      conflict_r <= conflict_in;
    end
  end

  // Issue
  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (!issue_conflict_r) begin
        phase_need[bank] = issue_r[0].need[bank] || issue_r[1].need[bank];
        phase_addr[bank] = issue_r[0].need[bank] ? issue_r[0].addr[bank] : issue_r[1].addr[bank];
      end else if (second_r) begin
        phase_need[bank] = issue_r[1].need[bank];
        phase_addr[bank] = issue_r[1].addr[bank];
      end else begin
        phase_need[bank] = issue_r[0].need[bank];
        phase_addr[bank] = issue_r[0].addr[bank];
      end
    end
  end

  // A new pair needs an output credit, and any read gives way to a beat buffer
  // near full when it wants the bank of the oldest beat.
  assign blocked = (!second_r && i_hold) || (i_yield && ((phase_need & i_fill_bank) != '0));
  assign fire = issue_valid_r && !blocked;
  assign done = fire && (!issue_conflict_r || second_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      issue_valid_r <= 1'b0;
      issue_tag_r   <= 1'b0;
      second_r      <= 1'b0;
    end else begin
      if (issue_free) begin
        issue_valid_r <= addr_move;
        if (addr_move) begin
          issue_tag_r <= addr_tag_r;
        end
      end
      if (done) begin
        second_r <= 1'b0;
      end else if (fire) begin
        second_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (addr_move) begin
      issue_r          <= read_r;
      issue_conflict_r <= conflict_r;
    end
  end

  assign o_req = fire ? phase_need : '0;
  assign o_addr = phase_addr;
  assign o_pair_start = fire && !second_r;

  always_comb begin
    o_issue.valid  = fire;
    o_issue.serves = !issue_conflict_r ? 2'b11 : (second_r ? 2'b10 : 2'b01);
    o_issue.tap[0] = issue_r[0].tap;
    o_issue.tap[1] = issue_r[1].tap;
  end

  assign o_old_pending = (dec_valid_r && dec_tag_r != i_row_tag)
      || (addr_valid_r && addr_tag_r != i_row_tag) || (issue_valid_r && issue_tag_r != i_row_tag);

  // Assertions
`ifndef SYNTHESIS
  for (genvar k = 0; k < 2; k++) begin : g_check
    // Every row read is written in this job and not yet reused for a later
    // row, counted in arrival order
    cnk_rowcnt_t first_order;
    cnk_rowcnt_t last_order;
    assign first_order = i_rev ? ROWCNT_W'(i_height) - ROWCNT_W'(1'b1)
        - ROWCNT_W'(issue_r[k].high_row) : ROWCNT_W'(issue_r[k].low_row);
    assign last_order = i_rev ? ROWCNT_W'(i_height) - ROWCNT_W'(1'b1)
        - ROWCNT_W'(issue_r[k].low_row) : ROWCNT_W'(issue_r[k].high_row);

    a_rows_present :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     fire && o_issue.serves[k] && issue_r[k].need != '0 |->
                     last_order < i_rows_written
                     && first_order + ROWCNT_W'(CACHE_ROWS) >= i_rows_written);
  end

  a_second_half_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) second_r |-> issue_valid_r && issue_conflict_r);

  a_take_with_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> i_row_ready);
`endif

endmodule
