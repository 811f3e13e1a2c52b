#!/usr/bin/env python3
"""Line, branch and cover point report of the RTL from Verilator coverage data."""

import argparse
import fnmatch
import json
import os
import re
import subprocess
import sys

REPO = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(REPO, "dv"))

import run_tests  # noqa: E402

UNITS = ("common", "csr", "rdma", "mesh", "rect", "cost", "dsi", "sgm", "rev", "sel", "post", "wdma",
         "safe", "top")
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# Units made of instances and continuous assignments only, which have no
# line or branch points
STRUCTURAL_UNITS = ("top",)

# Cover points that must be hit by one named test, not just somewhere. The
# register bench reaches the switch points with a stand-in datapath, so the
# engine's own hits are counted in the two tests aimed at the switch.
POINT_TESTS = {
    "c_lr_wait_row_end_both_lanes": "top_feat_lr_stall_row_end",
    "c_switch_waits_for_reads": "err8_switch_read",
    "c_slverr_switch": "err8_switch_read",
    "c_decerr_switch": "err8_switch_read",
    "c_watchdog_switch": "err8_switch",
    "c_abort_switch": "err8_switch",
}

# Cover points counted only in the runs of one bench. The register bench
# drives the ECC event inputs of cnk_safe directly, so only the top-level
# bench, whose events come from flipped RAM bits, counts for them. It also
# runs 384-level jobs on a stand-in datapath, so the pass events of that mode
# count only at the top as well.
POINT_BENCHES = {
    "ecc.": "top",
    "coarse_pass.": "top",
}

HEADER = "# SystemC::Coverage-3"
RECORD = re.compile(r"^C '(?P<key>[^']*)' (?P<count>\d+)$")


def parse_key(key, where):
    """Fields of one point key: \\x01 name \\x02 value, repeated."""
    if not key.startswith("\x01"):
        raise SystemExit(f"{where}: point key does not start with a field")
    fields = {}
    for item in key[1:].split("\x01"):
        name, separator, value = item.partition("\x02")
        if not separator or not name:
            raise SystemExit(f"{where}: field without a value: {item!r}")
        fields[name] = value
    return fields


def point_type(fields, where):
    kind = fields.get("t", "")
    if kind not in ("line", "branch", "toggle", "user"):
        raise SystemExit(f"{where}: unknown point type {kind!r}")
    if not fields.get("page", "").startswith("v_" + kind + "/"):
        raise SystemExit(f"{where}: page {fields.get('page')!r} does not match type {kind}")
    for name in ("f", "l", "o"):
        if name not in fields:
            raise SystemExit(f"{where}: point without field {name}")
    return kind


def is_branch(fields):
    """Verilator 5.052 writes the arms of if and case statements as line
    points named if, elsif, else and case, and the two operands of a ?: as
    branch points. Every one of them is a branch here."""
    return fields["t"] == "branch" or fields["o"] in ("if", "elsif", "else", "case")


def point_name(fields):
    """Readable name of a cover point: its path below the bound cover module,
    or its module and label."""
    hierarchy = fields.get("h", "")
    for old, new in (("__BRA__", "["), ("__KET__", "]"), ("__DOT__", ".")):
        hierarchy = hierarchy.replace(old, new)
    parts = hierarchy.split(".")
    for index, part in enumerate(parts):
        if part.startswith("u_cover_"):
            return ".".join([part[len("u_cover_"):]] + parts[index + 1:])
    # Verilator names a module built with other parameters module__O18 and the
    # like. Its points are the module's own, so counts add over every instance.
    module = re.sub(r"__[A-Z][0-9]+$", "", fields["page"].split("/", 1)[1])
    return module + "." + fields["o"]


def read_data(path):
    """Points of one coverage.dat as key -> (fields, count). Any line that is
    not the header or a point record stops the run."""
    points = {}
    with open(path, encoding="utf-8", errors="strict") as handle:
        lines = handle.read().split("\n")
    if lines and lines[-1] == "":
        lines.pop()
    if not lines or lines[0] != HEADER:
        raise SystemExit(f"{path}:1: missing header {HEADER!r}")
    for number, line in enumerate(lines[1:], 2):
        where = f"{path}:{number}"
        match = RECORD.match(line)
        if not match:
            raise SystemExit(f"{where}: cannot parse {line[:80]!r}")
        key = match.group("key")
        fields = parse_key(key, where)
        fields["type"] = point_type(fields, where)
        fields["branch"] = is_branch(fields)
        # Hierarchies of one point are merged, so the key without them names it
        name = "\x01".join(part for part in key.split("\x01") if not part.startswith("h\x02"))
        count = int(match.group("count"))
        if name in points:
            points[name] = (points[name][0], points[name][1] + count)
        else:
            points[name] = (fields, count)
    return points


def merge(into, points):
    for name, (fields, count) in points.items():
        if name in into:
            into[name] = (into[name][0], into[name][1] + count)
        else:
            into[name] = (fields, count)


def repo_path(filename):
    path = os.path.normpath(filename)
    if os.path.isabs(path):
        path = os.path.relpath(path, REPO)
    return path


def unit_of(path):
    parts = path.split(os.sep)
    if len(parts) >= 3 and parts[0] == "rtl" and parts[1] in UNITS:
        return parts[1]
    return None


def point_lines(fields):
    """Source lines a point stands for: its S list, or its own line."""
    spans = fields.get("S", "")
    if not spans:
        return [int(fields["l"])]
    lines = []
    for span in spans.split(","):
        low, _, high = span.partition("-")
        lines.extend(range(int(low), int(high or low) + 1))
    return lines


# Exclusions
def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != 4 or not all(field.strip() for field in fields):
                raise SystemExit(f"{path}:{number}: expected file, where, kind and reason,"
                                 " tab separated")
            pattern, where, kind, reason = (field.strip() for field in fields)
            if kind not in ("line", "branch", "both", "cover"):
                raise SystemExit(f"{path}:{number}: kind must be line, branch, both or cover")
            if kind == "cover":
                pass
            elif not (re.fullmatch(r"\d+-\d+", where) or where.startswith("re:")
                      or where == "block:ifndef SYNTHESIS"):
                raise SystemExit(f"{path}:{number}: where must be a line range, re:<regex> or"
                                 " block:ifndef SYNTHESIS")
            rules.append({"number": number, "file": pattern, "where": where, "kind": kind,
                          "reason": reason, "lines": 0, "branches": 0, "matched": 0})
    return rules


def synthesis_blocks(text):
    """Line numbers inside `ifndef SYNTHESIS blocks, nesting counted."""
    inside = set()
    depth = 0
    for number, line in enumerate(text, 1):
        stripped = line.strip()
        if depth:
            if stripped.startswith(("`ifdef", "`ifndef")):
                depth += 1
            elif stripped.startswith("`endif"):
                depth -= 1
            inside.add(number)
        elif stripped.startswith("`ifndef SYNTHESIS"):
            depth = 1
            inside.add(number)
    return inside


def rule_lines(rule, path, sources):
    text = sources[path]
    where = rule["where"]
    if where == "block:ifndef SYNTHESIS":
        return synthesis_blocks(text)
    if where.startswith("re:"):
        pattern = re.compile(where[3:])
        return {number for number, line in enumerate(text, 1) if pattern.search(line)}
    low, high = (int(value) for value in where.split("-"))
    return set(range(low, high + 1))


SOURCE_KINDS = (("model", "reference model"), ("generators", "test generator"))


def check_stamp(path, sim, lists, folder, listed):
    """Stop unless the data in the test folders is from one whole run of this
    binary over these lists, with every test's file as the run left it and
    the reference model and test generators as they were when it started."""
    tests = [test["name"] for test in listed]
    if not os.path.exists(path):
        raise SystemExit(f"coverage: no stamp {path}, so the test run did not finish")
    with open(path, encoding="utf-8") as handle:
        stamp = json.load(handle)
    faults = []
    if not os.access(sim, os.X_OK):
        faults.append(f"coverage binary {sim} is missing")
    elif stamp.get("sim") != run_tests.file_digest(sim):
        faults.append(f"the run used another binary than {sim}")
    if stamp.get("lists") != run_tests.list_digests(lists):
        faults.append("the run used other test lists")
    if stamp.get("tests") != sorted(tests):
        faults.append("the run did not cover exactly the tests of the lists")
    sources = run_tests.source_digests(listed)
    for kind, label in SOURCE_KINDS:
        recorded = stamp.get(kind)
        if not isinstance(recorded, dict) or not recorded:
            faults.append(f"the stamp holds no digests of the {label} files, so the run is older"
                          f" than this check")
            continue
        for name in sorted(set(recorded) | set(sources[kind])):
            if name not in sources[kind]:
                faults.append(f"{label} file {name} is gone since the test run")
            elif name not in recorded:
                faults.append(f"{label} file {name} is new since the test run")
            elif recorded[name] != sources[kind][name]:
                faults.append(f"{label} file {name} changed after the test run, so the"
                              f" expected values may differ from the ones the tests checked")
    if stamp.get("unexpected_failures"):
        faults.append(f"the run had unexpected failures: {', '.join(stamp['unexpected_failures'])}")
    recorded = stamp.get("coverage", {})
    for name in tests:
        file = os.path.join(folder, name, "coverage.dat")
        if name not in recorded:
            faults.append(f"the run recorded no coverage data for {name}")
        elif not os.path.exists(file) or run_tests.file_digest(file) != recorded[name]:
            faults.append(f"the coverage data of {name} changed after the run")
    if faults:
        raise SystemExit("\n".join(f"coverage: FAIL {fault}" for fault in faults))
    print(f"coverage: data of one run of {len(tests)} tests on {sim}, with the"
          f" {len(sources['model'])} model files and {len(sources['generators'])} generator files"
          f" unchanged")


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", required=True, help="folder with one folder per test")
    parser.add_argument("--list", action="append", help="test lists, default every dv/tests list")
    parser.add_argument("--exclusions", default=os.path.join(REPO, "dv", "coverage",
                                                            "exclusions.tsv"))
    parser.add_argument("--merged", required=True, help="merged coverage.dat to write")
    parser.add_argument("--annotate", help="folder for verilator_coverage --annotate")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    parser.add_argument("--missed", type=int, default=0, help="print this many missed points")
    parser.add_argument("--stamp", required=True, help="stamp that dv/run_tests.py left at the end"
                        " of the run")
    parser.add_argument("--sim", required=True, help="coverage binary the data must come from")
    args = parser.parse_args()

    problems = []

    # Every test of the list must have left its data
    lists = args.list or sorted(
        os.path.join(REPO, "dv", "tests", name) for name in os.listdir(os.path.join(REPO, "dv", "tests"))
        if name.endswith(".tests"))
    listed = run_tests.read_lists(lists)
    tests = [test["name"] for test in listed]
    benches = {test["name"]: (re.findall(r"\+bench=(\w+)", test["args"]) or [""])[0]
               for test in listed}
    check_stamp(args.stamp, args.sim, lists, args.tests, listed)
    files = {}
    for name in tests:
        path = os.path.join(args.tests, name, "coverage.dat")
        if not os.path.exists(path):
            problems.append(f"test {name} left no coverage data")
        else:
            files[name] = path
    if not files:
        raise SystemExit("coverage: no coverage data at all")

    # Merge with verilator_coverage, then read the merged file back
    paths = [files[name] for name in tests if name in files]
    command = [args.verilator_coverage, "--write", args.merged] + paths
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, check=False)
    if result.returncode != 0:
        raise SystemExit("coverage: verilator_coverage --write failed:\n"
                         + result.stdout.decode("utf-8", "replace"))
    merged = read_data(args.merged)

    # Our own sum of the test files must give the same counts
    summed = {}
    per_test = {}
    for name in tests:
        if name in files:
            per_test[name] = read_data(files[name])
            merge(summed, per_test[name])
    if set(summed) != set(merged):
        problems.append("the merged file and the sum of the test files have different points")
    else:
        differ = [name for name in merged if merged[name][1] != summed[name][1]]
        if differ:
            problems.append(f"{len(differ)} points count differently in the merged file")

    if args.annotate:
        os.makedirs(args.annotate, exist_ok=True)
        result = subprocess.run([args.verilator_coverage, "--annotate", args.annotate,
                                 "--annotate-min", "1", args.merged],
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, check=False)
        if result.returncode != 0:
            problems.append("verilator_coverage --annotate failed")

    # Sources of the RTL points
    sources = {}
    rtl_points = []
    user_points = []
    for name, (fields, count) in merged.items():
        path = repo_path(fields["f"])
        if fields["type"] == "user":
            user_points.append((fields, count, path))
            continue
        if fields["type"] not in ("line", "branch"):
            continue
        unit = unit_of(path)
        if unit is None:
            if path.startswith("rtl" + os.sep):
                problems.append(f"{path} is in no unit folder")
            continue
        if path not in sources:
            with open(os.path.join(REPO, path), encoding="utf-8") as handle:
                sources[path] = handle.read().split("\n")
        rtl_points.append((fields, count, path, unit))

    # Exclusions
    rules = read_exclusions(args.exclusions)
    rule_cache = {}

    def excluded_by(path, lines, kind):
        for rule in rules:
            if rule["kind"] not in (kind, "both") or not fnmatch.fnmatch(path, rule["file"]):
                continue
            key = (rule["number"], path)
            if key not in rule_cache:
                rule_cache[key] = rule_lines(rule, path, sources)
            if any(line in rule_cache[key] for line in lines):
                return rule
        return None

    # Lines: a source line is hit when every line point that spans it is hit
    line_state = {}
    branch_state = []
    for fields, count, path, unit in rtl_points:
        if fields["type"] == "line":
            for line in point_lines(fields):
                key = (path, line)
                hit = line_state.get(key, (unit, True))[1] and count > 0
                line_state[key] = (unit, hit)
        if fields["branch"]:
            branch_state.append((path, int(fields["l"]), unit, count > 0, fields["o"]))

    table = {unit: [0, 0, 0, 0] for unit in UNITS}
    missed_lines = []
    for (path, line), (unit, hit) in sorted(line_state.items()):
        rule = excluded_by(path, [line], "line")
        if rule:
            rule["lines"] += 1
            continue
        table[unit][1] += 1
        table[unit][0] += hit
        if not hit:
            missed_lines.append(f"{path}:{line}")
    missed_branches = []
    for path, line, unit, hit, comment in sorted(branch_state):
        rule = excluded_by(path, [line], "branch")
        if rule:
            rule["branches"] += 1
            continue
        table[unit][3] += 1
        table[unit][2] += hit
        if not hit:
            missed_branches.append(f"{path}:{line} {comment}")

    print("Line and branch coverage of the RTL, per unit folder")
    print(f"{'unit':8} {'lines':>13} {'%':>7} {'branches':>13} {'%':>7}")
    total = [0, 0, 0, 0]
    for unit in UNITS:
        line_hit, line_total, branch_hit, branch_total = table[unit]
        if line_total == 0 and branch_total == 0 and unit not in STRUCTURAL_UNITS:
            problems.append(f"unit {unit} has no coverage points")
        if (line_total or branch_total) and unit in STRUCTURAL_UNITS:
            problems.append(f"unit {unit} has coverage points, so it is no longer structural")
        total = [a + b for a, b in zip(total, table[unit])]
        print(f"{unit:8} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):6.1f}%"
              f" {branch_hit:6}/{branch_total:<6} {percent(branch_hit, branch_total):6.1f}%")
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    print(f"{'total':8} {total[0]:6}/{total[1]:<6} {line_percent:6.1f}%"
          f" {total[2]:6}/{total[3]:<6} {branch_percent:6.1f}%")
    if line_percent < LINE_TARGET:
        problems.append(f"line coverage {line_percent:.1f}% is below {LINE_TARGET:.0f}%")
    if branch_percent < BRANCH_TARGET:
        problems.append(f"branch coverage {branch_percent:.1f}% is below {BRANCH_TARGET:.0f}%")

    # Cover points, counts summed over instances
    print()
    print("Cover points")
    points = {}
    for fields, count, path in user_points:
        name = point_name(fields)
        points[name] = points.get(name, 0) + count
    if not points:
        problems.append("no cover points in the coverage data")
    for prefix, bench in POINT_BENCHES.items():
        for name in points:
            if name.startswith(prefix):
                points[name] = sum(hits for test, data in per_test.items() if benches[test] == bench
                                   for fields, hits in data.values()
                                   if fields["type"] == "user" and point_name(fields) == name)
    cover_rules = [rule for rule in rules if rule["kind"] == "cover"]
    for name, count in sorted(points.items()):
        test = next((test for point, test in POINT_TESTS.items() if name.endswith(point)), None)
        rule = next((rule for rule in cover_rules if rule["file"] == name), None)
        if rule:
            rule["matched"] += 1
            print(f"  {count:9} {'EXCL':6} {name} (exclusions.tsv line {rule['number']})")
            continue
        if test:
            test_count = sum(hits for fields, hits in per_test.get(test, {}).values()
                             if fields["type"] == "user" and point_name(fields) == name)
            state = "hit" if test_count else "MISSED"
            print(f"  {count:9} {state:6} {name} ({test_count} in {test})")
            if not test_count:
                problems.append(f"cover point {name} not hit in {test}")
        else:
            state = "hit" if count else "MISSED"
            print(f"  {count:9} {state:6} {name}")
            if not count:
                problems.append(f"cover point {name} not hit")
    for point, test in POINT_TESTS.items():
        if not any(name.endswith(point) for name in points):
            problems.append(f"cover point {point} is not in the coverage data")
        if test not in tests:
            problems.append(f"test {test} of cover point {point} is not in the lists")

    print()
    print("Exclusions (dv/coverage/exclusions.tsv)")
    for rule in rules:
        if rule["kind"] == "cover":
            print(f"  line {rule['number']:3}: cover point {rule['file']}: removes"
                  f" {rule['matched']} cover points ({rule['reason']})")
            if rule["matched"] == 0:
                problems.append(f"exclusion on line {rule['number']} removes nothing")
            continue
        print(f"  line {rule['number']:3}: {rule['file']} {rule['where']}: removes {rule['lines']}"
              f" lines, {rule['branches']} branches ({rule['reason']})")
        if rule["lines"] == 0 and rule["branches"] == 0:
            problems.append(f"exclusion on line {rule['number']} removes nothing")

    if args.missed:
        print()
        print(f"First {args.missed} missed lines and branches")
        for item in (missed_lines + missed_branches)[:args.missed]:
            print(f"  {item}")

    print()
    for problem in problems:
        print(f"coverage: FAIL {problem}")
    print(f"coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
          f"{sum(1 for count in points.values() if count)}/{len(points)} cover points hit, "
          f"{'FAIL' if problems else 'PASS'}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
