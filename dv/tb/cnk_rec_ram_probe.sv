// Flips planned bits in a record buffer RAM of the engine under tb_top. It is
// bound into every cnk_ecc_ram_2p and stays idle outside the two record
// buffers, so the testbench needs no path into cnk_rev.
module cnk_rec_ram_probe #(
    parameter int unsigned ADDR_W = 8
) (
    input logic              i_clk,
    input logic              i_re,
    input logic [ADDR_W-1:0] i_raddr,
    input logic              i_we,
    input logic [ADDR_W-1:0] i_waddr
);
  import cnk_rec_ram_probe_pkg::*;

  localparam string LANE_PATH = "u_top.u_dut.u_rev.g_lane[";
  localparam string RAM_PATH = "u_buf.u_rec_ram.u";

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
              index + LANE_PATH.len() + 3, index + LANE_PATH.len() + 2 + RAM_PATH.len()
          ) == RAM_PATH) begin
        lane = int'(path.getc(index + LANE_PATH.len())) - int'("0");
      end
    end
    if (lane >= 0 && lane < LANES) present[lane] = 1'b1;
    else lane = -1;
  end

  // Writes until the planned one, then reads of its word. A write and a read
  // of the same word never meet in one cycle.
  /* verilator lint_off BLKSEQ */
  always @(posedge i_clk) begin
    if (lane >= 0) begin
      case (state[lane])
        PROBE_ARMED: begin
          if (i_we) begin
            writes[lane]++;
            if (writes[lane] > skip[lane]) begin
              addr[lane]  = int'(i_waddr);
              state[lane] = PROBE_PENDING;
            end
          end
        end
        PROBE_SET: begin
          if (i_we && int'(i_waddr) == addr[lane]) begin
            lost[lane]++;
            state[lane] = PROBE_PENDING;
          end else if (i_re && int'(i_raddr) == addr[lane]) begin
            reads[lane]++;
            state[lane] = PROBE_READ;
          end
        end
        PROBE_READ: begin
          if (i_we && int'(i_waddr) == addr[lane]) begin
            state[lane] = PROBE_DONE;
          end else if (i_re && int'(i_raddr) == addr[lane]) begin
            reads[lane]++;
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

bind cnk_ecc_ram_2p cnk_rec_ram_probe #(
    .ADDR_W($clog2(DEPTH))
) u_rec_ram_probe (
    .i_clk  (i_clk),
    .i_re   (ram_re),
    .i_raddr(i_raddr),
    .i_we   (ram_we),
    .i_waddr(i_waddr)
);
