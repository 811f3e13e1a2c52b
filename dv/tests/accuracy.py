#!/usr/bin/env python3
"""Accuracy of the bit-exact model on the synthetic scene set."""

import argparse
import concurrent.futures
import os
import sys
import time

import numpy as np

REPO = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(REPO, "dv", "model"))

import cnk_model as model  # noqa: E402
import float_sgm  # noqa: E402
import scenes  # noqa: E402

# Limits of the requirements
BAD_PIXEL_LIMIT = 0.04
FLOAT_AGREEMENT = 0.99

# The recommended settings of the specification, with every feature on
RECOMMENDED = {
    "weight_census": 3,
    "weight_sad": 1,
    "cost_shift": 3,
    "p1": 12,
    "p2": [56, 48, 42, 37, 34, 31, 28, 26, 24, 22, 21, 20, 19, 18, 17, 16],
    "uniq_ratio": 1,
    "lr_thresh": 1,
    "conf_shift": 2,
}
ALL_FEATURES = {"subpix_en": 1, "uniq_en": 1, "lr_en": 1, "median_en": 1, "conf_en": 1}

# Modes and their EIGHT_PATH bit. The float SGM of each mode is the reference.
MODES = {"four": 0, "eight": 1}

# 384-level mode runs on its own, wider scenes. Its reference is the float SGM
# with the same coarse pass and guide rule, and the float SGM over all 384
# levels at full resolution is reported beside it without a limit. A pixel
# with no valid coarse neighbour searches the lowest window, where most of a
# road scene lies.
WIDE_MODE = "384"
ALL_MODES = tuple(MODES) + (WIDE_MODE,)
WIDE_DEFAULT_START = 0

# Bin tables by code width for --record-layout. The 3-bit one is the
# specification's. The 4-bit one keeps its ends and adds the half-octave
# steps, with 4 and 6 below 8.
BIN_TABLES = {
    3: (0, 8, 16, 32, 64, 128, 256, 512),
    4: (0, 4, 6, 8, 12, 16, 24, 32, 48, 64, 96, 128, 192, 256, 384, 512),
}


def scene_desc(spec, tag=1, settings=None, eight_path=0, coarse_fine=0):
    groups = model.MAX_GROUPS if coarse_fine else spec.groups
    desc = model.Desc(tag=tag, width=spec.width, height=spec.height, dmin=spec.dmin,
                      groups=groups, eight_path=eight_path, coarse_fine=coarse_fine,
                      default_start=WIDE_DEFAULT_START if coarse_fine else 0, **ALL_FEATURES)
    for name, value in (settings or RECOMMENDED).items():
        setattr(desc, name, list(value) if isinstance(value, list) else value)
    return model.layout(desc)


def parse_record_layout(text):
    """A record layout from F,B[,table][,rounding], the table entries joined by '/'."""
    if text is None:
        return model.RECORD_LAYOUT
    fields = text.split(",")
    try:
        fine_w, bin_w = int(fields[0]), int(fields[1])
        rest = fields[2:]
        rounding = rest.pop() if rest and rest[-1] in model.ROUNDINGS else None
        if len(rest) > 1:
            raise ValueError("too many fields")
        table = tuple(int(value) for value in rest[0].split("/")) if rest else BIN_TABLES[bin_w]
        layout = model.RecordLayout(fine_w=fine_w, bin_w=bin_w, table=table,
                                    rounding=rounding or model.RECORD_LAYOUT.rounding)
        layout.check()
    except (IndexError, KeyError, ValueError) as error:
        raise SystemExit(f"accuracy: bad record layout {text}: {error}") from None
    return layout


def describe_layout(layout):
    return (f"F {layout.fine_w}, B {layout.bin_w}, table {'/'.join(map(str, layout.table))}, "
            f"{layout.rounding} rounding")


def parse_settings(changes):
    """The recommended settings with name=value changes (p2 as 16 comma-separated values)."""
    settings = dict(RECOMMENDED)
    for change in changes:
        name, _, text = change.partition("=")
        if name not in settings:
            raise SystemExit(f"unknown setting {name}")
        settings[name] = [int(value) for value in text.split(",")] if name == "p2" else int(text)
        if name == "p2" and len(settings[name]) != len(RECOMMENDED["p2"]):
            raise SystemExit("p2 needs 16 values")
    return settings


class Counts:
    """Pixel counts of one map against its scene, summed over scenes for the total."""

    def __init__(self, measured=0, bad=0, valid=0, off_valid=0, map_valid=0, close=0,
                 close_full=0):
        self.measured = measured
        self.bad = bad
        self.valid = valid
        self.off_valid = off_valid
        self.map_valid = map_valid
        self.close = close
        self.close_full = close_full

    @classmethod
    def of(cls, out_map, truth, nonoccluded, float_disp, subpixel=16, full_disp=None):
        """Counts of one map, its field in 1/subpixel pixel.

        full_disp, in 384-level mode, is the float SGM over all 384 levels.
        """
        mask = np.asarray(nonoccluded, bool) & np.isfinite(truth)
        if not mask.any():
            raise ValueError("no non-occluded pixel to measure")
        got = float_sgm.map_disparity(out_map, subpixel)
        valid = mask & np.isfinite(got)
        off = valid & (np.abs(np.nan_to_num(got) - np.nan_to_num(truth)) > float_sgm.OFF_BY)
        map_valid = np.isfinite(got)
        if not map_valid.any():
            raise ValueError("the map has no valid pixel")
        close = map_valid & np.isfinite(float_disp) & (
            np.abs(np.nan_to_num(got) - np.nan_to_num(float_disp)) <= float_sgm.OFF_BY)
        close_full = 0
        if full_disp is not None:
            close_full = int((map_valid & np.isfinite(full_disp) & (
                np.abs(np.nan_to_num(got) - np.nan_to_num(full_disp)) <= float_sgm.OFF_BY)).sum())
        counts = cls(int(mask.sum()), int(off.sum() + (mask & ~valid).sum()), int(valid.sum()),
                     int(off.sum()), int(map_valid.sum()), int(close.sum()), close_full)

        # Same figures through the metric functions, so the two cannot drift apart
        rates = float_sgm.bad_pixel_rate(out_map, truth, nonoccluded, subpixel)
        agreement = float_sgm.float_agreement(out_map, float_disp, subpixel)
        if (abs(rates[0] - counts.bad_rate) > 1e-12 or abs(rates[2] - counts.valid_share) > 1e-12
                or abs(agreement - counts.agreement) > 1e-12):
            raise ValueError("pixel counts and metric functions disagree")
        if full_disp is not None and abs(float_sgm.float_agreement(out_map, full_disp, subpixel)
                                         - counts.full_agreement) > 1e-12:
            raise ValueError("pixel counts and metric functions disagree")
        return counts

    def __add__(self, other):
        return Counts(*(getattr(self, name) + getattr(other, name) for name in vars(self)))

    @property
    def bad_rate(self):
        return self.bad / self.measured

    @property
    def valid_share(self):
        return self.valid / self.measured

    @property
    def bad_valid_rate(self):
        return self.off_valid / max(self.valid, 1)

    @property
    def agreement(self):
        return self.close / self.map_valid

    @property
    def full_agreement(self):
        return self.close_full / self.map_valid

    def misses(self):
        missed = []
        if self.bad_rate > BAD_PIXEL_LIMIT:
            missed.append("bad")
        if self.agreement < FLOAT_AGREEMENT:
            missed.append("float")
        return missed


def measure(spec, settings=None, modes=tuple(MODES), layout=None):
    """Render one scene, run both models in each mode and count.

    Returns (name, counts by mode, seconds).
    """
    start = time.time()

    # Every record function of the model reads the module's layout
    if layout is not None:
        model.RECORD_LAYOUT = layout
    scene = scenes.render(spec)
    counts = {}
    for mode in modes:
        if mode == WIDE_MODE:
            desc = scene_desc(spec, settings=settings, coarse_fine=1)
            problems = model.descriptor_errors(desc, model.FEATURES_COARSE_FINE)
        else:
            desc = scene_desc(spec, settings=settings, eight_path=MODES[mode])
            problems = model.descriptor_errors(desc)
        if problems:
            raise ValueError(f"{spec.name}: descriptor refused by the model: {problems}")
        result = model.run_images(desc, scene.left, scene.right, scene.lmesh, scene.rmesh)
        reference = float_sgm.run(desc, scene.left, scene.right, scene.lmesh, scene.rmesh)
        if mode == WIDE_MODE:
            del result.sums
            full = float_sgm.run_full_range(desc, scene.left, scene.right, scene.lmesh, scene.rmesh)
            counts[mode] = Counts.of(result.map, scene.disparity, scene.nonoccluded,
                                     reference.disparity, subpixel=8, full_disp=full.disparity)
        else:
            counts[mode] = Counts.of(result.map, scene.disparity, scene.nonoccluded,
                                     reference.disparity)
    return spec.name, counts, time.time() - start


def _measure_safely(job):
    spec, settings, modes, layout = job
    try:
        return measure(spec, settings, modes, layout), None
    except Exception as error:  # noqa: BLE001 reported by the parent, which fails the run
        return None, f"{spec.name}: {type(error).__name__}: {error}"


def describe(spec):
    pair = "identity" if spec.left_warp.is_identity() and spec.right_warp.is_identity() else "warped"
    return (f"{spec.width}x{spec.height}", f"{spec.dmin}+{spec.levels}", f"{spec.noise:g}", pair)


def row(name, mode, shape, counts, verdict):
    full = f" {100 * counts.full_agreement:7.2f}" if mode == WIDE_MODE else ""
    return (f"{name:24} {mode:>5} {shape[0]:>8} {shape[1]:>7} {shape[2]:>5} {shape[3]:>8} "
            f"{100 * counts.bad_rate:7.2f} {100 * counts.valid_share:7.2f} "
            f"{100 * counts.bad_valid_rate:7.2f} {100 * counts.agreement:7.2f}{full}  {verdict}")


def read_dump(path, tag):
    """The map of one job from the testbench's map dump."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    for number, line in enumerate(lines):
        fields = line.split()
        if fields[:1] == ["map"] and int(fields[1]) == tag:
            width, height = int(fields[2]), int(fields[3])
            rows = [[int(word, 16) for word in text.split()]
                    for text in lines[number + 1:number + 1 + height]]
            if len(rows) != height or any(len(words) != width for words in rows):
                raise ValueError(f"{path}: map of job {tag} is not {width}x{height}")
            return np.array(rows, np.uint16)
    raise ValueError(f"{path}: no map of job {tag}")


def check_dump(folder):
    """Both figures on the map the engine wrote, against the limits."""
    reference = np.load(os.path.join(folder, "truth.npz"))
    engine_map = read_dump(os.path.join(folder, "map_dump.txt"), int(reference["tag"]))
    counts = Counts.of(engine_map, reference["disparity"], reference["nonoccluded"],
                       reference["float_disparity"], subpixel=int(reference["subpixel"]))
    misses = counts.misses()
    print(f"engine map: bad {100 * counts.bad_rate:.2f}% (limit {100 * BAD_PIXEL_LIMIT:.0f}%, "
          f"invalid pixels counted as bad), valid {100 * counts.valid_share:.2f}%, float "
          f"agreement {100 * counts.agreement:.2f}% (limit {100 * FLOAT_AGREEMENT:.0f}%): "
          f"{'ok' if not misses else 'MISS ' + ','.join(misses)}")
    return 1 if misses else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", metavar="FOLDER",
                        help="check the map dumped by the testbench in a test's folder")
    parser.add_argument("--scenes", default=os.path.join(REPO, "dv", "tests", "cases",
                                                         "accuracy_scenes.json"))
    parser.add_argument("--wide-scenes", default=os.path.join(REPO, "dv", "tests", "cases",
                                                              "accuracy_wide_scenes.json"),
                        help="scenes of 384-level mode")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", help="run the scenes whose name contains this text")
    parser.add_argument("--modes", default=",".join(ALL_MODES),
                        help="comma-separated modes to run: four and eight on the scene set, "
                             f"{WIDE_MODE} on the scenes of 384-level mode")
    parser.add_argument("--set", action="append", default=[], metavar="NAME=VALUE",
                        help="change one recommended setting, to compare settings")
    parser.add_argument("--record-layout", metavar="F,B[,TABLE][,ROUNDING]",
                        help="measure eight-path mode with another record layout: fine and bin "
                             "code widths, the bin table as entries joined by '/' (a default "
                             "exists for B of 3 and 4) and floor or nearest rounding "
                             f"({model.RECORD_LAYOUT.rounding} if left out)")
    args = parser.parse_args()
    settings = parse_settings(args.set)
    layout = parse_record_layout(args.record_layout)
    modes = tuple(mode for mode in args.modes.split(",") if mode)
    if not modes or any(mode not in ALL_MODES for mode in modes):
        raise SystemExit(f"accuracy: modes must be taken from {', '.join(ALL_MODES)}")
    if args.record_layout and "eight" not in modes:
        raise SystemExit("accuracy: a record layout is only used in eight-path mode")
    if args.check:
        return check_dump(args.check)

    start = time.time()
    plain_modes = tuple(mode for mode in modes if mode in MODES)
    specs = [(spec, plain_modes) for spec in scenes.load_specs(args.scenes)] if plain_modes else []
    if WIDE_MODE in modes:
        specs += [(spec, (WIDE_MODE,)) for spec in scenes.load_specs(args.wide_scenes)]
    if args.only:
        specs = [(spec, spec_modes) for spec, spec_modes in specs if args.only in spec.name]
    if not specs:
        raise SystemExit("accuracy: no scene selected")
    # A worker that dies breaks the pool, and the exception ends the run
    with concurrent.futures.ProcessPoolExecutor(max(1, args.jobs)) as pool:
        outcomes = list(pool.map(_measure_safely,
                                 [(spec, settings, spec_modes, layout)
                                  for spec, spec_modes in specs]))

    if args.set:
        print("settings changed from the recommended ones: " + " ".join(args.set))
    if "eight" in modes:
        default = " (the specification's)" if layout == model.RecordLayout() else ""
        print(f"record layout: {describe_layout(layout)}{default}")

    print(f"limits: bad pixels at most {100 * BAD_PIXEL_LIMIT:.0f}% of non-occluded pixels "
          f"(invalid pixels counted as bad), at least {100 * FLOAT_AGREEMENT:.0f}% of valid "
          f"pixels within one disparity of the float SGM")
    header = (f"{'scene':24} {'mode':>5} {'size':>8} {'range':>7} {'noise':>5} {'meshes':>8} "
              f"{'bad%':>7} {'valid%':>7} {'badv%':>7} {'float%':>7}")
    if plain_modes:
        print(header + "  verdict")
    failures = [problem for _, problem in outcomes if problem is not None]
    totals = {(mode, target): Counts() for mode in modes for target in (True, False)}
    missed = []
    measured_target = []
    wide_header = False
    for (spec, spec_modes), (measured, problem) in zip(specs, outcomes):
        if spec_modes == (WIDE_MODE,) and not wide_header:
            print(header + f" {'full%':>7}  verdict")
            wide_header = True
        if problem is not None:
            print(f"{spec.name:24} ERROR {problem}")
            continue
        name, by_mode, _ = measured
        for mode in spec_modes:
            counts = by_mode[mode]
            totals[mode, spec.target] += counts
            misses = counts.misses()
            if spec.target:
                verdict = "ok" if not misses else "MISS " + ",".join(misses)
                missed += [f"{name} ({mode})"] if misses else []
            else:
                verdict = "outside the target set" + (" (" + ",".join(misses) + ")" if misses else "")
            print(row(name, mode, describe(spec), counts, verdict))
            if spec.target:
                measured_target.append((name, mode, counts))

    for mode in modes:
        if totals[mode, True].measured:
            misses = totals[mode, True].misses()
            verdict = "ok" if not misses else "MISS " + ",".join(misses)
            print(row("overall (target set)", mode, ("", "", "", ""), totals[mode, True], verdict))
    for mode in modes:
        scored = [(name, counts) for name, scene_mode, counts in measured_target
                  if scene_mode == mode]
        if scored:
            worst = max(scored, key=lambda item: item[1].bad_rate)
            lowest = min(scored, key=lambda item: item[1].agreement)
            fewest = min(scored, key=lambda item: item[1].valid_share)
            print(f"target set ({mode}): worst bad {100 * worst[1].bad_rate:.2f}% on {worst[0]}, "
                  f"lowest float {100 * lowest[1].agreement:.2f}% on {lowest[0]}, "
                  f"lowest valid {100 * fewest[1].valid_share:.2f}% on {fewest[0]}")
    print("columns: bad% counts invalid pixels as bad, valid% is the share of non-occluded "
          "pixels that are valid, badv% is the bad share among those valid pixels, float% is "
          "the share of valid map pixels within one disparity of the float SGM of the same "
          "mode (four or eight paths)")
    if WIDE_MODE in modes:
        print(f"columns of {WIDE_MODE}: the disparity field is in 1/8 pixel, float% compares "
              "with the float SGM with the same coarse pass and guide rule, full% (no limit) "
              "with the float SGM over all 384 levels at full resolution")
        scored = [counts for _, mode, counts in measured_target if mode == WIDE_MODE]
        if scored:
            lowest = min(counts.full_agreement for counts in scored)
            print(f"target set ({WIDE_MODE}): lowest full% {100 * lowest:.2f}%, over the set "
                  f"{100 * totals[WIDE_MODE, True].full_agreement:.2f}%")
    print(f"accuracy: {len(specs)} scenes in {len(modes)} modes, {len(missed)} missed"
          f"{' (' + ', '.join(missed) + ')' if missed else ''}, {len(failures)} errors, "
          f"wall time {time.time() - start:.0f} s with {args.jobs} processes")
    if failures:
        for problem in failures:
            print(f"error: {problem}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
