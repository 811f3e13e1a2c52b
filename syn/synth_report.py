#!/usr/bin/env python3
"""Summary of make synth: cells, area and macros per unit, and the worst paths."""

import re
import sys
from collections import defaultdict
from pathlib import Path


def fail(message):
    print(f"synth: {message}", file=sys.stderr)
    sys.exit(1)


def read_stat(path):
    """Cell count, area and macro counts of one module from a Yosys stat report."""
    if not path.is_file():
        fail(f"{path} missing")
    text = path.read_text()
    cells = re.search(r"^\s*(\d+)\s+\S+\s+cells$", text, re.M)
    area = re.search(r"Chip area for module '\\\S+': ([0-9.]+)", text)
    if not cells or not area:
        fail(f"no cell count or area in {path}")
    macros = {}
    for count, macro_area, name in re.findall(r"^\s*(\d+)\s+(\S+)\s+((?:fakeram7|fakeregfile)_\w+)$", text, re.M):
        macros[name] = (int(count), float(macro_area))
    units = {name: int(count) for count, name in re.findall(r"^\s*(\d+)\s+-\s+(cnk_\w+)$", text, re.M)}
    return int(cells.group(1)), float(area.group(1)), macros, units


def main():
    out = Path(sys.argv[1])
    units = sys.argv[2:]

    _, top_area, _, instances = read_stat(out / "top" / "synth_stat.txt")
    for unit in units:
        if f"cnk_{unit}" not in instances:
            fail(f"cnk_{unit} is not instantiated in the top netlist")

    print(f"{'unit':<8} {'copies':>6} {'std cells':>10} {'area um2':>11} {'macros':>7} {'macro um2':>10}")
    total_cells = 0
    total_area = top_area
    total_macros = defaultdict(lambda: [0, 0.0])
    for unit in units:
        cells, area, macros, _ = read_stat(out / unit / "synth_stat.txt")
        copies = instances[f"cnk_{unit}"]
        macro_count = sum(count for count, _ in macros.values())
        macro_area = sum(macro_area for _, macro_area in macros.values())
        print(f"{unit:<8} {copies:>6} {cells - macro_count:>10} {area:>11.1f} {macro_count:>7} {macro_area:>10.1f}")
        total_cells += copies * (cells - macro_count)
        total_area += copies * area
        for name, (count, macro_area) in macros.items():
            total_macros[name][0] += copies * count
            total_macros[name][1] += copies * macro_area
    macro_count = sum(count for count, _ in total_macros.values())
    macro_area = sum(area for _, area in total_macros.values())
    print(f"total standard cells {total_cells}, area {total_area:.1f} um2 of which macros {macro_area:.1f} um2")
    print(f"macros {macro_count}: " + ", ".join(
        f"{count} {name}" for name, (count, _) in sorted(total_macros.items())))

    # Slack
    summary = dict(line.split() for line in (out / "sta_summary.txt").read_text().splitlines())
    for key in ("wns_ps", "tns_ps", "worst_hold_slack_ps"):
        if key not in summary:
            fail(f"{key} missing from sta_summary.txt")
    if not re.fullmatch(r"-?[0-9]+(\.[0-9]+)?", summary["wns_ps"]):
        fail(f"slack figure {summary['wns_ps']!r} does not parse")
    print(f"worst setup slack {summary['wns_ps']} ps at 2353 ps, total negative slack {summary['tns_ps']} ps, "
          f"worst hold slack {summary['worst_hold_slack_ps']} ps")

    # Endpoints within the margin, grouped by unit instance
    rows = re.findall(r"^(\S+) \((?:[^)]*)\)\s+\S+\s+\S+\s+(-?[0-9.]+) \((?:MET|VIOLATED)\)$",
                      (out / "sta_endpoints.txt").read_text(), re.M)
    if not rows and float(summary["wns_ps"]) < 300:
        fail("no endpoints in sta_endpoints.txt")
    by_unit = defaultdict(list)
    for endpoint, slack in rows:
        owner = endpoint.split("/")[0] if "/" in endpoint else "ports"
        by_unit[owner].append(float(slack))
    print("endpoints below 300 ps of slack, by instance:")
    for owner, slacks in sorted(by_unit.items(), key=lambda item: min(item[1])):
        failing = sum(1 for slack in slacks if slack < 0)
        print(f"  {owner:<14} worst {min(slacks):8.1f} ps, {failing} failing, {len(slacks)} listed")

    # Worst paths
    paths = (out / "sta_paths.txt").read_text()
    starts = re.findall(r"^Startpoint: (\S+)", paths, re.M)
    ends = re.findall(r"^Endpoint: (\S+)", paths, re.M)
    slacks = re.findall(r"^\s*(-?[0-9.]+)\s+slack \((?:MET|VIOLATED)\)", paths, re.M)
    if not starts or len(starts) != len(ends) or len(ends) != len(slacks):
        fail("sta_paths.txt has no complete path")
    print("worst paths:")
    for start, end, slack in list(zip(starts, ends, slacks))[:10]:
        print(f"  {float(slack):8.1f} ps  {start} -> {end}")

    # Pass rule: no negative setup slack, checked after the figures are out.
    # A minus sign fails even where the rounding prints -0.0.
    if summary["wns_ps"].startswith("-"):
        fail(f"setup fails, worst slack {summary['wns_ps']} ps at 2353 ps")
    print("synth: the engine meets setup at 2353 ps")


if __name__ == "__main__":
    main()
