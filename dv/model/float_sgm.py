"""Floating-point SGM and the accuracy metrics for Chinook-SGM."""

import numpy as np

SPACING = 32.0
OFF_BY = 1.0


def positions(desc, mesh):
    """Source position of every output pixel in pixels, bilinear in the mesh."""
    nodes = np.asarray(mesh, np.float64) / 16.0
    y = np.arange(desc.height) / SPACING
    x = np.arange(desc.width) / SPACING
    i, fy = np.floor(y).astype(int), (y - np.floor(y))[:, None]
    j, fx = np.floor(x).astype(int), (x - np.floor(x))[None, :]
    out = []
    for c in range(2):
        n = nodes[..., c]
        rows = n[i] * (1 - fy) + n[i + 1] * fy
        out.append(rows[:, j] * (1 - fx) + rows[:, j + 1] * fx)
    return out


def rectify(desc, src, mesh):
    """Bilinear sample with no window limit. Returns (image, outside)."""
    src = np.asarray(src, np.float64)
    h, w = src.shape
    u, v = positions(desc, mesh)
    outside = (u < 0) | (v < 0) | (u > w - 1) | (v > h - 1)
    u0 = np.clip(np.floor(u), 0, w - 1).astype(int)
    v0 = np.clip(np.floor(v), 0, h - 1).astype(int)
    u1, v1 = np.minimum(u0 + 1, w - 1), np.minimum(v0 + 1, h - 1)
    fu, fv = np.clip(u - u0, 0, 1), np.clip(v - v0, 0, 1)
    value = ((1 - fu) * (1 - fv) * src[v0, u0] + fu * (1 - fv) * src[v0, u1]
             + (1 - fu) * fv * src[v1, u0] + fu * fv * src[v1, u1])
    return np.where(outside, 0.0, value), outside


def _window(img, ry, rx):
    h, w = img.shape
    padded = np.pad(img, ((ry, ry), (rx, rx)), mode="edge")
    for dy in range(-ry, ry + 1):
        for dx in range(-rx, rx + 1):
            yield dy, dx, padded[ry + dy:ry + dy + h, rx + dx:rx + dx + w]


def _census_bits(img):
    return np.stack([n < img for dy, dx, n in _window(img, 3, 4) if dy or dx], axis=-1)


def costs(desc, left, lout, right, rout):
    """Cost volume (H, W, R) in float and the invalid mask."""
    h, w = left.shape
    levels = 64 * desc.groups
    lbits, rbits = _census_bits(left), _census_bits(right)
    cost = np.full((h, w, levels), 255.0)
    invalid = np.ones((h, w, levels), bool)
    scale = 2.0 ** -desc.cost_shift
    padded_r = np.pad(right, ((2, 2), (2, 2)), mode="edge")
    padded_l = np.pad(left, ((2, 2), (2, 2)), mode="edge")
    xs = np.arange(w)
    for k in range(levels):
        d = desc.dmin + k
        if d >= w:
            continue
        ham = np.zeros((h, w))
        ham[:, d:] = np.sum(lbits[:, d:] != rbits[:, :w - d], axis=-1)
        sad = np.zeros((h, w))
        for dy in range(5):
            for dx in range(-2, 3):
                lcol = np.clip(xs + dx, 0, w - 1) + 2
                rcol = np.clip(xs - d + dx, 0, w - 1) + 2
                sad += np.abs(padded_l[dy:dy + h, lcol] - padded_r[dy:dy + h, rcol])
        valid = np.zeros((h, w), bool)
        valid[:, d:] = ~lout[:, d:] & ~rout[:, :w - d]
        value = np.minimum(255.0, (desc.weight_census * ham + desc.weight_sad * sad) * scale)
        cost[..., k] = np.where(valid, value, 255.0)
        invalid[..., k] = ~valid
    return cost, invalid


def aggregate(desc, cost, left):
    """Sum of the four path costs, float."""
    h, w, levels = cost.shape
    table = np.asarray(desc.p2, np.float64)

    def penalty(a, b):
        return table[np.minimum(15, (np.abs(a - b) // 16).astype(int))]

    def step(prev, c, p2):
        low = prev.min(axis=-1, keepdims=True)
        best = np.minimum(prev, low + p2[..., None])
        best[..., 1:] = np.minimum(best[..., 1:], prev[..., :-1] + desc.p1)
        best[..., :-1] = np.minimum(best[..., :-1], prev[..., 1:] + desc.p1)
        return c + best - low

    total = np.zeros_like(cost)
    path = np.empty_like(cost)
    path[:, 0] = cost[:, 0]
    for x in range(1, w):
        path[:, x] = step(path[:, x - 1], cost[:, x], penalty(left[:, x], left[:, x - 1]))
    total += path
    for dx in (-1, 0, 1):
        path = np.empty_like(cost)
        path[0] = cost[0]
        for y in range(1, h):
            row = cost[y].copy()
            xs = np.arange(w)
            qs = xs + dx
            ok = (qs >= 0) & (qs < w)
            row[ok] = step(path[y - 1, qs[ok]], cost[y, ok], penalty(left[y, ok], left[y - 1, qs[ok]]))
            path[y] = row
        total += path
    return total


def disparity(desc, left_src, right_src, lmesh, rmesh):
    """Float disparity of every pixel, NaN where no disparity is valid.

    We run the engine's algorithm without the fixed-point rounding, shifts,
    line-cache window and 9-bit path costs, so the gap between the two shows
    what the fixed-point choices cost. Nothing is shared with cnk_model, and
    desc can be any object with the descriptor field names.
    """
    left, lout = rectify(desc, left_src, lmesh)
    right, rout = rectify(desc, right_src, rmesh)
    cost, invalid = costs(desc, left, lout, right, rout)
    total = np.where(invalid, np.inf, aggregate(desc, cost, left))
    k = np.argmin(total, axis=-1)
    best = np.take_along_axis(total, k[..., None], -1)[..., 0]
    with np.errstate(invalid="ignore"):
        return _refine(desc, total, k, best, lout)


def _refine(desc, total, k, best, lout):
    levels = total.shape[-1]
    c0 = np.take_along_axis(total, np.maximum(k - 1, 0)[..., None], -1)[..., 0]
    c2 = np.take_along_axis(total, np.minimum(k + 1, levels - 1)[..., None], -1)[..., 0]
    fit = (k > 0) & (k < levels - 1) & np.isfinite(c0) & np.isfinite(c2)
    den = np.where(fit, c0 + c2 - 2 * best, 1.0)
    offset = np.where(fit & (den > 0), (c0 - c2) / (2 * np.where(den > 0, den, 1.0)), 0.0)
    out = desc.dmin + k + (offset if desc.subpix_en else 0.0)
    return np.where(np.isfinite(best) & ~lout, out, np.nan)


# Metrics
def map_disparity(out_map):
    """Disparity in pixels of every valid map pixel, NaN elsewhere."""
    out_map = np.asarray(out_map, np.uint16)
    valid = (out_map >> 12) < 8
    return np.where(valid, (out_map & 0xFFF) / 16.0, np.nan)


def bad_pixel_rate(out_map, truth, nonoccluded):
    """Share of non-occluded pixels that are invalid or off by more than one.

    Returns (rate counting invalid pixels as bad, rate over valid pixels only,
    share of non-occluded pixels that are valid).
    """
    got = map_disparity(out_map)
    mask = np.asarray(nonoccluded, bool) & np.isfinite(truth)
    valid = mask & np.isfinite(got)
    off = np.abs(np.where(valid, got, 0) - np.where(mask, truth, 0)) > OFF_BY
    total = max(int(mask.sum()), 1)
    return ((int((off & valid).sum()) + int((mask & ~valid).sum())) / total,
            int((off & valid).sum()) / max(int(valid.sum()), 1),
            int(valid.sum()) / total)


def float_agreement(out_map, float_disp):
    """Share of valid map pixels within one disparity of the float SGM."""
    got = map_disparity(out_map)
    valid = np.isfinite(got)
    close = valid & np.isfinite(float_disp) & (np.abs(got - np.nan_to_num(float_disp)) <= OFF_BY)
    return int(close.sum()) / max(int(valid.sum()), 1)
