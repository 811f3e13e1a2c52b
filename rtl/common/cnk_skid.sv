// Two-entry skid buffer at full throughput with registered o_ready and o_valid.
// A beat that arrives while the output is stalled is parked in the skid entry,
// and o_ready stays low while that entry is occupied and during reset.
module cnk_skid #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_clear,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             ready_r;
  logic             ready_nxt;
  logic             out_valid_r;
  logic             out_valid_nxt;
  logic [WIDTH-1:0] out_data_r;
  logic [WIDTH-1:0] out_data_nxt;
  logic             skid_valid_r;
  logic             skid_valid_nxt;
  logic [WIDTH-1:0] skid_data_r;
  logic [WIDTH-1:0] skid_data_nxt;
  logic             in_fire;

  assign in_fire = i_valid & ready_r;

  // Entry update
  always_comb begin
    out_valid_nxt  = out_valid_r;
    out_data_nxt   = out_data_r;
    skid_valid_nxt = skid_valid_r;
    skid_data_nxt  = skid_data_r;
    if (!out_valid_r || i_ready) begin
      if (skid_valid_r) begin
        out_valid_nxt  = 1'b1;
        out_data_nxt   = skid_data_r;
        skid_valid_nxt = 1'b0;
      end else begin
        out_valid_nxt = in_fire;
        if (in_fire) begin
          out_data_nxt = i_data;
        end
      end
    end else if (in_fire) begin
      skid_valid_nxt = 1'b1;
      skid_data_nxt  = i_data;
    end
    if (i_clear) begin
      out_valid_nxt  = 1'b0;
      skid_valid_nxt = 1'b0;
    end
    ready_nxt = ~skid_valid_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r      <= 1'b0;
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      ready_r      <= ready_nxt;
      out_valid_r  <= out_valid_nxt;
      skid_valid_r <= skid_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    out_data_r  <= out_data_nxt;
    skid_data_r <= skid_data_nxt;
  end

  assign o_ready = ready_r;
  assign o_valid = out_valid_r;
  assign o_data  = out_data_r;

  // Assertions
`ifndef SYNTHESIS
  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && !i_ready && !i_clear |=> o_valid && $stable(
      o_data
  ));

  a_no_skid_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready |-> !skid_valid_r);
`endif

endmodule
