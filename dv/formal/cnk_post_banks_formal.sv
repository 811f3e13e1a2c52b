// Proof harness of the row bank ownership in cnk_post: between the claim and
// the release of a bank only its row's lane writes it, word by word in order,
// the emitters read only words that row has written, and a bank is released
// only when no emitter will read its row again. The script names the
// left-right check, the median network, the guide rule, the row array RAMs and
// the RAMs of the input queues as cut points, but read_slang elaborates flat,
// so they stay in the proof.
module cnk_post_banks_formal
  import cnk_pkg::*;
  import cnk_post_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input cnk_desc_t             i_desc,
    input logic                  i_start,
    input logic                  i_clear,
    input logic                  i_coarse,
    input cnk_disp_t             i_disp,
    input cnk_rwin_t [LANES-1:0] i_rwin,
    input logic                  i_opix_ready
);

  logic         [LANES-1:0] credit;
  logic                     opix_valid;
  cnk_opix_t                opix;
  cnk_ecc_evt_t             ecc;

  cnk_post u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_desc      (i_desc),
      .i_start     (i_start),
      .i_clear     (i_clear),
      .i_coarse    (i_coarse),
      .i_disp      (i_disp),
      .i_rwin      (i_rwin),
      .o_credit    (credit),
      .o_opix_valid(opix_valid),
      .i_opix_ready(i_opix_ready),
      .o_opix      (opix),
      .o_ecc       (ecc)
  );

  // Reset in the first cycle, free afterwards
  logic first_cycle = 1'b1;
  always_ff @(posedge i_clk) first_cycle <= 1'b0;

  // Pixels of each lane in row order, within the lane's credits
  localparam int unsigned CREDIT_W = $clog2(POST_CREDITS + 1);

  cnk_row_t [LANES-1:0] push_row_r;
  cnk_col_t [LANES-1:0] push_col_r;
  logic [LANES-1:0][CREDIT_W-1:0] held_r;
  logic restart;

  assign restart = !i_rst_n || i_clear || i_start;

  always_ff @(posedge i_clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (restart) begin
        push_row_r[lane] <= cnk_row_t'(lane);
        push_col_r[lane] <= '0;
        held_r[lane] <= '0;
      end else begin
        if (i_disp.valid && i_disp.lane == lane[0]) begin
          if (push_col_r[lane] == i_desc.width - cnk_col_t'(1)) begin
            push_row_r[lane] <= push_row_r[lane] + cnk_row_t'(LANES);
            push_col_r[lane] <= '0;
          end else begin
            push_col_r[lane] <= push_col_r[lane] + cnk_col_t'(1);
          end
        end
        held_r[lane] <= held_r[lane] + CREDIT_W'(i_disp.valid && i_disp.lane == lane[0])
            - CREDIT_W'(credit[lane]);
      end
    end
  end

  // The descriptor changes only between a clear and the next start, as the
  // sequencer loads it after clearing the datapath
  cnk_desc_t desc_r;
  logic coarse_r;
  logic window_en;
  logic cleared_r;

  assign window_en = i_desc.median_en || i_coarse;

  always_ff @(posedge i_clk) begin
    desc_r   <= i_desc;
    coarse_r <= i_coarse;
    if (!i_rst_n || i_clear) begin
      cleared_r <= 1'b1;
    end else if (i_start) begin
      cleared_r <= 1'b0;
    end
  end

  always_comb begin
    if (first_cycle) begin
      assume (!i_rst_n);
    end
    assume (first_cycle || cleared_r || (i_desc == desc_r && i_coarse == coarse_r));
    assume (!i_start || cleared_r);
    assume (i_desc.width >= cnk_col_t'(MIN_WIDTH) && i_desc.width <= cnk_col_t'(24));
    assume (i_desc.width[SLOT_W-1:0] == '0);
    assume (i_desc.height >= cnk_row_t'(1) && i_desc.height <= cnk_row_t'(12));
    assume (!(i_start && i_clear));
    if (i_disp.valid) begin
      assume (i_disp.row == push_row_r[i_disp.lane] && i_disp.col == push_col_r[i_disp.lane]);
      assume (i_disp.row < i_desc.height && i_disp.lane == i_disp.row[0]);
      assume (32'(held_r[i_disp.lane]) < POST_CREDITS);
    end
  end

  // Ownership of every bank
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    localparam int unsigned OWNER = bank % LANES;
    localparam int unsigned OTHER = 1 - OWNER;
    logic busy;
    cnk_row_t row;
    logic [BANK_COUNT_W-1:0] written;
    logic write;
    logic claim;
    logic release_now;

    assign busy = u_dut.bank_busy[bank];
    assign row = u_dut.bank_row[bank];
    assign written = u_dut.bank_written[bank];
    assign write = u_dut.bank_write[bank];
    assign claim = u_dut.bank_claim[bank];
    assign release_now = u_dut.bank_release[bank];

    always_comb begin
      if (i_rst_n && !first_cycle && !i_clear && !i_start) begin
        a_claim_free : assert (!claim || !busy);
        a_write_owned :
        assert (!write || (busy && written < u_dut.words
                                && BANK_COUNT_W'(u_dut.fill_write_addr[OWNER]) == written));
        a_release_unread :
        assert (!release_now || (u_dut.fetch_row[OWNER] > row
                                   && (!window_en || row + cnk_row_t'(1) >= i_desc.height
                                   || u_dut.fetch_row[OTHER] > row + cnk_row_t'(1))));
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          if (u_dut.emit_grant[lane] && u_dut.emit_read_bank[lane] == BANK_SEL_W'(bank)) begin
            assert (busy && BANK_COUNT_W'(u_dut.emit_read_addr[lane]) < written);
          end
        end
      end
    end
  end

  // Induction helpers: each lane's fill position against its banks
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic claimed;
    logic active;
    cnk_row_t row;
    cnk_col_t col;
    logic write;
    logic [BANK_SEL_W-1:0] write_bank;
    logic [BANK_COUNT_W-1:0] write_addr;
    logic [BANK_SEL_W-1:0] bank;
    logic pending_here;

    assign claimed = u_dut.g_fill[lane].u_fill.claimed_r;
    assign active = u_dut.g_fill[lane].u_fill.active;
    assign row = u_dut.g_fill[lane].u_fill.row_r;
    assign col = u_dut.g_fill[lane].u_fill.col_r;
    assign write = u_dut.g_fill[lane].u_fill.write_r;
    assign write_bank = u_dut.g_fill[lane].u_fill.write_bank_r;
    assign write_addr = BANK_COUNT_W'(u_dut.g_fill[lane].u_fill.write_addr_r);
    assign bank = row[BANK_SEL_W-1:0];
    assign pending_here = write && write_bank == bank;

    always_comb begin
      if (i_rst_n && !first_cycle) begin
        h_cleared :
        assert (!cleared_r || (!u_dut.g_fill[lane].u_fill.running_r && !claimed && !write
                                           && row == cnk_row_t'(lane) && col == '0
                                           && u_dut.bank_busy == '0));
        h_lane_row : assert (row[0] == lane[0] && col < i_desc.width && (claimed || col == '0));
        h_claimed_active : assert (!claimed || active);
        h_claim_match :
        assert (!active || claimed == (u_dut.bank_busy[bank] && u_dut.bank_row[bank] == row));
        h_unclaimed_write :
        assert (claimed || !write || u_dut.bank_row[write_bank] + cnk_row_t'(LANES) == row);
        if (claimed) begin
          h_claimed_bank :
          assert (u_dut.bank_busy[bank] && u_dut.bank_row[bank] == row
                                   && 32'(u_dut.bank_written[bank]) + 32'(pending_here)
                                   == 32'(col >> SLOT_W));
        end
        if (write) begin
          h_write_bank :
          assert (u_dut.bank_busy[write_bank] && write_bank[0] == lane[0]
                                 && u_dut.bank_written[write_bank] == write_addr
                                 && write_addr < u_dut.words
                                 && u_dut.bank_row[write_bank][BANK_SEL_W-1:0] == write_bank);
          h_write_row :
          assert (u_dut.bank_row[write_bank] == row
                                || u_dut.bank_row[write_bank] + cnk_row_t'(LANES) == row);
          h_write_last :
          assert (u_dut.bank_row[write_bank] == row
                                 || write_addr + BANK_COUNT_W'(1'b1) == u_dut.words);
        end
      end
    end
  end

  // Each emitter stays behind the writers of the rows it reads
  for (genvar lane = 0; lane < LANES; lane++) begin : g_emit_helper
    cnk_row_t read_row;
    logic [BANK_COUNT_W-1:0] read_word;
    logic [PART_W-1:0] read_part;
    logic [BANK_SEL_W-1:0] bank;
    logic holds_row;

    assign read_row = u_dut.g_emit[lane].u_emit.read_row_r;
    assign read_word = BANK_COUNT_W'(u_dut.g_emit[lane].u_emit.read_word_r);
    assign read_part = u_dut.g_emit[lane].u_emit.read_part_r;
    assign bank = read_row[BANK_SEL_W-1:0];
    assign holds_row = u_dut.bank_busy[bank] && u_dut.bank_row[bank] == read_row;

    always_comb begin
      if (i_rst_n && !first_cycle) begin
        h_emit_lane : assert (read_row[0] == lane[0] && read_word < u_dut.words);
        h_emit_behind : assert (read_row <= u_dut.g_fill[lane].u_fill.row_r);
        h_emit_cleared :
        assert (!cleared_r || (read_row == cnk_row_t'(lane) && read_word == '0
                                 && read_part == PART_W'(PART_UP)
                                 && !u_dut.g_emit[lane].u_emit.running_r));
        h_running :
        assert (u_dut.g_emit[lane].u_emit.running_r == !cleared_r
                            && u_dut.g_fill[lane].u_fill.running_r == !cleared_r);
        h_rows_bounded :
        assert (read_row <= i_desc.height + cnk_row_t'(1)
                                 && u_dut.g_fill[lane].u_fill.row_r <= i_desc.height + cnk_row_t'(1));
        h_emit_part :
        assert (read_part <= PART_W'(PART_DOWN) && (window_en || read_part == PART_W'(PART_UP)));
        if (read_row < i_desc.height) begin
          if (holds_row) begin
            h_emit_written : assert (read_word <= u_dut.bank_written[bank]);
            h_emit_middle_read :
            assert (!(window_en && read_part == PART_W'(PART_DOWN))
                                         || read_word < u_dut.bank_written[bank]);
          end else begin
            h_emit_waiting :
            assert (read_word == '0 && (!window_en || read_part <= PART_W'(PART_MID)));
          end
        end
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_helper
    localparam int unsigned OWNER = bank % LANES;
    cnk_row_t fill_row;
    logic pending;
    assign fill_row = u_dut.g_fill[OWNER].u_fill.row_r;
    assign pending = u_dut.g_fill[OWNER].u_fill.write_r
        && u_dut.g_fill[OWNER].u_fill.write_bank_r == BANK_SEL_W'(bank);
    always_comb begin
      if (i_rst_n && !first_cycle && u_dut.bank_busy[bank]) begin
        h_bank_row :
        assert (u_dut.bank_row[bank][BANK_SEL_W-1:0] == BANK_SEL_W'(bank)
                             && u_dut.bank_row[bank] <= fill_row
                             && u_dut.bank_row[bank] < i_desc.height);
        h_bank_count : assert (u_dut.bank_written[bank] <= u_dut.words);
        if (u_dut.bank_row[bank] != fill_row) begin
          h_bank_done : assert (32'(u_dut.bank_written[bank]) + 32'(pending) == 32'(u_dut.words));
        end
      end
    end
  end

  // Only one lane reaches the row array in a cycle
  always_comb begin
    if (i_rst_n && !first_cycle) begin
      a_one_access :
      assert (32'(u_dut.fill_grant[0]) + 32'(u_dut.fill_grant[1]) + 32'(u_dut.emit_grant[0])
                             + 32'(u_dut.emit_grant[1]) <= 1);
    end
  end

endmodule
