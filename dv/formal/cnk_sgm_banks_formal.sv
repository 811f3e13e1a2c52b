// Proof harness of the path buffer banks of cnk_sgm: no group bank and no
// row-minimum RAM of an upper path is read and written in the same cycle. The
// groups come on phase G mod 3 of a free slot phase, and everything else of
// i_dsi is free in every cycle, the window start included.
module cnk_sgm_banks_formal
  import cnk_pkg::*;
  import cnk_sgm_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_start,
    input logic                       i_clear,
    input cnk_desc_t                  i_desc,
    input cnk_dsi_out_t               i_dsi,
    input logic         [GROUP_W-1:0] i_phase
);

  localparam int unsigned UPPER_FIRST = PATH_UP_LEFT;
  localparam logic [GROUP_W-1:0] LAST_PHASE = GROUP_W'(MAX_GROUPS - 1);

  cnk_sgm_out_t sgm;
  cnk_wb_t [LANES-1:0] wb;
  cnk_ecc_evt_t ecc;

  cnk_sgm u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_desc (i_desc),
      .i_start(i_start),
      .i_clear(i_clear),
      .i_dsi  (i_dsi),
      .o_sgm  (sgm),
      .o_wb   (wb),
      .o_ecc  (ecc)
  );

  // Reset in the first cycle, free afterwards
  logic first_cycle = 1'b1;
  always_ff @(posedge i_clk) first_cycle <= 1'b0;

  // Job and slot phase. The phase of the first slot is free at every start.
  logic running_r;
  logic [GROUP_W-1:0] phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      running_r <= 1'b0;
      phase_r   <= '0;
    end else if (i_start) begin
      running_r <= 1'b1;
      phase_r   <= i_phase;
    end else begin
      phase_r <= (phase_r == LAST_PHASE) ? '0 : phase_r + 1'b1;
    end
  end

  // Job contract. The descriptor is free, because cnk_sgm takes its fields
  // only at the start, and a slot may be empty or cut short anywhere.
  always_comb begin
    if (first_cycle) begin
      assume (!i_rst_n);
    end
    assume (!i_start || (!running_r && !i_clear));
    assume (32'(i_phase) < MAX_GROUPS);
    assume (!i_dsi.valid || (running_r && !i_start && i_dsi.group == phase_r));
  end

  // Phase of a group that entered the given number of cycles ago
  function automatic logic [GROUP_W-1:0] phase_before(int unsigned cycles);
    return GROUP_W'((32'(phase_r) + MAX_GROUPS - (cycles % MAX_GROUPS)) % MAX_GROUPS);
  endfunction

  // No bank read and written in one cycle
  logic [PATHS-1:UPPER_FIRST][MAX_GROUPS-1:0] bank_rd;
  logic [PATHS-1:UPPER_FIRST][MAX_GROUPS-1:0] bank_wr;
  logic [PATHS-1:UPPER_FIRST] min_rd;
  logic [PATHS-1:UPPER_FIRST] min_wr;
  logic [PATHS-1:UPPER_FIRST][MAX_GROUPS-1:0] wr_bank;

  for (genvar path = UPPER_FIRST; path < PATHS; path++) begin : g_path
    for (genvar bank = 0; bank < MAX_GROUPS; bank++) begin : g_bank
      assign bank_rd[path][bank] = u_dut.g_buf[path].u_pbuf.g_bank[bank].bank_rd;
      assign bank_wr[path][bank] = u_dut.g_buf[path].u_pbuf.g_bank[bank].bank_wr;
    end
    assign min_rd[path]  = u_dut.g_buf[path].u_pbuf.i_min_rd_req;
    assign min_wr[path]  = u_dut.g_buf[path].u_pbuf.i_min_wr_req;
    assign wr_bank[path] = u_dut.g_buf[path].u_pbuf.wr_bank_r;
  end

  always_comb begin
    if (i_rst_n && !first_cycle) begin
      a_bank_rule : assert ((bank_rd & bank_wr) == '0);
      a_min_rule : assert ((min_rd & min_wr) == '0);
    end
  end

  // Induction helpers
  //
  // Every group in the control pipeline carries the phase it entered on,
  // and the registered write enables follow the stage that requested them.
  logic stages_ok;
  logic writes_ok;

  always_comb begin
    stages_ok = 1'b1;
    for (int unsigned stage = 1; stage <= CTRL_STAGES; stage++) begin
      if (u_dut.ctrl_r[stage].valid && (!running_r || u_dut.ctrl_r[stage].group != phase_before(
              stage
          ))) begin
        stages_ok = 1'b0;
      end
    end
    writes_ok = 1'b1;
    for (int unsigned path = UPPER_FIRST; path < PATHS; path++) begin
      for (int unsigned bank = 0; bank < MAX_GROUPS; bank++) begin
        if (wr_bank[path][bank]
            && (!u_dut.ctrl_r[STAGE_WRITE].valid
                || u_dut.ctrl_r[STAGE_WRITE].group != GROUP_W'(bank))) begin
          writes_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (i_rst_n && !first_cycle) begin
      h_phase : assert (32'(phase_r) < MAX_GROUPS);
      h_stages : assert (stages_ok);
      h_writes : assert (writes_ok);
    end
  end

endmodule
