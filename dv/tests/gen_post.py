#!/usr/bin/env python3
"""Vectors for the cnk_sel and cnk_post bench, with expected pixels from the reference model.

With --coarse the job is the coarse pass of a 384-level job and the expected
pixels are guide pixels of the model, checked against a second implementation
of the guide rule written here from the specification. With --direct the bench
drives cnk_post alone with the winners of a 384-level fine pass made up here.
"""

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

# 384-level mode, Guide rule
WIDE_LEVELS = 384
WINDOW_LEVELS = 192
GUIDE_MARGIN = 16
MAX_START = 3
GUIDE_KINDS = ("guide_random", "guide_examples", "guide_ends", "guide_textureless")

# Sums of crafted coarse winners
WIN_SUM = 100
OTHER_SUM_LOW = 300
OTHER_SUM_HIGH = 2000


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


def fit(level):
    """Window start centred nearest to a fine level."""
    return np.minimum(MAX_START, np.maximum(0, (np.asarray(level) >> 6) - 1))


def guide_map(dmin, dint, code):
    """Guide pixels of a coarse pass after the left-right check."""
    height, width = code.shape
    valid = np.asarray(code) < cnk_model.CODE_FIRST_INVALID
    level = np.where(valid, 2 * (np.asarray(dint, np.int64) - dmin), 0)
    padded_valid = np.pad(valid, 1, mode="edge")
    padded_level = np.pad(level, 1, mode="edge")
    taps_valid = np.stack([padded_valid[dy:dy + height, dx:dx + width]
                           for dy in range(3) for dx in range(3)])
    taps_level = np.stack([padded_level[dy:dy + height, dx:dx + width]
                           for dy in range(3) for dx in range(3)])
    any_valid = taps_valid.any(axis=0)
    lo = np.where(taps_valid, taps_level, 1 << 20).min(axis=0)
    hi = np.where(taps_valid, taps_level, -1).max(axis=0)
    middle_start = fit((lo + hi) >> 1)
    fits = (((middle_start == 0) | (lo >= 64 * middle_start + GUIDE_MARGIN))
            & ((middle_start == MAX_START)
               | (hi <= 64 * middle_start + WINDOW_LEVELS - 1 - GUIDE_MARGIN)))
    start = np.where(fits, middle_start, np.where(valid, fit(level), fit(hi)))
    rule = np.where(~any_valid, 1, np.where(fits, 2, np.where(valid, 3, 4)))
    return start, rule


def guide_pixels(dmin, dint, code, default_start):
    start, rule = guide_map(dmin, dint, code)
    start = np.where(rule == 1, default_start, start)
    valid = np.asarray(code) < cnk_model.CODE_FIRST_INVALID
    coarse = np.where(valid, np.asarray(dint, np.int64), 0)
    return (np.asarray(code, np.int64) << 12) | (coarse << 4) | start


def guide_targets(args, desc, rng):
    """Coarse winner k* and validity of every pixel for a crafted guide case."""
    height, width = args.height, args.width
    kstar = rng.integers(0, WINDOW_LEVELS, (height, width))
    valid = rng.random((height, width)) >= 0.35
    if args.sums == "guide_examples":
        # Tiles of the specification's examples: levels 100 to 140 (k 50 to 70),
        # levels 60 to 260 around a centre at 250, and the same spread around an
        # invalid centre, which takes fit(hi). They start at column 192, where
        # every level is inside the image.
        for row in range(height):
            for col in range(WINDOW_LEVELS, width):
                tile = (row // 3 + col // 3) % 3
                inner = (row % 3, col % 3)
                if tile == 0:
                    kstar[row, col] = 50 + (row % 3) * 7 + (col % 3) * 3
                    valid[row, col] = True
                elif tile == 1:
                    kstar[row, col] = 125 if inner == (1, 1) else (30 if col % 2 else 130)
                    valid[row, col] = True
                else:
                    kstar[row, col] = 30 if col % 2 else 130
                    valid[row, col] = inner != (1, 1)
    elif args.sums == "guide_ends":
        kstar = np.where(rng.random((height, width)) < 0.5, 0, WINDOW_LEVELS - 1)
        middle = rng.random((height, width)) < 0.2
        kstar = np.where(middle, rng.choice([63, 64, 71, 72, 127, 128], (height, width)), kstar)
        valid = rng.random((height, width)) >= 0.2
    elif args.sums == "guide_textureless":
        # Blocks where no pixel is valid, wider than the window
        blocks = rng.random((height // 4 + 1, width // 4 + 1)) < 0.5
        valid &= ~np.kron(blocks, np.ones((4, 4), bool))[:height, :width]
    # A winner must lie inside the image
    reach = np.arange(width)[None, :] - desc.dmin
    valid &= kstar <= reach
    return kstar, valid


def guide_sums(args, desc, rng):
    """Sums whose strict minimum is the target winner, all levels invalid elsewhere."""
    height, width, levels = args.height, args.width, desc.levels
    kstar, valid = guide_targets(args, desc, rng)
    sums = rng.integers(OTHER_SUM_LOW, OTHER_SUM_HIGH, (height, width, levels))
    rows, cols = np.indices((height, width))
    sums[rows, cols, kstar] = WIN_SUM
    reach = np.arange(width)[None, :, None] - desc.dmin - np.arange(levels)[None, None, :]
    invalid = np.broadcast_to(reach < 0, sums.shape).copy()
    # Invalid pixels: all levels invalid, or a flagged left pixel
    flagged = ~valid & (rng.random((height, width)) < 0.5)
    invalid |= (~valid & ~flagged)[..., None]
    return sums, invalid, flagged


def direct_vectors(args, desc, rng):
    """Left and right winners of a 384-level fine pass as cnk_sel gives them."""
    height, width, dmin = args.height, args.width, args.dmin
    cols = np.arange(width)[None, :]
    reach = np.minimum(WIDE_LEVELS - 1, cols - dmin)
    # Mostly near levels, so that pixels wait for up to 383 later columns, with
    # planes and noise across the whole range
    plane = rng.integers(0, WIDE_LEVELS, (height, 1)) + (cols // 64) * rng.integers(-8, 9, (height, 1))
    level = np.where(rng.random((height, width)) < 0.4, rng.integers(0, 8, (height, width)),
                     plane + rng.integers(-3, 4, (height, width)))
    level = np.where(rng.random((height, width)) < 0.05, WIDE_LEVELS - 1, level)
    level = np.clip(level, 0, WIDE_LEVELS - 1)
    valid = (rng.random((height, width)) >= 0.15) & (reach >= 0)
    level = np.where(valid, np.minimum(level, np.maximum(reach, 0)), 0)
    dint = np.where(valid, dmin + level, 0)
    # The fit needs both neighbours of the winner, so none at the ends
    inner = (level > 0) & (level < np.minimum(reach, WIDE_LEVELS - 1))
    offset = np.where(inner & (desc.subpix_en != 0), rng.integers(-8, 9, (height, width)), 0)
    field = np.where(valid, (16 * dint + offset + 1) >> 1, 0)
    if desc.conf_en:
        code = rng.integers(0, 8, (height, width))
    else:
        code = np.zeros((height, width), np.int64)
    code = np.where(valid, code, rng.choice([cnk_model.CODE_NO_MATCH, cnk_model.CODE_OUTSIDE,
                                             cnk_model.CODE_UNIQUE], (height, width)))
    # Right winners: the lowest disparity among the left winners that land on
    # the column, moved by a few levels now and then
    found = rng.random((height, width)) < 0.5
    d_right = np.where(found, dmin + rng.integers(0, WIDE_LEVELS, (height, width)), 0)
    landing = np.zeros((height, width), bool)
    lowest = np.full((height, width), 1 << 20)
    rows = np.repeat(np.arange(height), width)
    right = (cols - dint).ravel()
    use = valid.ravel()
    np.minimum.at(lowest, (rows[use], right[use]), dint.ravel()[use])
    landing[rows[use], right[use]] = True
    moved = lowest + rng.integers(-4, 5, (height, width)) * (rng.random((height, width)) < 0.2)
    moved = np.clip(moved, dmin, dmin + WIDE_LEVELS - 1)
    found = found | landing
    d_right = np.where(landing, moved, d_right)
    return field, dint, code, found, d_right


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--scene", choices=["planes", "textureless", "flat", "constant"],
                        default="planes")
    parser.add_argument("--sums", choices=["images"] + sorted(gen_sel.CASES) + list(GUIDE_KINDS),
                        default="images",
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
    parser.add_argument("--coarse", action="store_true",
                        help="coarse pass of a 384-level job: --width, --height and --dmin are "
                        "the coarse job's, and the expected pixels are guide pixels")
    parser.add_argument("--default-start", type=int, default=0)
    parser.add_argument("--direct", action="store_true",
                        help="fine pass of a 384-level job, winners driven into cnk_post alone")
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
    if args.direct:
        direct_main(args, desc, rng)
        return
    if pixels > MAX_BENCH_PIXELS or pixels * levels > MAX_BENCH_ELEMENTS:
        raise SystemExit("case is larger than the bench arrays")
    if not cnk_model.check_descriptor(cnk_model.layout(desc)):
        raise SystemExit("descriptor outside the specification's limits")
    if args.coarse and (desc.groups != 3 or desc.subpix_en or desc.median_en):
        raise SystemExit("a coarse pass has three groups and no sub-pixel or median")
    if args.sums in GUIDE_KINDS and not args.coarse:
        raise SystemExit("the guide sums go with --coarse")

    # Path sums from the model chain, or crafted
    if args.sums == "images":
        left_src, right_src = scene(args, desc, rng)
        left = cnk_model.rectify(desc, left_src, mesh(args, rng))
        right = cnk_model.rectify(desc, right_src, mesh(args, rng))
        cost, invalid = cnk_model.cost_volume(desc, left.pix, left.flag, right.pix, right.flag)
        sums = cnk_model.path_sum(desc, cost, invalid, left.pix)
        left_flag = left.flag
    elif args.sums in GUIDE_KINDS:
        sums, invalid, left_flag = guide_sums(args, desc, rng)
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
    if args.coarse:
        valid = code < cnk_model.CODE_FIRST_INVALID
        level = np.where(valid, 2 * (dint - desc.dmin), 0)
        start = cnk_model.guide_starts(level, valid, args.default_start)
        out_map = cnk_model.guide_pixels(start, dint, code)
        differ = int((out_map != guide_pixels(desc.dmin, dint, code, args.default_start)).sum())
        if differ:
            raise SystemExit(f"the model and the guide rule of this generator differ at {differ} "
                             "pixels")
        _, rule = guide_map(desc.dmin, dint, code)
        for index, name in enumerate(("default", "fits", "centre", "highest")):
            stats[f"guide_{name}"] = int((rule == index + 1).sum())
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
        if args.coarse:
            handle.write(f"coarse 1\ndefault_start {args.default_start}\n")
    with open(os.path.join(args.out, "sum.hex"), "w", encoding="utf-8") as handle:
        handle.write(hex_lines(sums, 3))
    # One 64-bit invalid word per pixel and group, disparity 64g + b in bit b
    weights = np.left_shift(np.uint64(1), np.arange(64, dtype=np.uint64))
    words = (invalid.reshape(args.height, args.width, args.groups, 64).astype(np.uint64)
             * weights).sum(axis=3, dtype=np.uint64)
    with open(os.path.join(args.out, "invalid.hex"), "w", encoding="utf-8") as handle:
        handle.write("".join(f"{int(word):016x}\n" for word in words.ravel()))
    write_pixels(args.out, left_flag, dint, sel_map, out_map, found, d_right)

    # Ties between the winner and a higher valid disparity, so the tie rule is exercised
    masked = np.where(invalid, 1 << 20, sums)
    best = masked.min(axis=2)
    ties = int(((masked == best[..., None]).sum(axis=2) > 1)[best < (1 << 20)].sum())
    counts = np.bincount(np.asarray(code).ravel(), minlength=16)
    source = args.sums if args.sums != "images" else f"{args.scene} {args.mesh}"
    shown = "".join(f", {name} {stats[name]}" for name in sorted(needs)
                    if not name.startswith("guide_"))
    if args.coarse:
        counts_start = np.bincount(np.asarray(out_map & 3, np.int64).ravel(), minlength=4)
        shown += (f", guide starts {counts_start.tolist()}, rules default {stats['guide_default']}"
                  f" fits {stats['guide_fits']} centre {stats['guide_centre']} highest "
                  f"{stats['guide_highest']}")
    print(f"gen_post: {source} {args.width}x{args.height} dmin {args.dmin} "
          f"levels {levels} features {args.features:#x}: {int(counts[:8].sum())} valid, "
          f"{counts[8]} no match, {counts[9]} outside, {counts[10]} unique, {counts[11]} LR, "
          f"{ties} pixels with a tied minimum{shown}")


def write_pixels(folder, left_flag, dint, sel_map, out_map, found, d_right):
    # Per pixel out of cnk_sel: bit 25 left flag, 24:16 dint, 15:12 code, 11:0 field
    packed = (np.asarray(left_flag, np.int64) << 25) | (np.asarray(dint, np.int64) << 16) \
        | np.asarray(sel_map, np.int64)
    with open(os.path.join(folder, "pixel.hex"), "w", encoding="utf-8") as handle:
        handle.write("".join(f"{int(value):07x}\n" for value in packed.ravel()))
    with open(os.path.join(folder, "map.hex"), "w", encoding="utf-8") as handle:
        handle.write(hex_lines(out_map, 4))
    with open(os.path.join(folder, "rwin.hex"), "w", encoding="utf-8") as handle:
        handle.write(hex_lines((np.asarray(found, np.int64) << 9) | d_right, 3))


def direct_main(args, desc, rng):
    """Vectors of a 384-level fine pass, with the check, median and packing of the model."""
    if args.width * args.height > MAX_BENCH_PIXELS:
        raise SystemExit("case is larger than the bench arrays")
    if args.dmin % 2 or args.dmin > 128 or desc.groups != 3:
        raise SystemExit("a 384-level job has an even DMIN of at most 128 and three groups")
    field, dint, code, found, d_right = direct_vectors(args, desc, rng)
    checked, code_out = cnk_model.lr_check(desc, field, dint, code, found, d_right)
    filtered = cnk_model.median(desc, checked, code_out)
    out_map = cnk_model.pack_map(filtered, code_out)
    sel_map = cnk_model.pack_map(field, code)
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "config.txt"), "w", encoding="utf-8") as handle:
        for name in gen_sel.CONFIG_FIELDS:
            handle.write(f"{name} {int(getattr(desc, name))}\n")
        handle.write(f"coarse_fine 1\ndirect 1\nlevels {WIDE_LEVELS}\n")
    write_pixels(args.out, np.zeros(code.shape, np.int64), dint, sel_map, out_map, found, d_right)
    valid = code < cnk_model.CODE_FIRST_INVALID
    near = int((valid & (dint - args.dmin < 8)).sum())
    print(f"gen_post: direct {args.width}x{args.height} dmin {args.dmin} levels {WIDE_LEVELS} "
          f"features {args.features:#x}: {int(valid.sum())} valid, {near} within 8 levels of "
          f"DMIN, {int((code_out == cnk_model.CODE_LR).sum())} LR, highest dint "
          f"{int(dint.max())}")


if __name__ == "__main__":
    main()
