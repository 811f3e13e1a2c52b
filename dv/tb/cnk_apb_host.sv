// APB4 requester for the benches. The register tasks can be called from SV,
// and run_sequence hands the bus to a C sequence through the DPI mailbox. We
// sample the completer's outputs at the falling edge so that the result is the
// one the completer presented in the access phase.
// The bus process hands results to the waiting task in the same time step, and
// DPI arguments are wider than the bus fields they carry.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module cnk_apb_host (
    input  logic        i_clk,
    input  logic        i_rst_n,
    output logic        o_psel,
    output logic        o_penable,
    output logic        o_pwrite,
    output logic [11:0] o_paddr,
    output logic [31:0] o_pwdata,
    output logic [ 3:0] o_pstrb,
    output logic [ 2:0] o_pprot,
    input  logic [31:0] i_prdata,
    input  logic        i_pready,
    input  logic        i_pslverr
);

  import "DPI-C" context function int cnk_hal_start(
    input string name,
    input string arg
  );
  import "DPI-C" context function int cnk_hal_poll(
    output int kind,
    output int addr,
    output int data,
    output int strobe
  );
  import "DPI-C" context function void cnk_hal_complete(
    input int rdata,
    input int slverr,
    input longint cycle
  );
  import "DPI-C" context function int cnk_hal_finish();

  localparam int KIND_READ = 1;
  localparam int KIND_WRITE = 2;
  localparam int KIND_WAIT = 3;

  // A completer that holds PREADY low longer than this is reported
  localparam int READY_LIMIT = 100000;

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_SETUP,
    PHASE_ACCESS
  } phase_e;

  longint        cycle;
  int            transfers;
  int            bus_errors;
  int            waited;
  phase_e        phase;
  event          done;

  // Request from a task to the bus process, blocking variables
  logic          request_pending;
  logic          request_write;
  logic   [11:0] request_addr;
  logic   [31:0] request_data;
  logic   [ 3:0] request_strobe;
  logic          sample_ready;
  logic   [31:0] sample_data;
  logic          sample_error;
  logic   [31:0] result_data;
  logic          result_error;

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
    cycle = 0;
    transfers = 0;
    bus_errors = 0;
    waited = 0;
    phase = PHASE_IDLE;
    request_pending = 1'b0;
    sample_ready = 1'b0;
  end

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
  end

  // One process drives the bus. A transfer takes a setup cycle, its access
  // cycles and one idle cycle before the next setup.
  always @(posedge i_clk) begin
    case (phase)
      PHASE_IDLE: begin
        if (request_pending) begin
          o_psel <= 1'b1;
          o_penable <= 1'b0;
          o_pwrite <= request_write;
          o_paddr <= request_addr;
          o_pwdata <= request_write ? request_data : '0;
          o_pstrb <= request_write ? request_strobe : '0;
          o_pprot <= '0;
          phase <= PHASE_SETUP;
        end
      end
      PHASE_SETUP: begin
        o_penable <= 1'b1;
        waited = 0;
        phase <= PHASE_ACCESS;
      end
      default: begin
        waited++;
        if (sample_ready) begin
          o_psel <= 1'b0;
          o_penable <= 1'b0;
          phase <= PHASE_IDLE;
          result_data  = sample_data;
          result_error = sample_error;
          transfers++;
          if (sample_error) begin
            bus_errors++;
          end
          request_pending = 1'b0;
          ->done;
        end else if (waited > READY_LIMIT) begin
          $display("TEST FAILED apb host: no PREADY for %0d cycles at address 0x%03h", waited,
                   o_paddr);
          $finish;
        end
      end
    endcase
  end

  // Completer outputs as presented in the access phase
  always @(negedge i_clk) begin
    sample_ready = (phase == PHASE_ACCESS) && i_pready;
    sample_data  = i_prdata;
    sample_error = i_pslverr;
  end

  task automatic transfer(input logic write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strobe, output logic [31:0] rdata, output logic slverr);
    if (request_pending) begin
      $display("TEST FAILED apb host: overlapping transfers at cycle %0d", cycle);
      $finish;
    end
    request_write = write;
    request_addr = addr;
    request_data = data;
    request_strobe = strobe;
    request_pending = 1'b1;
    @(done);
    rdata  = result_data;
    slverr = result_error;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, output logic slverr);
    logic [31:0] unused;
    transfer(1'b1, addr, data, 4'hF, unused, slverr);
  endtask

  task automatic write_strobed(input logic [11:0] addr, input logic [31:0] data,
                               input logic [3:0] strobe, output logic slverr);
    logic [31:0] unused;
    transfer(1'b1, addr, data, strobe, unused, slverr);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic slverr);
    transfer(1'b0, addr, '0, 4'h0, data, slverr);
  endtask

  // Runs a named C sequence to its end and returns its error count
  task automatic run_sequence(input string name, input string arg, output int errors);
    int          state;
    int          kind;
    int          addr;
    int          data;
    int          strobe;
    logic [31:0] rdata;
    logic        slverr;

    if (cnk_hal_start(name, arg) != 0) begin
      $display("apb host: sequence %s could not start", name);
      errors = 1;
      return;
    end

    forever begin
      state = cnk_hal_poll(kind, addr, data, strobe);
      if (state < 0) begin
        break;
      end
      if (state == 0) begin
        @(posedge i_clk);
        continue;
      end
      rdata  = '0;
      slverr = 1'b0;
      case (kind)
        KIND_READ:  transfer(1'b0, addr[11:0], '0, 4'h0, rdata, slverr);
        KIND_WRITE: transfer(1'b1, 12'(addr), data, 4'(strobe), rdata, slverr);
        KIND_WAIT: begin
          repeat (data) @(posedge i_clk);
        end
        default: begin
          $display("TEST FAILED apb host: unknown request kind %0d", kind);
          $finish;
        end
      endcase
      cnk_hal_complete(rdata, {31'b0, slverr}, cycle);
    end

    errors = cnk_hal_finish();
  endtask

  logic unused_reset;
  assign unused_reset = i_rst_n;

endmodule
