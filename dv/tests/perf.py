#!/usr/bin/env python3
"""Strip rate and frame rate from the logs of the performance tests."""

import argparse
import os
import sys

CLOCK_HZ = 425e6
FRAME_WIDTH = 1920
FRAME_HEIGHT = 1280
TARGET_CYCLES_PER_PIXEL = 3.2
TARGET_FRAMES_PER_SECOND = 30.0
TESTS = ("top_perf_1920x32", "top_perf_1920x64")
# 1920x32 strips with all five features, by groups of 64 levels
FEATURE_TESTS = (("top_perf_feat_1920x32_r64", 1), ("top_perf_feat_1920x32_r128", 2),
                 ("top_perf_feat_1920x32", 3))
# Eight-path 1920x32 strip at 192 levels and its limit from the specification
EIGHT_TEST = "top_perf_8path_1920x32"
TARGET_EIGHT_CYCLES_PER_PIXEL = 6.4
EIGHT_FRAME_HEIGHTS = (1280, 1080)
# 384-level strips and the limits of the specification
COARSE_TESTS = ("top_perf_384_1920x32", "top_perf_384_1920x64")
TARGET_COARSE_CYCLES_PER_PIXEL = 4.2
TARGET_COARSE_FRAMES_PER_SECOND = 36.0

# Budget lines of a 384-level job, each between two events of the PERF line
COARSE_BUDGET = (
    ("coarse start-up, to the first guide AW", "start", "first_guide_aw"),
    ("coarse rows, to the last guide AW", "first_guide_aw", "last_guide_aw"),
    ("coarse tail, last guide writes and clear", "last_guide_aw", "switch"),
    ("fine pass, to the histogram AW", "switch", "hist_aw"),
    ("fine-pass tail, to the status push", "hist_aw", "push"),
)

# Events of the PERF line, in cycles from the first descriptor write
EVENTS = (
    ("start", "job start (descriptor taken)"),
    ("first_ar", "first AR"),
    ("first_mesh_beat", "first mesh beat"),
    ("first_image_beat", "first image beat"),
    ("last_image_beat", "last image beat"),
    ("first_aw", "first AW"),
    ("hist_aw", "histogram AW"),
    ("last_b", "last B"),
    ("push", "status push"),
)


def read_perf(log):
    """The PERF line and the verdict of one test log."""
    if not os.path.exists(log):
        raise SystemExit(f"{log} is missing, run the performance tests first")
    perf, verdict = None, None
    with open(log, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if line.startswith("PERF "):
                if perf is not None:
                    raise SystemExit(f"{log}: more than one PERF line")
                perf = dict(item.split("=", 1) for item in line.split()[1:])
            if "TEST PASSED" in line or "TEST FAILED" in line:
                verdict = line.strip()
    if perf is None:
        raise SystemExit(f"{log}: no PERF line")
    if verdict is None:
        raise SystemExit(f"{log}: no TEST PASSED or TEST FAILED line")
    for key in ("width", "height", "groups", "cause", "cycles", "cycles_per_pixel") + tuple(e for e, _ in EVENTS):
        if key not in perf:
            raise SystemExit(f"{log}: PERF line has no {key}")
    return perf, verdict


def strip_line(perf, rows):
    """Width, height and levels of a PERF line, which must be a 1920-wide strip at 192."""
    return (int(perf["width"]), int(perf["height"]), int(perf["groups"])) == (FRAME_WIDTH, rows, 3)


def coarse_rates(out):
    """384-level mode: budget lines of both strips, the 1920x32 rate and the
    frame rate derived from the two strips as for four-path mode."""
    failures = []
    results = []
    print()
    for test, rows in zip(COARSE_TESTS, (32, 64)):
        perf, verdict = read_perf(os.path.join(out, test, "run.log"))
        if not strip_line(perf, rows) or perf.get("coarse_fine") != "1":
            raise SystemExit(f"{test} did not run a 384-level 1920x{rows} job")
        for _, first, last in COARSE_BUDGET:
            if first not in perf or last not in perf or int(perf[first]) < 0 or int(perf[last]) < 0:
                raise SystemExit(f"{test}: PERF line has no {first} or {last}")
        print(f"{test}: {verdict}")
        if "TEST PASSED" not in verdict:
            failures.append(f"{test} failed its checks, so its figures are not a result")
        if int(perf["cause"]) != 0:
            failures.append(f"{test} ended with cause {perf['cause']}")
        results.append(perf)
    short, tall = results
    print(f"{'384-level budget line, cycles':48} {'1920x32':>10} {'1920x64':>10}")
    for label, first, last in COARSE_BUDGET:
        print(f"{label:48} {int(short[last]) - int(short[first]):>10} "
              f"{int(tall[last]) - int(tall[first]):>10}")
    print(f"{'384-level cycles per output pixel':48} {float(short['cycles_per_pixel']):>10.3f} "
          f"{float(tall['cycles_per_pixel']):>10.3f}")
    per_row = (int(tall["cycles"]) - int(short["cycles"])) / (int(tall["height"]) - int(short["height"]))
    fixed = int(short["cycles"]) - per_row * int(short["height"])
    frame = fixed + per_row * FRAME_HEIGHT
    rate = CLOCK_HZ / frame
    print(f"{'384-level cycles per row (from the two strips)':48} {per_row:>10.1f}")
    print(f"{'384-level 1920x1280 frame, cycles':48} {frame:>10.0f}")
    print(f"{'384-level frame pairs per second at 425 MHz':48} {rate:>10.1f}")
    if float(short["cycles_per_pixel"]) > TARGET_COARSE_CYCLES_PER_PIXEL:
        failures.append(f"384-level 1920x32 strip at {float(short['cycles_per_pixel']):.3f} cycles per "
                        f"pixel, required at most {TARGET_COARSE_CYCLES_PER_PIXEL}")
    if rate < TARGET_COARSE_FRAMES_PER_SECOND:
        failures.append(f"384-level {rate:.1f} frame pairs per second, required at least "
                        f"{TARGET_COARSE_FRAMES_PER_SECOND:.0f}")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, help="output folder of dv/run_tests.py for perf.tests")
    args = parser.parse_args()

    results = {}
    failures = []
    for test in TESTS:
        perf, verdict = read_perf(os.path.join(args.out, test, "run.log"))
        results[test] = perf
        print(f"{test}: {verdict}")
        if "TEST PASSED" not in verdict:
            failures.append(f"{test} failed its checks, so its figures are not a result")

    short, tall = results[TESTS[0]], results[TESTS[1]]
    for name, perf, rows in ((TESTS[0], short, 32), (TESTS[1], tall, 64)):
        shape = (int(perf["width"]), int(perf["height"]), int(perf["groups"]))
        if shape != (FRAME_WIDTH, rows, 3):
            raise SystemExit(f"{name} ran a {shape[0]}x{shape[1]} job at {64 * shape[2]} levels, "
                             f"not 1920x{rows} at 192")
    print()
    print(f"{'event (cycles from the first descriptor write)':48} {'1920x32':>10} {'1920x64':>10}")
    for key, label in EVENTS:
        print(f"{label:48} {int(short[key]):>10} {int(tall[key]):>10}")
    for name, perf in ((TESTS[0], short), (TESTS[1], tall)):
        if int(perf["cause"]) != 0:
            failures.append(f"{name} ended with cause {perf['cause']}")
    print(f"{'cycles per output pixel':48} {float(short['cycles_per_pixel']):>10.3f} "
          f"{float(tall['cycles_per_pixel']):>10.3f}")

    # Two strips give a fixed part and a per-row part
    cycles_short, cycles_tall = int(short["cycles"]), int(tall["cycles"])
    rows_short, rows_tall = int(short["height"]), int(tall["height"])
    per_row = (cycles_tall - cycles_short) / (rows_tall - rows_short)
    fixed = cycles_short - per_row * rows_short
    frame = fixed + per_row * FRAME_HEIGHT
    rate = CLOCK_HZ / frame
    print(f"{'cycles per row (from the two strips)':48} {per_row:>10.1f}")
    print(f"{'fixed cycles per job':48} {fixed:>10.0f}")
    print(f"{'1920x1280 frame, cycles':48} {frame:>10.0f}")
    print(f"{'frame pairs per second at 425 MHz':48} {rate:>10.1f}")

    if float(short["cycles_per_pixel"]) > TARGET_CYCLES_PER_PIXEL:
        failures.append(f"1920x32 strip at {float(short['cycles_per_pixel']):.3f} cycles per pixel, "
                        f"required at most {TARGET_CYCLES_PER_PIXEL}")
    if rate < TARGET_FRAMES_PER_SECOND:
        failures.append(f"{rate:.1f} frame pairs per second, required {TARGET_FRAMES_PER_SECOND:.0f}")
    # Every feature on, 1920x32 at each range; the limit applies at 192 levels
    print()
    print(f"{'1920x32, all five features':48} {'levels':>10} {'cyc/pixel':>10}")
    for test, groups in FEATURE_TESTS:
        perf, verdict = read_perf(os.path.join(args.out, test, "run.log"))
        shape = (int(perf["width"]), int(perf["height"]), int(perf["groups"]))
        if shape != (FRAME_WIDTH, 32, groups):
            raise SystemExit(f"{test} ran a {shape[0]}x{shape[1]} job at {64 * shape[2]} levels, "
                             f"not 1920x32 at {64 * groups}")
        per_pixel = float(perf["cycles_per_pixel"])
        print(f"{test:48} {64 * groups:>10} {per_pixel:>10.3f}")
        if "TEST PASSED" not in verdict:
            failures.append(f"{test} failed its checks, so its figures are not a result")
        if int(perf["cause"]) != 0:
            failures.append(f"{test} ended with cause {perf['cause']}")
        if groups == 3 and per_pixel > TARGET_CYCLES_PER_PIXEL:
            failures.append(f"1920x32 strip with all features at {per_pixel:.3f} cycles per pixel, "
                            f"required at most {TARGET_CYCLES_PER_PIXEL}")

    # Eight-path mode. The frame rates scale the strip's rate per pixel to a
    # frame and are estimates, because the strip's start-up and tail are
    # spread over its 32 rows.
    print()
    perf, verdict = read_perf(os.path.join(args.out, EIGHT_TEST, "run.log"))
    shape = (int(perf["width"]), int(perf["height"]), int(perf["groups"]))
    if shape != (FRAME_WIDTH, 32, 3):
        raise SystemExit(f"{EIGHT_TEST} ran a {shape[0]}x{shape[1]} job at {64 * shape[2]} levels, "
                         f"not 1920x32 at 192")
    per_pixel = float(perf["cycles_per_pixel"])
    print(f"{EIGHT_TEST}: {verdict}")
    print(f"{'eight-path 1920x32 at 192 levels, cyc/pixel':48} {per_pixel:>10.3f}")
    for height in EIGHT_FRAME_HEIGHTS:
        frame_rate = CLOCK_HZ / (per_pixel * FRAME_WIDTH * height)
        print(f"{f'eight-path 1920x{height} frame pairs per second':48} {frame_rate:>10.1f}")
    if "TEST PASSED" not in verdict:
        failures.append(f"{EIGHT_TEST} failed its checks, so its figures are not a result")
    if int(perf["cause"]) != 0:
        failures.append(f"{EIGHT_TEST} ended with cause {perf['cause']}")
    if per_pixel > TARGET_EIGHT_CYCLES_PER_PIXEL:
        failures.append(f"eight-path 1920x32 strip at {per_pixel:.3f} cycles per pixel, "
                        f"required at most {TARGET_EIGHT_CYCLES_PER_PIXEL}")

    # A 384-level strip that did not run is a failure of its own, after the
    # figures of the other modes
    try:
        failures += coarse_rates(args.out)
    except SystemExit as problem:
        failures.append(f"384-level strips: {problem}")

    for failure in failures:
        print(f"FAIL {failure}")
    print("performance: " + ("met" if not failures else "not met"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
