#!/usr/bin/env python3
"""Generate the vectors of one top-level test case from the reference model."""

import argparse
import os
import sys

import numpy as np

REPO = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(REPO, "dv"))

from model import cnk_inputs  # noqa: E402
from model import cnk_model as model  # noqa: E402
from model import scenes  # noqa: E402

CASES = os.path.join(REPO, "dv", "tests", "cases")

# Size of the testbench's memory model and of its expected-data array
MEM_BYTES = 1 << 24
EXPECT_BYTES = 1 << 22
FIRST_ADDRESS = 0x0001_0000
RESET_DELAY = 400

FEATURE_BITS = {
    "subpix_en": model.FEAT_SUBPIX,
    "uniq_en": model.FEAT_UNIQUE,
    "lr_en": model.FEAT_LR,
    "median_en": model.FEAT_MEDIAN,
    "conf_en": model.FEAT_CONF,
}

# Eight-path mode: FEATURES bit, record size and scratch alignment from the
# model, and the memory damage the testbench can do between passes
EIGHT_PATH_BIT = model.FEAT_EIGHT_PATH
RECORD_BYTES = model.REC_BYTES
RECORD_BURST_BYTES = 16 * RECORD_BYTES
SCRATCH_ALIGN = model.SCRATCH_ALIGN

# 384-level mode: the guide layout of the specification (a 16-bit pixel per
# coarse pixel, window start in bits 1:0 and code in bits 15:12), read here
# from memory without the model
GUIDE_START_MASK = 0x3
GUIDE_CODE_SHIFT = 12
WIDE_LEVELS = 384


class Allocator:
    """Places regions one after another with a little random slack."""

    def __init__(self, rng):
        self.rng = rng
        self.cursor = FIRST_ADDRESS

    def take(self, size):
        self.cursor += 16 * int(self.rng.integers(0, 8))
        base = self.cursor
        self.cursor = (self.cursor + size + 255) // 256 * 256
        if self.cursor > MEM_BYTES:
            raise SystemExit(f"regions need {self.cursor:#x} bytes, the memory model has {MEM_BYTES:#x}")
        return base


class Job:
    """One job of a case: the descriptor fields and how to build its inputs."""

    def __init__(self, tag, width, height, groups=1, dmin=0, scene="plane", lmesh="identity",
                 rmesh="identity", **fields):
        self.tag = tag
        self.width = width
        self.height = height
        self.groups = groups
        self.dmin = dmin
        self.scene = scene
        self.lmesh = lmesh
        self.rmesh = rmesh
        self.fields = fields
        self.place = True


def penalties(rng):
    """Cost blend and penalties drawn per job so that no setting is special."""
    p2 = sorted((int(value) for value in rng.integers(16, 96, model.P2_ENTRIES)), reverse=True)
    return {
        "weight_census": int(rng.integers(1, 5)),
        "weight_sad": int(rng.integers(0, 4)),
        "cost_shift": int(rng.integers(2, 5)),
        "p1": int(rng.integers(4, 20)),
        "p2": p2,
    }


def make_scene(job, seed):
    width, height = job.width, job.height
    levels = WIDE_LEVELS if job.fields.get("coarse_fine") else 64 * job.groups
    if job.scene == "plane":
        return model.plane_scene(width, height, seed, dmin=job.dmin, levels=levels)
    if job.scene == "flat":
        return model.flat_scene(width, height, value=100 + seed % 50)
    if job.scene == "patch":
        # Textured planes with a flat grey block in both views, so costs tie there
        scene = model.plane_scene(width, height, seed, dmin=job.dmin, levels=levels)
        x0, x1 = width // 4, width // 4 + max(width // 3, 16)
        scene.left[:, x0:x1] = 90
        scene.right[:, max(x0 - job.dmin - 8, 0):x1] = 90
        return scene
    if job.scene == "edge":
        return model.left_edge_scene(width, height, job.dmin + 3, seed)
    if job.scene == "bands":
        return band_scene(width, height, seed, job.dmin)
    if job.scene == "flatbox":
        # A quarter of the background without texture, in both views
        return model.plane_scene(width, height, seed, dmin=job.dmin, levels=levels, flat=True)
    raise SystemExit(f"unknown scene {job.scene}")


def band_scene(width, height, seed, dmin):
    """Fronto-parallel bands at levels 40, 150, 225, 40 and 335 from left to
    right, whose windows start at 0, 1, 2, 0 and 3. The last band covers the
    upper half only, so starts 0 and 3 meet across a column and across a row."""
    plane = cnk_inputs.Plane
    edges = [width * index / 5.0 for index in range(6)]
    planes = [plane(a=dmin + 40.0),
              plane(a=dmin + 150.0, x0=edges[1], x1=edges[2]),
              plane(a=dmin + 225.0, x0=edges[2], x1=edges[3]),
              plane(a=dmin + 335.0, x0=edges[4], x1=float(width), y0=0.0, y1=height / 2.0)]
    return cnk_inputs.render_planes(width, height, planes, seed, noise=2.0)


def make_mesh(kind, width, height):
    name, _, argument = kind.partition(":")
    value = float(argument) if argument else None
    if name == "identity":
        return model.identity_mesh(width, height)
    if name == "shift":
        return model.shifted_mesh(width, height, 0.3125 if value is None else value, 0.5625)
    if name == "rotate":
        return model.rotated_mesh(width, height, 2.0 if value is None else value)
    if name == "barrel":
        return model.barrel_mesh(width, height, 0.08 if value is None else value)
    if name == "zoom":
        return model.zoom_mesh(width, height, 1.5 if value is None else value)
    if name == "zoomtop":
        return model.zoom_mesh(width, height, 0.7 if value is None else value, centre_row=0.0)
    if name == "outside":
        return model.outside_mesh(width, height, 1.4 if value is None else value)
    if name == "far":
        return model.far_column_mesh(width, height, 0 if value is None else int(value))
    if name == "spread":
        return model.spread_mesh(width, height, 10.0 if value is None else value)
    if name == "stepback":
        # Node row 1 moves down and node row 2 up by the same amount, so past
        # 16 pixels the lowest source row falls from output row 32 to row 64
        mesh = model.identity_mesh(width, height)
        step = int(round(16 * (20.0 if value is None else value)))
        if mesh.shape[0] < 4:
            raise SystemExit("a stepback mesh needs four node rows, a height above 64")
        mesh[1, :, 1] += step
        mesh[2, :, 1] -= step
        return mesh
    raise SystemExit(f"unknown mesh {kind}")


def build_desc(job, rng, allocator, memory):
    """Descriptor with its regions placed and every byte of them filled."""
    desc = model.Desc(tag=job.tag, width=job.width, height=job.height, dmin=job.dmin, groups=job.groups)
    for name, value in penalties(rng).items():
        setattr(desc, name, value)
    node_rows, _ = model.mesh_dims(desc)
    mesh_bytes = model.mesh_row_bytes(desc)
    gap = 16 * int(rng.integers(0, 3))
    shapes = (
        ("left", job.width + gap, job.height, job.width),
        ("right", job.width + gap, job.height, job.width),
        ("lmesh", mesh_bytes + gap, node_rows, mesh_bytes),
        ("rmesh", mesh_bytes + gap, node_rows, mesh_bytes),
        ("map", 2 * job.width + gap, job.height, 2 * job.width),
    )
    for name, stride, rows, row_bytes in shapes:
        size = stride * (rows - 1) + row_bytes
        base = allocator.take(size)
        setattr(desc, name + "_base", base)
        setattr(desc, name + "_stride", stride)
        # Random fill, so stride gaps, unused mesh nodes and untouched map
        # bytes all hold something a wrong access would disturb
        memory.write(base, rng.integers(0, 256, size, dtype=np.uint8).tobytes())
    desc.hist_base = allocator.take(model.HIST_BYTES)
    memory.write(desc.hist_base, rng.integers(0, 256, model.HIST_BYTES, dtype=np.uint8).tobytes())
    if job.fields.get("eight_path"):
        gap = RECORD_BURST_BYTES * int(rng.integers(0, 2))
        stride = -(-(RECORD_BYTES * job.width) // SCRATCH_ALIGN) * SCRATCH_ALIGN + gap
        size = stride * (job.height - 1) + RECORD_BYTES * job.width
        base = -(-allocator.take(size + SCRATCH_ALIGN) // SCRATCH_ALIGN) * SCRATCH_ALIGN
        desc.scratch_base = base
        desc.scratch_stride = stride
        memory.write(base, rng.integers(0, 256, stride * (job.height - 1) + RECORD_BYTES * job.width,
                                        dtype=np.uint8).tobytes())
    if job.fields.get("coarse_fine"):
        # Guide rows of W bytes, H / 2 of them
        gap = SCRATCH_ALIGN * int(rng.integers(0, 2))
        stride = -(-job.width // SCRATCH_ALIGN) * SCRATCH_ALIGN + gap
        size = stride * (max(job.height // 2, 1) - 1) + job.width
        base = -(-allocator.take(size + SCRATCH_ALIGN) // SCRATCH_ALIGN) * SCRATCH_ALIGN
        desc.scratch_base = base
        desc.scratch_stride = stride
        memory.write(base, rng.integers(0, 256, size, dtype=np.uint8).tobytes())
    for name, value in job.fields.items():
        setattr(desc, name, value)
    return desc


def place_inputs(job, desc, memory, seed):
    if isinstance(job.scene, scenes.Scene):
        memory.place_job(desc, job.scene.left, job.scene.right, job.scene.lmesh, job.scene.rmesh)
        return
    scene = make_scene(job, seed)
    lmesh = make_mesh(job.lmesh, job.width, job.height)
    rmesh = make_mesh(job.rmesh, job.width, job.height)
    memory.place_job(desc, scene.left, scene.right, lmesh, rmesh)


def region_span(base, stride, rows, row_bytes):
    return base, base + stride * (rows - 1) + row_bytes


def job_lines(desc, result):
    lines = ["job"]
    # The 384-level fields sit in a table of their own in the model
    for name in list(model.FIELD_BITS) + list(getattr(model, "WIDE_FIELD_BITS", {})):
        value = getattr(desc, name)
        lines.append(f"{name} {value:#x}" if name.endswith(("_base", "_stride")) or name == "watchdog"
                     else f"{name} {value}")
    lines.append("p2 " + " ".join(str(int(value)) for value in desc.p2))
    lines.append(f"expect_word {result.status.word:#010x}")
    lines.append(f"expect_err_addr {result.status.err_addr:#x}")
    lines.append(f"expect_crc_left {result.crc_left:#010x}")
    lines.append(f"expect_crc_right {result.crc_right:#010x}")
    lines.append(f"expect_crc_map {result.crc_map:#010x}")
    lines.append("end")
    return lines


def start_line(desc):
    node_rows, _ = model.mesh_dims(desc)
    mesh_bytes = model.mesh_row_bytes(desc)
    spans = [
        region_span(desc.left_base, desc.left_stride, desc.height, desc.width),
        region_span(desc.right_base, desc.right_stride, desc.height, desc.width),
        region_span(desc.lmesh_base, desc.lmesh_stride, node_rows, mesh_bytes),
        region_span(desc.rmesh_base, desc.rmesh_stride, node_rows, mesh_bytes),
    ]
    beats = 2 * desc.width * desc.height // model.BEAT_BYTES + model.HIST_BYTES // model.BEAT_BYTES
    if is_eight(desc):
        beats += desc.width * desc.height
    if is_coarse(desc):
        beats += guide_beat_count(desc)
    numbers = [desc.tag, desc.width, desc.height, desc.groups]
    for low, high in spans:
        numbers += [low, high]
    numbers += [desc.map_base, desc.map_stride, desc.hist_base, beats]
    return "start " + " ".join(str(int(value)) for value in numbers)


def is_eight(desc):
    return bool(getattr(desc, "eight_path", 0))


def is_coarse(desc):
    return bool(getattr(desc, "coarse_fine", 0))


def coarse_lines(desc):
    """Check lines that follow the start line of a 384-level job."""
    if not is_coarse(desc):
        return []
    return [f"coarse {desc.tag} {desc.scratch_base} {desc.scratch_stride}"]


def guide_beat_count(desc):
    return desc.width // model.BEAT_BYTES * (desc.height // 2)


def guide_span(desc):
    return region_span(desc.scratch_base, desc.scratch_stride, desc.height // 2, desc.width)


def guide_rows(desc, memory):
    """Guide pixels (H / 2, W / 2) as they stand in the scratch region."""
    rows = memory.read_rows(desc.scratch_base, desc.scratch_stride, desc.height // 2, desc.width)
    return np.ascontiguousarray(rows).view("<u2").astype(np.int64)


def fine_starts(guide_a, guide_b):
    """Window start of every fine pixel, even rows from lane A's guide and
    odd rows from lane B's."""
    rows, cols = guide_a.shape
    starts = np.empty((2 * rows, 2 * cols), np.int64)
    starts[0::2] = np.repeat(guide_a & GUIDE_START_MASK, 2, axis=1)
    starts[1::2] = np.repeat(guide_b & GUIDE_START_MASK, 2, axis=1)
    return starts


def coarse_features():
    """FEATURES of a build with 384-level mode, for the model's check."""
    return model.FEATURES_COARSE_FINE


def eight_lines(desc):
    """Check lines that follow the start line of an eight-path job."""
    if not is_eight(desc):
        return []
    return [f"eight {desc.tag} {desc.scratch_base} {desc.scratch_stride}"]


def record_bursts(desc):
    return desc.width // 16 * desc.height


def record_address(desc, x, y):
    return desc.scratch_base + y * desc.scratch_stride + RECORD_BYTES * x


def damage_signature_change(desc, memory, plan):
    """Change of the model's record signature that the damage makes, from the
    records it touches."""
    flip, first, second, size, _ = plan
    touched = [address for address in (first, second) if address >= 0]
    positions = []
    for address in touched:
        offset = address - desc.scratch_base
        y, x = offset // desc.scratch_stride, offset % desc.scratch_stride // RECORD_BYTES
        positions += [(x + index, y) for index in range(size // RECORD_BYTES)]
    def signature(image):
        return sum(model.record_term(model.record_crc(
            image.read(record_address(desc, x, y), RECORD_BYTES), x, y)) for x, y in positions)

    damaged = memory.copy()
    apply_damage(damaged, plan)
    return (signature(damaged) - signature(memory)) % (1 << 64)


def plan_damage(desc, kind, memory, rng):
    """Memory damage of one kind on the records of desc as memory holds them
    after the reverse pass, as (flip, first, second, bytes, bit). Positions
    are drawn until the damage changes the record signature, and the
    generator says how many it skipped. With the squared CRCs of the
    signature none was skipped on the damage cases of the lists. A plain sum
    of CRCs missed every burst of 16 equal records moved to the next row."""
    width, height = desc.width, desc.height
    skipped = 0
    if kind == "move_burst":
        # A burst of equal records is the case a plain sum of CRCs misses, so
        # it goes first where the records hold one
        for y in range(height - 1):
            for m in range(width // 16):
                first = record_address(desc, 16 * m, y)
                second = record_address(desc, 16 * m, y + 1)
                burst = memory.read(first, RECORD_BURST_BYTES)
                if (burst == burst[:RECORD_BYTES] * 16
                        and burst != memory.read(second, RECORD_BURST_BYTES)):
                    plan = (0, first, second, RECORD_BURST_BYTES, 0)
                    if damage_signature_change(desc, memory, plan) == 0:
                        raise SystemExit(f"job {desc.tag}: a moved burst of equal records leaves "
                                         "the record signature unchanged")
                    print(f"job {desc.tag}: moves the burst of equal records at row {y}, "
                          f"burst {m}")
                    return plan
    for _ in range(200):
        if kind == "swap_beats":
            y = int(rng.integers(0, height))
            m = int(rng.integers(0, width // 16))
            a, b = sorted(int(v) for v in rng.choice(16, 2, replace=False))
            first, second = record_address(desc, 16 * m + a, y), record_address(desc, 16 * m + b, y)
            plan = (0, first, second, RECORD_BYTES, 0)
        elif kind == "move_burst":
            if height < 2:
                raise SystemExit("moving a record burst to the other lane needs two rows")
            y = int(rng.integers(0, height - 1))
            m = int(rng.integers(0, width // 16))
            first, second = record_address(desc, 16 * m, y), record_address(desc, 16 * m, y + 1)
            plan = (0, first, second, RECORD_BURST_BYTES, 0)
        elif kind in ("flip_one", "flip_two"):
            # A bit of Sb(kb), so the expanded sums move by a power of two
            bit = 8 + int(rng.integers(0, 11))
            first = record_address(desc, int(rng.integers(0, width)), int(rng.integers(0, height)))
            second = -1
            if kind == "flip_two":
                second = record_address(desc, int(rng.integers(0, width)), int(rng.integers(0, height)))
                if second == first:
                    continue
            plan = (1, first, second, RECORD_BYTES, bit)
        else:
            raise SystemExit(f"unknown damage {kind}")
        if plan[0] == 0 and memory.read(plan[1], plan[3]) == memory.read(plan[2], plan[3]):
            continue
        if damage_signature_change(desc, memory, plan) == 0:
            skipped += 1
            continue
        if skipped:
            print(f"job {desc.tag}: {skipped} {kind} damages left the record signature unchanged")
        return plan
    raise SystemExit(f"job {desc.tag}: no {kind} damage that changes the record signature")


def plan_lane_b_record(desc, memory, rng):
    """A flipped bit of Sb(kb) in a record of an odd row, which lane B alone
    reads, drawn until it changes the record signature."""
    if desc.height < 2:
        raise SystemExit("a record of lane B needs two rows")
    for _ in range(200):
        y = 1 + 2 * int(rng.integers(0, desc.height // 2))
        plan = (1, record_address(desc, int(rng.integers(0, desc.width)), y), -1, RECORD_BYTES,
                8 + int(rng.integers(0, 11)))
        if damage_signature_change(desc, memory, plan) != 0:
            return plan
    raise SystemExit(f"job {desc.tag}: no lane B flip that changes the record signature")


def apply_damage(memory, plan):
    flip, first, second, size, bit = plan
    if flip:
        for address in (first, second):
            if address >= 0:
                byte = bytearray(memory.read(address + bit // 8, 1))
                byte[0] ^= 1 << (bit % 8)
                memory.write(address + bit // 8, bytes(byte))
    else:
        one, two = memory.read(first, size), memory.read(second, size)
        memory.write(first, two)
        memory.write(second, one)


# 384-level damage: two guide beats of a row swapped, a guide burst swapped
# with the same burst of the next guide row, the same window start bit
# flipped in two guide beats, and a start bit flipped in a beat as lane B
# receives it. The first three are made in memory at the first guide read.
GUIDE_DAMAGE_CASES = ("swap_beats", "move_burst", "flip_two", "lane_b")

# Kinds of the read_damage check line
READ_DAMAGE_SWAP = 0
READ_DAMAGE_FLIP = 1
READ_DAMAGE_LANE_B = 2


def guide_address(desc, beat, row):
    return desc.scratch_base + row * desc.scratch_stride + model.BEAT_BYTES * beat


def plan_guide_damage(desc, kind, memory, rng):
    """Damage of one kind on the guide rows that memory holds after the
    coarse pass, as (plan, lane A guide, lane B guide), the plan being
    (kind, first, second, bytes, bit). Positions are drawn until the damage
    changes a guide signature, and for the first 200 draws also a window
    start, so that the map shows it too. The generator says how many draws
    left the signatures unchanged."""
    clean = guide_rows(desc, memory)
    write_sum = model.guide_sum(clean.astype(np.uint16))
    rows, beats = desc.height // 2, desc.width // model.BEAT_BYTES
    skipped = 0
    for draw in range(400):
        # A bit of a window start, so the fine pass also changes
        bit = 16 * int(rng.integers(0, 8)) + int(rng.integers(0, 2))
        if kind == "swap_beats":
            row = int(rng.integers(0, rows))
            a, b = sorted(int(v) for v in rng.choice(beats, 2, replace=False))
            plan = (READ_DAMAGE_SWAP, guide_address(desc, a, row), guide_address(desc, b, row),
                    model.BEAT_BYTES, 0)
        elif kind == "move_burst":
            if rows < 2:
                raise SystemExit("moving a guide burst to another row needs two guide rows")
            row = int(rng.integers(0, rows - 1))
            burst = int(rng.integers(0, -(-beats // 16)))
            size = min(16, beats - 16 * burst) * model.BEAT_BYTES
            plan = (READ_DAMAGE_SWAP, guide_address(desc, 16 * burst, row),
                    guide_address(desc, 16 * burst, row + 1), size, 0)
        elif kind == "flip_two":
            first = guide_address(desc, int(rng.integers(0, beats)), int(rng.integers(0, rows)))
            second = guide_address(desc, int(rng.integers(0, beats)), int(rng.integers(0, rows)))
            if first == second:
                continue
            plan = (READ_DAMAGE_FLIP, first, second, model.BEAT_BYTES, bit)
        elif kind == "lane_b":
            plan = (READ_DAMAGE_LANE_B,
                    guide_address(desc, int(rng.integers(0, beats)), int(rng.integers(0, rows))),
                    -1, model.BEAT_BYTES, bit)
        else:
            raise SystemExit(f"unknown guide damage {kind}")
        code, first, second, size, _ = plan
        if code == READ_DAMAGE_SWAP and memory.read(first, size) == memory.read(second, size):
            continue
        damaged = memory.copy()
        apply_damage(damaged, (1 if code != READ_DAMAGE_SWAP else 0, first, second, size, bit))
        lane_b = guide_rows(desc, damaged)
        lane_a = clean if code == READ_DAMAGE_LANE_B else lane_b
        sums = [model.guide_sum(lane.astype(np.uint16)) for lane in (lane_a, lane_b)]
        if sums == [write_sum, write_sum]:
            skipped += 1
            continue
        if draw < 200 and np.array_equal(fine_starts(lane_a, lane_b), fine_starts(clean, clean)):
            continue
        if skipped:
            print(f"job {desc.tag}: {skipped} {kind} damages left the guide signatures unchanged")
        return plan, lane_a.astype(np.uint16), lane_b.astype(np.uint16)
    raise SystemExit(f"job {desc.tag}: no {kind} damage that changes a guide signature")


def describe_guide(desc, memory, needs):
    """Prints the window starts of a 384-level job from its guide rows and
    stops when a need of the case is not met: every start from 0 to 3
    (starts), fine neighbours whose starts differ by 3 along a row and down
    a column (jumps), or guide pixels whose neighbourhood has no valid coarse
    pixel (fallback)."""
    guide = guide_rows(desc, memory)
    starts = fine_starts(guide, guide)
    counts = np.bincount(starts.ravel(), minlength=4)
    across = int(np.count_nonzero(np.abs(np.diff(starts, axis=1)) == 3))
    down = int(np.count_nonzero(np.abs(np.diff(starts, axis=0)) == 3))
    valid = np.pad((guide >> GUIDE_CODE_SHIFT) < model.CODE_FIRST_INVALID, 1, mode="edge")
    rows, cols = guide.shape
    seen = np.zeros(guide.shape, bool)
    for dy in range(3):
        for dx in range(3):
            seen |= valid[dy:dy + rows, dx:dx + cols]
    fallback = int(np.count_nonzero(~seen))
    default = int(getattr(desc, "default_start", 0))
    print(f"job {desc.tag}: window starts 0..3 on {'/'.join(str(int(c)) for c in counts[:4])} "
          f"fine pixels, {across} neighbours along a row and {down} down a column differ by 3, "
          f"{fallback} guide pixels without a valid neighbour (DEFAULT_START {default})")
    if fallback and np.any((guide[~seen] & GUIDE_START_MASK) != default):
        raise SystemExit(f"job {desc.tag}: a guide pixel without a valid neighbour does not "
                         "hold DEFAULT_START")
    if "starts" in needs and np.any(counts[:4] == 0):
        raise SystemExit(f"job {desc.tag}: not every window start occurs")
    if "jumps" in needs and (across == 0 or down == 0):
        raise SystemExit(f"job {desc.tag}: no neighbours whose windows do not overlap")
    if "fallback" in needs and fallback == 0:
        raise SystemExit(f"job {desc.tag}: no guide pixel falls back to DEFAULT_START")


def enabled_features(desc):
    return [name for name in FEATURE_BITS if getattr(desc, name)]


def describe_result(desc, result, memory, need_effect=False, need_ties=False):
    """Prints what the job exercises, and stops when a feature test would
    not see its feature or a tie test has no tie."""
    if result.map is None:
        return
    codes = np.bincount((result.map >> 12).astype(np.int64).ravel(), minlength=16)
    valid = result.map[(result.map >> 12) < model.CODE_FIRST_INVALID]
    fraction = int(np.count_nonzero(valid & (7 if is_coarse(desc) else 15)))
    text = " ".join(f"{code}:{int(count)}" for code, count in enumerate(codes) if count)
    print(f"job {desc.tag}: codes {text}, {fraction} valid pixels with a fraction")
    enabled = enabled_features(desc)
    if need_effect and enabled:
        plain = model.run_images(desc.copy(**{name: 0 for name in enabled}),
                                 *model.read_inputs(desc, memory))
        changed = int(np.count_nonzero(plain.map != result.map))
        print(f"job {desc.tag}: {', '.join(enabled)} change {changed} of {result.map.size} pixels")
        if changed == 0:
            raise SystemExit(f"job {desc.tag}: the enabled features change no pixel")
    if need_ties:
        full = model.run_images(desc, *model.read_inputs(desc, memory), keep=True)
        masked = np.where(full.invalid, 1 << 20, full.sums)
        best = masked.min(axis=2)
        tied = int(np.count_nonzero(((masked == best[..., None]).sum(axis=2) > 1) & (best < 1 << 20)))
        print(f"job {desc.tag}: {tied} pixels with a tied minimum")
        if tied == 0:
            raise SystemExit(f"job {desc.tag}: no tied minimum")


# Feature counts and their floors
OFFSETS = range(-8, 9)


def sub_pixel_fits(result):
    """Fit mask and offsets of every pixel, from the sums by the spec's formula."""
    # Any value above an 11-bit sum marks an invalid disparity
    never = 1 << 12
    masked = np.where(result.invalid, never, result.sums).astype(np.int64)
    levels = masked.shape[2]
    kstar = result.selection.kstar

    def at(k):
        return np.take_along_axis(masked, np.clip(k, 0, levels - 1)[..., None], axis=2)[..., 0]

    c0, c1, c2 = at(kstar - 1), at(kstar), at(kstar + 1)
    fit = (kstar >= 1) & (kstar <= levels - 2) & (c0 < never) & (c1 < never) & (c2 < never)
    den = c0 + c2 - 2 * c1
    offset = np.where(fit & (den != 0), (16 * (c0 - c2) + den) // (2 * np.where(den == 0, 1, den)), 0)
    return fit, den, offset


def feature_counts(desc, result):
    """Pixels on which each enabled feature acted in the model's map."""
    code = result.code
    valid = code < model.CODE_FIRST_INVALID
    counts = {}
    if desc.uniq_en:
        counts["unique_rejects"] = int(np.count_nonzero(code == model.CODE_UNIQUE))
        counts["unique_passes"] = int(np.count_nonzero(valid | (code == model.CODE_LR)))
    if desc.lr_en:
        counts["lr_fails"] = int(np.count_nonzero(code == model.CODE_LR))
        counts["lr_passes"] = int(np.count_nonzero(valid))
    if desc.median_en:
        final = (result.map & 0xFFF).astype(np.int64)
        counts["median_changes"] = int(np.count_nonzero(valid & (final != result.disp_checked)))
    if desc.subpix_en:
        fit, den, offset = sub_pixel_fits(result)
        # The model's offset, before the median, must be the one of the formula
        model_offset = result.disp_checked - 16 * result.selection.dint
        if np.any(valid & (model_offset != offset)):
            raise SystemExit(f"job {desc.tag}: model offsets differ from the sub-pixel formula")
        fit &= valid
        counts["fits"] = int(np.count_nonzero(fit))
        counts["fits_den_zero"] = int(np.count_nonzero(fit & (den == 0)))
        histogram = np.bincount(offset[fit] + 8, minlength=len(OFFSETS))
        counts["offsets"] = {value: int(histogram[value + 8]) for value in OFFSETS}
    if desc.conf_en:
        histogram = np.bincount(code[valid], minlength=model.CONF_MAX + 1)
        counts["levels"] = {level: int(histogram[level]) for level in range(model.CONF_MAX + 1)}
    return counts


def format_counts(counts):
    parts = []
    for name, value in counts.items():
        if isinstance(value, dict):
            value = "/".join(str(count) for count in value.values())
        parts.append(f"{name} {value}")
    return ", ".join(parts)


def check_floors(desc, counts, floors):
    """Stops the generator when a feature acted on fewer pixels than its floor.

    offset_each and level_each apply to every offset from -8 to +8 and to
    every confidence level."""
    misses = []
    for name, floor in floors.items():
        if name == "offset_each":
            got = min(counts["offsets"].values())
        elif name == "level_each":
            got = min(counts["levels"].values())
        elif name in counts:
            got = counts[name]
        else:
            raise SystemExit(f"job {desc.tag}: floor {name} for a count this job does not make")
        print(f"job {desc.tag}: {name} {got} (floor {floor})")
        if got < floor:
            misses.append(f"{name} {got} below its floor {floor}")
    if misses:
        raise SystemExit(f"job {desc.tag}: " + ", ".join(misses))


def write_vectors(out, jobs, seed, features, pre_jobs=(), traffic=None, reset_kind="mid",
                  need_effect=False, need_ties=(), floors=None, apb_script=False, damage=None,
                  reset_point=None, need_window_flags=(), guide_needs=None, reset_cycles=None):
    """Run the jobs through the model and write the testbench files into out."""
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(seed)
    allocator = Allocator(rng)
    memory = model.Memory()
    descs = []
    for number, job in enumerate(list(pre_jobs) + list(jobs)):
        desc = build_desc(job, rng, allocator, memory)
        if job.place:
            place_inputs(job, desc, memory, seed * 101 + number)
        descs.append(desc)
    pre_descs, job_descs = descs[:len(pre_jobs)], descs[len(pre_jobs):]
    memory.to_hex(os.path.join(out, "mem.hex"))

    # The model runs the jobs in queue order on its own copy of the memory
    final = memory.copy()
    expect = model.Memory()
    offset = 0
    checks, job_text = [], []
    for desc in pre_descs:
        checks.append(start_line(desc))
        checks += eight_lines(desc)
        checks += coarse_lines(desc)
        if reset_kind == "idle":
            # The spec, not the model, gives this one: an abort of the running job
            checks.append(f"status {desc.tag} {model.CAUSE_ABORT}")
    floors = floors or {}
    damage = damage or {}
    guide_needs = guide_needs or {}
    bursts_before = 0
    for desc in job_descs:
        # The feature counts read the sums of the 192 levels of other modes
        counted = (bool(enabled_features(desc)) and not is_coarse(desc)
                   and model.check_descriptor(desc, features))
        result = model.run_job(desc, final, features=features, keep=counted)
        if desc.tag in need_window_flags:
            # The two passes must flag different pixels, or the case shows nothing
            full = model.run_images(desc, *model.read_inputs(desc, final), keep=True)
            differ = sum(int(np.count_nonzero(forward.flag != reverse.flag))
                         for forward, reverse in ((full.left, full.left_rev), (full.right, full.right_rev)))
            print(f"job {desc.tag}: {differ} pixels flagged in one pass only")
            if differ == 0:
                raise SystemExit(f"job {desc.tag}: the window flags of the two passes agree")
        if is_eight(desc) and result.status.cause == model.CAUSE_OK:
            bursts_before += record_bursts(desc)
            if desc.tag in damage:
                # The forward pass reads the damaged records, and the map,
                # histogram and status follow from them
                kind = damage[desc.tag]
                damage_rng = np.random.default_rng(seed + 77)
                if kind == "lane_b":
                    plan = plan_lane_b_record(desc, final, damage_rng)
                    received = final.copy()
                    apply_damage(received, plan)
                else:
                    plan = plan_damage(desc, "swap_beats" if kind == "read_swap" else kind, final,
                                       damage_rng)
                    apply_damage(final, plan)
                    received = final
                result = model.run_images(desc, *model.read_inputs(desc, final), keep=counted,
                                          records=model.read_records(desc, received))
                final.write_rows(desc.map_base, desc.map_stride, result.map.astype("<u2").view(np.uint8))
                final.write(desc.hist_base, result.hist.astype("<u4").tobytes())
                if kind in ("read_swap", "lane_b"):
                    low, high = region_span(desc.scratch_base, desc.scratch_stride, desc.height,
                                            RECORD_BYTES * desc.width)
                    code = READ_DAMAGE_LANE_B if kind == "lane_b" else READ_DAMAGE_SWAP
                    checks.append(f"read_damage {code} {plan[1]} {plan[2]} {plan[3]} {plan[4]} {low} {high}")
                else:
                    checks.append("damage " + " ".join(str(int(value)) for value in plan)
                                  + f" {bursts_before}")
                print(f"job {desc.tag}: {damage[desc.tag]} damage {plan}, status word "
                      f"{result.status.word:#010x}")
                if not (result.status.corrupt and getattr(result.status, "rec_mismatch", 0)):
                    raise SystemExit(f"job {desc.tag}: the model does not see the {damage[desc.tag]} damage")
        if is_coarse(desc) and result.status.cause == model.CAUSE_OK:
            describe_guide(desc, final, guide_needs.get(desc.tag, ()))
            if desc.tag in damage:
                # The fine pass reads the damaged guide rows, and the map,
                # histogram and status follow from what each lane read
                clean = guide_rows(desc, final)
                plan, lane_a, lane_b = plan_guide_damage(desc, damage[desc.tag], final,
                                                         np.random.default_rng(seed + 77))
                code, first, second, size, bit = plan
                if code != READ_DAMAGE_LANE_B:
                    apply_damage(final, (code, first, second, size, bit))
                result = model.run_images(desc, *model.read_inputs(desc, final), guide=(lane_a, lane_b))
                final.write_rows(desc.map_base, desc.map_stride, result.map.astype("<u2").view(np.uint8))
                final.write(desc.hist_base, result.hist.astype("<u4").tobytes())
                low, high = guide_span(desc)
                checks.append(f"read_damage {code} {first} {second} {size} {bit} {low} {high}")
                changed = int(np.count_nonzero(fine_starts(lane_a.astype(np.int64), lane_b.astype(np.int64))
                                               != fine_starts(clean, clean)))
                print(f"job {desc.tag}: {damage[desc.tag]} guide damage {plan}, {changed} window starts "
                      f"change, status word {result.status.word:#010x}")
                if not (result.status.corrupt and getattr(result.status, "guide_mismatch", 0)):
                    raise SystemExit(f"job {desc.tag}: the model does not see the {damage[desc.tag]} damage")
        if result.status.cause != model.CAUSE_OK:
            print(f"job {desc.tag}: model status cause {result.status.cause}")
        describe_result(desc, result, final, need_effect, desc.tag in need_ties)
        if counted:
            counts = feature_counts(desc, result)
            print(f"job {desc.tag}: {format_counts(counts)}")
            check_floors(desc, counts, floors.get(desc.tag, {}))
        elif desc.tag in floors:
            raise SystemExit(f"job {desc.tag}: floors for a job without features")
        job_text += job_lines(desc, result)
        checks.append(f"status {desc.tag} {result.status.cause}")
        if result.status.cause == model.CAUSE_OK:
            checks.append(start_line(desc))
            checks += eight_lines(desc)
            checks += coarse_lines(desc)
        if is_coarse(desc) and result.status.cause == model.CAUSE_OK:
            low, high = guide_span(desc)
            expect.write(offset, final.read(low, high - low))
            checks.append(f"guide {desc.tag} {low} {desc.scratch_stride} {desc.width // 2} "
                          f"{desc.height // 2} {offset}")
            offset = (offset + high - low + 15) // 16 * 16
        if is_eight(desc) and result.status.cause == model.CAUSE_OK:
            low, high = region_span(desc.scratch_base, desc.scratch_stride, desc.height,
                                    RECORD_BYTES * desc.width)
            expect.write(offset, final.read(low, high - low))
            checks.append(f"rec {desc.tag} {low} {desc.scratch_stride} {desc.width} {desc.height} {offset}")
            offset = (offset + high - low + 15) // 16 * 16
        map_low, map_high = region_span(desc.map_base, desc.map_stride, desc.height, 2 * desc.width)
        if map_high <= MEM_BYTES:
            expect.write(offset, final.read(map_low, map_high - map_low))
            checks.append(f"map {desc.tag} {map_low} {desc.map_stride} {desc.width} {desc.height} {offset}")
            offset = (offset + map_high - map_low + 15) // 16 * 16
        if desc.hist_base + model.HIST_BYTES <= MEM_BYTES:
            expect.write(offset, final.read(desc.hist_base, model.HIST_BYTES))
            checks.append(f"hist {desc.tag} {desc.hist_base} {offset}")
            offset += model.HIST_BYTES
    if offset > EXPECT_BYTES:
        raise SystemExit(f"expected data needs {offset} bytes, the testbench holds {EXPECT_BYTES}")
    if traffic is not None:
        checks.append(f"traffic {traffic[0]} {traffic[1]}")
    expect.to_hex(os.path.join(out, "expect.hex"))
    with open(os.path.join(out, "checks.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(checks) + "\n")
    with open(os.path.join(out, "jobs.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(job_text) + "\n")
    if apb_script:
        write_apb_script(os.path.join(out, "jobs.apb"), job_descs, job_text)

    # Jobs started before a reset are pushed directly over APB, then the
    # script cuts them off in one of two ways, or each job in turn at its
    # own point
    if pre_descs:
        reset_all = "reset_all\n" if reset_cycles is None else f"reset_all {reset_cycles:x}\n"
        with open(os.path.join(out, "pre.apb"), "w", encoding="utf-8") as handle:

            def push(desc):
                for address, value in sorted(model.desc_registers(desc).items()):
                    handle.write(f"w {address:03x} {value:08x}\n")
                handle.write("w 0a0 00000001\n")

            if isinstance(reset_point, tuple):
                # The reset follows in the cycle the point is reached, so its
                # edge falls inside that pass
                for desc, point in zip(pre_descs, reset_point):
                    push(desc)
                    handle.write("wait_start\n")
                    handle.write(f"wait_job {desc.tag:x} {point}\n")
                    handle.write(reset_all)
                return job_descs
            for desc in pre_descs:
                push(desc)
            handle.write("wait_start\n")
            if reset_point is not None:
                handle.write(f"wait_job {pre_descs[-1].tag:x} {reset_point}\n")
                handle.write("wait_traffic\n")
                handle.write(reset_all)
                return job_descs
            handle.write(f"wait {RESET_DELAY:x}\n")
            if reset_kind == "idle":
                handle.write("w 00c 00000001\n")
                handle.write(f"w 01c {pre_descs[-1].tag:08x}\n")
                handle.write("poll 010 00000002 00000002\n")
                handle.write("reset_engine\n")
            else:
                handle.write("wait_traffic\n")
                handle.write(reset_all)
    return job_descs


def write_apb_script(path, descs, job_text):
    """Register accesses of the gate-level bench, which has no C driver: push
    every job, then take each status entry in order and compare it.

    Lines are 'w <addr> <data>', 'poll <addr> <mask> <value>' and
    'r <addr> <mask> <value>', all in hex."""
    expected = {}
    tag = None
    for line in job_text:
        name, _, value = line.partition(" ")
        if name == "tag":
            tag = int(value)
        elif name.startswith("expect_"):
            expected.setdefault(tag, {})[name] = int(value, 0)
    lines = []
    for desc in descs:
        for address, value in sorted(model.desc_registers(desc).items()):
            lines.append(f"w {address:03x} {value:08x}")
        lines.append("w 0a0 00000001")
    status_regs = (("expect_word", 0x100), ("expect_err_addr", 0x104), ("expect_crc_left", 0x108),
                   ("expect_crc_right", 0x10C), ("expect_crc_map", 0x110))
    for desc in descs:
        lines.append("poll 100 80000000 80000000")
        for name, address in status_regs:
            lines.append(f"r {address:03x} ffffffff {expected[desc.tag][name]:08x}")
        lines.append("w 118 00000001")
    lines.append("poll 010 00000002 00000002")
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")


# Cases
def enabled_features_of(job):
    return [name for name in FEATURE_BITS if job.fields.get(name)]


def feature_job(tag, **enables):
    fields = {"uniq_ratio": 4, "lr_thresh": 1, "conf_shift": 2}
    fields.update(enables)
    return Job(tag, 96, 10, groups=2, dmin=0, lmesh="shift:0.25", rmesh="identity", **fields)


ALL_FEATURES = {name: 1 for name in FEATURE_BITS}

# Jobs of the tie case whose sums must tie at the minimum somewhere
TIED_JOBS = (55, 56, 57)

FEATURE_SETS = {
    "subpix": {"subpix_en": 1},
    "unique": {"uniq_en": 1},
    "lr": {"lr_en": 1},
    "median": {"median_en": 1},
    "conf": {"conf_en": 1},
    "all": ALL_FEATURES,
}

FEATURE_CASES = {f"feat_{name}": enables for name, enables in FEATURE_SETS.items()}

# Size, minimum disparity and meshes of the one-feature cases at each range
RANGE_JOBS = {
    1: dict(width=160, height=12, dmin=5, lmesh="shift:0.25", rmesh="identity"),
    2: dict(width=128, height=18, dmin=0, lmesh="rotate:0.5", rmesh="shift:-0.25"),
    3: dict(width=160, height=24, dmin=1, lmesh="identity", rmesh="shift:0.5"),
}


def random_parameters(rng):
    """UNIQ_RATIO, LR_THRESH and CONF_SHIFT over their whole fields."""
    return {"uniq_ratio": int(rng.integers(0, 16)), "lr_thresh": int(rng.integers(0, 4)),
            "conf_shift": int(rng.integers(0, 16))}


def random_features(rng):
    """A random feature set with random parameters."""
    fields = {name: int(rng.integers(0, 2)) for name in FEATURE_BITS}
    fields.update(random_parameters(rng))
    return fields


def with_features(rng, enables):
    """The given enables with parameters that leave each feature something to do."""
    fields = {"uniq_ratio": int(rng.integers(1, 3)), "lr_thresh": int(rng.integers(0, 3)),
              "conf_shift": int(rng.integers(1, 5))}
    fields.update(enables)
    return fields


def range_feature_job(tag, groups, enables, rng):
    shape = dict(RANGE_JOBS[groups])
    return Job(tag, shape.pop("width"), shape.pop("height"), groups=groups, **shape,
               **with_features(rng, enables))


# Scene cases
SCENE_FILE = os.path.join(CASES, "feature_scenes.json")

# The recommended settings of the specification, kept here so that the floors
# below stay with the settings they were measured at
SCENE_SETTINGS = {
    "weight_census": 2,
    "weight_sad": 1,
    "cost_shift": 3,
    "p1": 12,
    "p2": [64, 56, 48, 44, 40, 36, 32, 32, 28, 28, 24, 24, 24, 20, 20, 20],
    "uniq_ratio": 1,
    "lr_thresh": 1,
    "conf_shift": 2,
}


class SceneCase:
    """One job on a rendered scene and the floors of what its features must do."""

    def __init__(self, scene, features, floors, reason, **changes):
        self.scene = scene
        self.features = features
        self.floors = floors
        self.reason = reason
        self.settings = dict(SCENE_SETTINGS, **changes)


SCENE_TAG = 80

SCENE_CASES = {
    "scene_subpix_r64": SceneCase(
        "depth_n2_warp_64", "subpix", {"fits": 1738, "offset_each": 19},
        "low noise on slanted planes, so nearly every valid pixel fits and each offset bin fills"),
    "scene_subpix_r128": SceneCase(
        "depth_n2_warp_128", "subpix", {"fits": 1842, "offset_each": 16},
        "the same scene at 128 levels from DMIN 4"),
    "scene_subpix_r192": SceneCase(
        "depth_n2_id_192", "subpix", {"fits": 1971, "offset_each": 31},
        "identity meshes, so no pixel is flagged and all 192 levels compete"),
    "scene_unique_r64": SceneCase(
        "flatbox_n8_warp_64", "unique", {"unique_rejects": 474, "unique_passes": 1362},
        "ratio 3, and over half of the rejects lie in the textureless box, whose minima are flat",
        uniq_ratio=3),
    "scene_unique_r128": SceneCase(
        "flatbox_n8_warp_128", "unique", {"unique_rejects": 491, "unique_passes": 1467},
        "ratio 2 on the same scene at 128 levels", uniq_ratio=2),
    "scene_unique_r192": SceneCase(
        "flatbox_n8_warp_192", "unique", {"unique_rejects": 358, "unique_passes": 1650},
        "the recommended ratio 1 at 192 levels, rejects in the box and the occluded strips"),
    "scene_lr_r64": SceneCase(
        "depth_n8_warp_64", "lr", {"lr_fails": 425, "lr_passes": 1411},
        "half of the fails lie on pixels that the scene marks occluded"),
    "scene_lr_r128": SceneCase(
        "depth_n8_id_128", "lr", {"lr_fails": 556, "lr_passes": 1459},
        "tolerance 0 also fails the off-by-one winners of the slanted planes", lr_thresh=0),
    "scene_lr_r192": SceneCase(
        "depth_n8_warp_192", "lr", {"lr_fails": 881, "lr_passes": 1127},
        "tolerance 2 leaves the occluded strips, which are wider at 192 levels", lr_thresh=2),
    "scene_median_r64": SceneCase(
        "depth_n8_warp_64", "median", {"median_changes": 214},
        "noise 8 leaves isolated winners and ragged depth edges for the median"),
    "scene_median_r128": SceneCase(
        "depth_n8_warp_128", "median", {"median_changes": 246},
        "the same scene at 128 levels"),
    "scene_median_r192": SceneCase(
        "depth_n8_warp_192", "median", {"median_changes": 296},
        "the same scene at 192 levels"),
    "scene_conf_r64": SceneCase(
        "flatbox_n2_warp_64", "conf", {"level_each": 45},
        "the box gives small margins and the texture large ones, and CONF_SHIFT 4 spreads both",
        conf_shift=4),
    "scene_conf_r128": SceneCase(
        "flatbox_n2_id_128", "conf", {"level_each": 89},
        "CONF_SHIFT 5 on identity meshes", conf_shift=5),
    "scene_conf_r192": SceneCase(
        "flatbox_n2_warp_192", "conf", {"level_each": 85},
        "CONF_SHIFT 3 at 192 levels", conf_shift=3),
    "scene_all_r64": SceneCase(
        "depth_n8_warp_64", "all",
        {"unique_rejects": 154, "unique_passes": 1682, "lr_fails": 317, "lr_passes": 1364,
         "median_changes": 595, "fits": 1350, "offset_each": 22, "level_each": 54},
        "recommended settings but CONF_SHIFT 5, because at 2 nearly every valid pixel is level 7",
        conf_shift=5),
    "scene_all_r128": SceneCase(
        "depth_n8_warp_128", "all",
        {"unique_rejects": 195, "unique_passes": 1763, "lr_fails": 516, "lr_passes": 1247,
         "median_changes": 511, "fits": 1235, "offset_each": 15, "level_each": 36},
        "the same settings at 128 levels", conf_shift=5),
    "scene_all_r192": SceneCase(
        "depth_n8_warp_192", "all",
        {"unique_rejects": 273, "unique_passes": 1735, "lr_fails": 652, "lr_passes": 1083,
         "median_changes": 414, "fits": 1071, "offset_each": 6, "level_each": 42},
        "the same settings at 192 levels", conf_shift=5),
}


# Floors of the older all-feature jobs, by case and seed, set where a count
# of the model reaches 50 (a bin 2). The reason names what stays below that.
EXISTING_FLOORS = {
    ("feat_all", 29): (
        {50: {"unique_rejects": 166, "unique_passes": 261, "lr_fails": 51, "lr_passes": 209,
              "median_changes": 92, "fits": 199, "offset_each": 2}},
        "confidence levels 0 to 2 never occur"),
    ("feat_all_r64", 306): (
        {51: {"unique_rejects": 165, "unique_passes": 681, "lr_fails": 129, "lr_passes": 552,
              "median_changes": 254, "fits": 508, "offset_each": 7, "level_each": 24}},
        "every count acts"),
    ("feat_all_r128", 312): (
        {52: {"unique_rejects": 752, "unique_passes": 295, "lr_passes": 287, "median_changes": 30,
              "fits": 271}},
        "17 left-right fails, offset 7 once, only confidence level 7"),
    ("feat_all_r192", 318): (
        {53: {"unique_rejects": 243, "unique_passes": 1585, "lr_fails": 349, "lr_passes": 1236,
              "median_changes": 552, "fits": 1198, "offset_each": 19}},
        "confidence levels 0 and 1 never occur"),
    ("feat_all_1920", 320): (
        {54: {"unique_rejects": 338, "unique_passes": 2539, "lr_fails": 182, "lr_passes": 2357,
              "median_changes": 731, "fits": 2354, "offset_each": 11}},
        "only confidence levels 6 and 7 occur"),
    ("feat_ties", 321): (
        {57: {"unique_rejects": 91, "unique_passes": 676, "lr_fails": 240, "lr_passes": 436,
              "median_changes": 117, "fits": 399, "offset_each": 4, "level_each": 11}},
        "every count of the all-feature job acts"),
    ("feat_dmin_limit", 322): (
        {75: {"unique_rejects": 145, "unique_passes": 238, "lr_passes": 218, "fits": 214},
         76: {"unique_rejects": 243, "unique_passes": 139, "lr_fails": 50, "lr_passes": 89, "fits": 83},
         77: {"unique_passes": 315, "lr_fails": 55, "lr_passes": 260, "median_changes": 83, "fits": 208,
              "offset_each": 1, "level_each": 5}},
        "job 75 has 41 left-right fails, 19 median changes and missing offsets, job 76 has 25 median "
        "changes and offset 8 once, both only confidence level 7, and job 77 has 41 uniqueness rejects"),
    ("feat_mesh_outside", 323): (
        {61: {"unique_rejects": 57, "unique_passes": 393, "lr_fails": 114, "lr_passes": 279,
              "median_changes": 92, "fits": 277, "offset_each": 2, "level_each": 18},
         62: {"unique_rejects": 131, "unique_passes": 260, "lr_fails": 158, "lr_passes": 101,
              "median_changes": 41, "fits": 98, "level_each": 4},
         63: {"unique_passes": 62, "lr_passes": 45, "fits": 45}},
        "job 62 never has offset -8 and has 8 once, and job 63 is 64x8 with few pixels of each kind"),
    ("feat_queue", 324): (
        {65: {"unique_rejects": 380, "unique_passes": 467, "lr_fails": 178, "lr_passes": 289,
              "median_changes": 67, "fits": 276, "offset_each": 1}},
        "job 65 has only confidence levels 6 and 7, and job 69 is 16x4"),
    ("feat_lr_stall", 328): (
        {74: {"unique_rejects": 2629, "unique_passes": 4087, "lr_fails": 902, "lr_passes": 3185,
              "median_changes": 878, "fits": 3177, "offset_each": 12}},
        "only confidence level 7 occurs"),
    ("feat_lr_stall", 329): (
        {74: {"unique_rejects": 6677, "unique_passes": 39, "lr_passes": 35, "fits": 28}},
        "uniqueness at ratio 1 rejects 13,355 of 13,433 pixels with a match, so later features barely act"),
    ("perf_feat", 45): (
        {38: {"unique_rejects": 1118, "unique_passes": 28611, "lr_fails": 900, "lr_passes": 27710,
              "median_changes": 10129, "fits": 27687, "offset_each": 176}},
        "confidence levels 0 to 3 and 5 never occur"),
    ("perf_feat", 43): (
        {38: {"unique_rejects": 327, "unique_passes": 29401, "lr_fails": 586, "lr_passes": 28815,
              "median_changes": 11381, "fits": 28788, "offset_each": 239, "level_each": 3}},
        "every count acts"),
    ("perf_feat", 44): (
        {38: {"unique_rejects": 481, "unique_passes": 29247, "lr_fails": 978, "lr_passes": 28269,
              "median_changes": 9650, "fits": 28244, "offset_each": 186}},
        "only confidence level 7 occurs"),
}


def existing_floors(case, seed):
    """Floors of an older case, which must have been set for this seed."""
    seeds = sorted(key[1] for key in EXISTING_FLOORS if key[0] == case)
    if not seeds:
        return {}
    if seed not in seeds:
        raise SystemExit(f"{case}: floors are set for seeds {seeds}, not {seed}")
    return EXISTING_FLOORS[(case, seed)][0]

def scene_job(case):
    """The job of a scene case, with its scene rendered into the job."""
    specs = {spec.name: spec for spec in scenes.load_specs(SCENE_FILE)}
    if case.scene not in specs:
        raise SystemExit(f"no scene {case.scene} in {SCENE_FILE}")
    spec = specs[case.scene]
    fields = dict(case.settings)
    fields.update(FEATURE_SETS[case.features])
    return Job(SCENE_TAG, spec.width, spec.height, groups=spec.groups, dmin=spec.dmin,
               scene=scenes.render(spec), **fields)


def needed_features(jobs):
    return sum(bit for name, bit in FEATURE_BITS.items() if any(job.fields.get(name) for job in jobs))


def bad_jobs():
    """Descriptors that each break one rule of the descriptor check."""
    top = 1 << 32
    cases = [
        {"width": 24},
        {"width": 1936},
        {"width": 0},
        {"height": 0},
        {"height": 1281},
        {"groups": 0},
        {"dmin": 193, "groups": 1},
        {"dmin": 65, "groups": 3},
        {"left_base": None},
        {"map_stride": "short"},
        {"lmesh_stride": "short"},
        {"map_base": top - 64},
        {"hist_base": top - 1008},
        {"watchdog": 0},
    ]
    jobs = []
    for number, change in enumerate(cases):
        job = Job(0x40 + number, 32, 4, groups=1)
        job.bad = change
        jobs.append(job)
    return jobs


def bad_eight_jobs():
    """Eight-path descriptors that each break one scratch rule of the check."""
    cases = [{"scratch_base": "unaligned"}, {"scratch_stride": "unaligned"},
             {"scratch_stride": "short"}, {"scratch_base": "wrap"}]
    cases += [{"overlap": name} for name in ("left", "right", "lmesh", "rmesh", "map", "hist")]
    jobs = []
    for number, change in enumerate(cases):
        job = eight(0xD0 + number, 32, 4, groups=1)
        job.bad = change
        jobs.append(job)
    return jobs


def apply_bad_eight(desc, change):
    for name, value in change.items():
        if value == "unaligned":
            setattr(desc, name, getattr(desc, name) + 16)
        elif value == "short":
            desc.scratch_stride = RECORD_BYTES * desc.width - SCRATCH_ALIGN
        elif value == "wrap":
            desc.scratch_base = (1 << 32) - SCRATCH_ALIGN
        else:
            base = getattr(desc, value + "_base")
            desc.scratch_base = base // SCRATCH_ALIGN * SCRATCH_ALIGN


def apply_bad(desc, change):
    for name, value in change.items():
        if name == "left_base":
            desc.left_base += 8
        elif value == "short":
            field = name.replace("_stride", "")
            row_bytes = 2 * desc.width if field == "map" else model.mesh_row_bytes(desc)
            setattr(desc, name, row_bytes - 16)
        else:
            setattr(desc, name, value)


def feature_case_jobs(case, seed, height_arg, groups_arg):
    """Jobs of the cases with sub-pixel, uniqueness, left-right, median or
    confidence enabled, or None for another case."""
    rng = np.random.default_rng(seed + 7000)
    name, _, levels = case.rpartition("_r")
    if name.startswith("feat_") and name[5:] in FEATURE_SETS and levels in ("64", "128", "192"):
        groups = int(levels) // 64
        return [range_feature_job(50 + groups, groups, FEATURE_SETS[name[5:]], rng)]
    if case == "feat_all_1920":
        return [Job(54, 1920, 4, groups=3, dmin=0, lmesh="shift:0.25", rmesh="shift:-0.25",
                    **with_features(rng, ALL_FEATURES))]
    if case == "feat_ties":
        return [Job(55, 128, 12, groups=1, dmin=4, scene="patch",
                    **with_features(rng, {"uniq_en": 1, "lr_en": 1})),
                Job(56, 128, 10, groups=2, dmin=4, scene="patch",
                    **with_features(rng, {"uniq_en": 1, "lr_en": 1, "conf_en": 1})),
                Job(57, 128, 12, groups=3, dmin=0, scene="patch", **with_features(rng, ALL_FEATURES)),
                Job(58, 96, 12, scene="flat", **with_features(rng, {"uniq_en": 1, "lr_en": 1}))]
    if case == "feat_dmin_limit":
        return [Job(75, 320, 6, groups=1, dmin=192, **with_features(rng, ALL_FEATURES)),
                Job(76, 320, 5, groups=2, dmin=128, lmesh="shift", **with_features(rng, ALL_FEATURES)),
                Job(77, 288, 4, groups=3, dmin=64, rmesh="shift:0.75", **with_features(rng, ALL_FEATURES))]
    if case == "feat_mesh_outside":
        return [Job(61, 128, 16, groups=1, lmesh="outside", rmesh="outside:1.2",
                    **with_features(rng, ALL_FEATURES)),
                Job(62, 96, 12, groups=2, lmesh="far", rmesh="far:2", **with_features(rng, ALL_FEATURES)),
                Job(63, 64, 8, groups=3, lmesh="shift:-40", rmesh="shift:20",
                    **with_features(rng, ALL_FEATURES))]
    if case == "feat_queue":
        # Six jobs, so the queue refills behind running jobs of other shapes
        return [Job(64, 64, 8, groups=1, **with_features(rng, {"subpix_en": 1, "median_en": 1})),
                Job(65, 160, 12, groups=3, dmin=5, lmesh="shift", **with_features(rng, ALL_FEATURES)),
                Job(66, 48, 20, groups=2, dmin=40, **with_features(rng, {"uniq_en": 1, "lr_en": 1})),
                Job(67, 128, 6, groups=1, dmin=100, **with_features(rng, {"conf_en": 1, "lr_en": 1})),
                Job(68, 96, 10, groups=2, rmesh="rotate:0.5"),
                Job(69, 16, 4, groups=3, dmin=2, **with_features(rng, ALL_FEATURES))]
    if case == "feat_traffic":
        return [Job(70, 128, 12, groups=2, dmin=2, lmesh="shift", rmesh="rotate:0.5", **random_features(rng)),
                Job(71, 64, 6, groups=1, **random_features(rng)),
                Job(72, 96, 8, groups=3, dmin=1, **random_features(rng))]
    if case == "feat_lr_stall":
        # Left-right check at the widest row and the full range from 0, once
        # alone and once with every other feature
        return [Job(73, 1920, height_arg, groups=3, dmin=0, lmesh="shift:0.25", rmesh="identity",
                    lr_en=1, lr_thresh=int(rng.integers(0, 2))),
                Job(74, 1920, height_arg, groups=3, dmin=0, lmesh="identity", rmesh="shift:-0.25",
                    **with_features(rng, ALL_FEATURES))]
    if case == "perf_feat":
        return [Job(38, 1920, height_arg, groups=groups_arg, dmin=0, lmesh="shift:0.25", rmesh="shift:-0.25",
                    **with_features(rng, ALL_FEATURES))]
    return None


def eight(tag, width, height, groups=1, dmin=0, **fields):
    """An eight-path job."""
    return Job(tag, width, height, groups=groups, dmin=dmin, eight_path=1, **fields)


# Eight-path cases: the jobs, the damage of each damaged job, and the point of
# the job started before a reset at which the reset comes. The last two
# damages are triggered by reads, as the guide damage of 384-level jobs is: a
# swap made at the first record read, and a flip in a record of an odd row
# as lane B receives it, which leaves memory as it was.
DAMAGE_CASES = ("swap_beats", "move_burst", "flip_one", "flip_two", "read_swap", "lane_b")


def eight_case_jobs(case, seed, height_arg):
    """Jobs of an eight-path case as (jobs, pre_jobs, damage, reset point),
    or None for another case."""
    rng = np.random.default_rng(seed + 8000)
    if case == "e8_range64":
        return [eight(0xA0, 128, 12, groups=1, lmesh="shift", rmesh="shift:-0.5")], [], {}, None
    if case == "e8_range128":
        return [eight(0xA1, 160, 10, groups=2, dmin=3, lmesh="rotate:0.5")], [], {}, None
    if case == "e8_range192":
        return [eight(0xA2, 192, 8, groups=3, rmesh="shift:0.75")], [], {}, None
    if case == "e8_dmin_limit":
        return [eight(0xA3, 320, 4, groups=1, dmin=192), eight(0xA4, 320, 3, groups=2, dmin=128),
                eight(0xA5, 288, 3, groups=3, dmin=64, lmesh="shift")], [], {}, None
    if case == "e8_width16":
        return [eight(0xA6, 16, 9, groups=1), eight(0xA7, 16, 2, groups=3, dmin=2)], [], {}, None
    if case == "e8_width48":
        return [eight(0xA8, 48, 7, groups=2, dmin=1, lmesh="shift")], [], {}, None
    if case == "e8_width1920":
        return [eight(0xA9, 1920, 2, groups=3, lmesh="shift")], [], {}, None
    if case == "e8_height1":
        return [eight(0xAA, 128, 1, groups=1), eight(0xAB, 48, 1, groups=2, dmin=5)], [], {}, None
    if case == "e8_height2":
        return [eight(0xAC, 96, 2, groups=2)], [], {}, None
    if case == "e8_height_odd":
        return [eight(0xAD, 80, 33, groups=1, lmesh="shift"), eight(0xAE, 32, 7, groups=3)], [], {}, None
    if case.startswith("e8_feat_"):
        name = case[len("e8_feat_"):]
        enables = {} if name == "none" else FEATURE_SETS[name]
        fields = with_features(rng, enables)
        return [eight(0xB0, 96, 10, groups=2, lmesh="shift:0.25", **fields)], [], {}, None
    if case == "e8_mixed_queue":
        # Four-path and eight-path jobs of other sizes and ranges in a drawn
        # order, pushed as fast as the queue takes them
        jobs = [eight(0xB1, 64, 8, groups=1, **random_features(rng)),
                Job(0xB2, 128, 6, groups=3, dmin=10, lmesh="shift", **random_features(rng)),
                eight(0xB3, 48, 12, groups=2, dmin=40, **random_features(rng)),
                Job(0xB4, 96, 5, groups=1, dmin=100, **random_features(rng)),
                eight(0xB5, 160, 6, groups=3, dmin=2, rmesh="rotate:0.5", **random_features(rng)),
                Job(0xB6, 16, 4, groups=2, **random_features(rng)),
                eight(0xB7, 32, 3, groups=1, dmin=7, **random_features(rng))]
        order = [int(index) for index in rng.permutation(len(jobs))]
        return [jobs[index] for index in order], [], {}, None
    if case == "e8_mesh_outside":
        return [eight(0xB8, 128, 16, groups=1, lmesh="outside", rmesh="outside:1.2",
                      **with_features(rng, ALL_FEATURES)),
                eight(0xB9, 96, 12, groups=2, lmesh="far", rmesh="far:2"),
                eight(0xBA, 64, 8, groups=3, lmesh="shift:-40", rmesh="shift:20")], [], {}, None
    if case == "e8_mesh_stepback":
        return [eight(0xBB, 64, 80, groups=1, lmesh="stepback", rmesh="stepback:18",
                      **with_features(rng, ALL_FEATURES))], [], {}, None
    if case == "e8_traffic":
        return [eight(0xBC, 256, 12, groups=2, dmin=2, lmesh="shift", **random_features(rng)),
                eight(0xBD, 64, 6, groups=1)], [], {}, None
    if case == "e8_scratch_ignored":
        # A four-path job ignores the scratch fields, whatever they hold
        return [Job(0xBE, 64, 8, groups=1, scratch_base=0xFFFF_FFF8, scratch_stride=8),
                eight(0xBF, 64, 4, groups=1)], [], {}, None
    if case.startswith("e8_damage_"):
        kind = case[len("e8_damage_"):]
        if kind not in DAMAGE_CASES:
            raise SystemExit(f"unknown damage {kind}")
        victim = eight(0xC0, 96, 8, groups=2, lmesh="shift", **with_features(rng, ALL_FEATURES))
        return [victim, eight(0xC1, 64, 6, groups=1)], [], {victim.tag: kind}, None
    if case in ("e8_reset_reverse", "e8_reset_forward"):
        point = case[len("e8_reset_"):]
        return [eight(0xC3, 64, 8, groups=1)], [eight(0xC2, 128, 24, groups=2)], {}, point
    if case == "e8_perf":
        return [eight(0xC4, 1920, height_arg, groups=3, dmin=0, lmesh="shift:0.25",
                      rmesh="shift:-0.25")], [], {}, None
    return None


def coarse(tag, width, height, dmin=0, **fields):
    """A 384-level job."""
    return Job(tag, width, height, groups=3, dmin=dmin, coarse_fine=1, **fields)


def coarse_case_jobs(case, seed, height_arg):
    """Jobs of a 384-level case as (jobs, pre_jobs, damage, reset point,
    guide needs), or None for another case."""
    rng = np.random.default_rng(seed + 9000)
    none = {}
    if case == "c384_feat_none":
        return [coarse(0x10, 384, 8, lmesh="shift:0.25", **with_features(rng, none))], [], {}, None, {}
    if case == "c384_feat_all":
        return ([coarse(0x11, 384, 8, dmin=2, rmesh="shift:-0.25", **with_features(rng, ALL_FEATURES))],
                [], {}, None, {})
    if case == "c384_windows":
        job = coarse(0x12, 512, 16, scene="bands")
        return [job], [], {}, None, {job.tag: ("starts", "jumps")}
    if case == "c384_windows_feat":
        job = coarse(0x13, 512, 12, dmin=4, scene="bands", **with_features(rng, ALL_FEATURES))
        return [job], [], {}, None, {job.tag: ("starts", "jumps")}
    if case == "c384_dmin":
        return [coarse(0x14, 448, 6, dmin=0, lmesh="shift"),
                coarse(0x15, 512, 6, dmin=128, **with_features(rng, ALL_FEATURES))], [], {}, None, {}
    if case == "c384_min_size":
        return [coarse(0x16, 32, 2), coarse(0x17, 32, 2, dmin=6, **with_features(rng, ALL_FEATURES)),
                coarse(0x18, 64, 4, dmin=2)], [], {}, None, {}
    if case == "c384_textureless":
        # The flat quarter has nearly tied costs, so uniqueness rejects it in
        # the coarse pass and the guide falls back to DEFAULT_START there. A
        # wholly flat frame ties at cost 0, which uniqueness never rejects.
        patch = coarse(0x19, 256, 8, scene="flatbox", default_start=2, uniq_en=1, uniq_ratio=8,
                       lr_en=1, lr_thresh=0)
        flat = coarse(0x1A, 64, 4, scene="flat", default_start=3, uniq_en=1, uniq_ratio=1)
        return [patch, flat], [], {}, None, {patch.tag: ("fallback",)}
    if case == "c384_mesh_outside":
        outside = coarse(0x1B, 128, 8, lmesh="outside", rmesh="outside:1.2", default_start=1,
                         **with_features(rng, ALL_FEATURES))
        return ([outside, coarse(0x1C, 96, 6, lmesh="far", rmesh="far:2", default_start=3),
                 coarse(0x1D, 64, 4, lmesh="shift:-40", rmesh="shift:20")],
                [], {}, None, {outside.tag: ("fallback",)})
    if case == "c384_mixed_queue":
        # 384-level, four-path and eight-path jobs of other sizes in a drawn
        # order, pushed as fast as the queue takes them
        jobs = [coarse(0x20, 128, 6, **random_features(rng)),
                Job(0x21, 96, 5, groups=2, dmin=10, lmesh="shift", **random_features(rng)),
                eight(0x22, 64, 4, groups=1, **random_features(rng)),
                coarse(0x23, 64, 8, dmin=20, default_start=1, **random_features(rng)),
                Job(0x24, 48, 6, groups=3, **random_features(rng)),
                coarse(0x25, 32, 2, dmin=128, **random_features(rng)),
                eight(0x26, 32, 3, groups=2, dmin=4, **random_features(rng)),
                coarse(0x27, 160, 4, dmin=6, rmesh="rotate:0.5", **random_features(rng))]
        order = [int(index) for index in rng.permutation(len(jobs))]
        return [jobs[index] for index in order], [], {}, None, {}
    if case.startswith("c384_damage_"):
        kind = case[len("c384_damage_"):]
        if kind not in GUIDE_DAMAGE_CASES:
            raise SystemExit(f"unknown guide damage {kind}")
        # Sub-pixel, median and confidence reject no coarse pixel, so the
        # bands keep their window starts and a damage can move one
        features = with_features(rng, {"subpix_en": 1, "median_en": 1, "conf_en": 1})
        victim = coarse(0x28, 512, 8, scene="bands", lmesh="shift", **features)
        return [victim, coarse(0x29, 64, 4)], [], {victim.tag: kind}, None, {}
    if case in ("c384_reset_coarse", "c384_reset_fine"):
        point = case[len("c384_reset_"):]
        return [coarse(0x2B, 64, 4)], [coarse(0x2A, 256, 12)], {}, point, {}
    if case == "c384_perf":
        return ([coarse(0x2C, 1920, height_arg, lmesh="shift:0.25", rmesh="shift:-0.25")],
                [], {}, None, {})
    return None


def case_jobs(case, height_arg):
    """The jobs of a case, and the jobs started before a mid-frame reset."""
    if case == "smoke":
        return [Job(1, 64, 8)], []
    if case == "range64":
        return [Job(2, 128, 16, groups=1, lmesh="shift", rmesh="shift:-0.5")], []
    if case == "range128":
        return [Job(3, 192, 12, groups=2, lmesh="shift")], []
    if case == "range192":
        return [Job(4, 256, 10, groups=3, rmesh="shift:0.75")], []
    if case == "dmin_small":
        return [Job(5, 160, 8, groups=2, dmin=3), Job(6, 96, 5, groups=1, dmin=1, scene="edge")], []
    if case == "dmin_large":
        return [Job(7, 320, 6, groups=3, dmin=64), Job(8, 320, 5, groups=1, dmin=192),
                Job(9, 256, 4, groups=2, dmin=128)], []
    if case == "width16":
        return [Job(10, 16, 9, groups=1), Job(11, 16, 2, groups=3, dmin=2)], []
    if case == "width1920":
        return [Job(12, 1920, 2, groups=3, lmesh="shift")], []
    if case == "height1":
        return [Job(13, 128, 1, groups=1), Job(14, 48, 1, groups=2, dmin=5)], []
    if case == "height2":
        return [Job(15, 96, 2, groups=2)], []
    if case == "height_odd":
        return [Job(16, 80, 33, groups=1, lmesh="shift"), Job(17, 32, 7, groups=1)], []
    if case == "height32":
        return [Job(18, 64, 32, groups=1)], []
    if case == "height64":
        return [Job(19, 48, 64, groups=1, lmesh="rotate:1.0")], []
    if case == "mesh_outside":
        return [Job(20, 128, 16, lmesh="outside", rmesh="outside:1.2"),
                Job(21, 96, 12, lmesh="far", rmesh="far:2"),
                Job(22, 64, 8, lmesh="shift:-40", rmesh="shift:20")], []
    if case == "mesh_warp":
        return [Job(23, 128, 20, lmesh="rotate", rmesh="barrel"),
                Job(24, 96, 16, lmesh="spread", rmesh="zoom:0.7")], []
    if case == "textureless":
        return [Job(25, 96, 12, scene="flat"), Job(26, 128, 10, groups=2, dmin=4, scene="patch")], []
    if case == "queue4":
        return [Job(27, 64, 8, groups=1, dmin=0), Job(28, 128, 6, groups=3, dmin=10, lmesh="shift"),
                Job(29, 48, 12, groups=2, dmin=40), Job(30, 96, 5, groups=1, dmin=100)], []
    if case == "traffic":
        return [Job(31, 128, 12, groups=2, dmin=2, lmesh="shift", rmesh="rotate:0.5"),
                Job(32, 64, 6, groups=1)], []
    if case == "zoom_stale":
        # Source rows advance 0.7 per output row, so the window still moves
        # and new rows are read while the last output rows are written
        return [Job(33, 32, 224, groups=1, lmesh="zoomtop", rmesh="zoomtop"), Job(34, 64, 8, groups=1)], []
    if case in ("reset_mid", "reset_idle"):
        # The first job is taller than the line cache, so source rows are
        # still being read when its map writes start
        return [Job(36, 64, 8, groups=1)], [Job(35, 128, 96, groups=1)]
    if case == "outstanding":
        # A map row of 16 pixels is one two-beat burst, so a write burst leaves
        # every few dozen cycles and eight fit inside the write latency. Wide rows
        # take 384 cycles per 16-beat burst, too slow for eight in 850 cycles.
        return [Job(80, 16, height_arg, groups=1)], []
    if case == "perf":
        return [Job(37, 1920, height_arg, groups=3, dmin=0, lmesh="shift:0.25", rmesh="shift:-0.25")], []
    raise SystemExit(f"unknown case {case}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--height", type=int, default=32, help="map height of the perf cases")
    parser.add_argument("--groups", type=int, default=3, help="groups of 64 levels of the perf_feat case")
    args = parser.parse_args()

    if args.case in SCENE_CASES:
        case = SCENE_CASES[args.case]
        job = scene_job(case)
        write_vectors(args.out, [job], args.seed, model.FEATURES_ALL, floors={job.tag: case.floors})
        print(f"{args.case}: scene {case.scene}, {job.width}x{job.height}, dmin {job.dmin}, "
              f"{64 * job.groups} levels, needs FEATURES {needed_features([job]):#04x}")
        return

    if args.case in FEATURE_CASES:
        jobs = [feature_job(50, **FEATURE_CASES[args.case])]
    else:
        jobs = feature_case_jobs(args.case, args.seed, args.height, args.groups)
    if jobs is not None:
        # The testbench checks that FEATURES holds every enable the jobs use
        small = all(job.width * job.height <= 4096 for job in jobs)
        single = len(enabled_features_of(jobs[0])) == 1 and len(jobs) == 1
        descs = write_vectors(args.out, jobs, args.seed, model.FEATURES_ALL,
                              need_effect=small and single, need_ties=TIED_JOBS if args.case == "feat_ties" else (),
                              floors=existing_floors(args.case, args.seed))
        for desc in descs:
            print(f"job {desc.tag}: {desc.width}x{desc.height}, dmin {desc.dmin}, {desc.groups} groups, "
                  f"features {', '.join(enabled_features(desc)) or 'none'}, uniq_ratio {desc.uniq_ratio}, "
                  f"lr_thresh {desc.lr_thresh}, conf_shift {desc.conf_shift}")
        print(f"{args.case}: needs FEATURES {needed_features(jobs):#04x}")
        return

    if args.case == "bad_desc":
        jobs = bad_jobs()
        rng = np.random.default_rng(args.seed)
        allocator = Allocator(rng)
        memory = model.Memory()
        checks_rng = np.random.default_rng(args.seed + 1)
        for job in jobs:
            job.place = False
        # Build the descriptors once to break them, then let the model decide
        descs, regions = [], []
        for job in jobs:
            desc = build_desc(job, checks_rng, allocator, memory)
            regions.append((desc.map_base, desc.map_stride, desc.width, desc.height, desc.hist_base))
            apply_bad(desc, job.bad)
            if model.check_descriptor(desc):
                raise SystemExit(f"job {job.tag}: {job.bad} passes the model's descriptor check")
            descs.append(desc)
        write_bad_vectors(args.out, descs, regions, memory)
        return

    if args.case == "e8_bad_desc":
        jobs = bad_eight_jobs()
        rng = np.random.default_rng(args.seed)
        allocator = Allocator(rng)
        memory = model.Memory()
        descs, regions = [], []
        for job in jobs:
            job.place = False
            desc = build_desc(job, rng, allocator, memory)
            regions.append((desc.map_base, desc.map_stride, desc.width, desc.height, desc.hist_base))
            apply_bad_eight(desc, job.bad)
            if model.check_descriptor(desc):
                raise SystemExit(f"job {job.tag}: {job.bad} passes the model's descriptor check")
            descs.append(desc)
        write_bad_vectors(args.out, descs, regions, memory)
        return

    if args.case in ("gls", "gls_eight", "gls_coarse"):
        # The smallest job the specification allows for the gate-level bench,
        # the smallest eight-path job, whose two passes cross a row pair, and
        # the smallest 384-level job, whose coarse pass makes one guide row
        features = model.FEATURES_ALL
        if args.case == "gls":
            job = Job(90, 16, 1, groups=1)
            mode = "four-path"
        elif args.case == "gls_eight":
            job = eight(91, 16, 2, groups=1)
            mode = "eight-path"
        else:
            job = coarse(92, 32, 2)
            mode = "384-level"
            features = coarse_features()
        write_vectors(args.out, [job], args.seed, features, apb_script=True)
        print(f"job {job.tag}: {job.width}x{job.height}, dmin {job.dmin}, {job.groups} groups, {mode}")
        return

    eight_case = eight_case_jobs(args.case, args.seed, args.height)
    if eight_case is not None:
        jobs, pre_jobs, damage, reset_point = eight_case
        descs = write_vectors(args.out, jobs, args.seed, model.FEATURES_ALL, pre_jobs, damage=damage,
                              reset_point=reset_point,
                              need_window_flags=(0xBB,) if args.case == "e8_mesh_stepback" else ())
        for desc in descs:
            print(f"job {desc.tag}: {desc.width}x{desc.height}, dmin {desc.dmin}, {desc.groups} groups, "
                  f"{'eight' if is_eight(desc) else 'four'}-path, features "
                  f"{', '.join(enabled_features(desc)) or 'none'}")
        return

    coarse_case = coarse_case_jobs(args.case, args.seed, args.height)
    if coarse_case is not None:
        jobs, pre_jobs, damage, reset_point, needs = coarse_case
        descs = write_vectors(args.out, jobs, args.seed, coarse_features(), pre_jobs, damage=damage,
                              reset_point=reset_point, guide_needs=needs)
        for desc in descs:
            mode = "384-level" if is_coarse(desc) else "eight-path" if is_eight(desc) else "four-path"
            print(f"job {desc.tag}: {desc.width}x{desc.height}, dmin {desc.dmin}, {desc.groups} groups, "
                  f"{mode}, DEFAULT_START {getattr(desc, 'default_start', 0)}, features "
                  f"{', '.join(enabled_features(desc)) or 'none'}")
        return

    if args.case == "reset_one_cycle":
        # One-cycle resets in the reverse pass of an eight-path job of 32x4
        # at 192 levels and in the coarse pass of a 384-level job, then a
        # job of each mode
        pre_jobs = [eight(0xD0, 32, 4, groups=3), coarse(0xD1, 256, 12)]
        jobs = [eight(0xD2, 32, 4, groups=3), coarse(0xD3, 64, 4), Job(0xD4, 64, 8, groups=1)]
        descs = write_vectors(args.out, jobs, args.seed, coarse_features(), pre_jobs,
                              reset_point=("reverse", "coarse"), reset_cycles=1)
        for desc in descs:
            mode = "384-level" if is_coarse(desc) else "eight-path" if is_eight(desc) else "four-path"
            print(f"job {desc.tag}: {desc.width}x{desc.height}, dmin {desc.dmin}, {desc.groups} groups, {mode}")
        return

    jobs, pre_jobs = case_jobs(args.case, args.height)
    descs = write_vectors(args.out, jobs, args.seed, model.FEATURES_ALL, pre_jobs,
                          reset_kind="idle" if args.case == "reset_idle" else "mid")
    for desc in descs:
        print(f"job {desc.tag}: {desc.width}x{desc.height}, dmin {desc.dmin}, {desc.groups} groups")


def write_bad_vectors(out, descs, regions, memory):
    """Bad descriptors: a BAD_DESC status each, no bus transfer, nothing written."""
    os.makedirs(out, exist_ok=True)
    memory.to_hex(os.path.join(out, "mem.hex"))
    expect = model.Memory()
    offset = 0
    checks, job_text = [], []
    # The regions as placed before each descriptor was broken must stay as they are
    for desc, (map_base, map_stride, width, height, hist_base) in zip(descs, regions):
        result = model.run_job(desc, memory.copy(), features=model.FEATURES_ALL)
        if result.status.cause != model.CAUSE_BAD_DESC:
            raise SystemExit(f"job {desc.tag}: model gives cause {result.status.cause}, not BAD_DESC")
        job_text += job_lines(desc, result)
        checks.append(f"status {desc.tag} {result.status.cause}")
        map_low, map_high = region_span(map_base, map_stride, height, 2 * width)
        expect.write(offset, memory.read(map_low, map_high - map_low))
        checks.append(f"map {desc.tag} {map_low} {map_stride} {width} {height} {offset}")
        offset = (offset + map_high - map_low + 15) // 16 * 16
        expect.write(offset, memory.read(hist_base, model.HIST_BYTES))
        checks.append(f"hist {desc.tag} {hist_base} {offset}")
        offset += model.HIST_BYTES
    checks.append("traffic 0 0")
    expect.to_hex(os.path.join(out, "expect.hex"))
    with open(os.path.join(out, "checks.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(checks) + "\n")
    with open(os.path.join(out, "jobs.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(job_text) + "\n")


if __name__ == "__main__":
    main()
