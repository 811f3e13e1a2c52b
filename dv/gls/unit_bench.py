#!/usr/bin/env python3
"""Write an Icarus bench that resets one unit netlist from X and lists its unknown outputs."""

import argparse
import re
import sys

BENCH = """`timescale 1ns / 1ps

module tb_gls_unit;

  localparam real CLOCK_PERIOD_NS = 2.353;

  logic clk;
  logic rst_n;
  logic inputs_unknown;
  longint cycle;
  int reset_cycles;
  int check_cycles;
  int failures;

{declarations}

  {module} u_dut (
{connections}
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD_NS / 2.0) clk = ~clk;
  end

  initial cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Unknown bits of each output, counted from the first cycle after reset
{counters}

  task automatic check_outputs();
{checks}
  endtask

  // Inputs are unknown while reset is asserted and idle after it
  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;
    if (!$value$plusargs("check_cycles=%d", check_cycles)) check_cycles = 64;
    failures = 0;
    inputs_unknown = 1'b1;
    rst_n = 1'b0;
    repeat (reset_cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    inputs_unknown = 1'b0;
    for (int step = 0; step < check_cycles; step++) begin
      @(negedge clk);
      check_outputs();
    end
{report}
    if (failures == 0) $display("TEST PASSED {module}: control outputs known for %0d cycles after reset", check_cycles);
    else $display("TEST FAILED {module}: %0d control outputs unknown after reset", failures);
    $finish;
  end

endmodule
"""


def ports(netlist, module):
    """Direction, width and name of every port of the module in the netlist."""
    text = open(netlist, encoding="utf-8").read()
    start = re.search(rf"^module {module}\b", text, re.M)
    if not start:
        raise SystemExit(f"{netlist}: no module {module}")
    body = text[start.start():text.index("endmodule", start.start())]
    found = []
    for direction, msb, name in re.findall(r"^\s*(input|output)\s+(?:\[(\d+):0\]\s+)?(\w+)\s*;", body, re.M):
        found.append((direction, int(msb) + 1 if msb else 1, name))
    if not found:
        raise SystemExit(f"{netlist}: no ports of {module}")
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--module", required=True)
    parser.add_argument("--control", required=True,
                        help="comma-separated control outputs, a bit of a bundle as name[bit], "
                             "the valid (top) bit of each of N equal lanes as name/N")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    found = ports(args.netlist, args.module)
    widths = {name: width for direction, width, name in found if direction == "output"}
    for name in ("i_clk", "i_rst_n"):
        if name not in {port for _, _, port in found}:
            raise SystemExit(f"{args.module} has no port {name}")
    entries = []
    for entry in args.control.split(","):
        lanes = re.fullmatch(r"(\w+)/(\d+)", entry)
        if not lanes:
            entries.append(entry)
            continue
        name, count = lanes.group(1), int(lanes.group(2))
        if name not in widths or count < 1 or widths[name] % count:
            raise SystemExit(f"{args.module} has no output {name} of {count} equal lanes")
        lane_width = widths[name] // count
        entries += [f"{name}[{(lane + 1) * lane_width - 1}]" for lane in range(count)]
    control = []
    for entry in entries:
        match = re.fullmatch(r"(\w+)(?:\[(\d+)\])?", entry)
        if not match or match.group(1) not in widths:
            raise SystemExit(f"{args.module} has no output {entry}")
        if match.group(2) is not None and int(match.group(2)) >= widths[match.group(1)]:
            raise SystemExit(f"{entry} is outside the {widths[match.group(1)]} bits of its port")
        control.append((entry, match.group(1), match.group(2)))
    controlled = {name for _, name, _ in control}

    declarations, connections, counters, checks, report = [], [], [], [], []
    for direction, width, name in found:
        if name == "i_clk":
            connections.append(f"      .{name}(clk)")
            continue
        if name == "i_rst_n":
            connections.append(f"      .{name}(rst_n)")
            continue
        kind = "logic" if width == 1 else f"logic [{width - 1}:0]"
        declarations.append(f"  {kind} {name};")
        connections.append(f"      .{name}({name})")
        if direction == "input":
            declarations.append(f"  assign {name} = inputs_unknown ? 'x : '0;")
            continue
        if name in controlled:
            continue
        counters.append(f"  int unknown_{name} = 0;")
        checks.append(f"    if ((^{name}) === 1'bx) unknown_{name}++;")
        report.append(f"    if (unknown_{name} != 0) "
                      f"$display(\"note: output {name} unknown in %0d cycles\", unknown_{name});")
    for number, (entry, name, bit) in enumerate(control):
        signal = name if bit is None else f"{name}[{bit}]"
        counters.append(f"  int unknown_control_{number} = 0;")
        checks.append(f"    if ((^{signal}) === 1'bx) unknown_control_{number}++;")
        report.append(f"    if (unknown_control_{number} != 0) begin\n"
                      f"      failures++;\n"
                      f"      $display(\"ERROR control output {entry} unknown in %0d cycles\", unknown_control_{number});\n"
                      f"    end")

    text = BENCH.format(module=args.module, declarations="\n".join(declarations),
                        connections=",\n".join(connections), counters="\n".join(counters),
                        checks="\n".join(checks), report="\n".join(report))
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
