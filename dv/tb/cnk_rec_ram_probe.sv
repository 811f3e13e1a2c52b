// Flips planned bits in a record buffer RAM of the engine under tb_top. It is
// bound into every cnk_ecc_ram and stays idle outside the two record buffers,
// so the testbench needs no path into cnk_rev.
module cnk_rec_ram_probe #(
    parameter int unsigned ADDR_W = 8
) (
    input logic              i_clk,
    input logic              i_req,
    input logic              i_we,
    input logic [ADDR_W-1:0] i_addr
);
  import cnk_rec_ram_probe_pkg::*;

  localparam string LANE_PATH = "u_top.u_dut.u_rev.g_lane[";

  int lane;

  // Lane from the instance path
  initial begin
    string path;
    lane = -1;
    path = $sformatf("%m");
    for (int index = 0; index + LANE_PATH.len() < path.len(); index++) begin
      if (path.substr(
              index, index + LANE_PATH.len() - 1
          ) == LANE_PATH && path.substr(
              index + LANE_PATH.len() + 3, index + LANE_PATH.len() + 13
          ) == "u_rec_ram.u") begin
        lane = int'(path.getc(index + LANE_PATH.len())) - int'("0");
      end
    end
    if (lane >= 0 && lane < LANES) present[lane] = 1'b1;
    else lane = -1;
  end

  // Writes until the planned one, then reads of its word
  /* verilator lint_off BLKSEQ */
  always @(posedge i_clk) begin
    if (lane >= 0 && i_req) begin
      case (state[lane])
        PROBE_ARMED: begin
          if (i_we) begin
            writes[lane]++;
            if (writes[lane] > skip[lane]) begin
              addr[lane]  = int'(i_addr);
              state[lane] = PROBE_PENDING;
            end
          end
        end
        PROBE_SET: begin
          if (int'(i_addr) == addr[lane]) begin
            if (i_we) begin
              lost[lane]++;
              state[lane] = PROBE_PENDING;
            end else begin
              reads[lane]++;
              state[lane] = PROBE_READ;
            end
          end
        end
        PROBE_READ: begin
          if (int'(i_addr) == addr[lane]) begin
            if (i_we) state[lane] = PROBE_DONE;
            else reads[lane]++;
          end
        end
        default: ;
      endcase
    end
  end

  // Flips go in between edges, after the write that stored the word
  always @(negedge i_clk) begin
    if (lane >= 0 && state[lane] == PROBE_PENDING) begin
      u_ram.flip_bit(addr[lane], FLIP_BIT_SINGLE);
      if (bits[lane] == 2) u_ram.flip_bit(addr[lane], FLIP_BIT_SECOND);
      state[lane] = PROBE_SET;
      $display("ECC: %0d bit(s) flipped in the record buffer of lane %0d, word %0d", bits[lane],
               lane, addr[lane]);
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule

bind cnk_ecc_ram cnk_rec_ram_probe #(
    .ADDR_W($clog2(DEPTH))
) u_rec_ram_probe (
    .i_clk (i_clk),
    .i_req (ram_req),
    .i_we  (i_we),
    .i_addr(i_addr)
);
