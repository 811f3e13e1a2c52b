#!/usr/bin/env python3
"""Job files for the csr bench: descriptor check cases and random job mixes.

The verdict of every descriptor comes from the reference model's check, with
the FEATURES value of the interface specification. The eight-path and
384-level rules (scratch and guide region, and the size and range rules of
384-level mode) are also checked by this file's own code, written from the
specification, and the two verdicts must agree. The stand-in behaviour of
each job sits in its P2 table, with the byte layout of dv/tb/cnk_csr_bench.h.
"""

import argparse
import os
import random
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
P2_EIGHT = 7

# Eight-path options of the stand-in, P2 byte 7
EIGHT_REC_MISMATCH = 0x01
EIGHT_PASS_SHIFT = 1
EIGHT_LONG_SWITCH = 0x08
PASS_FORWARD = 0
PASS_REVERSE = 1
PASS_SWITCH = 2

# Eight-path mode
FEAT_EIGHT_PATH = 1 << 5
RECORD_BYTES = 16
SCRATCH_ALIGN = 256
ECC_SOURCES = 10

# 384-level mode: feature bit, the damaged guide beat of the stand-in (P2
# byte 7, bit 0 for a damaged beat and bit 4 for lane B) and the descriptor
# limits
FEAT_COARSE_FINE = 1 << 6
GUIDE_DAMAGE = 0x01
GUIDE_DAMAGE_LANE_B = 0x10
WIDE_GROUPS = 3
WIDE_DMIN_MAX = 128
WIDE_WIDTH_STEP = 32

# FEATURES as the register map gives it: every feature bit set
FEATURES = 0x0000007F


def stand_in(run=20, mode=MODE_NORMAL, event=0, drain=2, addr=0, ecc=(0, 0, 0), eight=0):
    p2 = [0] * 16
    p2[P2_EIGHT] = eight
    p2[P2_RUN], p2[P2_RUN + 1] = run & 0xFF, run >> 8
    p2[P2_MODE] = mode
    p2[P2_EVENT], p2[P2_EVENT + 1] = event & 0xFF, event >> 8
    p2[P2_DRAIN] = drain
    for byte in range(4):
        p2[P2_ADDR + byte] = (addr >> (8 * byte)) & 0xFF
    p2[P2_ECC_SOURCE], p2[P2_ECC_CORR], p2[P2_ECC_UNCORR] = ecc
    return p2


class Scratch:
    """Mode bits and scratch fields, kept apart from the model's descriptor."""

    def __init__(self, eight_path=0, base=0, stride=0, coarse_fine=0, default_start=0):
        self.eight_path = eight_path
        self.base = base
        self.stride = stride
        self.coarse_fine = coarse_fine
        self.default_start = default_start


def spans(desc):
    """Span of every region other than the scratch region: from its base up to
    its wrap-check end, as the descriptor check defines it."""
    node_rows, _ = model.mesh_dims(desc)
    rows = max(desc.height - 1, 0)
    mesh_rows = max(node_rows - 1, 0)
    return {
        "left": (desc.left_base, desc.left_base + desc.left_stride * rows + desc.width),
        "right": (desc.right_base, desc.right_base + desc.right_stride * rows + desc.width),
        "lmesh": (desc.lmesh_base,
                  desc.lmesh_base + desc.lmesh_stride * mesh_rows + model.mesh_row_bytes(desc)),
        "rmesh": (desc.rmesh_base,
                  desc.rmesh_base + desc.rmesh_stride * mesh_rows + model.mesh_row_bytes(desc)),
        "map": (desc.map_base, desc.map_base + desc.map_stride * rows + 2 * desc.width),
        "hist": (desc.hist_base, desc.hist_base + model.HIST_BYTES),
    }


def scratch_end(desc, scratch):
    if scratch.coarse_fine:
        # Guide rows: H / 2 rows of W bytes
        return scratch.base + scratch.stride * (desc.height // 2 - 1) + desc.width
    return scratch.base + scratch.stride * max(desc.height - 1, 0) + RECORD_BYTES * desc.width


def wide_errors(desc, scratch, features):
    """Rules of the descriptor check that only 384-level mode has."""
    if not scratch.coarse_fine:
        return []
    errors = []
    if not features & FEAT_COARSE_FINE:
        errors.append("coarse_fine feature")
    if scratch.eight_path:
        errors.append("coarse_fine with eight_path")
    if desc.groups != WIDE_GROUPS:
        errors.append("groups in 384-level mode")
    if desc.dmin % 2 or desc.dmin > WIDE_DMIN_MAX:
        errors.append("dmin in 384-level mode")
    if desc.width % WIDE_WIDTH_STEP:
        errors.append("width in 384-level mode")
    if desc.height % 2:
        errors.append("height in 384-level mode")
    if scratch.base % SCRATCH_ALIGN:
        errors.append("scratch_base alignment")
    if scratch.stride % SCRATCH_ALIGN:
        errors.append("scratch_stride alignment")
    if scratch.stride < desc.width:
        errors.append("guide stride")
    if desc.height >= 2:
        end = scratch_end(desc, scratch)
        if end > ADDR_SPACE:
            errors.append("guide wrap")
        for name, (base, region_end_address) in spans(desc).items():
            if scratch.base < region_end_address and base < end:
                errors.append("guide overlaps " + name)
    return errors


def wide_verdict(desc, scratch, features):
    """Pass or fail of a 384-level descriptor: the model's four-path rules
    without the range rule, which 384-level mode replaces, and this file's
    384-level rules. The model's verdict on the whole descriptor must agree."""
    four_path = desc.copy(eight_path=0, scratch_base=0, scratch_stride=0)
    four_path_errors = [error for error in model.descriptor_errors(four_path, features)
                        if error != "dmin"]
    passes = not four_path_errors and not wide_errors(desc, scratch, features)
    full = desc.copy(eight_path=scratch.eight_path, scratch_base=scratch.base,
                     scratch_stride=scratch.stride, coarse_fine=1,
                     default_start=scratch.default_start)
    if model.check_descriptor(full, features) != passes:
        raise SystemExit(f"gen_csr: the model and this check disagree on tag {desc.tag}: "
                         f"{four_path_errors + wide_errors(desc, scratch, features)}")
    return passes


def scratch_errors(desc, scratch, features):
    """Rules of the descriptor check that only eight-path mode has."""
    if not scratch.eight_path:
        return []
    errors = []
    if not features & FEAT_EIGHT_PATH:
        errors.append("eight_path feature")
    if scratch.base % SCRATCH_ALIGN:
        errors.append("scratch_base alignment")
    if scratch.stride % SCRATCH_ALIGN:
        errors.append("scratch_stride alignment")
    if scratch.stride < RECORD_BYTES * desc.width:
        errors.append("scratch stride")
    end = scratch_end(desc, scratch)
    if end > ADDR_SPACE:
        errors.append("scratch wrap")
    for name, (base, region_end_address) in spans(desc).items():
        if scratch.base < region_end_address and base < end:
            errors.append("scratch overlaps " + name)
    return errors


def verdict(desc, scratch, features):
    """Pass or fail of the whole check, from the model, compared with this
    file's scratch rules on top of the model's four-path rules."""
    if scratch.coarse_fine:
        return wide_verdict(desc, scratch, features)
    four_path = desc.copy(eight_path=0, scratch_base=0, scratch_stride=0)
    own = model.check_descriptor(four_path, features) and \
        not scratch_errors(desc, scratch, features)
    full = desc.copy(eight_path=scratch.eight_path, scratch_base=scratch.base,
                     scratch_stride=scratch.stride)
    passes = model.check_descriptor(full, features)
    if passes != own:
        raise SystemExit(f"gen_csr: the model and this check disagree on tag {desc.tag}: "
                         f"{scratch_errors(desc, scratch, features)}")
    return passes


def scratch_after(desc, stride=None):
    """Eight-path fields with the scratch region right after the histogram."""
    base = -(-(desc.hist_base + model.HIST_BYTES) // SCRATCH_ALIGN) * SCRATCH_ALIGN
    return Scratch(1, base, RECORD_BYTES * desc.width if stride is None else stride)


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


def job_lines(desc, word, zero_signatures=False, scratch=None):
    lines = ["job"]
    for name in ("tag", "width", "height", "dmin", "groups", "subpix_en", "uniq_en", "lr_en",
                 "median_en", "conf_en", "uniq_ratio", "lr_thresh", "conf_shift",
                 "weight_census", "weight_sad", "cost_shift", "p1"):
        lines.append(f"{name} {getattr(desc, name)}")
    lines.append("p2 " + " ".join(str(value) for value in desc.p2))
    for name in model.ADDRESS_FIELDS + ["watchdog"]:
        lines.append(f"{name} 0x{getattr(desc, name):08x}")
    if scratch is not None:
        lines.append(f"eight_path {scratch.eight_path}")
        lines.append(f"scratch_base 0x{scratch.base:08x}")
        lines.append(f"scratch_stride 0x{scratch.stride:08x}")
        if scratch.coarse_fine:
            lines.append(f"coarse_fine {scratch.coarse_fine}")
            lines.append(f"default_start {scratch.default_start}")
    lines.append(f"expect_word 0x{word:08x}")
    if zero_signatures:
        for name in ("err_addr", "crc_left", "crc_right", "crc_map"):
            lines.append(f"expect_{name} 0")
    lines.append("end")
    return lines


def status_word(tag, cause, corrupt=0, aborted=0, mismatch=0, eight_path=0, coarse_fine=0,
                guide_mismatch=0):
    return (VALID | tag | cause << 8 | corrupt << 12 | aborted << 13 | mismatch << 14 |
            eight_path << 15 | coarse_fine << 16 | guide_mismatch << 17)


def eight_check_cases():
    """Eight-path descriptors at and around every scratch rule, as
    (label, width, height, change), where change(desc) returns the scratch fields."""
    cases = []

    def add(label, change, width=64, height=32):
        cases.append((label, width, height, change))

    def stride_case(delta):
        return lambda desc: scratch_after(desc, RECORD_BYTES * desc.width + delta)

    def base_case(delta):
        def change(desc):
            scratch = scratch_after(desc)
            scratch.base += delta
            return scratch
        return change

    add("eight-path valid", scratch_after)
    for delta in (256, 4096, -256, -16, 16, 128, -RECORD_BYTES * 64):
        add(f"eight-path stride 16W{delta:+d}", stride_case(delta))
    for delta in (16, 128, 255, 256):
        add(f"eight-path base{delta:+d}", base_case(delta))
    add("eight-path width 16 stride 16W", scratch_after, width=16)
    add("eight-path width 16 stride 16W-16", stride_case(-16), width=16)
    add("eight-path width 1920 stride 16W", scratch_after, width=1920, height=8)
    add("eight-path width 1920 stride 16W-256", stride_case(-256), width=1920, height=8)
    add("eight-path height 1 stride 16W", scratch_after, height=1)
    add("eight-path height 1 stride 16W-256", stride_case(-256), height=1)
    add("eight-path height 1280", scratch_after, width=16, height=1280)

    # Wrap at the top of the address space
    def at_top(extra):
        def change(desc):
            stride = RECORD_BYTES * desc.width
            return Scratch(1, ADDR_SPACE - stride * (desc.height - 1) - stride + extra, stride)
        return change

    add("eight-path scratch ends at the top", at_top(0))
    add("eight-path scratch wraps by 256", at_top(256))
    add("eight-path big stride ends at the top",
        lambda desc: Scratch(1, 0x7FFF_FC00, 0x8000_0000), height=2)
    add("eight-path big stride wraps", lambda desc: Scratch(1, 0x8000_0000, 0x8000_0000), height=2)
    add("eight-path largest stride", lambda desc: Scratch(1, 0x8000_0000, 0xFFFF_FF00), height=1)
    add("eight-path largest stride wraps",
        lambda desc: Scratch(1, 0x8000_0000, 0xFFFF_FF00), height=2)

    # Each other span against a scratch span at 0x4000_0000, moved by the
    # region's base: touching on either side passes, 16 bytes into it fails
    scratch_base = 0x4000_0000

    def around(name, where):
        def change(desc):
            scratch = Scratch(1, scratch_base, RECORD_BYTES * desc.width)
            start, end = spans(desc)[name]
            length = end - start
            top = scratch_end(desc, scratch)
            setattr(desc, name + "_base", {
                "just after": top, "16 bytes into the end of": top - 16,
                "just before": scratch_base - length,
                "16 bytes into the start of": scratch_base - length + 16,
                "inside": scratch_base + 0x1000,
            }[where])
            return scratch
        return change

    for name in ("left", "right", "lmesh", "rmesh", "map", "hist"):
        for where in ("just after", "16 bytes into the end of", "just before",
                      "16 bytes into the start of", "inside"):
            add(f"eight-path {name} {where} the scratch span", around(name, where))

    # Spans, not bytes: a gap between rows still counts
    def left_over_gap(desc):
        desc.left_base = scratch_base - 64
        desc.left_stride = 0x1_0000
        return Scratch(1, scratch_base, RECORD_BYTES * desc.width)

    def hist_in_gap(desc):
        desc.hist_base = scratch_base + 0x8000
        return Scratch(1, scratch_base, 0x1_0000)

    add("eight-path scratch inside a gap of the left span", left_over_gap)
    add("eight-path histogram inside a gap of the scratch span", hist_in_gap)

    # Four-path mode ignores the scratch fields
    add("four-path with misaligned scratch fields", lambda desc: Scratch(0, 0x10, 0x18))
    add("four-path with scratch over the map", lambda desc: Scratch(0, desc.map_base, 16))
    add("four-path with a wrapping scratch", lambda desc: Scratch(0, 0xFFFF_FF00, 0x1000))

    # Another rule fails as well
    def watchdog_zero(desc):
        desc.watchdog = 0
        return scratch_after(desc)

    add("eight-path with watchdog 0", watchdog_zero)
    return cases


def guide_after(desc, stride=None):
    """384-level fields with the guide region right after the histogram."""
    base = -(-(desc.hist_base + model.HIST_BYTES) // SCRATCH_ALIGN) * SCRATCH_ALIGN
    if stride is None:
        stride = -(-desc.width // SCRATCH_ALIGN) * SCRATCH_ALIGN
    return Scratch(0, base, stride, coarse_fine=1)


def wide_desc(tag, width=64, height=32, dmin=0):
    desc = model.layout(base_desc(tag, width, height), base=0x0010_0000)
    desc.groups = WIDE_GROUPS
    desc.dmin = dmin
    desc.p2 = stand_in()
    return desc


def wide_check_cases():
    """384-level descriptors at and around every rule of the mode, as
    (label, width, height, change), where change(desc) may edit the descriptor
    and returns the mode and scratch fields."""
    cases = []

    def add(label, change, width=64, height=32):
        cases.append((label, width, height, change))

    def field(name, value, scratch_change=None):
        def change(desc):
            setattr(desc, name, value)
            return guide_after(desc) if scratch_change is None else scratch_change(desc)
        return change

    add("384-level valid", guide_after)
    for dmin in (0, 2, 64, 126, 127, 128, 129, 130, 254):
        add(f"384-level dmin {dmin}", field("dmin", dmin))
    for groups in (0, 1, 2):
        add(f"384-level groups {groups}", field("groups", groups))
    for start in (1, 2, 3):
        def default_start(desc, start=start):
            scratch = guide_after(desc)
            scratch.default_start = start
            return scratch
        add(f"384-level default start {start}", default_start)

    def with_eight(desc):
        scratch = guide_after(desc, RECORD_BYTES * desc.width)
        scratch.eight_path = 1
        return scratch
    add("384-level with eight_path", with_eight)
    for width in (16, 32, 48, 80, 96, 1920, 1904):
        add(f"384-level width {width}", guide_after, width=width, height=8)
    for height in (2, 1, 31, 33, 1280):
        add(f"384-level height {height}", guide_after, width=32, height=height)

    # Strides: W - 16 is never a multiple of 256 for a width that is a
    # multiple of 32, so W - 256 at W = 512 breaks only the row rule
    def stride(delta):
        return lambda desc: guide_after(desc, desc.width + delta)
    add("384-level width 256 stride W", stride(0), width=256, height=8)
    add("384-level width 256 stride W-16", stride(-16), width=256, height=8)
    add("384-level width 512 stride W", stride(0), width=512, height=8)
    add("384-level width 512 stride W-256", stride(-256), width=512, height=8)
    add("384-level width 512 stride W+256", stride(256), width=512, height=8)
    add("384-level width 64 stride 256", stride(192))
    add("384-level width 64 stride W", stride(0))
    add("384-level width 64 stride 16W", stride(15 * 64))
    add("384-level width 64 stride 256+16", stride(208))

    def base(delta):
        def change(desc):
            scratch = guide_after(desc)
            scratch.base += delta
            return scratch
        return change
    for delta in (16, 128, 256):
        add(f"384-level base{delta:+d}", base(delta))

    # Wrap: the guide region ends at base + stride x (H / 2 - 1) + W
    def at_top(extra):
        def change(desc):
            scratch = Scratch(0, 0, 256, coarse_fine=1)
            scratch.base = ADDR_SPACE - 256 * (desc.height // 2 - 1) - desc.width + extra
            return scratch
        return change
    # Records of H rows from the same base would wrap
    add("384-level guide ends at the top", at_top(0), width=256)
    add("384-level guide wraps by 256", at_top(256), width=256)
    add("384-level big stride ends at the top",
        lambda desc: Scratch(0, 0x7FFF_FF00, 0x8000_0000, coarse_fine=1), width=256, height=4)
    add("384-level big stride wraps",
        lambda desc: Scratch(0, 0x8000_0000, 0x8000_0000, coarse_fine=1), width=256, height=4)

    # Each other span against a guide span at 0x4000_0000
    guide_base = 0x4000_0000

    def around(name, where):
        def change(desc):
            scratch = Scratch(0, guide_base, 256, coarse_fine=1)
            start, end = spans(desc)[name]
            length = end - start
            top = scratch_end(desc, scratch)
            setattr(desc, name + "_base", {
                "just after": top, "16 bytes into the end of": top - 16,
                "just before": guide_base - length,
                "16 bytes into the start of": guide_base - length + 16,
                "inside": guide_base + 0x100,
            }[where])
            return scratch
        return change

    for name in ("left", "right", "lmesh", "rmesh", "map", "hist"):
        for where in ("just after", "16 bytes into the end of", "just before",
                      "16 bytes into the start of", "inside"):
            add(f"384-level {name} {where} the guide span", around(name, where))

    # The map may sit where the records of an eight-path job would be
    def map_after_guide(desc):
        scratch = Scratch(0, guide_base, 256, coarse_fine=1)
        desc.map_base = scratch_end(desc, scratch)
        return scratch
    add("384-level map right after the guide span", map_after_guide)

    # Another rule fails as well
    add("384-level with watchdog 0", field("watchdog", 0))
    add("384-level with an odd dmin and a wrap", field("dmin", 3, at_top(256)), width=256)
    return cases


def write_wide_check(out):
    features = FEATURES
    lines = [f"# 384-level descriptor check cases, FEATURES 0x{features:02x}"]
    for tag, (label, width, height, change) in enumerate(wide_check_cases(), start=1):
        desc = wide_desc(tag, width, height)
        scratch = change(desc)
        passes = verdict(desc, scratch, features)
        cause = model.CAUSE_OK if passes else model.CAUSE_BAD_DESC
        lines.append(f"# tag {tag}: {label}, {'passes' if passes else 'fails'}")
        lines += job_lines(desc, status_word(tag, cause, eight_path=scratch.eight_path,
                                             coarse_fine=scratch.coarse_fine),
                           zero_signatures=not passes, scratch=scratch)
    return lines


def write_wide_random(out, seed, count):
    """Four-path, eight-path and 384-level jobs with events in either pass or at
    the switch, damaged guide beats and refused descriptors."""
    rng = random.Random(seed)
    features = FEATURES
    lines = [f"# random 384-level job mix, seed {seed}"]
    for index in range(count):
        tag = index + 1
        kind = rng.choice(["ok4", "ok8", "okc", "okc", "damage", "damage", "error", "error",
                           "hang", "ecc", "bad"])
        wide = kind not in ("ok4", "ok8")
        desc = wide_desc(tag, dmin=2 * rng.randrange(0, 65)) if wide else base_desc(tag)
        scratch = guide_after(desc) if wide else scratch_after(desc)
        run = rng.randrange(8, 300)
        drain = rng.randrange(0, 40)
        damage = kind == "damage" or (kind in ("error", "ecc") and rng.random() < 0.4)
        lane_b = rng.random() < 0.5
        pass_of_event = rng.choice([PASS_REVERSE, PASS_SWITCH, PASS_FORWARD])
        options = pass_of_event << EIGHT_PASS_SHIFT
        if damage:
            options |= GUIDE_DAMAGE | (GUIDE_DAMAGE_LANE_B if lane_b else 0)
        if pass_of_event == PASS_SWITCH:
            event = rng.randrange(0, drain + 2)
        else:
            event = rng.randrange(1, run)
        err_addr = 0
        cause = model.CAUSE_OK
        corrupt = 0
        if kind == "ok4":
            scratch = Scratch(0, rng.randrange(0, 1 << 28) * 16, rng.randrange(0, 1 << 12) * 16)
            desc.p2 = stand_in(run=run, drain=drain)
        elif kind == "ok8":
            desc.p2 = stand_in(run=run, drain=drain)
        elif kind in ("okc", "damage"):
            scratch.default_start = rng.randrange(4)
            desc.p2 = stand_in(run=run, drain=drain, eight=options)
        elif kind == "error":
            mode = rng.choice([MODE_RD_SLVERR, MODE_RD_DECERR, MODE_WR_SLVERR, MODE_WR_DECERR])
            err_addr = rng.randrange(0, 1 << 28) * 16
            desc.p2 = stand_in(run=run + 50, mode=mode, event=event, drain=drain, addr=err_addr,
                               eight=options)
            slverr = mode in (MODE_RD_SLVERR, MODE_WR_SLVERR)
            cause = model.CAUSE_SLVERR if slverr else model.CAUSE_DECERR
        elif kind == "hang":
            options = rng.choice([PASS_REVERSE, PASS_FORWARD]) << EIGHT_PASS_SHIFT
            desc.p2 = stand_in(run=run, mode=MODE_HANG, drain=drain, eight=options)
            desc.watchdog = rng.randrange(1, 900)
            cause = model.CAUSE_WATCHDOG
        elif kind == "ecc":
            uncorr = rng.randrange(0, 3)
            desc.p2 = stand_in(run=run + 20, mode=MODE_ECC, event=event, drain=drain,
                               ecc=(rng.randrange(ECC_SOURCES), rng.randrange(8), uncorr),
                               eight=options)
            corrupt = int(uncorr > 0)
        else:
            flaw = rng.choice(["dmin", "groups", "width", "height", "eight", "stride", "left",
                               "hist", "misaligned"])
            if flaw == "dmin":
                desc.dmin = rng.choice([1, 127, 130, 200])
            elif flaw == "groups":
                desc.groups = rng.choice([1, 2])
            elif flaw == "width":
                desc.width = 48
            elif flaw == "height":
                desc.height = 31
            elif flaw == "eight":
                scratch.eight_path = 1
            elif flaw == "stride":
                scratch.stride = 0
            elif flaw == "misaligned":
                scratch.base += 16
            else:
                region_base = getattr(desc, flaw + "_base")
                scratch.base = region_base - region_base % SCRATCH_ALIGN
            desc.p2 = stand_in(run=run, drain=drain, eight=options)
        passes = verdict(desc, scratch, features)
        if kind == "bad" and passes:
            raise SystemExit(f"gen_csr: tag {tag} was meant to fail the check")
        if not passes:
            cause = model.CAUSE_BAD_DESC
            corrupt = 0
            err_addr = 0
        guide = int(scratch.coarse_fine and damage and cause == model.CAUSE_OK)
        word = status_word(tag, cause, corrupt=corrupt | guide, eight_path=scratch.eight_path,
                           coarse_fine=scratch.coarse_fine, guide_mismatch=guide)
        lines += job_lines(desc, word, zero_signatures=not passes, scratch=scratch)
        if cause in (model.CAUSE_SLVERR, model.CAUSE_DECERR):
            lines.insert(len(lines) - 1, f"expect_err_addr 0x{err_addr:08x}")
    return lines


def write_check(out):
    features = FEATURES
    lines = [f"# descriptor check cases, FEATURES 0x{features:02x}"]
    tag = 0
    for tag, (label, changes) in enumerate(check_cases(), start=1):
        desc = apply(base_desc(tag), changes)
        passes = model.check_descriptor(desc, features)
        cause = model.CAUSE_OK if passes else model.CAUSE_BAD_DESC
        if passes and desc.watchdog < 100:
            # The stand-in runs longer than this limit
            cause = model.CAUSE_WATCHDOG
        lines.append(f"# tag {tag}: {label}, {'passes' if passes else 'fails'}")
        lines += job_lines(desc, status_word(tag, cause), zero_signatures=not passes)
    for tag, (label, width, height, change) in enumerate(eight_check_cases(), start=tag + 1):
        desc = model.layout(base_desc(tag, width, height), base=0x0010_0000)
        desc.p2 = stand_in()
        scratch = change(desc)
        passes = verdict(desc, scratch, features)
        cause = model.CAUSE_OK if passes else model.CAUSE_BAD_DESC
        lines.append(f"# tag {tag}: {label}, {'passes' if passes else 'fails'}")
        lines += job_lines(desc, status_word(tag, cause, eight_path=scratch.eight_path),
                           zero_signatures=not passes, scratch=scratch)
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


def write_eight_random(out, seed, count):
    """Four-path and eight-path jobs with events in either pass or at the switch."""
    rng = random.Random(seed)
    features = FEATURES
    lines = [f"# random eight-path job mix, seed {seed}"]
    for index in range(count):
        tag = index + 1
        desc = base_desc(tag)
        scratch = scratch_after(desc)
        kind = rng.choice(["ok4", "ok8", "ok8", "error", "error", "hang", "ecc", "bad"])
        run = rng.randrange(8, 300)
        drain = rng.randrange(0, 40)
        mismatch = rng.random() < 0.4
        pass_of_event = rng.choice([PASS_REVERSE, PASS_SWITCH, PASS_FORWARD])
        eight = (pass_of_event << EIGHT_PASS_SHIFT) | (EIGHT_REC_MISMATCH if mismatch else 0)
        if pass_of_event == PASS_SWITCH:
            event = rng.randrange(0, drain + 2)
        else:
            event = rng.randrange(1, run)
        err_addr = 0
        cause = model.CAUSE_OK
        corrupt = 0
        if kind == "ok4":
            scratch = Scratch(0, rng.randrange(0, 1 << 28) * 16, rng.randrange(0, 1 << 12) * 16)
            desc.p2 = stand_in(run=run, drain=drain, eight=eight)
        elif kind == "ok8":
            desc.p2 = stand_in(run=run, drain=drain, eight=eight)
        elif kind == "error":
            mode = rng.choice([MODE_RD_SLVERR, MODE_RD_DECERR, MODE_WR_SLVERR, MODE_WR_DECERR])
            err_addr = rng.randrange(0, 1 << 28) * 16
            desc.p2 = stand_in(run=run + 50, mode=mode, event=event, drain=drain, addr=err_addr,
                               eight=eight)
            slverr = mode in (MODE_RD_SLVERR, MODE_WR_SLVERR)
            cause = model.CAUSE_SLVERR if slverr else model.CAUSE_DECERR
        elif kind == "hang":
            eight = (rng.choice([PASS_REVERSE, PASS_FORWARD]) << EIGHT_PASS_SHIFT) | (eight & 1)
            desc.p2 = stand_in(run=run, mode=MODE_HANG, drain=drain, eight=eight)
            desc.watchdog = rng.randrange(1, 900)
            cause = model.CAUSE_WATCHDOG
        elif kind == "ecc":
            uncorr = rng.randrange(0, 3)
            desc.p2 = stand_in(run=run + 20, mode=MODE_ECC, event=event, drain=drain,
                               ecc=(rng.randrange(ECC_SOURCES), rng.randrange(8), uncorr),
                               eight=eight)
            corrupt = int(uncorr > 0)
        else:
            flaw = rng.choice(["left", "map", "hist", "misaligned", "stride"])
            if flaw == "misaligned":
                scratch.base += 16
            elif flaw == "stride":
                scratch.stride -= SCRATCH_ALIGN
            else:
                region_base = getattr(desc, flaw + "_base")
                scratch.base = region_base - region_base % SCRATCH_ALIGN
            desc.p2 = stand_in(run=run, drain=drain, eight=eight)
        passes = verdict(desc, scratch, features)
        if kind == "bad" and passes:
            raise SystemExit(f"gen_csr: tag {tag} was meant to fail the check")
        if not passes:
            cause = model.CAUSE_BAD_DESC
            corrupt = 0
            err_addr = 0
        rec = int(scratch.eight_path and mismatch and cause == model.CAUSE_OK)
        word = status_word(tag, cause, corrupt=corrupt | rec, mismatch=rec,
                           eight_path=scratch.eight_path)
        lines += job_lines(desc, word, zero_signatures=not passes, scratch=scratch)
        if cause in (model.CAUSE_SLVERR, model.CAUSE_DECERR):
            lines.insert(len(lines) - 1, f"expect_err_addr 0x{err_addr:08x}")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", choices=["check", "random", "eight", "wide_check", "wide"],
                        required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=40)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    if args.case == "check":
        lines = write_check(args.out)
    elif args.case == "eight":
        lines = write_eight_random(args.out, args.seed, args.count)
    elif args.case == "wide_check":
        lines = write_wide_check(args.out)
    elif args.case == "wide":
        lines = write_wide_random(args.out, args.seed, args.count)
    else:
        lines = write_random(args.out, args.seed, args.count)
    with open(os.path.join(args.out, "jobs.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
