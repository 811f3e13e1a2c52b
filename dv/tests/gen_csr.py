#!/usr/bin/env python3
"""Job files for the csr bench: descriptor check cases and random job mixes.

The verdict of every descriptor comes from the reference model's check, with
the feature bits of this build. The stand-in behaviour of each job sits in its
P2 table, with the byte layout of dv/tb/cnk_csr_bench.h.
"""

import argparse
import os
import random
import re
import sys

REPO = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(REPO, "dv", "model"))

import cnk_model as model  # noqa: E402

ADDR_SPACE = 1 << 32
VALID = 1 << 31

# Stand-in modes and P2 bytes
MODE_NORMAL = 0
MODE_RD_SLVERR = 1
MODE_RD_DECERR = 2
MODE_WR_SLVERR = 3
MODE_WR_DECERR = 4
MODE_HANG = 5
MODE_ECC = 8
P2_RUN = 0
P2_MODE = 2
P2_EVENT = 3
P2_DRAIN = 5
P2_ADDR = 8
P2_ECC_SOURCE = 13
P2_ECC_CORR = 14
P2_ECC_UNCORR = 15


def features_built():
    """FEATURES_BUILT of this build, read from the shared package."""
    path = os.path.join(REPO, "rtl", "common", "cnk_pkg.sv")
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    match = re.search(r"FEATURES_BUILT\s*=\s*\d+'b([01_]+)", text)
    if not match:
        raise SystemExit("FEATURES_BUILT not found in cnk_pkg.sv")
    return int(match.group(1).replace("_", ""), 2)


def stand_in(run=20, mode=MODE_NORMAL, event=0, drain=2, addr=0, ecc=(0, 0, 0)):
    p2 = [0] * 16
    p2[P2_RUN], p2[P2_RUN + 1] = run & 0xFF, run >> 8
    p2[P2_MODE] = mode
    p2[P2_EVENT], p2[P2_EVENT + 1] = event & 0xFF, event >> 8
    p2[P2_DRAIN] = drain
    for byte in range(4):
        p2[P2_ADDR + byte] = (addr >> (8 * byte)) & 0xFF
    p2[P2_ECC_SOURCE], p2[P2_ECC_CORR], p2[P2_ECC_UNCORR] = ecc
    return p2


def base_desc(tag, width=64, height=32):
    desc = model.Desc(tag=tag, width=width, height=height, groups=1, watchdog=100000)
    desc = model.layout(desc, base=0x0010_0000)
    desc.p2 = stand_in()
    return desc


def region_end(desc, name):
    """Base of region name that puts its last byte at the top of memory."""
    node_rows, _ = model.mesh_dims(desc)
    rows, row_bytes = {
        "left": (desc.height, desc.width),
        "right": (desc.height, desc.width),
        "lmesh": (node_rows, model.mesh_row_bytes(desc)),
        "rmesh": (node_rows, model.mesh_row_bytes(desc)),
        "map": (desc.height, 2 * desc.width),
    }[name]
    stride = getattr(desc, name + "_stride")
    return ADDR_SPACE - (stride * (rows - 1) + row_bytes)


def check_cases():
    """Descriptors on both sides of every rule of the descriptor check."""
    cases = []

    def add(label, **changes):
        cases.append((label, changes))

    add("valid")
    for width in (16, 1920, 0, 8, 24, 1936, 2032):
        add(f"width {width}", width=width)
    for height in (1, 1280, 0, 1281, 2047):
        add(f"height {height}", height=height)
    for groups in (0, 1, 2, 3):
        add(f"groups {groups}", groups=groups)
    for groups, dmin in ((1, 192), (1, 193), (2, 128), (2, 129), (3, 64), (3, 65), (3, 255)):
        add(f"groups {groups} dmin {dmin}", groups=groups, dmin=dmin)
    for enable in ("subpix_en", "uniq_en", "lr_en", "median_en", "conf_en"):
        add(f"{enable} set", **{enable: 1})
    for name in model.ADDRESS_FIELDS:
        add(f"{name} misaligned", **{name: "+8"})
    for name in ("left", "right", "lmesh", "rmesh", "map"):
        add(f"{name} stride one row", **{name + "_stride": "row"})
        add(f"{name} stride below a row", **{name + "_stride": "row-16"})
        add(f"{name} ends at the top", **{name + "_base": "top"})
        add(f"{name} wraps", **{name + "_base": "top+16"})
    add("hist ends at the top", hist_base=ADDR_SPACE - 1024)
    add("hist wraps", hist_base=ADDR_SPACE - 1008)
    add("big stride one row", height=1, left_stride=0xFFFF_FFF0, left_base=0)
    add("big stride two rows", height=2, left_stride=0x8000_0000, left_base=0x7FFF_FFB0)
    add("big stride wraps", height=2, left_stride=0x8000_0000, left_base=0x7FFF_FFD0)
    add("watchdog 1", watchdog=1)
    add("watchdog 0", watchdog=0)
    return cases


def apply(desc, changes):
    """Resolve symbolic values in the order the rules need them."""
    for key in ("width", "height", "groups", "dmin"):
        if key in changes:
            setattr(desc, key, changes[key])
    desc = model.layout(desc, base=0x0010_0000)
    row_bytes = {
        "left": desc.width, "right": desc.width, "map": 2 * desc.width,
        "lmesh": model.mesh_row_bytes(desc), "rmesh": model.mesh_row_bytes(desc),
    }
    for key, value in changes.items():
        if key in ("width", "height", "groups", "dmin"):
            continue
        if value == "+8":
            value = getattr(desc, key) + 8
        elif value == "row":
            value = row_bytes[key[:-len("_stride")]]
        elif value == "row-16":
            value = row_bytes[key[:-len("_stride")]] - 16
        elif value == "top":
            value = region_end(desc, key[:-len("_base")])
        elif value == "top+16":
            value = region_end(desc, key[:-len("_base")]) + 16
        setattr(desc, key, value)
    return desc


def job_lines(desc, word, zero_signatures=False):
    lines = ["job"]
    for name in ("tag", "width", "height", "dmin", "groups", "subpix_en", "uniq_en", "lr_en",
                 "median_en", "conf_en", "uniq_ratio", "lr_thresh", "conf_shift",
                 "weight_census", "weight_sad", "cost_shift", "p1"):
        lines.append(f"{name} {getattr(desc, name)}")
    lines.append("p2 " + " ".join(str(value) for value in desc.p2))
    for name in model.ADDRESS_FIELDS + ["watchdog"]:
        lines.append(f"{name} 0x{getattr(desc, name):08x}")
    lines.append(f"expect_word 0x{word:08x}")
    if zero_signatures:
        for name in ("err_addr", "crc_left", "crc_right", "crc_map"):
            lines.append(f"expect_{name} 0")
    lines.append("end")
    return lines


def status_word(tag, cause, corrupt=0, aborted=0):
    return VALID | tag | cause << 8 | corrupt << 12 | aborted << 13


def write_check(out):
    features = features_built()
    lines = [f"# descriptor check cases, FEATURES_BUILT 0x{features:02x}"]
    for tag, (label, changes) in enumerate(check_cases(), start=1):
        desc = apply(base_desc(tag), changes)
        passes = model.check_descriptor(desc, features)
        cause = model.CAUSE_OK if passes else model.CAUSE_BAD_DESC
        if passes and desc.watchdog < 100:
            # The stand-in runs longer than this limit
            cause = model.CAUSE_WATCHDOG
        lines.append(f"# tag {tag}: {label}, {'passes' if passes else 'fails'}")
        lines += job_lines(desc, status_word(tag, cause), zero_signatures=not passes)
    return lines


def write_random(out, seed, count):
    rng = random.Random(seed)
    lines = [f"# random job mix, seed {seed}"]
    for index in range(count):
        tag = index + 1
        desc = base_desc(tag)
        kind = rng.choice(["ok", "ok", "rd", "wr", "hang", "ecc", "bad"])
        run = rng.randrange(8, 400)
        drain = rng.randrange(0, 60)
        word = status_word(tag, model.CAUSE_OK)
        err_addr = 0
        if kind == "ok":
            desc.p2 = stand_in(run=run, drain=drain)
        elif kind in ("rd", "wr"):
            mode = rng.choice([MODE_RD_SLVERR, MODE_RD_DECERR] if kind == "rd"
                              else [MODE_WR_SLVERR, MODE_WR_DECERR])
            err_addr = rng.randrange(0, 1 << 28) * 16
            desc.p2 = stand_in(run=run + 50, mode=mode, event=rng.randrange(1, run),
                               drain=drain, addr=err_addr)
            slverr = mode in (MODE_RD_SLVERR, MODE_WR_SLVERR)
            word = status_word(tag, model.CAUSE_SLVERR if slverr else model.CAUSE_DECERR)
        elif kind == "hang":
            desc.p2 = stand_in(run=run, mode=MODE_HANG, drain=drain)
            desc.watchdog = rng.randrange(1, 600)
            word = status_word(tag, model.CAUSE_WATCHDOG)
        elif kind == "ecc":
            uncorr = rng.randrange(0, 3)
            desc.p2 = stand_in(run=run + 20, mode=MODE_ECC, event=rng.randrange(1, run),
                               drain=drain, ecc=(rng.randrange(6), rng.randrange(8), uncorr))
            word = status_word(tag, model.CAUSE_OK, corrupt=int(uncorr > 0))
        else:
            desc.watchdog = 0
            word = status_word(tag, model.CAUSE_BAD_DESC)
        lines += job_lines(desc, word, zero_signatures=kind == "bad")
        if kind in ("rd", "wr"):
            lines.insert(len(lines) - 1, f"expect_err_addr 0x{err_addr:08x}")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", choices=["check", "random"], required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=40)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    if args.case == "check":
        lines = write_check(args.out)
    else:
        lines = write_random(args.out, args.seed, args.count)
    with open(os.path.join(args.out, "jobs.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
