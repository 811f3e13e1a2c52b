#!/usr/bin/env python3
"""Vectors for the cnk_sel and cnk_post bench, with expected pixels from the reference model."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import cnk_model  # noqa: E402

# Sizes of the bench arrays in dv/tb/tb_post.sv
MAX_BENCH_PIXELS = 32768
MAX_BENCH_ELEMENTS = 3_000_000


def hex_lines(values, digits):
    table = np.array([f"{value:0{digits}x}\n" for value in range(16 ** digits)])
    return "".join(table[np.asarray(values, np.int64).ravel()])


def scene(args, desc, rng):
    """Source images of both cameras."""
    width, height, levels = args.width, args.height, desc.levels
    if args.scene == "flat":
        pair = cnk_model.flat_scene(width, height)
    elif args.scene == "constant":
        disparity = args.dmin + int(rng.integers(0, levels))
        pair = cnk_model.constant_scene(width, height, disparity, args.seed)
    else:
        pair = cnk_model.plane_scene(width, height, args.seed, args.dmin, levels,
                                     flat=args.scene == "textureless")
    left = pair.left.astype(np.uint8).copy()
    right = pair.right.astype(np.uint8).copy()
    if args.scene == "textureless":
        # Grey bands across both views, where every valid disparity ties
        for row in range(height):
            if (row // 4) % 3 == 1:
                left[row] = 128
                right[row] = 128
    return left, right


def mesh(args, rng):
    if args.mesh == "outside":
        return cnk_model.outside_mesh(args.width, args.height)
    if args.mesh == "random":
        return cnk_model.random_mesh(args.width, args.height, rng)
    return cnk_model.identity_mesh(args.width, args.height)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--scene", choices=["planes", "textureless", "flat", "constant"],
                        default="planes")
    parser.add_argument("--mesh", choices=["identity", "outside", "random"], default="identity")
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--height", type=int, required=True)
    parser.add_argument("--groups", type=int, default=1)
    parser.add_argument("--dmin", type=int, default=0)
    parser.add_argument("--p1", type=int, default=8)
    parser.add_argument("--p2", type=int, default=None, help="one P2 for every table entry")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    desc = cnk_model.Desc(width=args.width, height=args.height, dmin=args.dmin,
                          groups=args.groups, p1=args.p1)
    if args.p2 is not None:
        desc.p2 = [args.p2] * cnk_model.P2_ENTRIES
    levels = desc.levels
    pixels = args.width * args.height
    if pixels > MAX_BENCH_PIXELS or pixels * levels > MAX_BENCH_ELEMENTS:
        raise SystemExit("case is larger than the bench arrays")
    if not cnk_model.check_descriptor(cnk_model.layout(desc)):
        raise SystemExit("descriptor outside the specification's limits")

    # Model chain up to the selection
    left_src, right_src = scene(args, desc, rng)
    left = cnk_model.rectify(desc, left_src, mesh(args, rng))
    right = cnk_model.rectify(desc, right_src, mesh(args, rng))
    cost, invalid = cnk_model.cost_volume(desc, left.pix, left.flag, right.pix, right.flag)
    sums = cnk_model.path_sum(desc, cost, invalid, left.pix)
    disp16, dint, code = cnk_model.select(desc, sums, invalid, left.flag)
    out_map = cnk_model.pack_map(disp16, code)

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "config.txt"), "w", encoding="utf-8") as handle:
        for name in ("width", "height", "dmin", "groups"):
            handle.write(f"{name} {getattr(desc, name)}\n")
    with open(os.path.join(args.out, "sum.hex"), "w", encoding="utf-8") as handle:
        handle.write(hex_lines(sums, 3))
    # One 64-bit invalid word per pixel and group, disparity 64g + b in bit b
    weights = np.left_shift(np.uint64(1), np.arange(64, dtype=np.uint64))
    words = (invalid.reshape(args.height, args.width, args.groups, 64).astype(np.uint64)
             * weights).sum(axis=3, dtype=np.uint64)
    with open(os.path.join(args.out, "invalid.hex"), "w", encoding="utf-8") as handle:
        handle.write("".join(f"{int(word):016x}\n" for word in words.ravel()))
    # Per pixel: bit 24 left flag, 23:16 dint, 15:0 the map pixel (code 15:12, field 11:0)
    packed = (left.flag.astype(np.int64) << 24) | (dint.astype(np.int64) << 16) \
        | out_map.astype(np.int64)
    with open(os.path.join(args.out, "pixel.hex"), "w", encoding="utf-8") as handle:
        handle.write("".join(f"{int(value):07x}\n" for value in packed.ravel()))

    # Ties between the winner and a higher valid disparity, so the tie rule is exercised
    masked = np.where(invalid, 1 << 20, sums)
    best = masked.min(axis=2)
    ties = int(((masked == best[..., None]).sum(axis=2) > 1)[best < (1 << 20)].sum())
    counts = np.bincount(np.asarray(code).ravel(), minlength=16)
    print(f"gen_post: {args.scene} {args.mesh} {args.width}x{args.height} dmin {args.dmin} "
          f"levels {levels}: {counts[0]} valid, {counts[8]} no match, {counts[9]} outside, "
          f"{ties} pixels with a tied minimum")


if __name__ == "__main__":
    main()
