"""Floating-point SGM of the Chinook-SGM algorithm, and the accuracy metrics.

We keep the algorithm of the specification and drop its fixed-point
arithmetic. Mesh positions and bilinear samples are real numbers (no 1/16
rounding, no line-cache window), the cost blend is (WC H + WS SAD) / 2^SHIFT
without the floor or the 255 ceiling, path costs are real and unbounded, and
the sub-pixel offset is the real vertex of the parabola. Invalid disparities
still cost 255, ties still go to the lowest disparity, and the uniqueness
test, the left-right check and the median follow their rules on real values.
Confidence codes do not move a disparity, so they are left out. Nothing is
shared with cnk_model; desc can be any object with the descriptor field names.

In eight-path mode the four reverse paths (right to left, down-right, down
and down-left) are added to the sum. Without a line-cache window the reverse
pass sees the same images and costs as the forward one, and its sums are
added exactly, with no record in between.

384-level mode keeps its two passes: the coarse pass runs on 2x2 means of
the real rectified images, and its integer winners go through the guide
rule of the specification. The fine pass then aggregates over each pixel's
window and leaves the levels outside a predecessor's window out of the
minimum. run_full_range is the plain SGM over all 384 levels instead.
"""

from __future__ import annotations

import copy
from typing import NamedTuple

import numpy as np

MESH_SPACING = 32.0
SUBPIXEL = 16.0
INVALID_COST = 255.0
CENSUS_ROWS = 3
CENSUS_COLUMNS = 4
SAD_RADIUS = 2
P2_STEP = 16
OFF_BY = 1.0
CODE_FIRST_INVALID = 8
GROUP_LEVELS = 64
WINDOW_GROUPS = 3
WIDE_GROUPS = 6
MAX_START = WIDE_GROUPS - WINDOW_GROUPS
GUIDE_MARGIN = 16

_POPCOUNT = np.array([bin(value).count("1") for value in range(256)], np.uint8)


class FloatResult(NamedTuple):
    disparity: np.ndarray
    valid: np.ndarray
    winner: np.ndarray
    outside: np.ndarray


# Rectification
def positions(desc, mesh):
    """Real source position (u, v) of every rectified pixel."""
    nodes = np.asarray(mesh, np.float64) / SUBPIXEL
    y = np.arange(desc.height) / MESH_SPACING
    x = np.arange(desc.width) / MESH_SPACING
    i = np.floor(y).astype(np.int64)
    j = np.floor(x).astype(np.int64)
    fy = (y - i)[:, None, None]
    fx = (x - j)[None, :, None]
    rows = nodes[i] * (1 - fy) + nodes[i + 1] * fy
    grid = rows[:, j] * (1 - fx) + rows[:, j + 1] * fx
    return grid[..., 0], grid[..., 1]


def rectify(desc, source, mesh):
    """Bilinear sample at real positions. Returns the image and its outside flags."""
    source = np.asarray(source, np.float64)
    height, width = source.shape
    u, v = positions(desc, mesh)
    outside = (u < 0) | (v < 0) | (u > width - 1) | (v > height - 1)
    u = np.clip(u, 0, width - 1)
    v = np.clip(v, 0, height - 1)
    u0 = np.minimum(np.floor(u).astype(np.int64), width - 2)
    v0 = np.minimum(np.floor(v).astype(np.int64), height - 2) if height > 1 else np.zeros_like(u0)
    fu = u - u0
    fv = v - v0
    v1 = np.minimum(v0 + 1, height - 1)
    top = source[v0, u0] * (1 - fu) + source[v0, u0 + 1] * fu
    bottom = source[v1, u0] * (1 - fu) + source[v1, u0 + 1] * fu
    image = top * (1 - fv) + bottom * fv
    return np.where(outside, 0.0, image), outside


# Cost
def _clamped(image, dy, dx):
    """image shifted so that pixel (x, y) reads (x + dx, y + dy), edges clamped."""
    height, width = image.shape
    rows = np.clip(np.arange(height) + dy, 0, height - 1)
    cols = np.clip(np.arange(width) + dx, 0, width - 1)
    return image[rows][:, cols]


def census(image):
    """62 census bits of every pixel packed into a uint64."""
    code = np.zeros(image.shape, np.uint64)
    bit = 0
    for dy in range(-CENSUS_ROWS, CENSUS_ROWS + 1):
        for dx in range(-CENSUS_COLUMNS, CENSUS_COLUMNS + 1):
            if dy == 0 and dx == 0:
                continue
            less = _clamped(image, dy, dx) < image
            code |= less.astype(np.uint64) << np.uint64(bit)
            bit += 1
    return code


def _hamming(a, b):
    both = np.ascontiguousarray(a ^ b)
    return _POPCOUNT[both.view(np.uint8)].reshape(both.shape + (8,)).sum(axis=-1)


def _box_columns(image, radius):
    """Sum over columns x - radius to x + radius of an image padded by radius."""
    total = np.cumsum(image, axis=1)
    total = np.concatenate([np.zeros((image.shape[0], 1)), total], axis=1)
    return total[:, 2 * radius + 1:] - total[:, :-2 * radius - 1]


def cost_volume(desc, left, lout, right, rout):
    """Real cost (H, W, R) and the invalid mask."""
    height, width = left.shape
    levels = 64 * desc.groups
    lcensus, rcensus = census(left), census(right)
    scale = 2.0 ** -desc.cost_shift
    pad = SAD_RADIUS
    # Rows are clamped the same way in both views, so one row padding serves
    # every disparity; columns are clamped per view below.
    rows = np.clip(np.arange(-pad, height + pad), 0, height - 1)
    columns = np.arange(-pad, width + pad)
    lpad = left[rows][:, np.clip(columns, 0, width - 1)]

    cost = np.full((height, width, levels), INVALID_COST)
    invalid = np.ones((height, width, levels), bool)
    for k in range(levels):
        d = desc.dmin + k
        if d >= width:
            continue
        rpad = right[rows][:, np.clip(columns - d, 0, width - 1)]
        diff = np.abs(lpad - rpad)
        vertical = sum(diff[dy:dy + height] for dy in range(2 * pad + 1))
        sad = _box_columns(vertical, pad)
        ham = np.zeros((height, width))
        ham[:, d:] = _hamming(lcensus[:, d:], rcensus[:, :width - d])
        valid = np.zeros((height, width), bool)
        valid[:, d:] = ~lout[:, d:] & ~rout[:, :width - d]
        blend = (desc.weight_census * ham + desc.weight_sad * sad) * scale
        cost[..., k] = np.where(valid, blend, INVALID_COST)
        invalid[..., k] = ~valid
    return cost, invalid


# Aggregation
def _step(previous, cost, p1, p2):
    """One path step for a batch of pixels: previous (N, R), cost (N, R), p2 (N)."""
    low = previous.min(axis=-1, keepdims=True)
    best = np.minimum(previous, low + p2[:, None])
    best[:, 1:] = np.minimum(best[:, 1:], previous[:, :-1] + p1)
    best[:, :-1] = np.minimum(best[:, :-1], previous[:, 1:] + p1)
    return cost + best - low


def aggregate(desc, cost, left):
    """Sum of the real path costs, over eight paths in eight-path mode."""
    total = aggregate_forward(desc, cost, left)
    if getattr(desc, "eight_path", 0):
        total += aggregate_reverse(desc, cost, left)
    return total


def aggregate_reverse(desc, cost, left):
    """Sum over the right, down-right, down and down-left paths.

    Turned by 180 degrees these are the left, up-left, up and up-right paths.
    """
    turned = aggregate_forward(desc, cost[::-1, ::-1], left[::-1, ::-1])
    return turned[::-1, ::-1]


def aggregate_forward(desc, cost, left):
    """Sum over the left, up-left, up and up-right paths of the real path costs."""
    height, width, _ = cost.shape
    table = np.asarray(desc.p2, np.float64)
    p1 = float(desc.p1)

    # Only the table index is floored, the intensity difference stays real
    def penalty(a, b):
        return table[np.minimum(len(table) - 1, (np.abs(a - b) // P2_STEP).astype(np.int64))]

    total = np.zeros_like(cost)
    path = cost[:, 0].copy()
    total[:, 0] += path
    for x in range(1, width):
        path = _step(path, cost[:, x], p1, penalty(left[:, x], left[:, x - 1]))
        total[:, x] += path

    columns = np.arange(width)
    for dx in (-1, 0, 1):
        source = columns + dx
        inside = (source >= 0) & (source < width)
        path = cost[0].copy()
        total[0] += path
        for y in range(1, height):
            row = cost[y].copy()
            row[inside] = _step(path[source[inside]], cost[y, inside], p1,
                                penalty(left[y, inside], left[y - 1, source[inside]]))
            path = row
            total[y] += path
    return total


# Selection
def _second(total, invalid, k):
    """Smallest sum over valid k' with |k' - k| > 1, inf when there is none."""
    levels = total.shape[-1]
    index = np.arange(levels)
    far = np.abs(index - k[..., None]) > 1
    return np.where(far & ~invalid, total, np.inf).min(axis=-1)


def _pick(values, axis=-1):
    return np.take_along_axis(values, axis, -1)[..., 0]


def select(desc, total, invalid, lout):
    """Winner, sub-pixel disparity and validity of every left pixel."""
    levels = total.shape[-1]
    masked = np.where(invalid, np.inf, total)
    k = np.argmin(masked, axis=-1)
    best = _pick(masked, k[..., None])
    found = np.isfinite(best)

    c0 = _pick(masked, np.maximum(k - 1, 0)[..., None])
    c2 = _pick(masked, np.minimum(k + 1, levels - 1)[..., None])
    fit = (k > 0) & (k < levels - 1) & np.isfinite(c0) & np.isfinite(c2)
    c0, c1, c2 = (np.where(fit, value, 0.0) for value in (c0, best, c2))
    den = c0 + c2 - 2 * c1
    fit &= den != 0
    offset = np.where(fit, (c0 - c2) / (2 * np.where(fit, den, 1.0)), 0.0)
    winner = desc.dmin + k.astype(np.float64)
    refined = winner + (offset if desc.subpix_en else 0.0)

    valid = found & ~lout
    if desc.uniq_en:
        second = _second(masked, invalid, k)
        valid &= ~(16 * second < (16 + desc.uniq_ratio) * best)
    return k, winner, refined, valid, found


def right_winners(desc, total, invalid):
    """dR of every right pixel, by the lowest k among the smallest candidates."""
    height, width, levels = total.shape
    candidates = np.full((height, width, levels), np.inf)
    for k in range(levels):
        shift = desc.dmin + k
        if shift >= width:
            continue
        # Right pixel xr pairs with left pixel xr + shift
        candidates[:, :width - shift, k] = np.where(invalid[:, shift:, k], np.inf,
                                                    total[:, shift:, k])
    k = np.argmin(candidates, axis=-1)
    return desc.dmin + k, np.isfinite(_pick(candidates, k[..., None]))


def median3(disparity, valid):
    """3x3 median of valid pixels, an invalid neighbour counted as the centre."""
    stack = []
    for dy in (-1, 0, 1):
        for dx in (-1, 0, 1):
            neighbour = _clamped(disparity, dy, dx)
            neighbour_valid = _clamped(valid.astype(np.uint8), dy, dx).astype(bool)
            stack.append(np.where(neighbour_valid, neighbour, disparity))
    filtered = np.median(np.stack(stack), axis=0)
    return np.where(valid, filtered, disparity)


def run(desc, left_source, right_source, lmesh, rmesh):
    """The whole job in floating point."""
    if getattr(desc, "coarse_fine", 0):
        return run_coarse_fine(desc, left_source, right_source, lmesh, rmesh)
    left, lout = rectify(desc, left_source, lmesh)
    right, rout = rectify(desc, right_source, rmesh)
    cost, invalid = cost_volume(desc, left, lout, right, rout)
    total = aggregate(desc, cost, left)
    del cost
    return _finish(desc, total, invalid, lout)


def _finish(desc, total, invalid, lout):
    """Selection, left-right check and median of summed path costs."""
    k, winner, refined, valid, found = select(desc, total, invalid, lout)
    if desc.lr_en:
        d_right, _ = right_winners(desc, total, invalid)
        width = desc.width
        xr = np.clip(np.arange(width)[None, :] - winner.astype(np.int64), 0, width - 1)
        back = np.take_along_axis(d_right, xr, axis=1)
        valid &= ~(np.abs(winner - back) > desc.lr_thresh)
    disparity = median3(refined, valid) if desc.median_en else refined
    disparity = np.where(found & ~lout, disparity, np.nan)
    return FloatResult(disparity=disparity, valid=valid, winner=winner, outside=lout)


# 384-level mode
def _changed(desc, **fields):
    out = copy.copy(desc)
    for name, value in fields.items():
        setattr(out, name, value)
    return out


def decimate(image, outside):
    """Means of 2x2 blocks, 0 where any of the four pixels is outside."""
    mean = (image[0::2, 0::2] + image[0::2, 1::2] + image[1::2, 0::2] + image[1::2, 1::2]) / 4
    out = outside[0::2, 0::2] | outside[0::2, 1::2] | outside[1::2, 0::2] | outside[1::2, 1::2]
    return np.where(out, 0.0, mean), out


def fit_start(level):
    """Window start centred nearest to level a."""
    return np.clip((np.asarray(level, np.int64) >> 6) - 1, 0, MAX_START)


def guide_starts(level, valid, default_start):
    """Window starts of the guide rule from coarse levels a = 2k and their validity."""
    height, width = level.shape
    rows = np.clip(np.arange(height)[:, None] + np.array([-1, 0, 1])[None, :], 0, height - 1)
    cols = np.clip(np.arange(width)[:, None] + np.array([-1, 0, 1])[None, :], 0, width - 1)
    neighbours = level[rows[:, :, None, None], cols[None, None, :, :]]
    ok = valid[rows[:, :, None, None], cols[None, None, :, :]]
    neighbours = neighbours.transpose(0, 2, 1, 3).reshape(height, width, 9)
    ok = ok.transpose(0, 2, 1, 3).reshape(height, width, 9)
    lo = np.where(ok, neighbours, np.iinfo(np.int64).max).min(axis=-1)
    hi = np.where(ok, neighbours, -1).max(axis=-1)
    first = fit_start((lo + hi) // 2)
    window = GROUP_LEVELS * WINDOW_GROUPS
    fits = (((lo >= GROUP_LEVELS * first + GUIDE_MARGIN) | (first == 0))
            & ((hi <= GROUP_LEVELS * first + window - 1 - GUIDE_MARGIN) | (first == MAX_START)))
    start = np.where(fits, first, np.where(valid, fit_start(level), fit_start(hi)))
    return np.where(ok.any(axis=-1), start, default_start)


def aggregate_windowed(desc, cost, left, window):
    """Four-path sums over each pixel's window, inf outside it.

    A predecessor's levels outside its own window are inf, so they drop out
    of the minimum of the next step.
    """
    height, width, _ = cost.shape
    table = np.asarray(desc.p2, np.float64)
    p1 = float(desc.p1)

    def penalty(a, b):
        return table[np.minimum(len(table) - 1, (np.abs(a - b) // P2_STEP).astype(np.int64))]

    def keep(values, mask):
        return np.where(mask, values, np.inf)

    total = np.zeros_like(cost)
    path = keep(cost[:, 0], window[:, 0])
    total[:, 0] += path
    for x in range(1, width):
        path = keep(_step(path, cost[:, x], p1, penalty(left[:, x], left[:, x - 1])), window[:, x])
        total[:, x] += path

    columns = np.arange(width)
    for dx in (-1, 0, 1):
        source = columns + dx
        inside = (source >= 0) & (source < width)
        path = keep(cost[0], window[0])
        total[0] += path
        for y in range(1, height):
            row = cost[y].copy()
            row[inside] = _step(path[source[inside]], cost[y, inside], p1,
                                penalty(left[y, inside], left[y - 1, source[inside]]))
            path = keep(row, window[y])
            total[y] += path
    return total


class CoarseFineResult(NamedTuple):
    result: FloatResult
    coarse: FloatResult
    starts: np.ndarray


def coarse_fine(desc, left_source, right_source, lmesh, rmesh):
    """Both passes of a 384-level job in floating point, with the coarse result and starts."""
    left, lout = rectify(desc, left_source, lmesh)
    right, rout = rectify(desc, right_source, rmesh)

    # Coarse pass, integer winners
    coarse = _changed(desc, width=desc.width // 2, height=desc.height // 2, dmin=desc.dmin // 2,
                      groups=WINDOW_GROUPS, subpix_en=0, median_en=0, eight_path=0, coarse_fine=0)
    cleft, clout = decimate(left, lout)
    cright, crout = decimate(right, rout)
    cost, invalid = cost_volume(coarse, cleft, clout, cright, crout)
    total = aggregate_forward(coarse, cost, cleft)
    del cost
    coarse_result = _finish(coarse, total, invalid, clout)
    del total, invalid
    level = 2 * (coarse_result.winner.astype(np.int64) - coarse.dmin)
    start = guide_starts(level, coarse_result.valid, desc.default_start)
    starts = np.repeat(np.repeat(start, 2, axis=0), 2, axis=1)

    # Fine pass over the windows
    fine = _changed(desc, groups=WIDE_GROUPS, coarse_fine=0, eight_path=0)
    cost, invalid = cost_volume(fine, left, lout, right, rout)
    level = np.arange(GROUP_LEVELS * WIDE_GROUPS)
    window = ((level >= GROUP_LEVELS * starts[..., None])
              & (level < GROUP_LEVELS * (starts[..., None] + WINDOW_GROUPS)))
    total = aggregate_windowed(fine, cost, left, window)
    del cost
    result = _finish(fine, total, invalid | ~window, lout)
    return CoarseFineResult(result, coarse_result, starts)


def run_coarse_fine(desc, left_source, right_source, lmesh, rmesh):
    """384-level job with the coarse pass and guide rule, in floating point."""
    return coarse_fine(desc, left_source, right_source, lmesh, rmesh).result


def run_full_range(desc, left_source, right_source, lmesh, rmesh):
    """Plain four-path SGM over all 384 levels at full resolution."""
    wide = _changed(desc, groups=WIDE_GROUPS, coarse_fine=0, eight_path=0)
    return run(wide, left_source, right_source, lmesh, rmesh)


def disparity(desc, left_source, right_source, lmesh, rmesh):
    """Float disparity of every pixel that has a valid disparity, NaN elsewhere.

    Pixels that the float uniqueness test or left-right check rejects keep
    their refined winner, so that every valid map pixel has a value to be
    compared with.
    """
    return run(desc, left_source, right_source, lmesh, rmesh).disparity


# Metrics
def map_disparity(out_map, subpixel=SUBPIXEL):
    """Disparity in pixels of every valid map pixel, NaN elsewhere.

    subpixel is the steps per pixel of the field, 8 in 384-level mode.
    """
    out_map = np.asarray(out_map, np.uint16)
    valid = (out_map >> 12) < CODE_FIRST_INVALID
    return np.where(valid, (out_map & 0xFFF) / float(subpixel), np.nan)


def bad_pixel_rate(out_map, truth, nonoccluded, subpixel=SUBPIXEL):
    """Bad pixels among non-occluded pixels.

    Returns (rate with invalid pixels counted as bad, rate over valid
    pixels only, share of non-occluded pixels that are valid).
    """
    got = map_disparity(out_map, subpixel)
    mask = np.asarray(nonoccluded, bool) & np.isfinite(truth)
    valid = mask & np.isfinite(got)
    off = valid & (np.abs(np.where(valid, got, 0.0) - np.where(mask, truth, 0.0)) > OFF_BY)
    total = int(mask.sum())
    if total == 0:
        raise ValueError("no non-occluded pixel to measure")
    valid_count = int(valid.sum())
    bad = int(off.sum()) + int((mask & ~valid).sum())
    return (bad / total, int(off.sum()) / max(valid_count, 1), valid_count / total)


def float_agreement(out_map, float_disp, subpixel=SUBPIXEL):
    """Share of valid map pixels within one disparity of the float SGM."""
    got = map_disparity(out_map, subpixel)
    valid = np.isfinite(got)
    if not valid.any():
        raise ValueError("the map has no valid pixel")
    reference = np.asarray(float_disp, np.float64)
    close = valid & np.isfinite(reference) & (np.abs(got - np.nan_to_num(reference)) <= OFF_BY)
    return int(close.sum()) / int(valid.sum())
