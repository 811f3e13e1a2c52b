"""Bit-exact transaction-level model of a Chinook-SGM job."""

from __future__ import annotations

import dataclasses
import struct
import zlib
from dataclasses import dataclass, field
from typing import NamedTuple

import numpy as np

try:
    from . import cnk_inputs as _inputs
except ImportError:
    import cnk_inputs as _inputs

# Limits and codes, as in cnk_pkg
MAX_WIDTH = 1920
MAX_HEIGHT = 1280
MIN_WIDTH = 16
WIDTH_STEP = 16
GROUP_DISP = 64
MAX_GROUPS = 3
DISP_LIMIT = 256
COST_MAX = 255
P2_ENTRIES = 16
MESH_SPACING = 32
CACHE_ROWS = 64
BEAT_BYTES = 16
HIST_BINS = 256
HIST_BYTES = HIST_BINS * 4
ADDR_SPACE = 1 << 32
NO_SECOND_MARGIN = 2047
NO_SECOND_MARGIN_EIGHT = 4095
SCRATCH_ALIGN = 256
REC_BITS = 128
REC_BYTES = REC_BITS // 8
CONF_MAX = 7

CODE_NO_MATCH = 8
CODE_OUTSIDE = 9
CODE_UNIQUE = 10
CODE_LR = 11
CODE_FIRST_INVALID = 8

CAUSE_OK = 0
CAUSE_SLVERR = 1
CAUSE_DECERR = 2
CAUSE_WATCHDOG = 3
CAUSE_BAD_DESC = 4
CAUSE_ABORT = 5
CAUSE_DRAIN_TIMEOUT = 6
CAUSE_NOT_STARTED = 7

FEAT_SUBPIX = 1 << 0
FEAT_UNIQUE = 1 << 1
FEAT_LR = 1 << 2
FEAT_MEDIAN = 1 << 3
FEAT_CONF = 1 << 4
FEAT_EIGHT_PATH = 1 << 5
FEAT_COARSE_FINE = 1 << 6
FEATURES_ALL = 0x3F
# FEATURES of a build that also implements 384-level mode
FEATURES_COARSE_FINE = FEATURES_ALL | FEAT_COARSE_FINE

# ECC sources of the error counters
ECC_RECT_L = 0
ECC_RECT_R = 1
ECC_COST = 2
ECC_SGM = 3
ECC_SEL = 4
ECC_POST = 5
ECC_MESH_L = 6
ECC_MESH_R = 7
ECC_HIST = 8
ECC_REV = 9
ECC_SOURCES = 10

PATH_LEFT = 0
PATH_UP_LEFT = 1
PATH_UP = 2
PATH_UP_RIGHT = 3
PATHS = 4

# A sum that can never win, above every 11-bit sum
_NEVER = 1 << 20

# 384-level mode
WIDE_GROUPS = 6
WIDE_LEVELS = GROUP_DISP * WIDE_GROUPS
MAX_START = WIDE_GROUPS - MAX_GROUPS
WIDE_DMIN_MAX = 128
WIDTH_STEP_WIDE = 32
GUIDE_MARGIN = 16
GUIDE_BITS = 16
GUIDE_BYTES = GUIDE_BITS // 8
GUIDE_START_LSB = 0
GUIDE_DINT_LSB = 4
GUIDE_CODE_LSB = 12
GUIDE_PER_BEAT = BEAT_BYTES // GUIDE_BYTES

# Path cost and sum of a level outside a pixel's window. It is above every
# path cost plus P1, so a recurrence never takes it.
ABSENT = 1 << 12

DEFAULT_P2 = [64, 56, 48, 44, 40, 36, 32, 32, 28, 28, 24, 24, 24, 20, 20, 20]


# Descriptor
@dataclass
class Desc:
    tag: int = 1
    width: int = 64
    height: int = 32
    dmin: int = 0
    groups: int = 1
    subpix_en: int = 0
    uniq_en: int = 0
    lr_en: int = 0
    median_en: int = 0
    conf_en: int = 0
    eight_path: int = 0
    coarse_fine: int = 0
    default_start: int = 0
    uniq_ratio: int = 0
    lr_thresh: int = 1
    conf_shift: int = 0
    weight_census: int = 2
    weight_sad: int = 1
    cost_shift: int = 3
    p1: int = 8
    p2: list = field(default_factory=lambda: list(DEFAULT_P2))
    left_base: int = 0
    left_stride: int = 0
    right_base: int = 0
    right_stride: int = 0
    lmesh_base: int = 0
    lmesh_stride: int = 0
    rmesh_base: int = 0
    rmesh_stride: int = 0
    map_base: int = 0
    map_stride: int = 0
    hist_base: int = 0
    watchdog: int = 0x0400_0000
    scratch_base: int = 0
    scratch_stride: int = 0

    @property
    def levels(self) -> int:
        return GROUP_DISP * self.groups

    def copy(self, **changes) -> "Desc":
        new = dataclasses.replace(self, **changes)
        new.p2 = list(new.p2)
        return new


# Register field widths of every descriptor field
FIELD_BITS = {
    "tag": 8, "width": 11, "height": 11, "dmin": 8, "groups": 2,
    "subpix_en": 1, "uniq_en": 1, "lr_en": 1, "median_en": 1, "conf_en": 1,
    "eight_path": 1,
    "uniq_ratio": 4, "lr_thresh": 2, "conf_shift": 4,
    "weight_census": 4, "weight_sad": 4, "cost_shift": 4, "p1": 8,
    "left_base": 32, "left_stride": 32, "right_base": 32, "right_stride": 32,
    "lmesh_base": 32, "lmesh_stride": 32, "rmesh_base": 32,
    "rmesh_stride": 32, "map_base": 32, "map_stride": 32, "hist_base": 32,
    "watchdog": 32, "scratch_base": 32, "scratch_stride": 32,
}

# Fields of 384-level mode. They are kept apart because the job files of the
# top-level testbench list exactly the fields of FIELD_BITS.
WIDE_FIELD_BITS = {"coarse_fine": 1, "default_start": 2}

ADDRESS_FIELDS = [
    "left_base", "left_stride", "right_base", "right_stride",
    "lmesh_base", "lmesh_stride", "rmesh_base", "rmesh_stride",
    "map_base", "map_stride", "hist_base",
]


def check_fields(desc: Desc) -> None:
    """Raise ValueError when a field does not fit its register field."""
    for name, bits in {**FIELD_BITS, **WIDE_FIELD_BITS}.items():
        value = getattr(desc, name)
        if not 0 <= int(value) < (1 << bits):
            raise ValueError(f"{name}={value} does not fit in {bits} bits")
    if len(desc.p2) != P2_ENTRIES:
        raise ValueError("p2 needs 16 entries")
    for value in desc.p2:
        if not 0 <= int(value) <= 255:
            raise ValueError(f"p2 entry {value} does not fit in 8 bits")


def desc_registers(desc: Desc) -> dict:
    """Staging register values, keyed by APB offset."""
    check_fields(desc)
    mode = (desc.subpix_en | desc.uniq_en << 1 | desc.lr_en << 2
            | desc.median_en << 3 | desc.conf_en << 4 | desc.eight_path << 5
            | desc.coarse_fine << 6 | desc.uniq_ratio << 8
            | desc.lr_thresh << 12 | desc.conf_shift << 16)
    regs = {
        0x040: desc.tag,
        0x044: desc.width | desc.height << 16,
        0x048: desc.dmin | desc.groups << 16 | desc.default_start << 20,
        0x04C: mode,
        0x050: desc.weight_census | desc.weight_sad << 4 | desc.cost_shift << 8,
        0x054: desc.p1,
    }
    for n in range(4):
        regs[0x058 + 4 * n] = sum(int(desc.p2[4 * n + b]) << (8 * b) for b in range(4))
    for offset, name in zip(range(0x068, 0x094, 4), ADDRESS_FIELDS):
        regs[offset] = getattr(desc, name)
    regs[0x094] = desc.watchdog
    regs[0x098] = desc.scratch_base
    regs[0x09C] = desc.scratch_stride
    return regs


def mesh_dims(desc: Desc) -> tuple:
    """Node rows and node columns (NR, NC) of a mesh."""
    return _inputs.mesh_dims(desc.width, desc.height)


def mesh_row_bytes(desc: Desc) -> int:
    _, cols = mesh_dims(desc)
    return BEAT_BYTES * -(-cols // 4)


def descriptor_errors(desc: Desc, features: int = FEATURES_ALL) -> list:
    """Every rule of the descriptor check that the descriptor breaks."""
    check_fields(desc)
    errors = []
    width, height = desc.width, desc.height

    wide = bool(desc.coarse_fine)

    # Size and range
    step = WIDTH_STEP_WIDE if wide else WIDTH_STEP
    if width % step or not MIN_WIDTH <= width <= MAX_WIDTH:
        errors.append("width")
    if not 1 <= height <= MAX_HEIGHT or (wide and height % 2):
        errors.append("height")
    if not 1 <= desc.groups <= MAX_GROUPS or (wide and desc.groups != MAX_GROUPS):
        errors.append("groups")
    elif wide:
        if desc.dmin % 2 or desc.dmin > WIDE_DMIN_MAX:
            errors.append("dmin")
    elif desc.dmin + desc.levels > DISP_LIMIT:
        errors.append("dmin")
    if wide and desc.eight_path:
        errors.append("coarse_fine with eight_path")

    # Features of this build
    for enable, bit in (("subpix_en", FEAT_SUBPIX), ("uniq_en", FEAT_UNIQUE),
                        ("lr_en", FEAT_LR), ("median_en", FEAT_MEDIAN),
                        ("conf_en", FEAT_CONF), ("eight_path", FEAT_EIGHT_PATH),
                        ("coarse_fine", FEAT_COARSE_FINE)):
        if getattr(desc, enable) and not features & bit:
            errors.append(enable)

    # Alignment
    for name in ADDRESS_FIELDS:
        if getattr(desc, name) % BEAT_BYTES:
            errors.append(name + " alignment")

    # Strides and wrap
    node_rows, _ = mesh_dims(desc)
    regions = (
        ("left", desc.left_base, desc.left_stride, height, width),
        ("right", desc.right_base, desc.right_stride, height, width),
        ("lmesh", desc.lmesh_base, desc.lmesh_stride, node_rows, mesh_row_bytes(desc)),
        ("rmesh", desc.rmesh_base, desc.rmesh_stride, node_rows, mesh_row_bytes(desc)),
        ("map", desc.map_base, desc.map_stride, height, 2 * width),
    )
    for name, base, stride, rows, row_bytes in regions:
        if stride < row_bytes:
            errors.append(name + " stride")
        if base + stride * max(rows - 1, 0) + row_bytes > ADDR_SPACE:
            errors.append(name + " wrap")
    if desc.hist_base + HIST_BYTES > ADDR_SPACE:
        errors.append("hist wrap")

    # Scratch region, checked only in eight-path and 384-level mode
    if desc.eight_path or wide:
        scratch = scratch_span(desc)
        if desc.scratch_base % SCRATCH_ALIGN:
            errors.append("scratch_base alignment")
        if desc.scratch_stride % SCRATCH_ALIGN:
            errors.append("scratch_stride alignment")
        if desc.scratch_stride < _scratch_row_bytes(desc):
            errors.append("scratch stride")
        if scratch[1] > ADDR_SPACE:
            errors.append("scratch wrap")
        spans = [(name, (base, base + stride * max(rows - 1, 0) + row_bytes))
                 for name, base, stride, rows, row_bytes in regions]
        spans.append(("hist", (desc.hist_base, desc.hist_base + HIST_BYTES)))
        for name, (start, end) in spans:
            if start < scratch[1] and scratch[0] < end:
                errors.append("scratch overlaps " + name)

    if desc.watchdog == 0:
        errors.append("watchdog")
    return errors


def _scratch_row_bytes(desc: Desc) -> int:
    """Bytes of one record row, or of one guide row in 384-level mode."""
    if desc.coarse_fine and not desc.eight_path:
        return GUIDE_BYTES * (desc.width // 2)
    return REC_BYTES * desc.width


def _scratch_rows(desc: Desc) -> int:
    if desc.coarse_fine and not desc.eight_path:
        return desc.height // 2
    return desc.height


def scratch_span(desc: Desc) -> tuple:
    """First byte and end of the scratch region as the descriptor check sees it.

    In 384-level mode the region holds H / 2 guide rows of W bytes.
    """
    end = (desc.scratch_base + desc.scratch_stride * max(_scratch_rows(desc) - 1, 0)
           + _scratch_row_bytes(desc))
    return desc.scratch_base, end


def check_descriptor(desc: Desc, features: int = FEATURES_ALL) -> bool:
    return not descriptor_errors(desc, features)


def layout(desc: Desc, base: int = 0x0010_0000, gap: int = 0) -> Desc:
    """Copy of desc with every region placed one after the other from base.

    Strides are the row sizes rounded up to 16 bytes plus gap. An eight-path
    or 384-level descriptor also gets a scratch region after the histogram,
    with base and stride rounded up to 256 bytes.
    """
    out = desc.copy()
    node_rows, _ = mesh_dims(desc)
    image_stride = _round16(desc.width) + gap
    mesh_stride = mesh_row_bytes(desc) + gap
    map_stride = _round16(2 * desc.width) + gap
    cursor = _round16(base)
    for name, stride, rows in (("left", image_stride, desc.height),
                               ("right", image_stride, desc.height),
                               ("lmesh", mesh_stride, node_rows),
                               ("rmesh", mesh_stride, node_rows),
                               ("map", map_stride, desc.height)):
        setattr(out, name + "_base", cursor)
        setattr(out, name + "_stride", stride)
        cursor = _round16(cursor + stride * rows)
    out.hist_base = cursor
    if desc.eight_path or desc.coarse_fine:
        cursor += HIST_BYTES
        out.scratch_base = _round_up(cursor, SCRATCH_ALIGN)
        out.scratch_stride = _round_up(_scratch_row_bytes(desc) + gap, SCRATCH_ALIGN)
    return out


def _round_up(value: int, step: int) -> int:
    return (value + step - 1) // step * step


def _round16(value: int) -> int:
    return (value + BEAT_BYTES - 1) // BEAT_BYTES * BEAT_BYTES


# Memory image
class Memory:
    """Sparse byte memory with the testbench's $readmemh format."""

    PAGE = 4096

    def __init__(self):
        self._pages = {}

    def _page(self, index: int, create: bool):
        page = self._pages.get(index)
        if page is None and create:
            page = (np.zeros(self.PAGE, np.uint8), np.zeros(self.PAGE, bool))
            self._pages[index] = page
        return page

    def write(self, addr: int, data) -> None:
        if isinstance(data, np.ndarray):
            data = np.ascontiguousarray(data).view(np.uint8).reshape(-1)
        else:
            data = np.frombuffer(bytes(data), np.uint8)
        if addr < 0 or addr + data.size > ADDR_SPACE:
            raise ValueError("write outside the 32-bit address space")
        done = 0
        while done < data.size:
            index, offset = divmod(addr + done, self.PAGE)
            count = min(self.PAGE - offset, data.size - done)
            values, written = self._page(index, True)
            values[offset:offset + count] = data[done:done + count]
            written[offset:offset + count] = True
            done += count

    def read_array(self, addr: int, n: int) -> np.ndarray:
        out = np.zeros(n, np.uint8)
        done = 0
        while done < n:
            index, offset = divmod(addr + done, self.PAGE)
            count = min(self.PAGE - offset, n - done)
            page = self._page(index, False)
            if page is not None:
                out[done:done + count] = page[0][offset:offset + count]
            done += count
        return out

    def read(self, addr: int, n: int) -> bytes:
        return self.read_array(addr, n).tobytes()

    def written(self, addr: int, n: int) -> np.ndarray:
        out = np.zeros(n, bool)
        done = 0
        while done < n:
            index, offset = divmod(addr + done, self.PAGE)
            count = min(self.PAGE - offset, n - done)
            page = self._page(index, False)
            if page is not None:
                out[done:done + count] = page[1][offset:offset + count]
            done += count
        return out

    def copy(self) -> "Memory":
        other = Memory()
        other._pages = {k: (v.copy(), w.copy()) for k, (v, w) in self._pages.items()}
        return other

    # 2D regions
    def write_rows(self, base: int, stride: int, rows: np.ndarray) -> None:
        rows = np.ascontiguousarray(rows)
        for y in range(rows.shape[0]):
            self.write(base + y * stride, rows[y].tobytes())

    def read_rows(self, base: int, stride: int, count: int, row_bytes: int) -> np.ndarray:
        out = np.zeros((count, row_bytes), np.uint8)
        for y in range(count):
            out[y] = self.read_array(base + y * stride, row_bytes)
        return out

    def place_image(self, base: int, stride: int, image: np.ndarray) -> None:
        self.write_rows(base, stride, np.asarray(image, np.uint8))

    def place_mesh(self, base: int, stride: int, mesh: np.ndarray) -> None:
        self.write_rows(base, stride, encode_mesh(mesh))

    def place_job(self, desc: Desc, left, right, lmesh, rmesh) -> None:
        """Write both images and both meshes into the descriptor's regions."""
        self.place_image(desc.left_base, desc.left_stride, left)
        self.place_image(desc.right_base, desc.right_stride, right)
        self.place_mesh(desc.lmesh_base, desc.lmesh_stride, lmesh)
        self.place_mesh(desc.rmesh_base, desc.rmesh_stride, rmesh)

    def read_map(self, desc: Desc) -> np.ndarray:
        rows = self.read_rows(desc.map_base, desc.map_stride, desc.height, 2 * desc.width)
        return rows.view("<u2").astype(np.uint16)

    def read_hist(self, desc: Desc) -> np.ndarray:
        return self.read_array(desc.hist_base, HIST_BYTES).view("<u4").astype(np.uint32)

    # $readmemh files
    def to_hex(self, path, start: int = 0, end: int = ADDR_SPACE) -> None:
        """Write every written byte in [start, end) as one hex byte a line."""
        with open(path, "w") as out:
            out.write("// generated by dv/model/cnk_model.py Memory.to_hex\n")
            for index in sorted(self._pages):
                values, written = self._pages[index]
                page_base = index * self.PAGE
                if page_base + self.PAGE <= start or page_base >= end:
                    continue
                lo = max(start - page_base, 0)
                hi = min(end - page_base, self.PAGE)
                mask = written[lo:hi]
                if not mask.any():
                    continue
                edges = np.flatnonzero(np.diff(np.concatenate(([0], mask.astype(np.int8), [0]))))
                for run_start, run_end in zip(edges[::2], edges[1::2]):
                    out.write(f"@{page_base + lo + run_start:08x}\n")
                    chunk = values[lo + run_start:lo + run_end]
                    out.write("\n".join(f"{v:02x}" for v in chunk.tolist()))
                    out.write("\n")

    @classmethod
    def from_hex(cls, path) -> "Memory":
        memory = cls()
        addr = 0
        pending = []
        with open(path) as source:
            for line in source:
                line = line.split("//")[0].strip()
                if not line:
                    continue
                for token in line.split():
                    if token.startswith("@"):
                        if pending:
                            memory.write(addr, bytes(pending))
                            addr += len(pending)
                            pending = []
                        addr = int(token[1:], 16)
                    else:
                        pending.append(int(token, 16))
        if pending:
            memory.write(addr, bytes(pending))
        return memory


def encode_mesh(mesh: np.ndarray) -> np.ndarray:
    """Mesh (NR, NC, 2) of (u, v) to rows of 32-bit words, u in bits 15:0."""
    mesh = np.asarray(mesh, np.int64)
    if mesh.min(initial=0) < -32768 or mesh.max(initial=0) > 32767:
        raise ValueError("mesh value does not fit in 16 signed bits")
    words = (mesh[..., 0] & 0xFFFF) | ((mesh[..., 1] & 0xFFFF) << 16)
    return words.astype("<u4").view(np.uint8).reshape(mesh.shape[0], -1)


def decode_mesh(rows: np.ndarray, cols: int) -> np.ndarray:
    words = np.ascontiguousarray(rows[:, :4 * cols]).view("<u4").astype(np.int64)
    u = words & 0xFFFF
    v = words >> 16
    u = np.where(u >= 0x8000, u - 0x10000, u)
    v = np.where(v >= 0x8000, v - 0x10000, v)
    return np.stack([u, v], axis=-1)


# Rectification
class Rectified(NamedTuple):
    pix: np.ndarray
    flag: np.ndarray
    base: np.ndarray
    lo: np.ndarray
    hi: np.ndarray
    any: np.ndarray


def mesh_positions(desc: Desc, mesh: np.ndarray) -> tuple:
    """Source positions (qu, qv) of every output pixel in 1/16 pixel."""
    width, height = desc.width, desc.height
    node_rows, node_cols = mesh_dims(desc)
    mesh = np.asarray(mesh, np.int64)[:node_rows, :node_cols]
    y = np.arange(height)
    x = np.arange(width)
    i, f = y >> 5, (y & 31)[:, None]
    j, g = x >> 5, (x & 31)[None, :]
    out = []
    for component in range(2):
        nodes = mesh[..., component]
        vertical = nodes[i] * (32 - f) + nodes[i + 1] * f
        blended = vertical[:, j] * (32 - g) + vertical[:, j + 1] * g
        out.append((blended + 512) >> 10)
    return out[0], out[1]


def window_base(lo, hi, any_inside, height: int, reverse: bool = False) -> np.ndarray:
    """Line-cache window base of every output row.

    Forward rows run from 0 up and the base is a source row. Reverse rows run
    from H - 1 down and the base is a mirrored row H - 1 - r.
    """
    base = np.zeros(height, np.int64)
    current = 0
    rows = range(height - 1, -1, -1) if reverse else range(height)
    for y in rows:
        if any_inside[y]:
            low = height - 1 - int(hi[y]) if reverse else int(lo[y])
            current = max(current, low)
        base[y] = current
    return base


def rectify(desc: Desc, src: np.ndarray, mesh: np.ndarray, reverse: bool = False) -> Rectified:
    """Rectified image L or R, or L' or R' of the reverse pass with reverse set.

    Only the window rule differs between the passes. base is in mirrored row
    numbers for the reverse pass, and lo and hi are real source rows in both.
    """
    width, height = desc.width, desc.height
    src = np.asarray(src, np.int64)
    qu, qv = mesh_positions(desc, mesh)
    ui, au = qu >> 4, qu & 15
    vi, av = qv >> 4, qv & 15

    # Outside the image
    outside = ((ui < 0) | (vi < 0) | (ui > width - 1) | (vi > height - 1)
               | ((au != 0) & (ui == width - 1)) | ((av != 0) & (vi == height - 1)))
    inside = ~outside
    low = vi
    high = vi + (av != 0)

    # Row bounds and window base
    any_inside = inside.any(axis=1)
    lo = np.where(inside, low, np.iinfo(np.int64).max).min(axis=1)
    hi = np.where(inside, high, -1).max(axis=1)
    lo = np.where(any_inside, lo, 0)
    hi = np.where(any_inside, hi, 0)
    base = window_base(lo, hi, any_inside, height, reverse)
    if reverse:
        low, high = height - 1 - high, height - 1 - low
    out_of_window = inside & ((low < base[:, None]) | (high > base[:, None] + CACHE_ROWS - 1))
    flag = outside | out_of_window

    # Bilinear sample
    u0 = np.clip(ui, 0, width - 1)
    u1 = np.clip(ui + 1, 0, width - 1)
    v0 = np.clip(vi, 0, height - 1)
    v1 = np.clip(vi + 1, 0, height - 1)
    total = ((16 - au) * (16 - av) * src[v0, u0] + au * (16 - av) * src[v0, u1]
             + (16 - au) * av * src[v1, u0] + au * av * src[v1, u1] + 128) >> 8
    pix = np.where(flag, 0, total).astype(np.uint8)
    return Rectified(pix, flag, base, lo, hi, any_inside)


# Matching cost
def census(img: np.ndarray) -> np.ndarray:
    """62-bit census of every pixel, bit 0 the top-left neighbour."""
    img = np.asarray(img, np.int16)
    height, width = img.shape
    padded = np.pad(img, ((3, 3), (4, 4)), mode="edge")
    out = np.zeros((height, width), np.uint64)
    bit = 0
    for dy in range(-3, 4):
        for dx in range(-4, 5):
            if dy == 0 and dx == 0:
                continue
            neighbour = padded[3 + dy:3 + dy + height, 4 + dx:4 + dx + width]
            out |= (neighbour < img).astype(np.uint64) << np.uint64(bit)
            bit += 1
    return out


def invalid_mask(desc: Desc, lflag: np.ndarray, rflag: np.ndarray, levels: int = None) -> np.ndarray:
    """Invalid disparities (H x W x R): past the left edge or flagged.

    levels replaces R, so that 384-level mode gets every absolute level.
    """
    height, width = lflag.shape
    d = desc.dmin + np.arange(desc.levels if levels is None else levels)
    x = np.arange(width)
    xr = x[:, None] - d[None, :]
    past_edge = xr < 0
    right_flag = rflag[:, np.clip(xr, 0, width - 1)]
    return past_edge[None] | lflag[:, :, None] | right_flag


def cost_volume(desc: Desc, lpix, lflag, rpix, rflag, rows: tuple = None,
                left_census=None, right_census=None, levels: int = None) -> tuple:
    """Blended costs C' (H x W x R, 255 where invalid) and the invalid mask.

    rows (y0, y1) limits the result to those image rows. The censuses can be
    passed in so that a strip does not recompute them. levels replaces R, and
    WIDE_LEVELS gives the costs of every absolute level of 384-level mode.
    """
    lpix = np.asarray(lpix, np.uint8)
    rpix = np.asarray(rpix, np.uint8)
    height, width = lpix.shape
    y0, y1 = (0, height) if rows is None else rows
    count = y1 - y0
    levels = desc.levels if levels is None else levels
    left_census = census(lpix) if left_census is None else left_census
    right_census = census(rpix) if right_census is None else right_census
    left_census = left_census[y0:y1]
    right_census = right_census[y0:y1]
    invalid = invalid_mask(desc, np.asarray(lflag, bool)[y0:y1], np.asarray(rflag, bool)[y0:y1],
                           levels)

    # SAD window rows, clamped to the image
    window_rows = np.clip(np.arange(y0 - 2, y1 + 2), 0, height - 1)
    left_rows = lpix.astype(np.int16)[window_rows]
    right_rows = rpix.astype(np.int16)[window_rows]
    wide = np.arange(-2, width + 2)
    left_wide = left_rows[:, np.clip(wide, 0, width - 1)]

    cost = np.empty((count, width, levels), np.uint8)
    x = np.arange(width)
    chunk = 32
    for k0 in range(0, levels, chunk):
        d = desc.dmin + np.arange(k0, min(k0 + chunk, levels))

        # Census Hamming distance
        right_cols = np.clip(x[:, None] - d[None, :], 0, width - 1)
        hamming = np.bitwise_count(left_census[:, :, None] ^ right_census[:, right_cols]).astype(np.int32)

        # 5x5 SAD, each coordinate clamped on its own
        right_cols_wide = np.clip(wide[:, None] - d[None, :], 0, width - 1)
        diff = np.abs(left_wide[:, :, None] - right_rows[:, right_cols_wide]).astype(np.int32)
        vertical = sum(diff[dy:dy + count] for dy in range(5))
        sad = sum(vertical[:, dx:dx + width] for dx in range(5))

        blend = (desc.weight_census * hamming + desc.weight_sad * sad) >> desc.cost_shift
        cost[:, :, k0:k0 + d.size] = np.minimum(blend, COST_MAX)
    cost[invalid] = COST_MAX
    return cost, invalid


# Aggregation
def p2_indices(desc: Desc, lpix) -> np.ndarray:
    """P2 table index of every path (4 x H x W), 0 where the path starts."""
    lpix = np.asarray(lpix, np.int32)
    height, width = lpix.shape
    out = np.zeros((PATHS, height, width), np.int32)
    out[PATH_LEFT, :, 1:] = np.abs(lpix[:, 1:] - lpix[:, :-1]) >> 4
    out[PATH_UP_LEFT, 1:, 1:] = np.abs(lpix[1:, 1:] - lpix[:-1, :-1]) >> 4
    out[PATH_UP, 1:, :] = np.abs(lpix[1:, :] - lpix[:-1, :]) >> 4
    out[PATH_UP_RIGHT, 1:, :-1] = np.abs(lpix[1:, :-1] - lpix[:-1, 1:]) >> 4
    return out


def _recur(prev: np.ndarray, cost: np.ndarray, p1: int, p2: np.ndarray) -> np.ndarray:
    """One step of the path recurrence for a batch of (N, R) predecessors."""
    low = prev.min(axis=1)
    best = np.minimum(prev, (low + p2)[:, None])
    best[:, 1:] = np.minimum(best[:, 1:], prev[:, :-1] + p1)
    best[:, :-1] = np.minimum(best[:, :-1], prev[:, 1:] + p1)
    return cost + best - low[:, None]


def _aggregate(desc: Desc, cost, invalid, lpix, y0: int = 0, above: dict = None,
               keep_paths: bool = False, window: np.ndarray = None) -> tuple:
    """Path sums of image rows y0 onwards, given the upper paths' row y0 - 1.

    Returns (sums, paths or None, the upper paths' last row for the next strip).
    window, in 384-level mode, marks the absolute levels each pixel searches.
    Path costs and sums of the other levels are ABSENT, so the next step
    leaves them out of its minimum.
    """
    def trim(values, rows, columns=slice(None)):
        return values if window is None else np.where(window[rows, columns], values, ABSENT)

    cost = np.where(invalid, COST_MAX, np.asarray(cost, np.int32)).astype(np.int32)
    count, width, levels = cost.shape
    table = np.asarray(desc.p2, np.int32)
    first = max(y0 - 1, 0)
    index = p2_indices(desc, np.asarray(lpix)[first:y0 + count])[:, y0 - first:]
    p1 = int(desc.p1)
    paths = np.empty((PATHS, count, width, levels), np.int16) if keep_paths else None

    # Left to right
    values = np.empty((count, width, levels), np.int16)
    current = trim(cost[:, 0, :], slice(None), 0)
    values[:, 0, :] = current
    for x in range(1, width):
        current = _recur(current, cost[:, x, :], p1, table[index[PATH_LEFT, :, x]])
        current = trim(current, slice(None), x)
        values[:, x, :] = current
    sums = values.astype(np.int32)
    if keep_paths:
        paths[PATH_LEFT] = values
    del values

    # Rows from the top
    last = {}
    for path in (PATH_UP_LEFT, PATH_UP, PATH_UP_RIGHT):
        prev = None if y0 == 0 else above[path]
        for row in range(count):
            line = cost[row].copy()
            if prev is not None:
                p2 = table[index[path, row]]
                if path == PATH_UP_LEFT:
                    line[1:] = _recur(prev[:-1], cost[row, 1:], p1, p2[1:])
                elif path == PATH_UP:
                    line = _recur(prev, cost[row], p1, p2)
                else:
                    line[:-1] = _recur(prev[1:], cost[row, :-1], p1, p2[:-1])
            line = trim(line, row)
            sums[row] += line
            if keep_paths:
                paths[path, row] = line
            prev = line
        last[path] = prev
    return trim(sums, slice(None)), paths, last


def path_costs(desc: Desc, cost, invalid, lpix) -> np.ndarray:
    """Path costs (4 x H x W x R) in the order left, up-left, up, up-right."""
    return _aggregate(desc, cost, invalid, lpix, keep_paths=True)[1]


def path_sum(desc: Desc, cost, invalid, lpix) -> np.ndarray:
    """Sum of the four path costs (H x W x R)."""
    return _aggregate(desc, cost, invalid, lpix)[0]


# Selection
class Selection(NamedTuple):
    disp16: np.ndarray
    dint: np.ndarray
    code: np.ndarray
    kstar: np.ndarray
    best: np.ndarray
    second: np.ndarray
    has_second: np.ndarray


def select_detail(desc: Desc, sums, invalid, lflag) -> Selection:
    """Winner, second cost, sub-pixel offset and code before the LR check."""
    sums = np.asarray(sums, np.int32)
    invalid = np.asarray(invalid, bool)
    lflag = np.asarray(lflag, bool)
    levels = sums.shape[2]
    masked = np.where(invalid, _NEVER, sums)
    kstar = masked.argmin(axis=2)
    best = np.take_along_axis(masked, kstar[..., None], axis=2)[..., 0]
    any_valid = best < _NEVER

    # Second cost, at least two levels away
    k = np.arange(levels)
    far = np.abs(k[None, None, :] - kstar[..., None]) > 1
    second = np.where(far, masked, _NEVER).min(axis=2)
    has_second = second < _NEVER

    # Codes in priority order
    if desc.conf_en:
        no_second = NO_SECOND_MARGIN_EIGHT if desc.eight_path else NO_SECOND_MARGIN
        margin = np.where(has_second, second - best, no_second)
        code = np.minimum(CONF_MAX, margin >> desc.conf_shift)
    else:
        code = np.zeros(kstar.shape, np.int32)
    if desc.uniq_en:
        ambiguous = has_second & (16 * second < (16 + desc.uniq_ratio) * best)
        code = np.where(ambiguous, CODE_UNIQUE, code)
    code = np.where(~any_valid, CODE_NO_MATCH, code)
    code = np.where(lflag, CODE_OUTSIDE, code)

    # Sub-pixel offset
    dint = np.where(any_valid, desc.dmin + kstar, 0)
    offset = np.zeros(kstar.shape, np.int64)
    if desc.subpix_en:
        below = np.clip(kstar - 1, 0, levels - 1)
        above = np.clip(kstar + 1, 0, levels - 1)
        c0 = np.take_along_axis(masked, below[..., None], axis=2)[..., 0].astype(np.int64)
        c2 = np.take_along_axis(masked, above[..., None], axis=2)[..., 0].astype(np.int64)
        c1 = best.astype(np.int64)
        fit = any_valid & (kstar >= 1) & (kstar <= levels - 2) & (c0 < _NEVER) & (c2 < _NEVER)
        den = c0 + c2 - 2 * c1
        safe = np.where(den == 0, 1, den)
        offset = np.where(fit & (den != 0), (16 * (c0 - c2) + den) // (2 * safe), 0)

    valid = code < CODE_FIRST_INVALID
    disp16 = np.where(valid, 16 * dint + offset, 0)
    return Selection(disp16.astype(np.int32), dint.astype(np.int32), code.astype(np.int32),
                     kstar.astype(np.int32), best.astype(np.int32), second.astype(np.int32),
                     has_second)


def select(desc: Desc, sums, invalid, lflag) -> tuple:
    """(disp16, dint, code) of every pixel before the left-right check.

    dint is DMIN + k* wherever a valid disparity exists, 0 otherwise, and
    disp16 is 0 for every code from 8 up.
    """
    result = select_detail(desc, sums, invalid, lflag)
    return result.disp16, result.dint, result.code


def right_winners(desc: Desc, sums, invalid) -> tuple:
    """(found, dR) of every right pixel, dR the integer disparity."""
    sums = np.asarray(sums, np.int32)
    height, width, levels = sums.shape
    masked = np.where(invalid, _NEVER, sums)
    k = np.arange(levels)
    x = np.arange(width)[:, None] + desc.dmin + k[None, :]
    in_image = x <= width - 1
    candidates = masked[:, np.minimum(x, width - 1), k[None, :]]
    candidates = np.where(in_image[None], candidates, _NEVER)
    winner = candidates.argmin(axis=2)
    found = np.take_along_axis(candidates, winner[..., None], axis=2)[..., 0] < _NEVER
    d_right = np.where(found, desc.dmin + winner, 0)
    return found, d_right.astype(np.int32)


def lr_check(desc: Desc, disp16, dint, code, found, d_right) -> tuple:
    """Apply the left-right check, returning new (disp16, code)."""
    disp16 = np.array(disp16, np.int32)
    code = np.array(code, np.int32)
    if not desc.lr_en:
        return disp16, code
    height, width = code.shape
    valid = code < CODE_FIRST_INVALID
    xr = np.arange(width)[None, :] - np.asarray(dint)
    xr_safe = np.clip(xr, 0, width - 1)
    rows = np.arange(height)[:, None]
    if np.any(valid & ((xr < 0) | ~np.asarray(found)[rows, xr_safe])):
        raise AssertionError("a valid left pixel has no right winner")
    fail = valid & (np.abs(np.asarray(dint) - np.asarray(d_right)[rows, xr_safe]) > desc.lr_thresh)
    return np.where(fail, 0, disp16), np.where(fail, CODE_LR, code)


def median(desc: Desc, disp16, code) -> np.ndarray:
    """3x3 median of the disparity field of valid pixels."""
    disp16 = np.asarray(disp16, np.int32)
    if not desc.median_en:
        return disp16.copy()
    height, width = disp16.shape
    valid = np.asarray(code) < CODE_FIRST_INVALID
    padded = np.pad(disp16, 1, mode="edge")
    padded_valid = np.pad(valid, 1, mode="edge")
    window = []
    for dy in range(3):
        for dx in range(3):
            value = padded[dy:dy + height, dx:dx + width]
            ok = padded_valid[dy:dy + height, dx:dx + width]
            window.append(np.where(ok, value, disp16))
    filtered = np.sort(np.stack(window), axis=0)[4]
    return np.where(valid, filtered, disp16)


def pack_map(disp16, code) -> np.ndarray:
    return ((np.asarray(code, np.uint32) << 12) | np.asarray(disp16, np.uint32)).astype(np.uint16)


def histogram(out_map) -> np.ndarray:
    out_map = np.asarray(out_map, np.uint16)
    valid = (out_map >> 12) < CODE_FIRST_INVALID
    bins = (out_map[valid] & 0xFFF) >> 4
    return np.bincount(bins.astype(np.int64), minlength=HIST_BINS).astype(np.uint32)


# Signatures
def crc32(data) -> int:
    """IEEE 802.3 CRC-32 with initial value and final inversion."""
    return zlib.crc32(bytes(data)) & 0xFFFFFFFF


def crc32_step(crc: int, data) -> int:
    """Raw reflected CRC-32 update with no initial value or final inversion."""
    return ~zlib.crc32(bytes(data), ~crc & 0xFFFFFFFF) & 0xFFFFFFFF


def map_row_crcs(out_map) -> list:
    out_map = np.asarray(out_map, np.uint16)
    return [crc32(row.astype("<u2").tobytes()) for row in out_map]


def crc_of_map(out_map) -> int:
    rows = map_row_crcs(out_map)
    return crc32(b"".join(struct.pack("<I", value) for value in rows))


# Records of eight-path mode
@dataclass(frozen=True)
class RecordLayout:
    """Split of the record bits between fine deltas and bin codes."""
    fine_w: int = 6
    bin_w: int = 3
    bins: int = 24
    bin_disp: int = 8
    table: tuple = (0, 8, 16, 32, 64, 128, 256, 512)
    rounding: str = "nearest"

    @property
    def fine_lsb(self) -> int:
        return REC_FINE_LSB

    @property
    def bin_lsb(self) -> int:
        return REC_FINE_LSB + REC_FINE * self.fine_w

    @property
    def fine_max(self) -> int:
        return (1 << self.fine_w) - 1

    def check(self) -> None:
        if len(self.table) != 1 << self.bin_w or list(self.table) != sorted(self.table):
            raise ValueError("the bin table needs 2^bin_w ascending entries")
        if self.table[0] != 0:
            raise ValueError("bin code 0 must stand for 0")
        if self.bin_lsb + self.bins * self.bin_w > REC_BITS:
            raise ValueError("record layout does not fit in 128 bits")
        if self.bins * self.bin_disp < GROUP_DISP * MAX_GROUPS:
            raise ValueError("the bins do not cover every level")
        if self.rounding not in ROUNDINGS:
            raise ValueError(f"bin rounding must be one of {', '.join(ROUNDINGS)}")


# Bin code rules. The specification's is nearest, the closest entry and the
# lower code on a tie. Floor, the largest entry at most the value, is kept for
# layout comparisons.
ROUNDINGS = ("floor", "nearest")

REC_KB_W = 8
REC_SB_LSB = 8
REC_SB_W = 11
REC_FINE = 4
REC_FINE_LSB = REC_SB_LSB + REC_SB_W
REC_FINE_OFFSETS = (-2, -1, 1, 2)
SB_MAX = (1 << REC_SB_W) - 1

# The layout of the specification. Every record function takes this one
# unless given another, so a layout comparison only needs to replace it.
RECORD_LAYOUT = RecordLayout()
REC_FINE_W = RECORD_LAYOUT.fine_w
REC_BIN_W = RECORD_LAYOUT.bin_w
REC_BINS = RECORD_LAYOUT.bins
REC_BIN_DISP = RECORD_LAYOUT.bin_disp
REC_BIN_TABLE = RECORD_LAYOUT.table
REC_BIN_LSB = RECORD_LAYOUT.bin_lsb


class RecordFields(NamedTuple):
    kb: np.ndarray
    sb_kb: np.ndarray
    fine: np.ndarray
    codes: np.ndarray


def record_fields(sb, layout: RecordLayout = None) -> RecordFields:
    """Record fields of every pixel of sb (..., R)."""
    layout = layout or RECORD_LAYOUT
    sb = np.asarray(sb, np.int64)
    levels = sb.shape[-1]
    if sb.min(initial=0) < 0 or sb.max(initial=0) > SB_MAX:
        raise ValueError("a reverse sum does not fit in 11 bits")
    kb = sb.argmin(axis=-1)
    sb_kb = np.take_along_axis(sb, kb[..., None], axis=-1)[..., 0]
    delta = sb - sb_kb[..., None]

    # Fine deltas
    fine = []
    for j in REC_FINE_OFFSETS:
        k = kb + j
        inside = (k >= 0) & (k < levels)
        value = np.take_along_axis(delta, np.clip(k, 0, levels - 1)[..., None], axis=-1)[..., 0]
        fine.append(np.where(inside, np.minimum(layout.fine_max, value), layout.fine_max))
    fine = np.stack(fine, axis=-1)

    # Bin codes, the fine neighbourhood and levels past R left out
    k = np.arange(levels)
    near = np.abs(k - kb[..., None]) <= 2
    masked = np.where(near, _NEVER, delta)
    span = layout.bins * layout.bin_disp
    if levels < span:
        masked = np.concatenate([masked, np.full(masked.shape[:-1] + (span - levels,), _NEVER)],
                                axis=-1)
    least = masked[..., :span].reshape(masked.shape[:-1] + (layout.bins, layout.bin_disp)).min(axis=-1)
    table = np.asarray(layout.table, np.int64)
    codes = np.searchsorted(table, least, side="right") - 1
    if layout.rounding == "nearest":
        upper = np.minimum(codes + 1, len(table) - 1)
        codes = np.where(table[upper] - least < least - table[codes], upper, codes)
    codes = np.where(least >= _NEVER, 0, codes)
    return RecordFields(kb, sb_kb, fine, codes)


def _field_bits(bits: np.ndarray, lsb: int, width: int, value) -> None:
    value = np.asarray(value, np.int64)
    for i in range(width):
        bits[..., lsb + i] = (value >> i) & 1


def _read_bits(bits: np.ndarray, lsb: int, width: int) -> np.ndarray:
    out = np.zeros(bits.shape[:-1], np.int64)
    for i in range(width):
        out |= bits[..., lsb + i].astype(np.int64) << i
    return out


def encode_records(sb_volume, layout: RecordLayout = None) -> np.ndarray:
    """Records (..., 16) uint8, little-endian, of the reverse sums (..., R)."""
    layout = layout or RECORD_LAYOUT
    fields = record_fields(sb_volume, layout)
    bits = np.zeros(fields.kb.shape + (REC_BITS,), np.uint8)
    _field_bits(bits, 0, REC_KB_W, fields.kb)
    _field_bits(bits, REC_SB_LSB, REC_SB_W, fields.sb_kb)
    for n in range(REC_FINE):
        _field_bits(bits, layout.fine_lsb + n * layout.fine_w, layout.fine_w, fields.fine[..., n])
    for b in range(layout.bins):
        _field_bits(bits, layout.bin_lsb + b * layout.bin_w, layout.bin_w, fields.codes[..., b])
    return np.packbits(bits, axis=-1, bitorder="little")


def decode_records(records, layout: RecordLayout = None) -> RecordFields:
    """Fields of records (..., 16)."""
    layout = layout or RECORD_LAYOUT
    bits = np.unpackbits(np.asarray(records, np.uint8), axis=-1, bitorder="little")
    kb = _read_bits(bits, 0, REC_KB_W)
    sb_kb = _read_bits(bits, REC_SB_LSB, REC_SB_W)
    fine = np.stack([_read_bits(bits, layout.fine_lsb + n * layout.fine_w, layout.fine_w)
                     for n in range(REC_FINE)], axis=-1)
    codes = np.stack([_read_bits(bits, layout.bin_lsb + b * layout.bin_w, layout.bin_w)
                      for b in range(layout.bins)], axis=-1)
    return RecordFields(kb, sb_kb, fine, codes)


def expand_records(records, levels: int, layout: RecordLayout = None) -> np.ndarray:
    """Expanded reverse sums E (..., R) of records (..., 16)."""
    layout = layout or RECORD_LAYOUT
    fields = decode_records(records, layout)
    table = np.asarray(layout.table, np.int64)
    k = np.arange(levels)
    offset = k - fields.kb[..., None]
    bin_index = np.minimum(k // layout.bin_disp, layout.bins - 1)
    step = table[fields.codes[..., bin_index]]
    for n, j in enumerate(REC_FINE_OFFSETS):
        step = np.where(offset == j, fields.fine[..., n:n + 1], step)
    step = np.where(offset == 0, 0, step)
    return np.minimum(SB_MAX, fields.sb_kb[..., None] + step).astype(np.int32)


def record_encode(sb, levels: int, layout: RecordLayout = None) -> int:
    """The 128-bit record of one pixel from its R reverse sums."""
    sb = np.asarray(sb, np.int64)
    if sb.shape != (levels,):
        raise ValueError("record_encode needs exactly R reverse sums")
    return int.from_bytes(encode_records(sb, layout).tobytes(), "little")


def record_bytes(record: int) -> bytes:
    """The 16 bytes of a record in address order."""
    return int(record).to_bytes(REC_BYTES, "little")


def record_expand(record: int, levels: int, layout: RecordLayout = None) -> np.ndarray:
    """The R expanded values E of one record."""
    data = np.frombuffer(record_bytes(record), np.uint8)
    return expand_records(data, levels, layout)


def record_crc(record, x: int, y: int) -> int:
    """CRC-32 of a record (int or 16 bytes) followed by x and y."""
    data = record_bytes(record) if isinstance(record, int) else bytes(record)
    return crc32(data + struct.pack("<HH", x, y))


def record_crcs(records) -> np.ndarray:
    """CRC of every record (H, W, 16) at its own coordinates."""
    records = np.ascontiguousarray(records, np.uint8)
    height, width = records.shape[:2]
    out = np.empty((height, width), np.uint64)
    for y in range(height):
        for x in range(width):
            out[y, x] = crc32(records[y, x].tobytes() + struct.pack("<HH", x, y))
    return out


def record_term(crc: int) -> int:
    """What one record adds to the signature: the 64-bit square of its CRC."""
    return crc * crc


def record_sum(records) -> int:
    """Record signature of a frame of records (H, W, 16), modulo 2^64."""
    return sum(record_term(int(value)) for value in record_crcs(records).reshape(-1)) % (1 << 64)


# 384-level mode: coarse pass and guide
def coarse_desc(desc: Desc) -> Desc:
    """Descriptor of the coarse pass of a 384-level job, as the core units see it."""
    return desc.copy(width=desc.width // 2, height=desc.height // 2, dmin=desc.dmin // 2,
                     groups=MAX_GROUPS, subpix_en=0, median_en=0, eight_path=0, coarse_fine=0,
                     map_base=desc.scratch_base, map_stride=desc.scratch_stride)


def decimate(pix, flag) -> tuple:
    """2x2 averages (sum of four + 2) >> 2 and their flags, value 0 where flagged."""
    pix = np.asarray(pix, np.int32)
    flag = np.asarray(flag, bool)
    height, width = pix.shape
    if height % 2 or width % 2:
        raise ValueError("decimation needs an even width and height")
    total = pix[0::2, 0::2] + pix[0::2, 1::2] + pix[1::2, 0::2] + pix[1::2, 1::2]
    coarse_flag = flag[0::2, 0::2] | flag[0::2, 1::2] | flag[1::2, 0::2] | flag[1::2, 1::2]
    coarse = np.where(coarse_flag, 0, (total + 2) >> 2).astype(np.uint8)
    return coarse, coarse_flag


def fit_start(level):
    """Window start whose window is centred nearest to absolute level a."""
    level = np.asarray(level, np.int64)
    return np.clip((level >> 6) - 1, 0, MAX_START)


def guide_starts(level, valid, default_start: int) -> np.ndarray:
    """Window start of every coarse pixel by the guide rule over its 3x3 neighbourhood.

    level holds the full-resolution level a = 2 k* of every coarse pixel and
    valid says which pixels have one. Coordinates are clamped at the edges.
    """
    level = np.asarray(level, np.int64)
    valid = np.asarray(valid, bool)
    height, width = level.shape
    padded = np.pad(level, 1, mode="edge")
    padded_valid = np.pad(valid, 1, mode="edge")
    lo = np.full(level.shape, _NEVER, np.int64)
    hi = np.full(level.shape, -1, np.int64)
    for dy in range(3):
        for dx in range(3):
            value = padded[dy:dy + height, dx:dx + width]
            ok = padded_valid[dy:dy + height, dx:dx + width]
            lo = np.where(ok, np.minimum(lo, value), lo)
            hi = np.where(ok, np.maximum(hi, value), hi)
    any_valid = hi >= 0

    # Rule 2, the window centred on the spread of the neighbourhood
    centred = fit_start((lo + hi) >> 1)
    low_fits = (lo >= GROUP_DISP * centred + GUIDE_MARGIN) | (centred == 0)
    high_fits = ((hi <= GROUP_DISP * centred + MAX_GROUPS * GROUP_DISP - 1 - GUIDE_MARGIN)
                 | (centred == MAX_START))

    # Rules 3 and 4, the centre's own level, else the nearest level
    fallback = np.where(valid, fit_start(level), fit_start(hi))
    start = np.where(low_fits & high_fits, centred, fallback)
    return np.where(any_valid, start, default_start).astype(np.int64)


def guide_pixels(start, dc, code) -> np.ndarray:
    """Guide pixels: start in 1:0, dc in 11:4 (0 when invalid), code in 15:12."""
    start = np.asarray(start, np.int64)
    code = np.asarray(code, np.int64)
    dc = np.where(code < CODE_FIRST_INVALID, np.asarray(dc, np.int64), 0)
    return (start << GUIDE_START_LSB | dc << GUIDE_DINT_LSB | code << GUIDE_CODE_LSB).astype(np.uint16)


def guide_fields(guide) -> tuple:
    """(start, dc, code) of guide pixels."""
    guide = np.asarray(guide, np.int64)
    return ((guide >> GUIDE_START_LSB) & MAX_START, (guide >> GUIDE_DINT_LSB) & 0xFF,
            (guide >> GUIDE_CODE_LSB) & 0xF)


def window_starts(guide_lane_a, guide_lane_b=None) -> np.ndarray:
    """Window start s(x, y) of every fine pixel from the guide rows as each lane read them.

    Even rows take guide row y >> 1 from lane A's reads and odd rows from
    lane B's. Without guide_lane_b both lanes read the same guide.
    """
    guide_lane_a = np.asarray(guide_lane_a, np.int64)
    guide_lane_b = guide_lane_a if guide_lane_b is None else np.asarray(guide_lane_b, np.int64)
    rows, cols = guide_lane_a.shape
    starts = np.empty((2 * rows, 2 * cols), np.int64)
    starts[0::2] = np.repeat(guide_lane_a & MAX_START, 2, axis=1)
    starts[1::2] = np.repeat(guide_lane_b & MAX_START, 2, axis=1)
    return starts


def window_mask(starts) -> np.ndarray:
    """Levels of every pixel's window (..., 384): a from 64 s to 64 s + 191."""
    starts = np.asarray(starts, np.int64)
    level = np.arange(WIDE_LEVELS)
    first = GROUP_DISP * starts[..., None]
    return (level >= first) & (level < first + GROUP_DISP * MAX_GROUPS)


def wide_recur(prev, prev_start, cost, start, p1: int, p2) -> np.ndarray:
    """One path step of 384-level mode for a batch of N pixels.

    prev (N, 384) holds the predecessors' path costs, prev_start and start
    (N) the two window starts, cost (N, 384) C' and p2 (N) the penalty. Levels
    outside either window are ABSENT in the input and the result.
    """
    prev = np.where(window_mask(prev_start), np.asarray(prev, np.int64), ABSENT)
    step = _recur(prev, np.asarray(cost, np.int64), int(p1), np.asarray(p2, np.int64))
    return np.where(window_mask(start), step, ABSENT)


def fine_path_costs(desc: Desc, cost, invalid, starts, lpix) -> np.ndarray:
    """Path costs (4 x H x W x 384) of the fine pass, ABSENT outside each window."""
    window = window_mask(starts)
    return _aggregate(desc, cost, invalid, lpix, keep_paths=True, window=window)[1]


def fine_path_sum(desc: Desc, cost, invalid, starts, lpix) -> np.ndarray:
    """Sum of the four fine-pass path costs (H x W x 384), ABSENT outside each window."""
    return _aggregate(desc, cost, invalid, lpix, window=window_mask(starts))[0]


def eighth_field(disp16) -> np.ndarray:
    """Disparity field in 1/8 pixel from 16 dint + off, 0 staying 0."""
    return (np.asarray(disp16, np.int32) + 1) >> 1


def guide_beats(guide) -> np.ndarray:
    """Guide rows (H/2, W/2) as beats (H/2, W/16, 16) of little-endian bytes."""
    guide = np.ascontiguousarray(np.asarray(guide, np.uint16).astype("<u2"))
    rows, cols = guide.shape
    if cols % GUIDE_PER_BEAT:
        raise ValueError("a guide row must be whole beats")
    return guide.view(np.uint8).reshape(rows, cols // GUIDE_PER_BEAT, BEAT_BYTES)


def guide_beat_crc(beat, n: int, j: int) -> int:
    """CRC-32 of guide beat n of guide row j, followed by 8n and j."""
    return crc32(bytes(beat) + struct.pack("<HH", GUIDE_PER_BEAT * n, j))


def guide_sum(guide) -> int:
    """Guide signature of guide rows (H/2, W/2): squared beat CRCs summed mod 2^64."""
    beats = guide_beats(guide)
    total = 0
    for j in range(beats.shape[0]):
        for n in range(beats.shape[1]):
            crc = guide_beat_crc(beats[j, n].tobytes(), n, j)
            total += crc * crc
    return total % (1 << 64)


# Whole job
@dataclass
class Status:
    tag: int
    cause: int
    corrupt: int = 0
    aborted: int = 0
    err_addr: int = 0
    rec_mismatch: int = 0
    eight_path: int = 0
    coarse_fine: int = 0
    guide_mismatch: int = 0

    @property
    def word(self) -> int:
        """S_WORD with VALID set."""
        return (self.tag | self.cause << 8 | self.corrupt << 12
                | self.aborted << 13 | self.rec_mismatch << 14
                | self.eight_path << 15 | self.coarse_fine << 16
                | self.guide_mismatch << 17 | 1 << 31)


@dataclass
class JobResult:
    desc: Desc
    status: Status
    map: np.ndarray = None
    hist: np.ndarray = None
    crc_left: int = 0
    crc_right: int = 0
    crc_map: int = 0
    left: Rectified = None
    right: Rectified = None
    selection: Selection = None
    found: np.ndarray = None
    d_right: np.ndarray = None
    disp_checked: np.ndarray = None
    code: np.ndarray = None
    sums: np.ndarray = None
    invalid: np.ndarray = None
    # Eight-path mode
    records: np.ndarray = None
    rec_write_sum: int = 0
    rec_read_sum: int = 0
    left_rev: Rectified = None
    right_rev: Rectified = None
    cost_rev: np.ndarray = None
    invalid_rev: np.ndarray = None
    sums_rev: np.ndarray = None
    expanded: np.ndarray = None
    sums_forward: np.ndarray = None
    # 384-level mode
    coarse: CoarsePass = None
    guide: np.ndarray = None
    guide_write_sum: int = 0
    guide_read_sums: tuple = (0, 0)
    starts: np.ndarray = None
    cost: np.ndarray = None
    paths: np.ndarray = None


def read_inputs(desc: Desc, memory: Memory) -> tuple:
    """Both source images and both meshes as the engine reads them."""
    node_rows, node_cols = mesh_dims(desc)
    row_bytes = mesh_row_bytes(desc)
    left = memory.read_rows(desc.left_base, desc.left_stride, desc.height, desc.width)
    right = memory.read_rows(desc.right_base, desc.right_stride, desc.height, desc.width)
    lmesh = decode_mesh(memory.read_rows(desc.lmesh_base, desc.lmesh_stride, node_rows, row_bytes), node_cols)
    rmesh = decode_mesh(memory.read_rows(desc.rmesh_base, desc.rmesh_stride, node_rows, row_bytes), node_cols)
    return left, right, lmesh, rmesh


# Rows per strip, so that a full frame needs about as much memory as a 1920x64 strip
STRIP_ELEMENTS = 64 * MAX_WIDTH * 3 * GROUP_DISP


def _strip_rows(desc: Desc) -> int:
    return max(1, STRIP_ELEMENTS // (desc.width * desc.levels))


def reverse_pass(desc: Desc, left, right, lmesh, rmesh, keep: bool = False) -> dict:
    """Records (H, W, 16) of the reverse pass, with its intermediates when keep is set.

    The reverse paths run right, down-right, down and down-left. With the
    volume turned by 180 degrees they are the four forward paths, so the
    forward aggregation is reused on the turned strips, from the bottom strip
    up, and its result turned back.
    """
    height, width = desc.height, desc.width
    left_rect = rectify(desc, left, lmesh, reverse=True)
    right_rect = rectify(desc, right, rmesh, reverse=True)
    left_census = census(left_rect.pix)
    right_census = census(right_rect.pix)
    turned_pix = left_rect.pix[::-1, ::-1]
    strip = _strip_rows(desc)

    records = np.zeros((height, width, REC_BYTES), np.uint8)
    kept = {"cost": [], "invalid": [], "sums": []}
    above = None
    for t0 in range(0, height, strip):
        t1 = min(t0 + strip, height)
        y0, y1 = height - t1, height - t0
        cost, invalid = cost_volume(desc, left_rect.pix, left_rect.flag, right_rect.pix,
                                    right_rect.flag, rows=(y0, y1), left_census=left_census,
                                    right_census=right_census)
        turned, _, above = _aggregate(desc, cost[::-1, ::-1], invalid[::-1, ::-1], turned_pix,
                                      t0, above)
        sums = turned[::-1, ::-1]
        if sums.max(initial=0) > SB_MAX:
            raise AssertionError("a reverse sum does not fit in 11 bits")
        records[y0:y1] = encode_records(sums)
        if keep:
            kept["cost"].insert(0, cost)
            kept["invalid"].insert(0, invalid)
            kept["sums"].insert(0, sums.astype(np.int16))
    out = {"left": left_rect, "right": right_rect, "records": records}
    if keep:
        out.update({name: np.concatenate(value) for name, value in kept.items()})
    return out


class CoarsePass(NamedTuple):
    desc: Desc
    left: np.ndarray
    left_flag: np.ndarray
    right: np.ndarray
    right_flag: np.ndarray
    selection: Selection
    found: np.ndarray
    d_right: np.ndarray
    code: np.ndarray
    level: np.ndarray
    start: np.ndarray
    guide: np.ndarray
    sums: np.ndarray
    invalid: np.ndarray


def coarse_pass(desc: Desc, left_rect: Rectified, right_rect: Rectified,
                keep: bool = False) -> CoarsePass:
    """Coarse pass of a 384-level job from the full-size rectified images.

    The coarse images run as an ordinary 192-level job of W/2 x H/2 from
    DMIN/2, integer disparities and no median, and the guide rule turns its
    codes and winners into guide pixels. keep holds on to the sums and the
    invalid mask.
    """
    coarse = coarse_desc(desc)
    left, left_flag = decimate(left_rect.pix, left_rect.flag)
    right, right_flag = decimate(right_rect.pix, right_rect.flag)
    left_census = census(left)
    right_census = census(right)
    strip = _strip_rows(coarse)

    names = Selection._fields + ("found", "d_right", "sums", "invalid")
    parts = {name: [] for name in names}
    above = None
    for y0 in range(0, coarse.height, strip):
        y1 = min(y0 + strip, coarse.height)
        cost, invalid = cost_volume(coarse, left, left_flag, right, right_flag, rows=(y0, y1),
                                    left_census=left_census, right_census=right_census)
        sums, _, above = _aggregate(coarse, cost, invalid, left, y0, above)
        del cost
        chosen = select_detail(coarse, sums, invalid, left_flag[y0:y1])
        found, d_right = right_winners(coarse, sums, invalid)
        for name, value in zip(Selection._fields, chosen):
            parts[name].append(value)
        parts["found"].append(found)
        parts["d_right"].append(d_right)
        if keep:
            parts["sums"].append(sums)
            parts["invalid"].append(invalid)
    joined = {name: np.concatenate(value) for name, value in parts.items() if value}
    chosen = Selection(*(joined[name] for name in Selection._fields))

    _, code = lr_check(coarse, chosen.disp16, chosen.dint, chosen.code,
                       joined["found"], joined["d_right"])
    valid = code < CODE_FIRST_INVALID
    level = np.where(valid, 2 * chosen.kstar, 0)
    start = guide_starts(level, valid, desc.default_start)
    guide = guide_pixels(start, chosen.dint, code)
    return CoarsePass(coarse, left, left_flag, right, right_flag, chosen, joined["found"],
                      joined["d_right"], code, level, start, guide, joined.get("sums"),
                      joined.get("invalid"))


def fine_pass(desc: Desc, left_rect: Rectified, right_rect: Rectified, starts,
              keep: bool = False) -> dict:
    """Fine pass of a 384-level job with window starts s(x, y) (H x W).

    Costs, path costs and sums are kept over all 384 absolute levels, with
    ABSENT outside each pixel's window. Returns the selection with dint =
    DMIN + a*, the right-view winners, the checked 1/8-pixel fields and
    codes, the map and, with keep set, the costs, invalid mask, path costs
    and sums.
    """
    height, width = desc.height, desc.width
    starts = np.asarray(starts, np.int64)
    left_census = census(left_rect.pix)
    right_census = census(right_rect.pix)
    strip = max(1, STRIP_ELEMENTS // (width * WIDE_LEVELS))

    names = Selection._fields + ("found", "d_right", "cost", "invalid", "paths", "sums")
    parts = {name: [] for name in names}
    above = None
    for y0 in range(0, height, strip):
        y1 = min(y0 + strip, height)
        cost, invalid = cost_volume(desc, left_rect.pix, left_rect.flag, right_rect.pix,
                                    right_rect.flag, rows=(y0, y1), left_census=left_census,
                                    right_census=right_census, levels=WIDE_LEVELS)
        window = window_mask(starts[y0:y1])
        sums, paths, above = _aggregate(desc, cost, invalid, left_rect.pix, y0, above,
                                        keep_paths=keep, window=window)
        usable = invalid | ~window
        chosen = select_detail(desc, sums, usable, left_rect.flag[y0:y1])
        found, d_right = right_winners(desc, sums, usable)
        for name, value in zip(Selection._fields, chosen):
            parts[name].append(value)
        parts["found"].append(found)
        parts["d_right"].append(d_right)
        if keep:
            parts["cost"].append(cost)
            parts["invalid"].append(invalid)
            parts["paths"].append(paths)
            parts["sums"].append(sums)
        del cost, window, usable
    joined = {name: np.concatenate(value, axis=1 if name == "paths" else 0)
              for name, value in parts.items() if value}
    chosen = Selection(*(joined[name] for name in Selection._fields))

    field, code = lr_check(desc, eighth_field(chosen.disp16), chosen.dint, chosen.code,
                           joined["found"], joined["d_right"])
    out = dict(joined, selection=chosen, field=field, code=code,
               map=pack_map(median(desc, field, code), code))
    return out


def run_images(desc: Desc, left, right, lmesh, rmesh, keep: bool = False,
               records: np.ndarray = None, guide=None) -> JobResult:
    """Process one job from arrays. The descriptor must pass the check.

    The cost volume is built and aggregated in strips of rows, carrying the
    upper paths from strip to strip, because a full frame does not fit in
    memory at once. keep holds on to the sums and the invalid mask, and in
    eight-path mode to every intermediate of the reverse pass as well.

    An eight-path job writes records from its reverse pass. records, when
    given, replaces what the forward pass reads back, as if the scratch
    region had been changed between the passes.

    A 384-level job goes to run_coarse_fine, which takes guide in the same
    way.
    """
    if desc.coarse_fine:
        return run_coarse_fine(desc, left, right, lmesh, rmesh, keep, guide)
    height, width = desc.height, desc.width
    eight = bool(desc.eight_path)
    reverse = reverse_pass(desc, left, right, lmesh, rmesh, keep) if eight else None
    if eight:
        used = reverse["records"] if records is None else np.asarray(records, np.uint8)
    left_rect = rectify(desc, left, lmesh)
    right_rect = rectify(desc, right, rmesh)
    left_census = census(left_rect.pix)
    right_census = census(right_rect.pix)
    strip = _strip_rows(desc)

    extra = ("found", "d_right", "sums", "invalid", "expanded", "sums_forward")
    parts = {name: [] for name in Selection._fields + extra}
    above = None
    for y0 in range(0, height, strip):
        y1 = min(y0 + strip, height)
        cost, invalid = cost_volume(desc, left_rect.pix, left_rect.flag, right_rect.pix, right_rect.flag,
                                    rows=(y0, y1), left_census=left_census,
                                    right_census=right_census)
        sums, _, above = _aggregate(desc, cost, invalid, left_rect.pix, y0, above)
        del cost
        if eight:
            expanded = expand_records(used[y0:y1], desc.levels)
            if keep:
                parts["sums_forward"].append(sums)
                parts["expanded"].append(expanded.astype(np.int16))
            sums = sums + expanded
        chosen = select_detail(desc, sums, invalid, left_rect.flag[y0:y1])
        found, d_right = right_winners(desc, sums, invalid)
        for name, value in zip(Selection._fields, chosen):
            parts[name].append(value)
        parts["found"].append(found)
        parts["d_right"].append(d_right)
        if keep:
            parts["sums"].append(sums)
            parts["invalid"].append(invalid)
    joined = {name: np.concatenate(value) for name, value in parts.items() if value}
    chosen = Selection(*(joined[name] for name in Selection._fields))

    disp16, code = lr_check(desc, chosen.disp16, chosen.dint, chosen.code,
                            joined["found"], joined["d_right"])
    filtered = median(desc, disp16, code)
    out_map = pack_map(filtered, code)
    result = JobResult(
        desc=desc, status=Status(desc.tag, CAUSE_OK, eight_path=desc.eight_path), map=out_map,
        hist=histogram(out_map), crc_left=crc32(left_rect.pix.tobytes()),
        crc_right=crc32(right_rect.pix.tobytes()), crc_map=crc_of_map(out_map),
        left=left_rect, right=right_rect, selection=chosen, found=joined["found"],
        d_right=joined["d_right"], disp_checked=disp16, code=code,
        sums=joined.get("sums"), invalid=joined.get("invalid"))
    if eight:
        result.records = reverse["records"]
        result.rec_write_sum = record_sum(reverse["records"])
        result.rec_read_sum = (result.rec_write_sum if records is None else record_sum(used))
        if result.rec_read_sum != result.rec_write_sum:
            result.status.rec_mismatch = 1
            result.status.corrupt = 1
        result.left_rev = reverse["left"]
        result.right_rev = reverse["right"]
        result.cost_rev = reverse.get("cost")
        result.invalid_rev = reverse.get("invalid")
        result.sums_rev = reverse.get("sums")
        result.expanded = joined.get("expanded")
        result.sums_forward = joined.get("sums_forward")
    return result


def run_coarse_fine(desc: Desc, left, right, lmesh, rmesh, keep: bool = False,
                    guide=None) -> JobResult:
    """Process one 384-level job from arrays. The descriptor must pass the check.

    guide, when given, replaces the guide rows that the fine pass reads back:
    one array (H/2, W/2) for both lanes, or a pair (lane A, lane B) for
    damage that only one lane receives. The read sums then cover what each
    lane read.
    """
    left_rect = rectify(desc, left, lmesh)
    right_rect = rectify(desc, right, rmesh)
    coarse = coarse_pass(desc, left_rect, right_rect, keep)
    if guide is None:
        lane_a = lane_b = coarse.guide
    elif isinstance(guide, (tuple, list)):
        lane_a, lane_b = (np.asarray(value, np.uint16) for value in guide)
    else:
        lane_a = lane_b = np.asarray(guide, np.uint16)
    starts = window_starts(lane_a, lane_b)
    fine = fine_pass(desc, left_rect, right_rect, starts, keep)

    out_map = fine["map"]
    status = Status(desc.tag, CAUSE_OK, coarse_fine=1)
    result = JobResult(
        desc=desc, status=status, map=out_map, hist=histogram(out_map),
        crc_left=crc32(left_rect.pix.tobytes()), crc_right=crc32(right_rect.pix.tobytes()),
        crc_map=crc_of_map(out_map), left=left_rect, right=right_rect,
        selection=fine["selection"], found=fine["found"], d_right=fine["d_right"],
        disp_checked=fine["field"], code=fine["code"], sums=fine.get("sums"),
        invalid=fine.get("invalid"), coarse=coarse, guide=coarse.guide, starts=starts,
        cost=fine.get("cost"), paths=fine.get("paths"))
    result.guide_write_sum = guide_sum(coarse.guide)
    result.guide_read_sums = (guide_sum(lane_a), guide_sum(lane_b))
    if any(value != result.guide_write_sum for value in result.guide_read_sums):
        status.guide_mismatch = 1
        status.corrupt = 1
    return result


def read_guide(desc: Desc, memory: Memory) -> np.ndarray:
    """Guide rows (H/2, W/2) as they stand in the scratch region."""
    rows = memory.read_rows(desc.scratch_base, desc.scratch_stride, desc.height // 2,
                            GUIDE_BYTES * (desc.width // 2))
    return rows.view("<u2").astype(np.uint16)


def write_guide(desc: Desc, memory: Memory, guide: np.ndarray) -> None:
    rows = np.ascontiguousarray(np.asarray(guide, np.uint16).astype("<u2")).view(np.uint8)
    memory.write_rows(desc.scratch_base, desc.scratch_stride, rows)


def guide_status(result: JobResult, lane_a, lane_b=None) -> Status:
    """Status of a 384-level job whose guide rows read back as lane_a and lane_b.

    Only the status follows the damage. The map that the damaged window
    starts give comes from run_images with guide set.
    """
    status = dataclasses.replace(result.status)
    if result.status.cause != CAUSE_OK or not result.desc.coarse_fine:
        return status
    lane_b = lane_a if lane_b is None else lane_b
    if any(guide_sum(value) != result.guide_write_sum for value in (lane_a, lane_b)):
        status.guide_mismatch = 1
        status.corrupt = 1
    return status


def read_records(desc: Desc, memory: Memory) -> np.ndarray:
    """Records (H, W, 16) as they stand in the scratch region."""
    rows = memory.read_rows(desc.scratch_base, desc.scratch_stride, desc.height,
                            REC_BYTES * desc.width)
    return rows.reshape(desc.height, desc.width, REC_BYTES)


def write_records(desc: Desc, memory: Memory, records: np.ndarray) -> None:
    rows = np.ascontiguousarray(records, np.uint8).reshape(desc.height, REC_BYTES * desc.width)
    memory.write_rows(desc.scratch_base, desc.scratch_stride, rows)


def damaged_status(result: JobResult, records: np.ndarray) -> Status:
    """Status of an eight-path job whose scratch records read back as records.

    The read sum covers the records at the addresses of the pixels that use
    them, so swapped or moved records count with the new coordinates.
    """
    status = dataclasses.replace(result.status)
    if result.status.cause != CAUSE_OK or not result.desc.eight_path:
        return status
    if record_sum(records) != result.rec_write_sum:
        status.rec_mismatch = 1
        status.corrupt = 1
    return status


def run_job(desc: Desc, memory: Memory, features: int = FEATURES_ALL,
            write: bool = True, keep: bool = False) -> JobResult:
    """Run one job against a memory image, writing map and histogram back.

    An eight-path job also leaves its records in the scratch region, and a
    384-level job its guide rows.
    """
    if not check_descriptor(desc, features):
        return JobResult(desc=desc, status=Status(desc.tag, CAUSE_BAD_DESC,
                                                  eight_path=desc.eight_path,
                                                  coarse_fine=desc.coarse_fine))
    result = run_images(desc, *read_inputs(desc, memory), keep=keep)
    if write:
        if desc.eight_path:
            write_records(desc, memory, result.records)
        if desc.coarse_fine:
            write_guide(desc, memory, result.guide)
        memory.write_rows(desc.map_base, desc.map_stride, result.map.astype("<u2").view(np.uint8))
        memory.write(desc.hist_base, result.hist.astype("<u4").tobytes())
    return result


# Input helpers, re-exported for the generators
identity_mesh = _inputs.identity_mesh
shifted_mesh = _inputs.shifted_mesh
rotated_mesh = _inputs.rotated_mesh
zoom_mesh = _inputs.zoom_mesh
barrel_mesh = _inputs.barrel_mesh
outside_mesh = _inputs.outside_mesh
far_column_mesh = _inputs.far_column_mesh
spread_mesh = _inputs.spread_mesh
random_mesh = _inputs.random_mesh
Scene = _inputs.Scene
plane_scene = _inputs.plane_scene
flat_scene = _inputs.flat_scene
left_edge_scene = _inputs.left_edge_scene
constant_scene = _inputs.constant_scene
