// Pipelined restoring divider, one quotient bit per stage, most significant
// bit first. The caller keeps the numerator below the divisor times
// 2^QUOTIENT_W, so the quotient always fits, and the numerator is wide enough
// to hold the divisor at its largest shift.
module cnk_sel_divider
  import cnk_sel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input  logic                  i_valid,
    input  logic [   NUMER_W-1:0] i_numer,
    input  logic [ DIVISOR_W-1:0] i_divisor,
    output logic                  o_valid,
    output logic [QUOTIENT_W-1:0] o_quotient
);

  localparam int unsigned STAGES = QUOTIENT_W;

  typedef struct packed {
    logic [NUMER_W-1:0] remainder;
    logic [DIVISOR_W-1:0] divisor;
    logic [QUOTIENT_W-1:0] quotient;
  } step_t;

  step_t [STAGES:0] step;
  step_t [STAGES:1] step_r;
  logic  [STAGES:1] valid_r;

  assign step[0] = '{remainder: i_numer, divisor: i_divisor, quotient: '0};

  // Quotient bit STAGES - stage in each stage
  for (genvar stage = 1; stage <= STAGES; stage++) begin : g_stage
    localparam int unsigned BIT = STAGES - stage;

    logic  [NUMER_W-1:0] shifted;
    logic                fits;
    step_t               next;

    assign shifted = NUMER_W'(step[stage-1].divisor) << BIT;
    assign fits    = step[stage-1].remainder >= shifted;

    always_comb begin
      next = step[stage-1];
      next.quotient[BIT] = fits;
      if (fits) begin
        next.remainder = step[stage-1].remainder - shifted;
      end
    end

    always_ff @(posedge i_clk) begin
      step_r[stage] <= next;
    end

    assign step[stage] = step_r[stage];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], i_valid};
    end
  end

  assign o_valid    = valid_r[STAGES];
  assign o_quotient = step[STAGES].quotient;

  // Assertions
`ifndef SYNTHESIS
  // i_rst_n of the last STAGES cycles
  logic [STAGES:1] sva_rst_n_r;

  always_ff @(posedge i_clk) begin
    sva_rst_n_r <= {sva_rst_n_r[STAGES-1:1], i_rst_n};
  end

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   (&sva_rst_n_r) && o_valid |-> $past(
      i_valid, STAGES
  ));

  a_quotient_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   (&sva_rst_n_r) && o_valid |-> 64'(o_quotient) * 64'($past(
      i_divisor, STAGES
  )) + 64'(step[STAGES].remainder) == 64'($past(
      i_numer, STAGES
  )) && step[STAGES].remainder < NUMER_W'($past(
      i_divisor, STAGES
  )));
`endif

endmodule
