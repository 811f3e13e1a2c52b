#!/usr/bin/env python3
"""Pass or fail of one make pnr run, with one line per figure."""
import re
import sys
from pathlib import Path

FIGURE_NAMES = [
    "cells",
    "macros",
    "core_area_um2",
    "utilization_percent",
    "unrouted_nets",
    "setup_WC_ps",
    "hold_WC_ps",
    "setup_BC_ps",
    "hold_BC_ps",
]


def read(path, failures):
    if not path.is_file() or path.stat().st_size == 0:
        failures.append(f"missing report {path}")
        return None
    return path.read_text(errors="replace")


def main():
    run = Path(sys.argv[1])
    block = sys.argv[2]
    reports = run / "reports" / "asap7" / block / "base"
    logs = run / "logs" / "asap7" / block / "base"
    failures = []
    figures = {}

    # Figures written at the end of the final report
    text = read(reports / "cnk_figures.txt", failures)
    if text is not None:
        for name in FIGURE_NAMES:
            match = re.search(rf"^{name} (-?[0-9.]+)$", text, re.M)
            if match:
                figures[name] = float(match.group(1))
            else:
                failures.append(f"no {name} in cnk_figures.txt")

    # Router violations after the last detailed-route iteration
    text = read(logs / "5_2_route.log", failures)
    if text is not None:
        counts = re.findall(r"Number of violations = (\d+)", text)
        if counts:
            figures["drc_violations"] = int(counts[-1])
        else:
            failures.append("no violation count in 5_2_route.log")
        if "Design has unrouted nets" in text:
            failures.append("the router left unrouted nets")

    # Wall time and peak memory of the whole flow
    text = read(run / "time.txt", failures)
    if text is not None:
        match = re.search(r"Elapsed \(wall clock\) time.*: (?:(\d+):)?(\d+):([0-9.]+)", text)
        if match:
            hours = int(match.group(1) or 0)
            figures["wall_time_min"] = hours * 60 + int(match.group(2)) + float(match.group(3)) / 60
        else:
            failures.append("no wall time in time.txt")
        match = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
        if match:
            figures["peak_memory_gb"] = int(match.group(1)) / 1024 / 1024
        else:
            failures.append("no peak memory in time.txt")

    for name, value in figures.items():
        if name in ("wall_time_min", "peak_memory_gb", "core_area_um2", "utilization_percent"):
            print(f"pnr {block}: {name} {value:.1f}")
        else:
            print(f"pnr {block}: {name} {value:g}")

    # Limits
    if figures.get("unrouted_nets", 0) > 0:
        failures.append(f"{figures['unrouted_nets']:g} unrouted nets")
    if figures.get("drc_violations", 0) > 0:
        failures.append(f"{figures['drc_violations']} router DRC violations")
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            slack = figures.get(f"{check}_{corner}_ps")
            if slack is not None and slack < 0:
                failures.append(f"negative {check} slack at {corner}: {slack:g} ps")

    for failure in failures:
        print(f"pnr {block}: FAIL {failure}")
    print(f"pnr {block}: {'FAIL' if failures else 'pass'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
