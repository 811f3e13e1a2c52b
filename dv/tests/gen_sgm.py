#!/usr/bin/env python3
"""Vectors for the cnk_sgm bench, with expected path sums from the reference model."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import cnk_inputs  # noqa: E402
import cnk_model  # noqa: E402

# Sizes of the bench arrays in dv/tb/tb_sgm.sv
MAX_BENCH_PIXELS = 1920 * 8
MAX_BENCH_ELEMENTS = 1_600_000
MAX_BENCH_PATH_ELEMENTS = 400_000

# Fine pass of a 384-level job
WIDE_GROUPS = 6
WINDOW_GROUPS = 3
STARTS = WIDE_GROUPS - WINDOW_GROUPS + 1
GROUP_DISP = 64


def hex_lines(values, digits):
    table = np.array([f"{value:0{digits}x}\n" for value in range(16 ** digits)])
    return "".join(table[np.asarray(values, np.int64).ravel()])


def penalties(args, rng):
    """P1 and a P2 table, random unless the case pins them."""
    if args.penalties == "max":
        return 255, [255] * 16
    if args.penalties == "zero":
        return 0, [0] * 16
    p1 = int(rng.integers(0, 48))
    p2 = [int(value) for value in rng.integers(0, 256, 16)]
    # Keep the extremes and a P2 below P1 in every random table
    p2[int(rng.integers(0, 16))] = 255
    p2[int(rng.integers(0, 16))] = 0
    p2[int(rng.integers(0, 16))] = max(0, p1 - 1)
    return p1, p2


def inputs(args, desc, rng):
    """Left pixels and flags, raw costs and the invalid mask."""
    levels = desc.levels
    if args.starts != "none":
        # The fine pass matches all 384 levels, of which each pixel uses three groups
        desc = desc.copy(groups=WIDE_GROUPS)
        levels = desc.levels
    if args.case == "random":
        # Uniform costs with runs of saturated and of tiny values
        left = rng.integers(0, 256, (args.height, args.width)).astype(np.uint8)
        left_flag = rng.random(left.shape) < args.flag_rate
        right_flag = rng.random(left.shape) < args.flag_rate
        invalid = cnk_model.invalid_mask(desc, left_flag, right_flag)
        if args.invalid == "random":
            # cnk_sgm takes the invalid bits as they come, so a narrow case
            # can keep most levels valid
            invalid = rng.random(invalid.shape) < args.flag_rate
        cost = rng.integers(0, 256, (args.height, args.width, levels)).astype(np.int64)
        cost[rng.random(cost.shape) < 0.05] = 255
        cost[rng.random(cost.shape) < 0.05] = 0
    else:
        pair = cnk_inputs.plane_scene(args.width, args.height, args.seed, args.dmin, levels)
        left = pair.left.astype(np.uint8)
        right = pair.right.astype(np.uint8)
        left_flag = rng.random(left.shape) < args.flag_rate
        right_flag = rng.random(right.shape) < args.flag_rate
        left[left_flag] = 0
        right[right_flag] = 0
        cost, invalid = cnk_model.cost_volume(desc, left, left_flag, right, right_flag)
        cost = cost.astype(np.int64)
    # cnk_dsi gives no promise about the cost of an invalid disparity
    cost[invalid] = rng.integers(0, 256, int(invalid.sum()))
    return left, left_flag, cost, invalid


def window_starts(kind, height, width, rng):
    """Window start of every pixel for the fine-pass cases."""
    if kind == "zero":
        return np.zeros((height, width), np.int64)
    if kind == "random":
        return rng.integers(0, STARTS, (height, width))
    if kind == "guide":
        # As the guide places them, one start per 2x2 block
        blocks = rng.integers(0, STARTS, ((height + 1) // 2, (width + 1) // 2))
        return np.repeat(np.repeat(blocks, 2, axis=0), 2, axis=1)[:height, :width]
    # Runs of equal starts, broken by steps of every size in both directions
    starts = np.empty((height, width), np.int64)
    for row in range(height):
        value = int(rng.integers(0, STARTS))
        for col in range(width):
            if rng.random() < 0.4:
                value = int(rng.integers(0, STARTS))
            starts[row, col] = value
    return starts


def step_coverage(starts):
    """Pairs (predecessor start, start) that each path sees, as a 4 x 4 x 4 count."""
    height, width = starts.shape
    count = np.zeros((4, STARTS, STARTS), np.int64)
    pairs = [
        (starts[:, :-1], starts[:, 1:]),
        (starts[:-1, :-1], starts[1:, 1:]),
        (starts[:-1, :], starts[1:, :]),
        (starts[:-1, 1:], starts[1:, :-1]),
    ]
    for path, (before, after) in enumerate(pairs):
        np.add.at(count[path], (before.ravel(), after.ravel()), 1)
    return count


def windowed_paths(desc, cost, invalid, lpix, starts):
    """Path costs of the fine pass (4 x H x W x 384), written from the
    recurrence of the fine pass with the levels outside a window at infinity.

    It shares no code with the model's aggregation and serves as a cross-check
    of it. Levels outside the pixel's window are returned as -1.
    """
    height, width, levels = cost.shape
    none = 1 << 20
    cost = np.where(invalid, 255, cost).astype(np.int64)
    level = np.arange(levels)
    window = (level[None, None, :] >= GROUP_DISP * starts[:, :, None]) & \
        (level[None, None, :] < GROUP_DISP * (starts[:, :, None] + WINDOW_GROUPS))
    index = cnk_model.p2_indices(desc, lpix)
    table = np.asarray(desc.p2, np.int64)
    p1 = int(desc.p1)

    def step(prev, prev_window, here, here_window, p2):
        prev = np.where(prev_window, prev, none)
        low = prev.min(axis=1)
        best = prev.copy()
        best[:, 1:] = np.minimum(best[:, 1:], prev[:, :-1] + p1)
        best[:, :-1] = np.minimum(best[:, :-1], prev[:, 1:] + p1)
        best = np.minimum(best, (low + p2)[:, None])
        return np.where(here_window, here + best - low[:, None], none)

    paths = np.full((4, height, width, levels), none, np.int64)
    start_cost = np.where(window, cost, none)
    # Left to right, all rows at once
    paths[0, :, 0] = start_cost[:, 0]
    for col in range(1, width):
        paths[0, :, col] = step(paths[0, :, col - 1], window[:, col - 1], cost[:, col],
                                window[:, col], table[index[0, :, col]])
    # Rows from the top, all columns at once
    paths[1:, 0] = start_cost[0]
    for row in range(1, height):
        here = cost[row]
        here_window = window[row]
        paths[1, row, 0] = start_cost[row, 0]
        paths[1, row, 1:] = step(paths[1, row - 1, :-1], window[row - 1, :-1], here[1:],
                                 here_window[1:], table[index[1, row, 1:]])
        paths[2, row] = step(paths[2, row - 1], window[row - 1], here, here_window,
                             table[index[2, row]])
        paths[3, row, -1] = start_cost[row, -1]
        paths[3, row, :-1] = step(paths[3, row - 1, 1:], window[row - 1, 1:], here[:-1],
                                  here_window[:-1], table[index[3, row, :-1]])
    if np.any(paths[:, window] >= none) or np.any(paths[:, ~window] != none):
        raise SystemExit("windowed reference left a level of a window unset")
    return np.where(window[None], paths, -1)


def phase_order(volume, starts):
    """The three groups of every pixel in phase order, group G at phase G mod 3."""
    height, width = starts.shape
    out = np.empty(volume.shape[:-1] + (WINDOW_GROUPS * GROUP_DISP,), volume.dtype)
    for phase in range(WINDOW_GROUPS):
        group = np.where(phase >= starts, phase, phase + WINDOW_GROUPS)
        first = (GROUP_DISP * group)[..., None] + np.arange(GROUP_DISP)
        taken = np.take_along_axis(volume, np.broadcast_to(
            first, volume.shape[:-3] + (height, width, GROUP_DISP)), axis=-1)
        out[..., phase * GROUP_DISP:(phase + 1) * GROUP_DISP] = taken
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", choices=["planes", "random"], default="planes")
    parser.add_argument("--penalties", choices=["random", "max", "zero"], default="random")
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--height", type=int, required=True)
    parser.add_argument("--groups", type=int, default=1)
    parser.add_argument("--dmin", type=int, default=0)
    parser.add_argument("--flag-rate", type=float, default=0.02)
    parser.add_argument("--invalid", choices=["edge", "random"], default="edge",
                        help="random cases: invalid levels by the edge rule and flags, or at random")
    parser.add_argument("--starts", choices=["none", "zero", "random", "guide", "steps"],
                        default="none", help="fine pass of a 384-level job with these window starts")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    p1, p2 = penalties(args, rng)
    desc = cnk_model.Desc(width=args.width, height=args.height, dmin=args.dmin,
                          groups=args.groups, p1=p1, p2=p2)
    levels = desc.levels
    if args.width * args.height > MAX_BENCH_PIXELS or \
            args.width * args.height * levels > MAX_BENCH_ELEMENTS:
        raise SystemExit("case is larger than the bench arrays")
    if not cnk_model.check_descriptor(cnk_model.layout(desc)):
        raise SystemExit("descriptor outside the specification's limits")

    fine = args.starts != "none"
    if fine and args.groups != WINDOW_GROUPS:
        raise SystemExit("the fine pass runs three groups")
    left, left_flag, cost, invalid = inputs(args, desc, rng)
    index = cnk_model.p2_indices(desc, left)
    starts = np.zeros((args.height, args.width), np.int64)
    if fine:
        starts = window_starts(args.starts, args.height, args.width, rng)
        fine_desc = desc.copy(coarse_fine=1)
        paths = cnk_model.fine_path_costs(fine_desc, cost, invalid, starts, left).astype(np.int64)
        window = cnk_model.window_mask(starts)
        check = windowed_paths(desc, cost, invalid, left, starts)
        if not np.array_equal(np.where(window[None], paths, -1), check):
            raise SystemExit("model and windowed cross-check differ")
        sums = phase_order(paths.sum(axis=0), starts)
        paths = phase_order(paths, starts)
        cost = phase_order(cost, starts)
        invalid = phase_order(invalid, starts)
        coverage = step_coverage(starts)
        steps = [sorted({int(b) - int(a) for a, b in zip(*np.nonzero(coverage[path]))})
                 for path in range(4)]
        print(f"gen_sgm: start steps seen per path {steps}")
        if args.starts in ("random", "steps") and np.any(coverage == 0):
            raise SystemExit("a path misses a pair of window starts, make the case larger")
    else:
        paths = cnk_model.path_costs(desc, cost, invalid, left).astype(np.int64)
        sums = paths.sum(axis=0)

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "config.txt"), "w", encoding="utf-8") as handle:
        for name in ("width", "height", "dmin", "groups", "p1"):
            handle.write(f"{name} {getattr(desc, name)}\n")
        handle.write(f"coarse_fine {int(fine)}\n")
        for entry, value in enumerate(desc.p2):
            handle.write(f"p2_{entry} {value}\n")
    with open(os.path.join(args.out, "cost.hex"), "w", encoding="utf-8") as handle:
        handle.write(hex_lines(cost, 2))
    with open(os.path.join(args.out, "expect.hex"), "w", encoding="utf-8") as handle:
        handle.write(hex_lines(sums, 3))
    # Four 9-bit path costs per element, path p in bits 9p + 8 to 9p
    if args.width * args.height * levels <= MAX_BENCH_PATH_ELEMENTS:
        packed = sum(paths[path].astype(np.int64) << (9 * path) for path in range(4))
        with open(os.path.join(args.out, "paths.hex"), "w", encoding="utf-8") as handle:
            handle.write("".join(f"{int(value):09x}\n" for value in packed.ravel()))
    # One 64-bit invalid word per pixel and group, disparity 64g + b in bit b
    weights = np.left_shift(np.uint64(1), np.arange(64, dtype=np.uint64))
    words = (invalid.reshape(args.height, args.width, args.groups, 64).astype(np.uint64)
             * weights).sum(axis=3, dtype=np.uint64)
    with open(os.path.join(args.out, "invalid.hex"), "w", encoding="utf-8") as handle:
        handle.write("".join(f"{int(word):016x}\n" for word in words.ravel()))
    packed = sum(index[path].astype(np.int64) << (4 * path) for path in range(cnk_model.PATHS))
    packed = packed | (left_flag.astype(np.int64) << 16) | (starts << 17)
    with open(os.path.join(args.out, "pixel.hex"), "w", encoding="utf-8") as handle:
        handle.write(hex_lines(packed, 5))
    print(f"gen_sgm: {args.case} {args.width}x{args.height} levels {levels} p1 {p1} "
          f"p2 {desc.p2}, {int(invalid.sum())} of {invalid.size} elements invalid, "
          f"largest sum {int(sums.max())}")


if __name__ == "__main__":
    main()
