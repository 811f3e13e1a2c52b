#!/usr/bin/env python3
"""Vectors for the cnk_sel and cnk_post bench, with expected pixels from the reference model."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import cnk_model  # noqa: E402
import gen_sel  # noqa: E402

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


def corners(desc, chosen, found, d_right, checked, code, filtered):
    """Counts of the corners of the left-right check, the median and the codes."""
    height, width = code.shape
    stats = {f"code_{value}": int((code == value).sum()) for value in range(16)}
    valid_sel = chosen.code < cnk_model.CODE_FIRST_INVALID
    rows = np.arange(height)[:, None]
    right = np.clip(np.arange(width)[None, :] - chosen.dint, 0, width - 1)
    gap = np.abs(chosen.dint - d_right[rows, right])
    stats["lr_at_thresh"] = int((valid_sel & (gap == desc.lr_thresh)).sum())
    stats["lr_above_thresh"] = int((valid_sel & (gap == desc.lr_thresh + 1)).sum())
    stats["lr_fail"] = int((valid_sel & (gap > desc.lr_thresh)).sum())
    # An ambiguous pixel that would also fail the check keeps UNIQUE
    ambiguous = chosen.code == cnk_model.CODE_UNIQUE
    stats["unique_over_lr"] = int((ambiguous & (gap > desc.lr_thresh)).sum())

    # Median corners
    valid = code < cnk_model.CODE_FIRST_INVALID
    padded = np.pad(valid, 1, mode="edge")
    neighbour_invalid = np.zeros(valid.shape, bool)
    for dy in range(3):
        for dx in range(3):
            neighbour_invalid |= ~padded[dy:dy + height, dx:dx + width]
    changed = valid & (filtered != checked)
    border = np.zeros(valid.shape, bool)
    border[0, :] = border[-1, :] = True
    border[:, 0] = border[:, -1] = True
    stats["median_changed"] = int(changed.sum())
    stats["median_changed_border"] = int((changed & border).sum())
    stats["median_invalid_neighbour"] = int((valid & neighbour_invalid).sum())
    stats["median_changed_invalid_neighbour"] = int((changed & neighbour_invalid).sum())
    stats["conf_levels"] = int(len(np.unique(code[valid])))
    return stats


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--scene", choices=["planes", "textureless", "flat", "constant"],
                        default="planes")
    parser.add_argument("--sums", choices=["images"] + sorted(gen_sel.CASES), default="images",
                        help="path sums from source images, or crafted by a gen_sel case")
    parser.add_argument("--mesh", choices=["identity", "outside", "random"], default="identity")
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--height", type=int, required=True)
    parser.add_argument("--groups", type=int, default=1)
    parser.add_argument("--dmin", type=int, default=0)
    parser.add_argument("--p1", type=int, default=8)
    parser.add_argument("--p2", type=int, default=None, help="one P2 for every table entry")
    parser.add_argument("--features", type=lambda text: int(text, 0), default=0,
                        help="enable bits: 1 sub-pixel, 2 uniqueness, 4 LR, 8 median, 16 confidence")
    parser.add_argument("--uniq-ratio", type=int, default=0)
    parser.add_argument("--lr-thresh", type=int, default=0)
    parser.add_argument("--conf-shift", type=int, default=0)
    parser.add_argument("--flag-rate", type=float, default=0.03)
    parser.add_argument("--need", action="append", default=[],
                        help="corner=count that the vectors must hold")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    desc = cnk_model.Desc(width=args.width, height=args.height, dmin=args.dmin,
                          groups=args.groups, p1=args.p1, uniq_ratio=args.uniq_ratio,
                          lr_thresh=args.lr_thresh, conf_shift=args.conf_shift)
    for bit, name in enumerate(gen_sel.ENABLES):
        setattr(desc, name, (args.features >> bit) & 1)
    if args.p2 is not None:
        desc.p2 = [args.p2] * cnk_model.P2_ENTRIES
    levels = desc.levels
    pixels = args.width * args.height
    if pixels > MAX_BENCH_PIXELS or pixels * levels > MAX_BENCH_ELEMENTS:
        raise SystemExit("case is larger than the bench arrays")
    if not cnk_model.check_descriptor(cnk_model.layout(desc)):
        raise SystemExit("descriptor outside the specification's limits")

    # Path sums from the model chain, or crafted
    if args.sums == "images":
        left_src, right_src = scene(args, desc, rng)
        left = cnk_model.rectify(desc, left_src, mesh(args, rng))
        right = cnk_model.rectify(desc, right_src, mesh(args, rng))
        cost, invalid = cnk_model.cost_volume(desc, left.pix, left.flag, right.pix, right.flag)
        sums = cnk_model.path_sum(desc, cost, invalid, left.pix)
        left_flag = left.flag
    else:
        sums, invalid, left_flag = gen_sel.build(desc, args.sums, rng, flag_rate=args.flag_rate)

    # Selection, left-right check, median and packing
    chosen = cnk_model.select_detail(desc, sums, invalid, left_flag)
    dint = chosen.dint
    found, d_right = cnk_model.right_winners(desc, sums, invalid)
    checked, code = cnk_model.lr_check(desc, chosen.disp16, dint, chosen.code, found, d_right)
    filtered = cnk_model.median(desc, checked, code)
    out_map = cnk_model.pack_map(filtered, code)
    sel_map = cnk_model.pack_map(chosen.disp16, chosen.code)
    stats = corners(desc, chosen, found, d_right, checked, code, filtered)
    needs = {}
    for text in args.need:
        name, _, count = text.partition("=")
        needs[name] = int(count)
    missing = [f"{name} {stats.get(name, 0)} < {count}" for name, count in needs.items()
               if stats.get(name, 0) < count]
    if missing:
        raise SystemExit(f"vectors lack corners: {', '.join(missing)}")

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "config.txt"), "w", encoding="utf-8") as handle:
        for name in gen_sel.CONFIG_FIELDS:
            handle.write(f"{name} {int(getattr(desc, name))}\n")
    with open(os.path.join(args.out, "sum.hex"), "w", encoding="utf-8") as handle:
        handle.write(hex_lines(sums, 3))
    # One 64-bit invalid word per pixel and group, disparity 64g + b in bit b
    weights = np.left_shift(np.uint64(1), np.arange(64, dtype=np.uint64))
    words = (invalid.reshape(args.height, args.width, args.groups, 64).astype(np.uint64)
             * weights).sum(axis=3, dtype=np.uint64)
    with open(os.path.join(args.out, "invalid.hex"), "w", encoding="utf-8") as handle:
        handle.write("".join(f"{int(word):016x}\n" for word in words.ravel()))
    # Per pixel out of cnk_sel: bit 24 left flag, 23:16 dint, 15:12 code, 11:0 field
    packed = (np.asarray(left_flag, np.int64) << 24) | (dint.astype(np.int64) << 16) \
        | sel_map.astype(np.int64)
    with open(os.path.join(args.out, "pixel.hex"), "w", encoding="utf-8") as handle:
        handle.write("".join(f"{int(value):07x}\n" for value in packed.ravel()))
    with open(os.path.join(args.out, "map.hex"), "w", encoding="utf-8") as handle:
        handle.write(hex_lines(out_map, 4))
    with open(os.path.join(args.out, "rwin.hex"), "w", encoding="utf-8") as handle:
        handle.write(hex_lines((np.asarray(found, np.int64) << 8) | d_right, 3))

    # Ties between the winner and a higher valid disparity, so the tie rule is exercised
    masked = np.where(invalid, 1 << 20, sums)
    best = masked.min(axis=2)
    ties = int(((masked == best[..., None]).sum(axis=2) > 1)[best < (1 << 20)].sum())
    counts = np.bincount(np.asarray(code).ravel(), minlength=16)
    source = args.sums if args.sums != "images" else f"{args.scene} {args.mesh}"
    shown = "".join(f", {name} {stats[name]}" for name in sorted(needs))
    print(f"gen_post: {source} {args.width}x{args.height} dmin {args.dmin} "
          f"levels {levels} features {args.features:#x}: {int(counts[:8].sum())} valid, "
          f"{counts[8]} no match, {counts[9]} outside, {counts[10]} unique, {counts[11]} LR, "
          f"{ties} pixels with a tied minimum{shown}")


if __name__ == "__main__":
    main()
