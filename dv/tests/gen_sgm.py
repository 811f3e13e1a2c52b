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
    if args.case == "random":
        # Uniform costs with runs of saturated and of tiny values
        left = rng.integers(0, 256, (args.height, args.width)).astype(np.uint8)
        left_flag = rng.random(left.shape) < args.flag_rate
        right_flag = rng.random(left.shape) < args.flag_rate
        invalid = cnk_model.invalid_mask(desc, left_flag, right_flag)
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", choices=["planes", "random"], default="planes")
    parser.add_argument("--penalties", choices=["random", "max", "zero"], default="random")
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--height", type=int, required=True)
    parser.add_argument("--groups", type=int, default=1)
    parser.add_argument("--dmin", type=int, default=0)
    parser.add_argument("--flag-rate", type=float, default=0.02)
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

    left, left_flag, cost, invalid = inputs(args, desc, rng)
    sums = cnk_model.path_sum(desc, cost, invalid, left)
    index = cnk_model.p2_indices(desc, left)

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "config.txt"), "w", encoding="utf-8") as handle:
        for name in ("width", "height", "dmin", "groups", "p1"):
            handle.write(f"{name} {getattr(desc, name)}\n")
        for entry, value in enumerate(desc.p2):
            handle.write(f"p2_{entry} {value}\n")
    with open(os.path.join(args.out, "cost.hex"), "w", encoding="utf-8") as handle:
        handle.write(hex_lines(cost, 2))
    with open(os.path.join(args.out, "expect.hex"), "w", encoding="utf-8") as handle:
        handle.write(hex_lines(sums, 3))
    # One 64-bit invalid word per pixel and group, disparity 64g + b in bit b
    weights = np.left_shift(np.uint64(1), np.arange(64, dtype=np.uint64))
    words = (invalid.reshape(args.height, args.width, args.groups, 64).astype(np.uint64)
             * weights).sum(axis=3, dtype=np.uint64)
    with open(os.path.join(args.out, "invalid.hex"), "w", encoding="utf-8") as handle:
        handle.write("".join(f"{int(word):016x}\n" for word in words.ravel()))
    packed = sum(index[path].astype(np.int64) << (4 * path) for path in range(cnk_model.PATHS))
    packed = packed | (left_flag.astype(np.int64) << 16)
    with open(os.path.join(args.out, "pixel.hex"), "w", encoding="utf-8") as handle:
        handle.write(hex_lines(packed, 5))
    print(f"gen_sgm: {args.case} {args.width}x{args.height} levels {levels} p1 {p1} "
          f"p2 {desc.p2}, {int(invalid.sum())} of {invalid.size} elements invalid, "
          f"largest sum {int(sums.max())}")


if __name__ == "__main__":
    main()
