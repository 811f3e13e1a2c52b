// APB4 register block of the engine. Every access completes without wait
// states, the staging registers are copied into a four-deep descriptor queue on
// D_PUSH, and the sequencer's status entries wait in a four-deep status queue
// until software pops them. The block also keeps the interrupt status, the
// error log and the ECC counter view.
module cnk_csr
  import cnk_pkg::*;
  import cnk_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // Descriptor queue head
    output logic      o_head_valid,
    output cnk_desc_t o_head_desc,
    output logic      o_head_ok,
    input  logic      i_head_pop,

    // Control to the sequencer
    output logic       o_stop,
    output logic       o_abort_req,
    output logic [7:0] o_abort_tag,

    // Status queue
    output logic        o_stat_room,
    input  logic        i_stat_push,
    input  cnk_status_t i_stat_entry,

    // Engine state
    input logic       i_busy,
    input logic       i_idle,
    input logic       i_halted,
    input logic [7:0] i_run_tag,

    // ECC counters
    input  logic [ECC_SOURCES-1:0][ECC_COUNT_W-1:0] i_ecc_corr_count,
    input  logic [ECC_SOURCES-1:0][ECC_COUNT_W-1:0] i_ecc_uncorr_count,
    input  logic                                    i_ecc_event,
    output logic                                    o_ecc_clear,

    output logic o_irq
);

  localparam int unsigned STATUS_W = $bits(cnk_status_t);
  localparam int unsigned BYTES = APB_DATA_W / 8;
  localparam int unsigned P2_REGS = P2_ENTRIES / P2_PER_REG;
  localparam int unsigned P2_REG_W = $clog2(P2_REGS);

  // Bus decode
  cnk_word_addr_t                                     word;
  logic                                               access;
  logic                                               write_access;
  logic           [   APB_DATA_W-1:0]                 strobe_mask;
  logic           [   APB_DATA_W-1:0]                 read_data;

  // Register state
  logic                                               stop_r;
  logic           [        IRQ_W-1:0]                 irq_status_r;
  logic           [        IRQ_W-1:0]                 irq_status_nxt;
  logic           [        IRQ_W-1:0]                 irq_enable_r;
  logic           [        IRQ_W-1:0]                 irq_event;
  cnk_desc_t                                          staging_r;
  cnk_desc_t                                          staging_nxt;

  // Error log
  logic                                               log_valid_r;
  cnk_cause_e                                         log_cause_r;
  logic           [              7:0]                 log_tag_r;
  cnk_addr_t                                          log_addr_r;
  logic                                               log_capture;
  logic                                               log_clear;

  // Queues
  logic                                               desc_push;
  logic                                               desc_full;
  logic           [QUEUE_COUNT_W-1:0]                 desc_count;
  logic                                               stat_pop_req;
  logic                                               stat_pop;
  logic                                               stat_full;
  logic                                               stat_empty;
  logic           [QUEUE_COUNT_W-1:0]                 stat_count;
  logic           [     STATUS_W-1:0]                 stat_head_bits;
  cnk_status_t                                        stat_head;
  logic                                               push_refused;
  logic                                               pop_refused;

  // Register windows
  logic           [  WORD_ADDR_W-1:0]                 ecc_offset;
  logic           [  WORD_ADDR_W-2:0]                 ecc_source;
  logic           [     P2_REG_W-1:0]                 p2_reg;

  // Register values as read, also the base of byte-strobe merges
  logic           [   APB_DATA_W-1:0]                 ctrl_value;
  logic           [   APB_DATA_W-1:0]                 status_value;
  logic           [   APB_DATA_W-1:0]                 size_value;
  logic           [   APB_DATA_W-1:0]                 disp_value;
  logic           [   APB_DATA_W-1:0]                 mode_value;
  logic           [   APB_DATA_W-1:0]                 cost_value;
  logic           [   APB_DATA_W-1:0]                 s_word_value;
  logic           [      P2_REGS-1:0][APB_DATA_W-1:0] p2_value;

  // Access decode
  assign o_pready = i_rst_n;
  assign access = i_rst_n & i_psel & i_penable;
  assign write_access = access & i_pwrite;
  assign word = i_paddr[APB_ADDR_W-1:2];

  for (genvar b = 0; b < BYTES; b++) begin : g_strobe
    assign strobe_mask[8*b+:8] = {8{i_pstrb[b]}};
  end

  function automatic logic [APB_DATA_W-1:0] merge(logic [APB_DATA_W-1:0] old_value,
                                                  logic [APB_DATA_W-1:0] new_value,
                                                  logic [APB_DATA_W-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // Refused requests
  assign push_refused = write_access & (word == REG_D_PUSH) & desc_full;
  assign pop_refused = write_access & (word == REG_S_POP) & stat_empty;
  assign o_pslverr = push_refused | pop_refused;

  // Actions
  assign desc_push = write_access & (word == REG_D_PUSH);
  assign stat_pop_req = write_access & (word == REG_S_POP);
  assign stat_pop = stat_pop_req & ~stat_empty;
  assign o_abort_req = write_access & (word == REG_ABORT) & i_pstrb[0];
  assign o_abort_tag = i_pwdata[7:0];
  assign o_ecc_clear = write_access & (word == REG_ECC_CLEAR) & i_pstrb[0] & i_pwdata[0];
  assign log_clear = write_access & (word == REG_ERR_CLEAR) & i_pstrb[0] & i_pwdata[0];

  // Readable views
  assign ctrl_value = APB_DATA_W'(stop_r) << CTRL_STOP;
  assign status_value = (APB_DATA_W'(i_busy) << STATUS_BUSY) |
      (APB_DATA_W'(i_idle) << STATUS_IDLE) |
      (APB_DATA_W'(i_halted) << STATUS_HALTED) |
      (APB_DATA_W'(desc_count) << STATUS_DESC_COUNT_LSB) |
      (APB_DATA_W'(stat_count) << STATUS_STAT_COUNT_LSB) |
      (APB_DATA_W'(i_run_tag) << STATUS_RUN_TAG_LSB);
  assign size_value = APB_DATA_W'(staging_r.width) |
      (APB_DATA_W'(staging_r.height) << SIZE_HEIGHT_LSB);
  assign disp_value = APB_DATA_W'(staging_r.dmin) |
      (APB_DATA_W'(staging_r.groups) << DISP_GROUPS_LSB) |
      (APB_DATA_W'(staging_r.default_start) << DISP_DEFAULT_START_LSB);
  assign mode_value = (APB_DATA_W'(staging_r.subpix_en) << MODE_SUBPIX) |
      (APB_DATA_W'(staging_r.uniq_en) << MODE_UNIQ) |
      (APB_DATA_W'(staging_r.lr_en) << MODE_LR) |
      (APB_DATA_W'(staging_r.median_en) << MODE_MEDIAN) |
      (APB_DATA_W'(staging_r.conf_en) << MODE_CONF) |
      (APB_DATA_W'(staging_r.eight_path) << MODE_EIGHT_PATH) |
      (APB_DATA_W'(staging_r.coarse_fine) << MODE_COARSE_FINE) |
      (APB_DATA_W'(staging_r.uniq_ratio) << MODE_UNIQ_RATIO_LSB) |
      (APB_DATA_W'(staging_r.lr_thresh) << MODE_LR_THRESH_LSB) |
      (APB_DATA_W'(staging_r.conf_shift) << MODE_CONF_SHIFT_LSB);
  assign cost_value = APB_DATA_W'(staging_r.weight_census) |
      (APB_DATA_W'(staging_r.weight_sad) << COST_WS_LSB) |
      (APB_DATA_W'(staging_r.cost_shift) << COST_SHIFT_LSB);

  for (genvar n = 0; n < P2_REGS; n++) begin : g_p2_value
    for (genvar b = 0; b < P2_PER_REG; b++) begin : g_byte
      assign p2_value[n][8*b+:8] = staging_r.p2[P2_PER_REG*n+b];
    end
  end

  assign stat_head = cnk_status_t'(stat_head_bits);
  assign s_word_value = (APB_DATA_W'(1'b1) << S_WORD_VALID) |
      (APB_DATA_W'(stat_head.guide_mismatch) << S_WORD_GUIDE_MISMATCH) |
      (APB_DATA_W'(stat_head.coarse_fine) << S_WORD_COARSE_FINE) |
      (APB_DATA_W'(stat_head.eight_path) << S_WORD_EIGHT_PATH) |
      (APB_DATA_W'(stat_head.rec_mismatch) << S_WORD_REC_MISMATCH) |
      (APB_DATA_W'(stat_head.abort_applied) << S_WORD_ABORTED) |
      (APB_DATA_W'(stat_head.corrupt) << S_WORD_CORRUPT) |
      (APB_DATA_W'(stat_head.cause) << S_WORD_CAUSE_LSB) |
      APB_DATA_W'(stat_head.tag);

  // P2 register and ECC counter windows
  assign p2_reg = P2_REG_W'(word - REG_D_P2_0);
  assign ecc_offset = word - REG_ECC_FIRST;
  assign ecc_source = ecc_offset[WORD_ADDR_W-1:1];

  // Read mux
  always_comb begin
    read_data = '0;
    case (word)
      REG_ID: read_data = CNK_ID;
      REG_VERSION: read_data = CNK_VERSION;
      REG_FEATURES: read_data = APB_DATA_W'(FEATURES_BUILT);
      REG_CTRL: read_data = ctrl_value;
      REG_STATUS: read_data = status_value;
      REG_IRQ_STATUS: read_data = APB_DATA_W'(irq_status_r);
      REG_IRQ_ENABLE: read_data = APB_DATA_W'(irq_enable_r);
      REG_ERR_CAUSE: begin
        read_data = (APB_DATA_W'(log_valid_r) << ERR_CAUSE_VALID) |
            (APB_DATA_W'(log_tag_r) << ERR_CAUSE_TAG_LSB) |
            APB_DATA_W'(log_cause_r);
      end
      REG_ERR_ADDR: read_data = log_addr_r;
      REG_D_TAG: read_data = APB_DATA_W'(staging_r.tag);
      REG_D_SIZE: read_data = size_value;
      REG_D_DISP: read_data = disp_value;
      REG_D_MODE: read_data = mode_value;
      REG_D_COST: read_data = cost_value;
      REG_D_P1: read_data = APB_DATA_W'(staging_r.p1);
      REG_D_P2_0: read_data = p2_value[0];
      REG_D_P2_1: read_data = p2_value[1];
      REG_D_P2_2: read_data = p2_value[2];
      REG_D_P2_3: read_data = p2_value[3];
      REG_D_LEFT_BASE: read_data = staging_r.left_base;
      REG_D_LEFT_STRIDE: read_data = staging_r.left_stride;
      REG_D_RIGHT_BASE: read_data = staging_r.right_base;
      REG_D_RIGHT_STRIDE: read_data = staging_r.right_stride;
      REG_D_LMESH_BASE: read_data = staging_r.lmesh_base;
      REG_D_LMESH_STRIDE: read_data = staging_r.lmesh_stride;
      REG_D_RMESH_BASE: read_data = staging_r.rmesh_base;
      REG_D_RMESH_STRIDE: read_data = staging_r.rmesh_stride;
      REG_D_MAP_BASE: read_data = staging_r.map_base;
      REG_D_MAP_STRIDE: read_data = staging_r.map_stride;
      REG_D_HIST_BASE: read_data = staging_r.hist_base;
      REG_D_WATCHDOG: read_data = staging_r.watchdog;
      REG_D_SCRATCH_BASE: read_data = staging_r.scratch_base;
      REG_D_SCRATCH_STRIDE: read_data = staging_r.scratch_stride;
      REG_S_WORD: read_data = stat_empty ? '0 : s_word_value;
      REG_S_ERR_ADDR: read_data = stat_empty ? '0 : stat_head.err_addr;
      REG_S_CRC_LEFT: read_data = stat_empty ? '0 : stat_head.crc_left;
      REG_S_CRC_RIGHT: read_data = stat_empty ? '0 : stat_head.crc_right;
      REG_S_CRC_MAP: read_data = stat_empty ? '0 : stat_head.crc_map;
      REG_S_CYCLES: read_data = stat_empty ? '0 : stat_head.cycles;
      default: begin
        if (word >= REG_ECC_FIRST && word <= REG_ECC_LAST) begin
          read_data = ecc_offset[0] ? APB_DATA_W'(i_ecc_uncorr_count[ecc_source]) :
              APB_DATA_W'(i_ecc_corr_count[ecc_source]);
        end
      end
    endcase
  end

  assign o_prdata = (i_psel & ~i_pwrite) ? read_data : '0;

  // Staging writes
  always_comb begin
    logic [APB_DATA_W-1:0] merged;
    staging_nxt = staging_r;
    merged = '0;
    if (write_access) begin
      case (word)
        REG_D_TAG: begin
          merged = merge(APB_DATA_W'(staging_r.tag), i_pwdata, strobe_mask);
          staging_nxt.tag = merged[7:0];
        end
        REG_D_SIZE: begin
          merged = merge(size_value, i_pwdata, strobe_mask);
          staging_nxt.width = merged[COL_W-1:0];
          staging_nxt.height = merged[SIZE_HEIGHT_LSB+:ROW_W];
        end
        REG_D_DISP: begin
          merged = merge(disp_value, i_pwdata, strobe_mask);
          staging_nxt.dmin = merged[DINT_W-1:0];
          staging_nxt.groups = merged[DISP_GROUPS_LSB+:GROUP_W];
          staging_nxt.default_start = merged[DISP_DEFAULT_START_LSB+:START_W];
        end
        REG_D_MODE: begin
          merged = merge(mode_value, i_pwdata, strobe_mask);
          staging_nxt.subpix_en = merged[MODE_SUBPIX];
          staging_nxt.uniq_en = merged[MODE_UNIQ];
          staging_nxt.lr_en = merged[MODE_LR];
          staging_nxt.median_en = merged[MODE_MEDIAN];
          staging_nxt.conf_en = merged[MODE_CONF];
          staging_nxt.eight_path = merged[MODE_EIGHT_PATH];
          staging_nxt.coarse_fine = merged[MODE_COARSE_FINE];
          staging_nxt.uniq_ratio = merged[MODE_UNIQ_RATIO_LSB+:4];
          staging_nxt.lr_thresh = merged[MODE_LR_THRESH_LSB+:2];
          staging_nxt.conf_shift = merged[MODE_CONF_SHIFT_LSB+:4];
        end
        REG_D_COST: begin
          merged = merge(cost_value, i_pwdata, strobe_mask);
          staging_nxt.weight_census = merged[WEIGHT_W-1:0];
          staging_nxt.weight_sad = merged[COST_WS_LSB+:WEIGHT_W];
          staging_nxt.cost_shift = merged[COST_SHIFT_LSB+:SHIFT_W];
        end
        REG_D_P1: begin
          merged = merge(APB_DATA_W'(staging_r.p1), i_pwdata, strobe_mask);
          staging_nxt.p1 = merged[COST_W-1:0];
        end
        REG_D_P2_0, REG_D_P2_1, REG_D_P2_2, REG_D_P2_3: begin
          merged = merge(p2_value[p2_reg], i_pwdata, strobe_mask);
          for (int b = 0; b < P2_PER_REG; b++) begin
            staging_nxt.p2[P2_PER_REG*p2_reg+b] = merged[8*b+:8];
          end
        end
        REG_D_LEFT_BASE: staging_nxt.left_base = merge(staging_r.left_base, i_pwdata, strobe_mask);
        REG_D_LEFT_STRIDE: begin
          staging_nxt.left_stride = merge(staging_r.left_stride, i_pwdata, strobe_mask);
        end
        REG_D_RIGHT_BASE: begin
          staging_nxt.right_base = merge(staging_r.right_base, i_pwdata, strobe_mask);
        end
        REG_D_RIGHT_STRIDE: begin
          staging_nxt.right_stride = merge(staging_r.right_stride, i_pwdata, strobe_mask);
        end
        REG_D_LMESH_BASE: begin
          staging_nxt.lmesh_base = merge(staging_r.lmesh_base, i_pwdata, strobe_mask);
        end
        REG_D_LMESH_STRIDE: begin
          staging_nxt.lmesh_stride = merge(staging_r.lmesh_stride, i_pwdata, strobe_mask);
        end
        REG_D_RMESH_BASE: begin
          staging_nxt.rmesh_base = merge(staging_r.rmesh_base, i_pwdata, strobe_mask);
        end
        REG_D_RMESH_STRIDE: begin
          staging_nxt.rmesh_stride = merge(staging_r.rmesh_stride, i_pwdata, strobe_mask);
        end
        REG_D_MAP_BASE: staging_nxt.map_base = merge(staging_r.map_base, i_pwdata, strobe_mask);
        REG_D_MAP_STRIDE: begin
          staging_nxt.map_stride = merge(staging_r.map_stride, i_pwdata, strobe_mask);
        end
        REG_D_HIST_BASE: begin
          staging_nxt.hist_base = merge(staging_r.hist_base, i_pwdata, strobe_mask);
        end
        REG_D_WATCHDOG: staging_nxt.watchdog = merge(staging_r.watchdog, i_pwdata, strobe_mask);
        REG_D_SCRATCH_BASE: begin
          staging_nxt.scratch_base = merge(staging_r.scratch_base, i_pwdata, strobe_mask);
        end
        REG_D_SCRATCH_STRIDE: begin
          staging_nxt.scratch_stride = merge(staging_r.scratch_stride, i_pwdata, strobe_mask);
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staging_r <= '0;
    end else begin
      staging_r <= staging_nxt;
    end
  end

  // Control and interrupt enable
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_r <= 1'b0;
      irq_enable_r <= '0;
    end else if (write_access && i_pstrb[0]) begin
      if (word == REG_CTRL) begin
        stop_r <= i_pwdata[CTRL_STOP];
      end
      if (word == REG_IRQ_ENABLE) begin
        irq_enable_r <= i_pwdata[IRQ_W-1:0];
      end
    end
  end

  assign o_stop = stop_r;

  // Interrupt status, a new event beats a clear of the same bit
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_DONE] = i_stat_push;
    irq_event[IRQ_ERROR] = i_stat_push & ((i_stat_entry.cause != CAUSE_OK) | i_stat_entry.corrupt);
    irq_event[IRQ_FATAL] = i_stat_push & (i_stat_entry.cause == CAUSE_DRAIN_TIMEOUT);
    irq_event[IRQ_OVERFLOW] = o_pslverr;
    irq_event[IRQ_ECC] = i_ecc_event;

    irq_status_nxt = irq_status_r;
    if (write_access && word == REG_IRQ_STATUS && i_pstrb[0]) begin
      irq_status_nxt = irq_status_r & ~i_pwdata[IRQ_W-1:0];
    end
    irq_status_nxt = irq_status_nxt | irq_event;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
    end else begin
      irq_status_r <= irq_status_nxt;
    end
  end

  assign o_irq = |(irq_status_r & irq_enable_r);

  // Error log, a new entry beats ERR_CLEAR
  assign log_capture = i_stat_push & (i_stat_entry.cause != CAUSE_OK) & (~log_valid_r | log_clear);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_valid_r <= 1'b0;
      log_cause_r <= CAUSE_OK;
      log_tag_r   <= '0;
      log_addr_r  <= '0;
    end else if (log_capture) begin
      log_valid_r <= 1'b1;
      log_cause_r <= i_stat_entry.cause;
      log_tag_r   <= i_stat_entry.tag;
      log_addr_r  <= i_stat_entry.err_addr;
    end else if (log_clear) begin
      log_valid_r <= 1'b0;
      log_cause_r <= CAUSE_OK;
      log_tag_r   <= '0;
      log_addr_r  <= '0;
    end
  end

  // Descriptor queue
  cnk_csr_desc_queue #(
      .DEPTH(DESC_QUEUE_DEPTH)
  ) u_desc_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (desc_push),
      .i_desc      (staging_r),
      .o_full      (desc_full),
      .o_count     (desc_count),
      .o_head_valid(o_head_valid),
      .o_head_desc (o_head_desc),
      .o_head_ok   (o_head_ok),
      .i_pop       (i_head_pop)
  );

  // Status queue
  cnk_fifo #(
      .WIDTH(STATUS_W),
      .DEPTH(STAT_QUEUE_DEPTH)
  ) u_stat_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (i_stat_push),
      .i_wdata(i_stat_entry),
      .o_full (stat_full),
      .i_pop  (stat_pop),
      .o_rdata(stat_head_bits),
      .o_empty(stat_empty),
      .o_count(stat_count)
  );

  assign o_stat_room = ~stat_full;

  // Not used by this block
  logic unused_inputs;
  assign unused_inputs = ^{i_pprot, i_paddr[1:0]};

  // Assertions
`ifndef SYNTHESIS
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready);

  a_apb_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_psel && !i_penable |=> i_psel && i_penable && $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ));

  a_apb_one_access_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && i_penable |=> !i_penable);

  a_slverr_in_access :
  assert property (@(posedge i_clk) o_pslverr |-> access);

  a_abort_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_abort_req |=> !o_abort_req);

  a_stat_push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stat_push |-> !stat_full);

  a_ecc_event_sets_irq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ecc_event |=> irq_status_r[IRQ_ECC]);

  a_head_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_pop |-> o_head_valid);

`endif

endmodule
