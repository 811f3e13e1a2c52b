#!/usr/bin/env python3
"""Path-sum vectors for the cnk_sel bench, with expected winners from the reference model."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import cnk_model  # noqa: E402

# Sizes of the bench arrays in dv/tb/tb_sel.sv
MAX_BENCH_PIXELS = 32768
MAX_BENCH_ELEMENTS = 3_000_000

SUM_MAX = (1 << 11) - 1
# Forward sum plus expanded reverse sum of an eight-path job
WIDE_SUM_MAX = 2 * SUM_MAX
# Confidence margin without a second cost in eight-path jobs
WIDE_MARGIN = (1 << 12) - 1
GROUP = cnk_model.GROUP_DISP
NEVER = 1 << 20
# Fine pass of a 384-level job
WIDE_GROUPS = 6
WIDE_LEVELS = WIDE_GROUPS * GROUP
WIDE_DMIN_MAX = 128
START_MAX = WIDE_GROUPS - 3

ENABLES = ("subpix_en", "uniq_en", "lr_en", "median_en", "conf_en")
FEATURE_FIELDS = ENABLES + ("uniq_ratio", "lr_thresh", "conf_shift")
CONFIG_FIELDS = ("width", "height", "dmin", "groups") + FEATURE_FIELDS


def hex_lines(values, digits):
    table = np.array([f"{value:0{digits}x}\n" for value in range(16 ** digits)])
    return "".join(table[np.asarray(values, np.int64).ravel()])


class Volume:
    """Sums, invalid mask and left flags of one job, built up by the planters."""

    def __init__(self, desc, rng, starts=None):
        self.desc = desc
        self.rng = rng
        self.levels = desc.levels
        # Fine pass of a 384-level job: levels are counted from each pixel's
        # window start, and level r of pixel (y, x) is absolute level 64 s + r
        self.starts = np.zeros((desc.height, desc.width), np.int64) if starts is None else starts
        self.span = WIDE_LEVELS if starts is not None else self.levels
        self.row = 0
        shape = (desc.height, desc.width, self.levels)
        self.sums = np.zeros(shape, np.int64)
        self.invalid = np.zeros(shape, bool)
        self.lflag = np.zeros(shape[:2], bool)
        self.planted = np.zeros(shape[:2], bool)
        self.top = WIDE_SUM_MAX if getattr(desc, "eight_path", 0) else SUM_MAX
        self.high_rows = np.zeros(desc.height, bool)

    def scale(self, value):
        """A four-path sum level moved to the same place in this job's sum range."""
        return value * self.top // SUM_MAX

    def edge_valid(self, x, k):
        return x - (self.desc.dmin + GROUP * int(self.starts[self.row, x]) + k) >= 0

    def relative(self, y, x, a):
        """Level of absolute level a in the window of (y, x), or None."""
        r = a - GROUP * int(self.starts[y, x])
        return r if 0 <= r < self.levels else None

    def fill(self, y, x, low, high):
        """Every level of a pixel random in [low, high]."""
        low = int(min(max(low, 0), self.top))
        high = int(min(max(high, low), self.top))
        self.sums[y, x] = self.rng.integers(low, high + 1, self.levels)

    def put(self, y, x, k, value):
        self.sums[y, x, k] = min(self.top, max(0, int(value)))

    def keep_valid(self, y, x, levels):
        for k in levels:
            self.invalid[y, x, k] = False


# Background sums
def background(vol, style):
    rng = vol.rng
    height, width, levels = vol.sums.shape
    k = np.arange(levels)
    styles = ["random", "valley", "low"] if style == "mixed" else [style]
    # Eight-path jobs also get pixels and whole rows whose every sum is above
    # the 11-bit range, the rows so that right-view winners lie there too
    wide = vol.top > SUM_MAX and style in ("mixed", "low")
    if wide:
        styles.append("high")
        vol.high_rows = rng.random(height) < 0.3
    for y in range(height):
        for x in range(width):
            kind = styles[int(rng.integers(0, len(styles)))]
            if wide and vol.high_rows[y]:
                kind = "high"
            if kind == "random":
                vol.sums[y, x] = rng.integers(0, vol.top + 1, levels)
            elif kind == "valley":
                centre = int(rng.integers(0, levels))
                slope = int(rng.integers(1, 24))
                base = int(rng.integers(0, vol.scale(900)))
                noise = rng.integers(0, int(rng.integers(1, 40)) + 1, levels)
                vol.sums[y, x] = np.minimum(vol.top, base + slope * np.abs(k - centre) + noise)
            elif kind == "low":
                top = int(rng.integers(0, 3))
                level = int(rng.integers(0, vol.scale(2000)))
                vol.sums[y, x] = level + rng.integers(0, top + 1, levels)
            elif kind == "high":
                base = int(rng.integers(SUM_MAX + 1, vol.top - 64))
                vol.sums[y, x] = base + rng.integers(0, int(rng.integers(1, 64)) + 1, levels)
            elif kind == "constant":
                vol.sums[y, x] = int(rng.choice([0, 1, int(rng.integers(0, vol.top + 1)), vol.top]))
            else:
                raise SystemExit(f"unknown background {kind}")


# Invalid masks
def mask(vol, style, flag_rate):
    """Edge rule of the cost volume with flagged pixels, or a mask drawn at random."""
    rng = vol.rng
    desc = vol.desc
    height, width, levels = vol.sums.shape
    if style == "random":
        rate = rng.choice([0.0, 0.05, 0.3, 0.7, 0.97, 1.0], (height, width))
        vol.invalid = rng.random((height, width, levels)) < rate[..., None]
    else:
        left_flag = rng.random((height, width)) < flag_rate
        right_flag = rng.random((height, width)) < flag_rate
        if vol.span > levels:
            vol.invalid = window_invalid(desc, vol.starts, left_flag, right_flag)
        else:
            vol.invalid = cnk_model.invalid_mask(desc, left_flag, right_flag)
        vol.lflag = left_flag
    # A flagged left pixel has no valid level, as cnk_dsi marks it
    vol.invalid[vol.lflag] = True


def window_invalid(desc, starts, left_flag, right_flag):
    """Invalid levels of the fine pass, level r of a pixel being 64 s + r."""
    height, width = left_flag.shape
    invalid = np.zeros((height, width, desc.levels), bool)
    for y in range(height):
        for x in range(width):
            for r in range(desc.levels):
                right = x - desc.dmin - GROUP * int(starts[y, x]) - r
                invalid[y, x, r] = right < 0 or left_flag[y, x] or right_flag[y, right]
    return invalid


def draw_starts(rng, height, width, style):
    """Window starts of the fine pass, per pixel or per 2x2 block as the guide gives them."""
    if style == "pixel":
        return rng.integers(0, START_MAX + 1, (height, width))
    blocks = rng.integers(0, START_MAX + 1, ((height + 1) // 2, (width + 1) // 2))
    return np.repeat(np.repeat(blocks, 2, axis=0), 2, axis=1)[:height, :width]


def absolute(starts, sums, invalid):
    """A window-relative volume spread over the 384 absolute levels.

    Levels outside a pixel's window are invalid there and hold random sums,
    which must never reach a result.
    """
    height, width, levels = sums.shape
    rng = np.random.default_rng(int(sums.sum()) & 0xFFFF)
    wide_sums = rng.integers(0, SUM_MAX + 1, (height, width, WIDE_LEVELS))
    wide_invalid = np.ones((height, width, WIDE_LEVELS), bool)
    for y in range(height):
        for x in range(width):
            low = GROUP * int(starts[y, x])
            wide_sums[y, x, low:low + levels] = sums[y, x]
            wide_invalid[y, x, low:low + levels] = invalid[y, x]
    return wide_sums, wide_invalid


def spec_right_winners(desc, sums, invalid):
    """Right-view winners worked candidate by candidate from the specification."""
    height, width, levels = sums.shape
    found = np.zeros((height, width), bool)
    d_right = np.zeros((height, width), np.int64)
    for y in range(height):
        for right in range(width):
            best, level = NEVER, None
            for a in range(levels):
                x = right + desc.dmin + a
                if x > width - 1:
                    break
                if not invalid[y, x, a] and sums[y, x, a] < best:
                    best, level = int(sums[y, x, a]), a
            if level is not None:
                found[y, right] = True
                d_right[y, right] = desc.dmin + level
    return found, d_right


# Planters: each shapes one pixel into a corner and returns False when the
# pixel cannot hold it (too near the left edge or a range too small).
def plant_uniq_boundary(vol, y, x):
    rng = vol.rng
    choices = [k for k in (63, 64, 127, 128) if k < vol.levels]
    kstar = int(rng.choice(choices))
    neighbours = [k for k in (kstar - 1, kstar + 1) if 0 <= k < vol.levels]
    seconds = [k for k in (kstar - 2, kstar + 2) if 0 <= k < vol.levels]
    needed = [kstar] + neighbours + seconds
    if not vol.edge_valid(x, max(needed)):
        return False
    ratio = vol.desc.uniq_ratio
    best = int(rng.integers(0, vol.scale(1000)))
    threshold = -(-(16 + ratio) * best // 16)
    second = min(vol.top, max(best, threshold + int(rng.integers(-2, 3))))
    vol.fill(y, x, second, vol.top)
    vol.keep_valid(y, x, needed)
    vol.put(y, x, kstar, best)
    for k in neighbours:
        vol.put(y, x, k, best + int(rng.integers(1 if k < kstar else 0, 5)))
    for k in seconds:
        vol.put(y, x, k, second + int(rng.integers(0, 2)))
    vol.put(y, x, int(rng.choice(seconds)), second)
    return True


def plant_later_group(vol, y, x):
    rng = vol.rng
    groups = vol.levels // GROUP
    if groups < 2:
        return False
    group = int(rng.integers(1, groups))
    offset = int(rng.choice([0, 0, 1, int(rng.integers(2, GROUP))]))
    kstar = GROUP * group + offset
    early_choices = [kstar - 1, kstar - 2, int(rng.integers(0, GROUP * group))]
    early = int(rng.choice([k for k in early_choices if k < GROUP * group]))
    far = [k for k in range(GROUP * group) if abs(k - kstar) > 1 and k != early]
    third = int(rng.choice(far))
    if not vol.edge_valid(x, max(kstar + 1, early, third)):
        return False
    best = int(rng.integers(0, vol.scale(1500)))
    step = int(rng.integers(1, 30))
    vol.fill(y, x, best + 4 * step + 1, vol.top)
    vol.keep_valid(y, x, [kstar, early, third])
    vol.put(y, x, kstar, best)
    vol.put(y, x, early, best + step)
    vol.put(y, x, third, best + step + int(rng.integers(0, 2 * step + 1)))
    # Sometimes a far level in the winner's own group, above the early ones
    if rng.random() < 0.5:
        own = [k for k in range(GROUP * group, min(vol.levels, GROUP * (group + 1)))
               if abs(k - kstar) > 1]
        if own:
            vol.put(y, x, int(rng.choice(own)), best + 3 * step)
    return True


def plant_neighbours_only(vol, y, x):
    rng = vol.rng
    kstar = int(rng.choice([int(rng.integers(0, vol.levels)), 0, 63, 64, vol.levels - 1]))
    if kstar >= vol.levels:
        return False
    shape = int(rng.integers(0, 3))
    levels = {0: [kstar - 1, kstar, kstar + 1], 1: [kstar, kstar + 1], 2: [kstar - 1, kstar]}[shape]
    levels = [k for k in levels if 0 <= k < vol.levels]
    if not vol.edge_valid(x, max(levels)):
        return False
    best = int(rng.integers(0, vol.top - 20))
    vol.invalid[y, x] = True
    vol.fill(y, x, 0, vol.top)
    vol.keep_valid(y, x, levels)
    for k in levels:
        vol.put(y, x, k, best + (0 if k == kstar else int(rng.integers(1 if k < kstar else 0, 20))))
    return True


def plant_single_level(vol, y, x):
    rng = vol.rng
    kstar = int(rng.choice([int(rng.integers(0, vol.levels)), 0, 63, 64, 127, 128,
                            vol.levels - 1]))
    if kstar >= vol.levels or not vol.edge_valid(x, kstar):
        return False
    vol.invalid[y, x] = True
    vol.fill(y, x, 0, vol.top)
    vol.keep_valid(y, x, [kstar])
    return True


def plant_ratio(vol, y, x):
    rng = vol.rng
    ratio = vol.desc.uniq_ratio
    kstar = int(rng.integers(0, vol.levels))
    far = [k for k in range(vol.levels) if abs(k - kstar) > 1]
    where = int(rng.choice(far))
    if not vol.edge_valid(x, max(kstar + 1, where)):
        return False
    top = vol.top * 16 // (16 + ratio)
    kind = int(rng.integers(0, 4))
    if kind < 2:
        multiple = int(rng.integers(0, top // 16 + 1))
        best = 16 * multiple
        second = (16 + ratio) * multiple - kind
    elif kind == 2:
        best = int(rng.integers(0, top + 1))
        second = -(-(16 + ratio) * best // 16) - int(rng.integers(0, 2))
    else:
        best = int(rng.choice([0, top]))
        second = best + int(rng.integers(0, 3))
    second = min(vol.top, max(best, second))
    vol.fill(y, x, second, vol.top)
    vol.keep_valid(y, x, [kstar, where])
    vol.put(y, x, kstar, best)
    for k in (kstar - 1, kstar + 1):
        if 0 <= k < vol.levels:
            vol.put(y, x, k, best + int(rng.integers(1 if k < kstar else 0, 6)))
    vol.put(y, x, where, second)
    return True


def _fit(vol, y, x, kstar, below, above, best):
    """k* with c0 = best + below and c2 = best + above, every other level above best."""
    if not 1 <= kstar <= vol.levels - 2 or not vol.edge_valid(x, kstar + 1):
        return False
    vol.fill(y, x, best + 1, vol.top)
    vol.keep_valid(y, x, [kstar - 1, kstar, kstar + 1])
    vol.put(y, x, kstar, best)
    vol.put(y, x, kstar - 1, min(vol.top, best + below))
    vol.put(y, x, kstar + 1, min(vol.top, best + above))
    return True


def plant_fit_boundary(vol, y, x):
    rng = vol.rng
    kstar = int(rng.choice([63, 64, 127, 128, 1, vol.levels - 2]))
    best = int(rng.integers(0, vol.scale(1800)))
    room = vol.top - best
    scale = int(rng.choice([10, 100, room]))
    return _fit(vol, y, x, kstar, int(rng.integers(1, scale + 1)),
                int(rng.integers(0, scale + 1)), best)


def plant_fit_floor(vol, y, x):
    rng = vol.rng
    kstar = int(rng.integers(1, vol.levels - 1))
    best = int(rng.integers(0, vol.scale(1500)))
    for _ in range(20):
        below = int(rng.integers(1, 200))
        above = int(rng.integers(below + 1, 500))
        den = below + above
        if (16 * (below - above) + den) % (2 * den):
            break
    return _fit(vol, y, x, kstar, below, above, best)


def plant_fit_extremes(vol, y, x):
    rng = vol.rng
    kstar = int(rng.integers(1, vol.levels - 1))
    kind = int(rng.integers(0, 6))
    if kind == 0:
        # c2 equal to c1 gives +8
        best = int(rng.integers(0, vol.scale(2000)))
        return _fit(vol, y, x, kstar, int(rng.integers(1, vol.top - best + 1)), 0, best)
    if kind == 1:
        # c2 - c1 above 31 (c0 - c1) gives -8
        below = int(rng.integers(1, 40))
        best = int(rng.integers(0, vol.top - 32 * below))
        return _fit(vol, y, x, kstar, below,
                    int(rng.integers(31 * below + 1, vol.top - best + 1)), best)
    if kind == 2:
        return _fit(vol, y, x, kstar, vol.top, vol.top, 0)
    if kind == 3:
        return _fit(vol, y, x, kstar, vol.top, 1, 0)
    if kind == 4:
        return _fit(vol, y, x, kstar, 1, vol.top, 0)
    # One neighbour invalid, so there is no fit
    if not _fit(vol, y, x, kstar, int(rng.integers(1, 50)), int(rng.integers(0, 50)),
                int(rng.integers(0, vol.scale(1900)))):
        return False
    vol.invalid[y, x, kstar + int(rng.choice([-1, 1]))] = True
    return True


def plant_fit_ends(vol, y, x):
    rng = vol.rng
    kstar = int(rng.choice([0, vol.levels - 1]))
    if not vol.edge_valid(x, kstar):
        return False
    best = int(rng.integers(0, vol.scale(1900)))
    vol.fill(y, x, best + 1, vol.top)
    near = kstar + (1 if kstar == 0 else -1)
    vol.keep_valid(y, x, [kstar, near])
    vol.put(y, x, kstar, best)
    vol.put(y, x, near, best + int(rng.integers(1, 5)))
    return True


def plant_margin(vol, y, x):
    rng = vol.rng
    shift = vol.desc.conf_shift
    kstar = int(rng.integers(0, vol.levels))
    far = [k for k in range(vol.levels) if abs(k - kstar) > 1]
    where = int(rng.choice(far))
    if not vol.edge_valid(x, max(kstar + 1, where)):
        return False
    step = int(rng.integers(1, 9))
    margin = min(vol.top, max(0, (step << shift) - int(rng.integers(0, 2))))
    best = int(rng.integers(0, vol.top - margin + 1))
    vol.fill(y, x, best + margin, vol.top)
    vol.keep_valid(y, x, [kstar, where])
    vol.put(y, x, kstar, best)
    for k in (kstar - 1, kstar + 1):
        if 0 <= k < vol.levels:
            low = 1 if k < kstar else 0
            vol.put(y, x, k, best + int(rng.integers(low, max(low, margin) + 1)))
    vol.put(y, x, where, best + margin)
    return True


def plant_left_tie(vol, y, x):
    rng = vol.rng
    count = int(rng.integers(2, 5))
    tied = sorted(int(k) for k in rng.choice(vol.levels, count, replace=False))
    if not vol.edge_valid(x, tied[-1]):
        return False
    best = int(rng.integers(0, vol.scale(2000)))
    vol.fill(y, x, best, best + int(rng.integers(0, 10)))
    vol.keep_valid(y, x, tied)
    for k in tied:
        vol.put(y, x, k, best)
    return True


def plant_right_tie(vol, y, x):
    """Equal sums on several candidates of one right pixel, each at its own left pixel."""
    rng = vol.rng
    right = x
    ks = [k for k in range(vol.span) if right + vol.desc.dmin + k < vol.desc.width
          and vol.relative(y, right + vol.desc.dmin + k, k) is not None]
    if len(ks) < 2:
        return False
    tied = rng.choice(ks, min(len(ks), int(rng.integers(2, 4))), replace=False)
    value = int(rng.choice([0, int(rng.integers(0, 40))]))
    if vol.high_rows[y]:
        value += SUM_MAX + 1
    for k in tied:
        left = right + vol.desc.dmin + int(k)
        level = vol.relative(y, left, int(k))
        vol.invalid[y, left, level] = False
        vol.sums[y, left, level] = value
        vol.planted[y, left] = True
    return True


def plant_lr_offset(vol, y, x):
    """A left winner whose right pixel is won by a disparity 0 to 4 levels away."""
    rng = vol.rng
    desc = vol.desc
    kstar = int(rng.integers(0, vol.levels - 4))
    step = int(rng.integers(0, 5))
    level = GROUP * int(vol.starts[y, x]) + kstar
    right = x - desc.dmin - level
    other = right + desc.dmin + level + step
    if right < 0 or other >= desc.width or vol.planted[y, other] or step == 0:
        return False
    other_level = vol.relative(y, other, level + step)
    if other_level is None:
        return False
    best = int(rng.integers(20, vol.scale(1500)))
    vol.fill(y, x, best + 40, vol.top)
    vol.keep_valid(y, x, [kstar])
    vol.put(y, x, kstar, best)
    vol.invalid[y, other, other_level] = False
    vol.sums[y, other, other_level] = best - int(rng.integers(1, 20))
    vol.planted[y, other] = True
    return True


PLANTERS = {
    "uniq_boundary": plant_uniq_boundary,
    "later_group": plant_later_group,
    "neighbours_only": plant_neighbours_only,
    "single_level": plant_single_level,
    "ratio": plant_ratio,
    "fit_boundary": plant_fit_boundary,
    "fit_floor": plant_fit_floor,
    "fit_extremes": plant_fit_extremes,
    "fit_ends": plant_fit_ends,
    "margin": plant_margin,
    "left_tie": plant_left_tie,
    "right_tie": plant_right_tie,
    "lr_offset": plant_lr_offset,
}

# Per case: background, mask, planters and the corners that must be present
CASES = {
    "random": ("mixed", "edge", [], {}),
    "random_mask": ("mixed", "random", ["single_level", "neighbours_only"],
                    {"no_match": 1, "single_level": 1, "valid": 1}),
    "uniq_boundary": ("mixed", "edge", ["uniq_boundary"],
                      {"kstar_63": 2, "kstar_64": 2, "unique_code": 4, "unique_near_miss": 4,
                       "second_beyond_neighbour": 8}),
    "later_group": ("mixed", "edge", ["later_group"],
                    {"second_in_earlier_group": 10, "earlier_best_adjacent": 4}),
    "neighbours_only": ("mixed", "edge", ["neighbours_only"], {"no_second_multi": 10}),
    "single_level": ("mixed", "edge", ["single_level"], {"single_level": 10}),
    "ratio": ("mixed", "edge", ["ratio"], {"ratio_equal": 8}),
    "fit_boundary": ("mixed", "edge", ["fit_boundary"],
                     {"fit_at_63": 2, "fit_at_64": 2, "fit": 20}),
    "fit_floor": ("mixed", "edge", ["fit_floor"], {"floor_differs": 10}),
    "fit_extremes": ("mixed", "edge", ["fit_extremes"],
                     {"offset_plus_8": 4, "offset_minus_8": 4, "fit_den_large": 2,
                      "no_fit_missing_neighbour": 2}),
    "fit_ends": ("mixed", "edge", ["fit_ends"], {"kstar_0": 2, "kstar_last": 2}),
    "margin": ("mixed", "edge", ["margin", "neighbours_only"],
               {"no_second_multi": 4, "conf_below_max": 4}),
    "ties": ("low", "edge", ["left_tie", "right_tie"],
             {"left_tie": 20, "right_tie": 10}),
    "constant": ("constant", "edge", [], {"left_tie": 20, "right_tie": 10}),
    "right_ties": ("mixed", "edge", ["right_tie"], {"right_tie": 10, "right_found": 1}),
    "lr": ("mixed", "edge", ["lr_offset"], {}),
}


# Corners that each case must hold in the fine pass of a 384-level job, where
# every start appears and the right-view winners reach past level 191
FINE_NEEDS = {"start_0": 1, "start_1": 1, "start_2": 1, "start_3": 1, "right_above_191": 1}
FINE_CASES = {
    "random": dict(FINE_NEEDS, valid=1),
    "ties": dict(FINE_NEEDS, left_tie=20, tie_out_of_order=10, right_tie=10),
    "right_ties": dict(FINE_NEEDS, right_tie=10),
    "uniq_boundary": dict(FINE_NEEDS, unique_code=4, second_issued_earlier=4),
    "later_group": dict(FINE_NEEDS, second_issued_earlier=10),
    "fit_boundary": dict(FINE_NEEDS, fit=20, fit_across_groups=8),
    "fit_ends": dict(FINE_NEEDS, winner_at_window_end=8),
    "fit_extremes": dict(FINE_NEEDS, fit=10),
    "margin": dict(FINE_NEEDS, valid=1),
    "random_mask": dict(FINE_NEEDS, valid=1),
    "lr": dict(FINE_NEEDS, valid=1),
}

def build(desc, case, rng, plant_rate=0.6, flag_rate=0.03, starts=None):
    """Sums, invalid mask and left flags of one job for a case."""
    style, mask_style, planters, _ = CASES[case]
    vol = Volume(desc, rng, starts)
    background(vol, style)
    mask(vol, mask_style, flag_rate)
    if planters:
        height, width = desc.height, desc.width
        order = rng.permutation(height * width)
        for index in order[:int(plant_rate * height * width)]:
            y, x = divmod(int(index), width)
            if vol.lflag[y, x] or vol.planted[y, x]:
                continue
            vol.row = y
            name = planters[int(rng.integers(0, len(planters)))]
            if PLANTERS[name](vol, y, x):
                vol.planted[y, x] = True
    vol.invalid[vol.lflag] = True
    return vol.sums, vol.invalid, vol.lflag


def spec_select(desc, sums, invalid, lflag):
    """Selection and codes worked pixel by pixel from the specification's text.

    Written apart from the reference model so that eight-path jobs, whose
    12-bit sums and 4095 margin the model may not know, have expected values
    too. Pixels with no valid level get k* 0 and NEVER for both costs.
    """
    height, width, levels = sums.shape
    no_second = WIDE_MARGIN if desc.eight_path else SUM_MAX
    fields = {name: np.zeros((height, width), np.int64)
              for name in ("disp16", "dint", "code", "kstar", "best", "second")}
    has_second = np.zeros((height, width), bool)
    for y in range(height):
        for x in range(width):
            row = sums[y, x].tolist()
            usable = [not flag for flag in invalid[y, x].tolist()]
            valid = [k for k in range(levels) if usable[k]]
            kstar, best, second = 0, NEVER, NEVER
            if valid:
                best = min(row[k] for k in valid)
                kstar = next(k for k in valid if row[k] == best)
                others = [row[k] for k in valid if abs(k - kstar) > 1]
                if others:
                    second = min(others)
            found_second = second < NEVER

            # Codes in priority order
            if lflag[y, x]:
                code = cnk_model.CODE_OUTSIDE
            elif not valid:
                code = cnk_model.CODE_NO_MATCH
            elif desc.uniq_en and found_second and 16 * second < (16 + desc.uniq_ratio) * best:
                code = cnk_model.CODE_UNIQUE
            elif desc.conf_en:
                margin = second - best if found_second else no_second
                code = min(7, margin >> desc.conf_shift)
            else:
                code = 0

            # Sub-pixel offset, floor division as written
            dint = desc.dmin + kstar if valid else 0
            offset = 0
            if (desc.subpix_en and valid and 1 <= kstar <= levels - 2 and usable[kstar - 1]
                    and usable[kstar + 1]):
                c0, c1, c2 = row[kstar - 1], best, row[kstar + 1]
                den = c0 + c2 - 2 * c1
                if den != 0:
                    offset = (16 * (c0 - c2) + den) // (2 * den)
            fields["disp16"][y, x] = 16 * dint + offset if code < 8 else 0
            fields["dint"][y, x] = dint
            fields["code"][y, x] = code
            fields["kstar"][y, x] = kstar
            fields["best"][y, x] = best
            fields["second"][y, x] = second
            has_second[y, x] = found_second
    return cnk_model.Selection(has_second=has_second, **fields)


def corners(desc, sums, invalid, lflag, chosen):
    """Counts of every corner that a case can ask for."""
    found, d_right = cnk_model.right_winners(desc, sums, invalid)
    masked = np.where(invalid, NEVER, np.asarray(sums, np.int64))
    levels = desc.levels
    kstar = chosen.kstar
    best = chosen.best.astype(np.int64)
    second = chosen.second.astype(np.int64)
    has_second = chosen.has_second
    any_valid = best < NEVER
    valid_count = (~invalid).sum(axis=2)
    ratio = desc.uniq_ratio
    code = chosen.code
    stats = {}

    stats["valid"] = int((code < 8).sum())
    stats["no_match"] = int((code == cnk_model.CODE_NO_MATCH).sum())
    stats["unique_code"] = int((code == cnk_model.CODE_UNIQUE).sum())
    for k in (0, 63, 64, 127, 128):
        stats[f"kstar_{k}"] = int((any_valid & (kstar == k)).sum())
    stats["kstar_last"] = int((any_valid & (kstar == levels - 1)).sum())
    stats["single_level"] = int((valid_count == 1).sum())

    # Uniqueness near its threshold, and neighbours below the second cost
    lhs = 16 * second
    rhs = (16 + ratio) * best
    stats["unique_near_miss"] = int((has_second & (lhs >= rhs) & (lhs - rhs < 48)).sum())
    stats["ratio_equal"] = int((has_second & (lhs == rhs)).sum())
    stats["ratio_just_below"] = int((has_second & (rhs - lhs > 0) & (rhs - lhs <= 16)).sum())
    near = np.full(best.shape, NEVER, np.int64)
    for step in (-1, 1):
        index = np.clip(kstar + step, 0, levels - 1)
        value = np.take_along_axis(masked, index[..., None], axis=2)[..., 0]
        inside = (kstar + step >= 0) & (kstar + step < levels)
        near = np.minimum(near, np.where(inside, value, NEVER))
    stats["second_beyond_neighbour"] = int((any_valid & has_second & (near < second)).sum())
    stats["no_second_multi"] = int((any_valid & ~has_second & (valid_count >= 2)).sum())
    stats["best_above_2047"] = int((any_valid & (best > SUM_MAX)).sum())
    stats["second_above_2047"] = int((any_valid & has_second & (second > SUM_MAX)).sum())

    # Second cost formed in a group below the winner's
    far = np.abs(np.arange(levels)[None, None, :] - kstar[..., None]) > 1
    second_at = np.where(far, masked, NEVER).argmin(axis=2)
    stats["second_in_earlier_group"] = int(
        (any_valid & has_second & (second_at // GROUP < kstar // GROUP)).sum())
    adjacent = np.zeros(best.shape, bool)
    for group in range(1, levels // GROUP):
        at = any_valid & (kstar == GROUP * group)
        earlier = masked[..., :GROUP * group]
        adjacent |= at & (earlier.argmin(axis=2) == GROUP * group - 1) \
            & (earlier.min(axis=2) < NEVER)
    stats["earlier_best_adjacent"] = int(adjacent.sum())

    # Sub-pixel fit
    valid = code < 8
    index_low = np.clip(kstar - 1, 0, levels - 1)
    index_high = np.clip(kstar + 1, 0, levels - 1)
    c0 = np.take_along_axis(masked, index_low[..., None], axis=2)[..., 0]
    c2 = np.take_along_axis(masked, index_high[..., None], axis=2)[..., 0]
    fit = valid & (kstar >= 1) & (kstar <= levels - 2) & (c0 < NEVER) & (c2 < NEVER)
    den = c0 + c2 - 2 * best
    numerator = 16 * (c0 - c2) + den
    safe = np.where(den == 0, 1, den)
    offset = np.where(fit & (den != 0), numerator // (2 * safe), 0)
    truncated = np.where(fit & (den != 0), np.trunc(numerator / (2 * safe)), 0)
    stats["fit"] = int(fit.sum())
    stats["fit_at_63"] = int((fit & (kstar == 63)).sum())
    stats["fit_at_64"] = int((fit & (kstar == 64)).sum())
    stats["fit_at_127"] = int((fit & (kstar == 127)).sum())
    stats["fit_at_128"] = int((fit & (kstar == 128)).sum())
    stats["floor_differs"] = int((fit & (offset != truncated)).sum())
    stats["offset_plus_8"] = int((fit & (offset == 8)).sum())
    stats["offset_minus_8"] = int((fit & (offset == -8)).sum())
    stats["fit_den_large"] = int((fit & (den >= 2048)).sum())
    stats["fit_above_2047"] = int((fit & (np.maximum(c0, c2) > SUM_MAX)).sum())
    stats["fit_den_zero"] = int((fit & (den == 0)).sum())
    stats["no_fit_missing_neighbour"] = int(
        (valid & (kstar >= 1) & (kstar <= levels - 2) & ((c0 >= NEVER) | (c2 >= NEVER))).sum())

    # Confidence
    margin_none = WIDE_MARGIN if desc.eight_path else SUM_MAX
    margin = np.where(has_second, second - best, margin_none)
    stats["conf_saturated"] = int((any_valid & ((margin >> desc.conf_shift) >= 7)).sum())
    stats["conf_no_second_max"] = int(
        (any_valid & ~has_second & (code == min(7, margin_none >> desc.conf_shift))).sum())
    stats["conf_below_max"] = int(
        (any_valid & ((margin >> desc.conf_shift) < 7) & (margin > 0)).sum())

    # Ties on the left and on the right
    stats["left_tie"] = int((any_valid & ((masked == best[..., None]).sum(axis=2) > 1)).sum())
    width = desc.width
    x = np.arange(width)[:, None] + desc.dmin + np.arange(levels)[None, :]
    candidates = masked[:, np.minimum(x, width - 1), np.arange(levels)[None, :]]
    candidates = np.where((x <= width - 1)[None], candidates, NEVER)
    low = candidates.min(axis=2)
    stats["right_tie"] = int(((low < NEVER) & ((candidates == low[..., None]).sum(axis=2) > 1)).sum())
    stats["right_found"] = int(found.sum())
    stats["right_above_2047"] = int((found & (low > SUM_MAX) & (low < NEVER)).sum())
    stats["right_missing"] = int((~found).sum())
    reach = np.arange(width) + desc.dmin <= width - 1
    stats["right_no_candidate"] = int((~found & ~reach[None, :]).sum())
    stats["right_missing_mid"] = int((~found & reach[None, :]).sum())
    return found, d_right, stats


def fine_corners(desc, starts, sums, invalid, chosen, found, d_right):
    """Counts of the fine-pass corners, with sums and levels over the 384 absolute levels."""
    height, width, levels = sums.shape
    masked = np.where(invalid, NEVER, np.asarray(sums, np.int64))
    kstar = chosen.kstar
    best = chosen.best.astype(np.int64)
    code = chosen.code
    valid = code < 8
    any_valid = best < NEVER
    low = GROUP * starts
    stats = {"valid": int(valid.sum()), "unique_code": int((code == cnk_model.CODE_UNIQUE).sum())}
    for start in range(START_MAX + 1):
        stats[f"start_{start}"] = int((starts == start).sum())
    stats["dint_above_255"] = int((valid & (chosen.dint > 255)).sum())

    # Phase at which a level issues, group G at phase G mod 3
    phase = (np.arange(levels) // GROUP) % 3
    ties = (masked == best[..., None]) & any_valid[..., None]
    tied_early = (ties & (phase[None, None, :] < phase[kstar][..., None])).any(axis=2)
    stats["tie_out_of_order"] = int((any_valid & tied_early).sum())
    stats["left_tie"] = int((ties.sum(axis=2) > 1).sum())
    far = np.abs(np.arange(levels)[None, None, :] - kstar[..., None]) > 1
    second_at = np.where(far, masked, NEVER).argmin(axis=2)
    stats["second_issued_earlier"] = int(
        (any_valid & chosen.has_second & (phase[second_at] < phase[kstar])).sum())

    # Sub-pixel neighbours across a group boundary and at the window's ends
    index_low = np.clip(kstar - 1, 0, levels - 1)
    index_high = np.clip(kstar + 1, 0, levels - 1)
    c0 = np.take_along_axis(masked, index_low[..., None], axis=2)[..., 0]
    c2 = np.take_along_axis(masked, index_high[..., None], axis=2)[..., 0]
    fit = valid & (c0 < NEVER) & (c2 < NEVER) & (kstar >= 1)
    stats["fit"] = int(fit.sum())
    stats["fit_across_groups"] = int((fit & ((kstar % GROUP == 0) | (kstar % GROUP == GROUP - 1))).sum())
    edge = (kstar == low) | (kstar == low + 3 * GROUP - 1)
    stats["winner_at_window_end"] = int((valid & edge).sum())

    # Right-view winners
    x = np.arange(width)[:, None] + desc.dmin + np.arange(levels)[None, :]
    candidates = masked[:, np.minimum(x, width - 1), np.arange(levels)[None, :]]
    candidates = np.where((x <= width - 1)[None], candidates, NEVER)
    low_right = candidates.min(axis=2)
    stats["right_tie"] = int(((low_right < NEVER)
                              & ((candidates == low_right[..., None]).sum(axis=2) > 1)).sum())
    stats["right_found"] = int(found.sum())
    stats["right_above_191"] = int((found & (d_right - desc.dmin > 191)).sum())
    stats["right_above_319"] = int((found & (d_right - desc.dmin > 319)).sum())
    stats["right_missing"] = int((~found).sum())
    return stats


def write_job(folder, desc, sums, invalid, lflag, chosen, found, d_right, starts=None,
              fine=False):
    os.makedirs(folder, exist_ok=True)
    height, width, groups = desc.height, desc.width, desc.groups
    if starts is None:
        starts = np.zeros((height, width), np.int64)
    with open(os.path.join(folder, "config.txt"), "w", encoding="utf-8") as handle:
        for name in CONFIG_FIELDS:
            handle.write(f"{name} {int(getattr(desc, name))}\n")
        handle.write(f"eight_path {int(desc.eight_path)}\n")
        handle.write(f"coarse_fine {int(fine)}\n")
    # Each pixel's groups in issue order: phase p carries absolute group G
    # with G mod 3 = p, which is window group G - s
    phases = np.arange(groups)
    window_group = np.where(phases[None, None, :] >= starts[..., None], phases[None, None, :],
                            phases[None, None, :] + 3) - starts[..., None]
    level = (window_group[..., None] * GROUP + np.arange(GROUP)).reshape(height, width, -1)
    issued_sums = np.take_along_axis(np.asarray(sums, np.int64), level, axis=2)
    issued_invalid = np.take_along_axis(np.asarray(invalid, bool), level, axis=2)
    with open(os.path.join(folder, "sum.hex"), "w", encoding="utf-8") as handle:
        handle.write(hex_lines(issued_sums, 3))
    # One 64-bit invalid word per pixel and group, level 64g + b in bit b
    weights = np.left_shift(np.uint64(1), np.arange(64, dtype=np.uint64))
    words = (issued_invalid.reshape(height, width, groups, 64).astype(np.uint64)
             * weights).sum(axis=3, dtype=np.uint64)
    with open(os.path.join(folder, "invalid.hex"), "w", encoding="utf-8") as handle:
        handle.write("".join(f"{int(word):016x}\n" for word in words.ravel()))
    # Per pixel: bit 25 left flag, 24:16 dint, 15:12 code, 11:0 disparity field
    packed = (np.asarray(lflag, np.int64) << 25) | (chosen.dint.astype(np.int64) << 16) \
        | (chosen.code.astype(np.int64) << 12) | chosen.disp16.astype(np.int64)
    with open(os.path.join(folder, "pixel.hex"), "w", encoding="utf-8") as handle:
        handle.write("".join(f"{int(value):07x}\n" for value in packed.ravel()))
    # Per right pixel: bit 9 found, 8:0 dR
    with open(os.path.join(folder, "rwin.hex"), "w", encoding="utf-8") as handle:
        handle.write(hex_lines((np.asarray(found, np.int64) << 9) | d_right, 3))
    with open(os.path.join(folder, "start.hex"), "w", encoding="utf-8") as handle:
        handle.write(hex_lines(starts, 1))


def parse_job(text, defaults):
    """A job given as key=value pairs over the command-line defaults."""
    job = dict(defaults)
    for item in filter(None, text.split(",")):
        key, _, value = item.partition("=")
        key = key.strip().replace("-", "_")
        if key not in job:
            raise SystemExit(f"unknown job field {key}")
        job[key] = value.strip() if key == "case" else int(value, 0)
    return job


def make_desc(job):
    desc = cnk_model.Desc(width=job["width"], height=job["height"], dmin=job["dmin"],
                          groups=job["groups"], uniq_ratio=job["uniq_ratio"],
                          lr_thresh=job["lr_thresh"], conf_shift=job["conf_shift"])
    for bit, name in enumerate(ENABLES):
        setattr(desc, name, (job["features"] >> bit) & 1)
    desc.eight_path = job["eight_path"]
    return desc


def make_fine_job(number, folder, desc, job, case, rng, args, extra):
    """One fine pass of a 384-level job, expected values over the absolute levels."""
    if desc.groups != 3 or desc.dmin % 2 or desc.dmin > WIDE_DMIN_MAX or desc.width % 32 \
            or desc.height % 2 or desc.eight_path:
        raise SystemExit("fine pass outside the specification's limits (three groups, DMIN even "
                         "and at most 128, width a multiple of 32, even height, four paths)")
    starts = draw_starts(rng, desc.height, desc.width, args.starts)
    sums, invalid, lflag = build(desc, case, rng, args.plant_rate, args.flag_rate, starts)
    if sums.max() > SUM_MAX or sums.min() < 0:
        raise SystemExit(f"a planted sum is above {SUM_MAX}")
    wide_sums, wide_invalid = absolute(starts, sums, invalid)

    # Selection over the absolute levels from the specification's text, and the
    # reference model's selection and right-view winners on the same volume
    chosen = spec_select(desc, wide_sums, wide_invalid, lflag)
    model = cnk_model.select_detail(desc, wide_sums, wide_invalid, lflag)
    for name in ("disp16", "dint", "code", "kstar", "best", "second", "has_second"):
        if not np.array_equal(np.asarray(getattr(model, name), np.int64),
                              np.asarray(getattr(chosen, name), np.int64)):
            raise SystemExit(f"job {number}: model and specification differ in {name}")
    found, d_right = spec_right_winners(desc, wide_sums, wide_invalid)
    model_found, model_right = cnk_model.right_winners(desc, wide_sums, wide_invalid)
    if not (np.array_equal(found, model_found) and np.array_equal(d_right, model_right)):
        raise SystemExit(f"job {number}: model and specification differ in the right winners")

    # The map's field is in 1/8 pixel, rounded from 16 x dint + off
    field = np.where(chosen.code < 8, (chosen.disp16.astype(np.int64) + 1) >> 1, 0)
    chosen = chosen._replace(disp16=field)
    stats = fine_corners(desc, starts, wide_sums, wide_invalid, chosen, found, d_right)

    needs = dict(FINE_CASES[case])
    needs.update(extra)
    missing = [f"{name} {stats.get(name, 0)} < {count}" for name, count in needs.items()
               if stats.get(name, 0) < count]
    if missing:
        raise SystemExit(f"job {number} ({case}) lacks corners: {', '.join(missing)}")
    write_job(folder, desc, sums, invalid, lflag, chosen, found, d_right, starts, fine=True)
    shown = ", ".join(f"{name} {stats[name]}" for name in sorted(needs)) or "no corners asked"
    print(f"gen_sel job {number}: fine pass {case} {desc.width}x{desc.height} dmin {desc.dmin} "
          f"starts {args.starts} features {job['features']:#x}: valid {stats['valid']}, "
          f"unique {stats['unique_code']}, fits {stats['fit']}, right found "
          f"{stats['right_found']} of {desc.width * desc.height}; {shown}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", choices=sorted(CASES), default="random")
    parser.add_argument("--width", type=int, default=64)
    parser.add_argument("--height", type=int, default=4)
    parser.add_argument("--groups", type=int, default=1)
    parser.add_argument("--dmin", type=int, default=0)
    parser.add_argument("--features", type=lambda text: int(text, 0), default=0x1F,
                        help="enable bits: 1 sub-pixel, 2 uniqueness, 4 LR, 8 median, 16 confidence")
    parser.add_argument("--uniq-ratio", type=int, default=4)
    parser.add_argument("--lr-thresh", type=int, default=1)
    parser.add_argument("--conf-shift", type=int, default=3)
    parser.add_argument("--eight-path", type=int, choices=(0, 1), default=0,
                        help="eight-path job: 12-bit sums and the wider confidence margin")
    parser.add_argument("--coarse-fine", type=int, choices=(0, 1), default=0,
                        help="fine pass of a 384-level job: window starts and absolute levels")
    parser.add_argument("--starts", choices=("pixel", "block"), default="pixel",
                        help="window starts drawn per pixel or per 2x2 block")
    parser.add_argument("--plant-rate", type=float, default=0.6)
    parser.add_argument("--flag-rate", type=float, default=0.03)
    parser.add_argument("--need", action="append", default=[],
                        help="extra corner=count that the vectors must hold")
    parser.add_argument("--job", action="append", default=[],
                        help="one job as key=value pairs over the options above")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    defaults = {"case": args.case, "width": args.width, "height": args.height,
                "groups": args.groups, "dmin": args.dmin, "features": args.features,
                "uniq_ratio": args.uniq_ratio, "lr_thresh": args.lr_thresh,
                "conf_shift": args.conf_shift, "eight_path": args.eight_path,
                "coarse_fine": args.coarse_fine}
    jobs = [parse_job(text, defaults) for text in args.job] or [dict(defaults)]
    extra = {}
    for text in args.need:
        name, _, count = text.partition("=")
        extra[name] = int(count)

    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    for number, job in enumerate(jobs):
        desc = make_desc(job)
        pixels = desc.width * desc.height
        if pixels > MAX_BENCH_PIXELS or pixels * desc.levels > MAX_BENCH_ELEMENTS:
            raise SystemExit("case is larger than the bench arrays")
        case = job["case"]
        folder = os.path.join(args.out, f"job{number}")
        if job["coarse_fine"]:
            make_fine_job(number, folder, desc, job, case, rng, args, extra)
            continue
        if not cnk_model.check_descriptor(cnk_model.layout(desc)):
            raise SystemExit("descriptor outside the specification's limits")
        sums, invalid, lflag = build(desc, case, rng, args.plant_rate, args.flag_rate)
        top = WIDE_SUM_MAX if desc.eight_path else SUM_MAX
        if sums.max() > top or sums.min() < 0:
            raise SystemExit(f"a planted sum is above {top}")

        # Four-path jobs take the reference model, and the pixel-by-pixel
        # reading of the specification must agree with it there
        chosen = spec_select(desc, sums, invalid, lflag)
        if not desc.eight_path:
            model = cnk_model.select_detail(desc, sums, invalid, lflag)
            for name in ("disp16", "dint", "code", "kstar", "best", "second", "has_second"):
                if not np.array_equal(np.asarray(getattr(model, name), np.int64),
                                      np.asarray(getattr(chosen, name), np.int64)):
                    raise SystemExit(f"job {number}: model and specification differ in {name}")
            chosen = model
        found, d_right, stats = corners(desc, sums, invalid, lflag, chosen)

        # Every corner the case stands for must be present in the vectors
        needs = dict(CASES[case][3])
        needs.update(extra)
        missing = [f"{name} {stats.get(name, 0)} < {count}" for name, count in needs.items()
                   if stats.get(name, 0) < count]
        if missing:
            raise SystemExit(f"job {number} ({case}) lacks corners: {', '.join(missing)}")
        write_job(folder, desc, sums, invalid, lflag, chosen, found, d_right)
        shown = ", ".join(f"{name} {stats[name]}" for name in sorted(needs)) or "no corners asked"
        print(f"gen_sel job {number}: {case} {desc.width}x{desc.height} dmin {desc.dmin} "
              f"levels {desc.levels} features {job['features']:#x}"
              f"{' eight-path' if desc.eight_path else ''}: valid {stats['valid']}, "
              f"unique {stats['unique_code']}, fits {stats['fit']}, right found "
              f"{stats['right_found']} of {desc.width * desc.height}; {shown}")
    with open(os.path.join(args.out, "jobs.txt"), "w", encoding="utf-8") as handle:
        handle.write(f"jobs {len(jobs)}\n")


if __name__ == "__main__":
    main()
