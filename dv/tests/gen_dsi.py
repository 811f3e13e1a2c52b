#!/usr/bin/env python3
"""Vectors for the cnk_cost + cnk_dsi bench, with expected values from the reference model.

With --rev the images are those of a reverse pass. The model computes the
costs in image coordinates, and the images, flags, costs and P2 indices are
then turned by 180 degrees into the scan order in which the pass sees them.

With --fine the vectors are those of the fine pass of a 384-level job. The
guide map of W/2 x H/2 pixels is made up here. The model gives the window
start of every pixel and the costs over all 384 levels, from which the bench
takes the window of each pixel.
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import cnk_inputs  # noqa: E402
import cnk_model  # noqa: E402

MAX_BENCH_PIXELS = 1920 * 64
MAX_BENCH_ELEMENTS = 1_600_000
EDGE_BAND = 8
FINE_GROUPS = 3
GUIDE_EDGE_COLS = 3


def hex_lines(values, digits):
    table = np.array([f"{value:0{digits}x}\n" for value in range(16 ** digits)])
    return "".join(table[np.asarray(values, np.int64).ravel()])


def strong_band(rng, height, columns):
    return rng.choice(np.array([10, 245], np.uint8), size=(height, columns))


def guide_map(args, rng):
    """Guide pixels with random upper fields and window starts in bits 1:0."""
    rows, cols = args.height // 2, args.width // 2
    if args.starts == "apart":
        # Neighbours in both directions alternate between windows 0 to 191
        # and 192 to 383, with a few random starts in between
        starts = cnk_model.MAX_START * ((np.arange(rows)[:, None] + np.arange(cols)[None, :]) % 2)
        mixed = rng.random((rows, cols)) < 0.2
        starts = np.where(mixed, rng.integers(0, cnk_model.MAX_START + 1, (rows, cols)), starts)
    else:
        starts = rng.integers(0, cnk_model.MAX_START + 1, (rows, cols))
    if args.starts == "edge":
        # Window 0 at the left edge of most rows, so that columns 0 to 4 have
        # valid levels at DMIN 0
        starts[:, :GUIDE_EDGE_COLS] = np.where(rng.random((rows, 1)) < 0.8, 0,
                                               starts[:, :GUIDE_EDGE_COLS])
    upper = rng.integers(0, 1 << 12, (rows, cols)) << 4
    return (upper | starts).astype(np.int64)


def scene(args, rng):
    levels = cnk_model.WIDE_LEVELS if args.fine else 64 * args.groups
    if args.case == "edges":
        # The left-edge scene with a strong pattern across its right edge too,
        # in both views where they see the same world columns
        disparity = int(rng.integers(args.dmin, args.dmin + min(levels, 24)))
        pair = cnk_inputs.left_edge_scene(args.width, args.height, disparity, args.seed)
        band = min(EDGE_BAND, args.width)
        world = strong_band(rng, args.height, band + disparity)
        pair.left[:, args.width - band:] = world[:, :band]
        first = args.width - band - disparity
        pair.right[:, max(first, 0):] = world[:, max(-first, 0):]
    elif args.case == "edge":
        disparity = int(rng.integers(args.dmin, args.dmin + min(levels, 24)))
        pair = cnk_inputs.left_edge_scene(args.width, args.height, disparity, args.seed)
    elif args.case == "flat":
        pair = cnk_inputs.flat_scene(args.width, args.height, int(rng.integers(0, 256)))
    else:
        pair = cnk_inputs.plane_scene(args.width, args.height, args.seed, args.dmin, levels)
    left = pair.left.astype(np.uint8)
    right = pair.right.astype(np.uint8)
    left_flag = np.zeros(left.shape, bool)
    right_flag = np.zeros(right.shape, bool)
    if args.case == "flags":
        # Scattered flags, a flagged block in each view and flagged edge columns
        left_flag |= rng.random(left.shape) < args.flag_rate
        right_flag |= rng.random(right.shape) < args.flag_rate
        for flags in (left_flag, right_flag):
            y0 = int(rng.integers(0, args.height))
            x0 = int(rng.integers(0, args.width))
            flags[y0:y0 + 3, x0:x0 + 9] = True
        right_flag[:, :2] |= rng.random((args.height, 2)) < 0.5
        left_flag[:, -2:] |= rng.random((args.height, 2)) < 0.5
        if args.rev:
            right_flag[:, -2:] |= rng.random((args.height, 2)) < 0.5
            left_flag[:, :2] |= rng.random((args.height, 2)) < 0.5
    # A flagged pixel reaches cost with value 0
    left[left_flag] = 0
    right[right_flag] = 0
    return left, left_flag, right, right_flag


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", choices=["edge", "edges", "flags", "planes", "flat"],
                        default="planes")
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--height", type=int, required=True)
    parser.add_argument("--dmin", type=int, default=0)
    parser.add_argument("--groups", type=int, default=1)
    parser.add_argument("--weight-census", type=int)
    parser.add_argument("--weight-sad", type=int)
    parser.add_argument("--shift", type=int)
    parser.add_argument("--flag-rate", type=float, default=0.03)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rev", action="store_true", help="reverse pass of an eight-path job")
    parser.add_argument("--eight", action="store_true",
                        help="forward pass of an eight-path job")
    parser.add_argument("--both", action="store_true",
                        help="reverse pass in {out}/rev and forward pass in {out}/fwd")
    parser.add_argument("--fine", action="store_true", help="fine pass of a 384-level job")
    parser.add_argument("--starts", choices=["random", "apart", "edge"], default="random",
                        help="window starts of the guide map in the fine pass")
    parser.add_argument("--then-four", action="store_true",
                        help="fine pass in {out}/fine and a four-path job of the same images "
                             "in {out}/four")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    desc = cnk_model.Desc(
        width=args.width, height=args.height, dmin=args.dmin, groups=args.groups,
        weight_census=args.weight_census if args.weight_census is not None
        else int(rng.integers(0, 16)),
        weight_sad=args.weight_sad if args.weight_sad is not None else int(rng.integers(0, 16)),
        cost_shift=args.shift if args.shift is not None else int(rng.integers(0, 8)))
    if args.fine:
        if args.groups != FINE_GROUPS or args.rev or args.eight or args.both:
            raise SystemExit("the fine pass has three groups and is a forward pass")
        if args.dmin % 2 or args.dmin > 128 or args.width % 32 or args.height % 2:
            raise SystemExit("descriptor outside the specification's limits of 384-level mode")
        desc = desc.copy(coarse_fine=1)
        levels = cnk_model.WIDE_LEVELS
    else:
        levels = desc.levels
        if args.dmin + levels > cnk_model.DISP_LIMIT or args.width % 16 or args.width < 16:
            raise SystemExit("descriptor outside the specification's limits")
    if args.width * args.height > MAX_BENCH_PIXELS or \
            args.width * args.height * levels > MAX_BENCH_ELEMENTS:
        raise SystemExit("case is larger than the bench arrays")

    args.rev = args.rev or args.both
    left, left_flag, right, right_flag = scene(args, rng)
    if args.fine:
        cost, invalid = cnk_model.cost_volume(desc, left, left_flag, right, right_flag,
                                              levels=cnk_model.WIDE_LEVELS)
        guide = guide_map(args, rng)
        fine_out = os.path.join(args.out, "fine") if args.then_four else args.out
        write_pass(fine_out, desc, False, False, left, left_flag, right, right_flag, cost,
                   invalid, guide)
        if args.then_four:
            four = desc.copy(coarse_fine=0)
            if args.dmin + four.levels > cnk_model.DISP_LIMIT:
                raise SystemExit("the four-path job is outside the specification's limits")
            cost4, invalid4 = cnk_model.cost_volume(four, left, left_flag, right, right_flag)
            write_pass(os.path.join(args.out, "four"), four, False, False, left, left_flag,
                       right, right_flag, cost4, invalid4)
        starts = np.bincount((guide & cnk_model.MAX_START).ravel(),
                             minlength=cnk_model.MAX_START + 1)
        print(f"gen_dsi: {args.case} {args.width}x{args.height} dmin {args.dmin} fine pass, "
              f"weights {desc.weight_census}/{desc.weight_sad} shift {desc.cost_shift}, "
              f"window starts 0 to 3 on {'/'.join(str(count) for count in starts)} guide "
              f"pixels, {int(invalid.sum())} of {invalid.size} elements invalid")
        return
    cost, invalid = cnk_model.cost_volume(desc, left, left_flag, right, right_flag)
    if args.both:
        write_pass(os.path.join(args.out, "rev"), desc, True, True, left, left_flag, right,
                   right_flag, cost, invalid)
        write_pass(os.path.join(args.out, "fwd"), desc, False, True, left, left_flag, right,
                   right_flag, cost, invalid)
    else:
        write_pass(args.out, desc, args.rev, args.rev or args.eight, left, left_flag, right,
                   right_flag, cost, invalid)
    passes = "both passes" if args.both else "reverse pass" if args.rev else \
        "eight-path forward pass" if args.eight else "four-path"
    print(f"gen_dsi: {args.case} {args.width}x{args.height} dmin {args.dmin} levels {levels} "
          f"weights {desc.weight_census}/{desc.weight_sad} shift {desc.cost_shift}, {passes}, "
          f"{int(invalid.sum())} of {invalid.size} elements invalid")


def write_pass(out, desc, rev, eight, left, left_flag, right, right_flag, cost, invalid,
               guide=None):
    """Bench files of one pass. A reverse pass sees every array turned by 180 degrees."""
    if rev:
        left, left_flag, right, right_flag = (
            image[::-1, ::-1] for image in (left, left_flag, right, right_flag))
        cost = cost[::-1, ::-1, :]
        invalid = invalid[::-1, ::-1, :]
    p2 = cnk_model.p2_indices(desc, left)

    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "config.txt"), "w", encoding="utf-8") as handle:
        for name in ("width", "height", "dmin", "groups", "weight_census", "weight_sad",
                     "cost_shift"):
            handle.write(f"{name} {getattr(desc, name)}\n")
        handle.write(f"rev {int(rev)}\neight {int(eight)}\nfine {int(guide is not None)}\n")
    for name, pix, flag in (("left", left, left_flag), ("right", right, right_flag)):
        with open(os.path.join(out, f"{name}.hex"), "w", encoding="utf-8") as handle:
            handle.write(hex_lines(pix.astype(np.int64) | (flag.astype(np.int64) << 8), 3))
    with open(os.path.join(out, "expect.hex"), "w", encoding="utf-8") as handle:
        handle.write(hex_lines(cost.astype(np.int64) | (invalid.astype(np.int64) << 8), 3))
    packed = sum(p2[path].astype(np.int64) << (4 * path) for path in range(cnk_model.PATHS))
    with open(os.path.join(out, "p2.hex"), "w", encoding="utf-8") as handle:
        handle.write(hex_lines(packed, 4))
    if guide is not None:
        with open(os.path.join(out, "guide.hex"), "w", encoding="utf-8") as handle:
            handle.write(hex_lines(guide, 4))
        with open(os.path.join(out, "starts.hex"), "w", encoding="utf-8") as handle:
            handle.write(hex_lines(cnk_model.window_starts(guide), 1))


if __name__ == "__main__":
    main()
