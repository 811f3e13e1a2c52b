#!/usr/bin/env python3
"""Reverse and forward sums for the cnk_rev bench, with records, expanded sums and signatures from
the reference model."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import cnk_model  # noqa: E402

# Sizes of the bench arrays in dv/tb/tb_rev.sv
MAX_BENCH_PIXELS = 4096

SUM_MAX = (1 << 11) - 1
GROUP = cnk_model.GROUP_DISP
BIN = cnk_model.REC_BIN_DISP
STYLES = ("random", "valley", "end", "edge", "tie", "saturate", "flat", "far")


def hex_lines(values, digits):
    return "".join(f"{int(value):0{digits}x}\n" for value in np.asarray(values).ravel())


def pixel_sums(rng, levels, style):
    """The R reverse sums of one pixel in one corner style."""
    k = np.arange(levels)
    if style == "random":
        return rng.integers(0, SUM_MAX + 1, levels)
    if style == "valley":
        centre = int(rng.integers(0, levels))
        slope = int(rng.integers(1, 40))
        base = int(rng.integers(0, 1500))
        return np.minimum(SUM_MAX, base + slope * np.abs(k - centre) + rng.integers(0, 6, levels))
    if style in ("end", "edge"):
        # Winner at the ends of the range or on either side of a bin or group border
        if style == "end":
            centre = int(rng.choice([0, 1, 2, levels - 3, levels - 2, levels - 1]))
        else:
            border = int(rng.choice(range(BIN, levels, BIN)))
            centre = border + int(rng.choice([-3, -2, -1, 0, 1, 2]))
        base = int(rng.integers(0, 1800))
        sums = np.minimum(SUM_MAX, base + 1 + rng.integers(0, 700, levels))
        sums[centre] = base
        for j in (-2, -1, 1, 2):
            if 0 <= centre + j < levels and rng.random() < 0.5:
                sums[centre + j] = base + int(rng.integers(0, 90))
        return sums
    if style == "tie":
        # The lowest of several equal minimums wins, across groups too
        low = int(rng.integers(0, 1200))
        sums = np.minimum(SUM_MAX, low + rng.integers(1, 600, levels))
        places = rng.choice(levels, int(rng.integers(2, 6)), replace=False)
        sums[places] = low
        return sums
    if style == "saturate":
        # Expansions that reach 2047 and fine deltas above 63
        low = int(rng.choice([SUM_MAX, SUM_MAX - 1, int(rng.integers(1500, SUM_MAX))]))
        sums = np.full(levels, SUM_MAX)
        sums[int(rng.integers(0, levels))] = low
        return sums
    if style == "flat":
        return np.full(levels, int(rng.choice([0, 1, int(rng.integers(0, SUM_MAX)), SUM_MAX])))
    if style == "far":
        # Every table step, bins from just under to just over each threshold
        base = int(rng.integers(0, 1000))
        sums = np.empty(levels, np.int64)
        for b in range(levels // BIN):
            step = int(rng.choice(cnk_model.REC_BIN_TABLE))
            sums[b * BIN:(b + 1) * BIN] = base + step + rng.integers(-1, 2, BIN)
        sums = np.clip(sums, base, SUM_MAX)
        sums[int(rng.integers(0, levels))] = base
        return sums
    raise SystemExit(f"unknown style {style}")


def build(rng, height, width, levels, case):
    styles = STYLES if case == "corner" else ("random", "valley")
    sb = np.zeros((height, width, levels), np.int64)
    for y in range(height):
        for x in range(width):
            sb[y, x] = pixel_sums(rng, levels, styles[int(rng.integers(0, len(styles)))])
    sf = rng.integers(0, SUM_MAX + 1, (height, width, levels))
    corner = rng.random((height, width)) < 0.1
    sf[corner] = SUM_MAX
    return sb, sf


def random_records(rng, height, width, levels):
    """Records as memory could hold them, high Sb(kb) so that expansions saturate, and random
    unused bits, which the decoder must ignore."""
    words = np.zeros((height, width, cnk_model.REC_BYTES), np.uint8)
    for y in range(height):
        for x in range(width):
            word = int.from_bytes(rng.bytes(cnk_model.REC_BYTES), "little")
            kb = int(rng.choice([0, 1, levels - 1, levels - 2, int(rng.integers(0, levels)),
                                 int(rng.integers(0, 256))]))
            sb = int(rng.choice([SUM_MAX, SUM_MAX - 1, int(rng.integers(1500, SUM_MAX)),
                                 int(rng.integers(0, SUM_MAX))]))
            word = (word & ~((1 << 19) - 1)) | (sb << 8) | kb
            words[y, x] = np.frombuffer(word.to_bytes(cnk_model.REC_BYTES, "little"), np.uint8)
    return words


def corners(sb, records, levels):
    """Counts of the corners the vectors must hold."""
    fields = cnk_model.decode_records(records)
    minimum = sb.min(axis=-1)
    ties = (sb == minimum[..., None]).sum(axis=-1) > 1
    expanded = cnk_model.expand_records(records, levels)
    return {
        "kb_first": int((fields.kb == 0).sum()),
        "kb_last": int((fields.kb == levels - 1).sum()),
        "kb_edge": int(((fields.kb % BIN == 0) | (fields.kb % BIN == BIN - 1)).sum()),
        "ties": int(ties.sum()),
        "fine_saturated": int((fields.fine == (1 << cnk_model.REC_FINE_W) - 1).sum()),
        "code_top": int((fields.codes == len(cnk_model.REC_BIN_TABLE) - 1).sum()),
        "expand_at_max": int(((expanded == SUM_MAX)
                                 & (fields.sb_kb[..., None] < SUM_MAX)).sum()),
    }


NEEDS = {
    "corner": {"kb_first": 2, "kb_last": 2, "kb_edge": 4, "ties": 4, "fine_saturated": 8,
               "code_top": 4},
    "random": {},
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", choices=sorted(NEEDS), default="random")
    parser.add_argument("--width", type=int, default=64)
    parser.add_argument("--height", type=int, default=6)
    parser.add_argument("--groups", type=int, default=3)
    parser.add_argument("--eight", type=int, default=1, help="1 eight-path job, 0 four-path job")
    parser.add_argument("--records", choices=("encoded", "random"), default="encoded",
                        help="records read in the forward pass: the encoded ones or random words")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    width, height, groups = args.width, args.height, args.groups
    levels = groups * GROUP
    if width % 16 or width < 16 or height < 1 or not 1 <= groups <= 3:
        raise SystemExit("width must be a multiple of 16, groups 1 to 3")
    if width * height > MAX_BENCH_PIXELS:
        raise SystemExit("case is larger than the bench arrays")

    rng = np.random.default_rng(args.seed)
    sb, sf = build(rng, height, width, levels, args.case)
    records = cnk_model.encode_records(sb)
    read = records if args.records == "encoded" else random_records(rng, height, width, levels)
    expanded = cnk_model.expand_records(read, levels)
    total = sf + (expanded if args.eight else 0)
    write_signature = cnk_model.record_sum(records)
    read_signature = cnk_model.record_sum(read)

    stats = corners(sb, records, levels)
    stats["expand_at_max"] = corners(sb, read, levels)["expand_at_max"]
    needs = dict(NEEDS[args.case])
    if args.records == "random":
        needs["expand_at_max"] = 16
    missing = [f"{name} {stats[name]} < {count}" for name, count in needs.items()
               if stats[name] < count]
    if missing:
        raise SystemExit(f"vectors lack corners: {', '.join(missing)}")

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "config.txt"), "w", encoding="utf-8") as handle:
        handle.write(f"width {width}\nheight {height}\ngroups {groups}\neight {args.eight}\n")
    with open(os.path.join(args.out, "signature.hex"), "w", encoding="utf-8") as handle:
        handle.write(f"{write_signature:016x}\n{read_signature:016x}\n")
    with open(os.path.join(args.out, "sb.hex"), "w", encoding="utf-8") as handle:
        handle.write(hex_lines(sb, 3))
    with open(os.path.join(args.out, "sf.hex"), "w", encoding="utf-8") as handle:
        handle.write(hex_lines(sf, 3))
    with open(os.path.join(args.out, "total.hex"), "w", encoding="utf-8") as handle:
        handle.write(hex_lines(total, 3))
    for name, frame in (("rec.hex", records), ("read.hex", read)):
        words = [int.from_bytes(bytes(frame[y, x]), "little")
                 for y in range(height) for x in range(width)]
        with open(os.path.join(args.out, name), "w", encoding="utf-8") as handle:
            handle.write(hex_lines(words, 32))
    shown = ", ".join(f"{name} {value}" for name, value in stats.items())
    print(f"gen_rev: {args.case} {width}x{height} levels {levels} eight {args.eight} records "
          f"{args.records}: {shown}")


if __name__ == "__main__":
    main()
