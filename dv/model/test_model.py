"""Self-checks of the reference model. Run with: python3 -m pytest dv/model -q"""

import sys
import time
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
import cnk_model as m  # noqa: E402
import float_sgm  # noqa: E402


# Scalar implementation written straight from the specification with plain
# loops. It shares no code with the vectorised model on purpose.
def scalar_crc32(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def scalar_clamp(value, low, high):
    return low if value < low else high if value > high else value


def scalar_position(desc, mesh, x, y):
    i, f, j, g = y >> 5, y & 31, x >> 5, x & 31
    out = []
    for c in range(2):
        a0 = int(mesh[i][j][c]) * (32 - f) + int(mesh[i + 1][j][c]) * f
        a1 = int(mesh[i][j + 1][c]) * (32 - f) + int(mesh[i + 1][j + 1][c]) * f
        p = a0 * (32 - g) + a1 * g
        out.append((p + 512) >> 10)
    return out


def scalar_rectify(desc, src, mesh):
    w, h = desc.width, desc.height
    pos = [[scalar_position(desc, mesh, x, y) for x in range(w)] for y in range(h)]
    pix = [[0] * w for _ in range(h)]
    flag = [[False] * w for _ in range(h)]
    bases, los, his, anys = [], [], [], []
    base = 0
    for y in range(h):
        inside = []
        for x in range(w):
            qu, qv = pos[y][x]
            ui, au, vi, av = qu >> 4, qu & 15, qv >> 4, qv & 15
            out = (ui < 0 or vi < 0 or ui > w - 1 or vi > h - 1 or (au != 0 and ui == w - 1)
                   or (av != 0 and vi == h - 1))
            if out:
                flag[y][x] = True
            else:
                inside.append((x, ui, au, vi, av))
        if inside:
            lo = min(vi for _, _, _, vi, _ in inside)
            hi = max(vi + (1 if av else 0) for _, _, _, vi, av in inside)
            base = max(base, lo)
        else:
            lo = hi = 0
        bases.append(base)
        los.append(lo)
        his.append(hi)
        anys.append(bool(inside))
        for x, ui, au, vi, av in inside:
            if vi < base or vi + (1 if av else 0) > base + 63:
                flag[y][x] = True
                continue
            total = (16 - au) * (16 - av) * int(src[vi][ui]) + 128
            if au:
                total += au * (16 - av) * int(src[vi][ui + 1])
            if av:
                total += (16 - au) * av * int(src[vi + 1][ui])
            if au and av:
                total += au * av * int(src[vi + 1][ui + 1])
            pix[y][x] = total >> 8
    return pix, flag, bases, los, his, anys


def scalar_census(img, x, y):
    h, w = len(img), len(img[0])
    centre = img[y][x]
    value, bit = 0, 0
    for yy in range(y - 3, y + 4):
        for xx in range(x - 4, x + 5):
            if yy == y and xx == x:
                continue
            if img[scalar_clamp(yy, 0, h - 1)][scalar_clamp(xx, 0, w - 1)] < centre:
                value |= 1 << bit
            bit += 1
    return value


def scalar_costs(desc, lpix, lflag, rpix, rflag):
    h, w = len(lpix), len(lpix[0])
    levels = 64 * desc.groups
    left_census = [[scalar_census(lpix, x, y) for x in range(w)] for y in range(h)]
    right_census = [[scalar_census(rpix, x, y) for x in range(w)] for y in range(h)]
    cost = [[[0] * levels for _ in range(w)] for _ in range(h)]
    inv = [[[False] * levels for _ in range(w)] for _ in range(h)]
    for y in range(h):
        for x in range(w):
            for k in range(levels):
                d = desc.dmin + k
                if x - d < 0 or lflag[y][x] or rflag[y][x - d]:
                    inv[y][x][k] = True
                    cost[y][x][k] = 255
                    continue
                ham = bin(left_census[y][x] ^ right_census[y][x - d]).count("1")
                sad = 0
                for dy in range(-2, 3):
                    yy = scalar_clamp(y + dy, 0, h - 1)
                    for dx in range(-2, 3):
                        a = lpix[yy][scalar_clamp(x + dx, 0, w - 1)]
                        b = rpix[yy][scalar_clamp(x - d + dx, 0, w - 1)]
                        sad += abs(a - b)
                blend = (desc.weight_census * ham + desc.weight_sad * sad) >> desc.cost_shift
                cost[y][x][k] = min(255, blend)
    return cost, inv


BF_STEPS = [(-1, 0), (-1, -1), (0, -1), (1, -1)]
BF_REVERSE_STEPS = [(1, 0), (1, 1), (0, 1), (-1, 1)]


def scalar_paths(desc, cost, lpix, steps=BF_STEPS):
    h, w, levels = len(cost), len(cost[0]), len(cost[0][0])
    reverse = steps == BF_REVERSE_STEPS
    paths = []
    for dx, dy in steps:
        lr = [[None] * w for _ in range(h)]
        for y in (range(h - 1, -1, -1) if reverse else range(h)):
            for x in (range(w - 1, -1, -1) if reverse else range(w)):
                qx, qy = x + dx, y + dy
                if not (0 <= qx < w and 0 <= qy < h):
                    lr[y][x] = list(cost[y][x])
                    continue
                prev = lr[qy][qx]
                low = min(prev)
                p2 = desc.p2[abs(lpix[y][x] - lpix[qy][qx]) >> 4]
                row = []
                for k in range(levels):
                    best = min(prev[k], low + p2)
                    if k > 0:
                        best = min(best, prev[k - 1] + desc.p1)
                    if k < levels - 1:
                        best = min(best, prev[k + 1] + desc.p1)
                    row.append(cost[y][x][k] + best - low)
                lr[y][x] = row
        paths.append(lr)
    return paths


def scalar_select_pixel(desc, s, inv, outside, no_second=2047):
    """(disp16, dint, code) of one pixel before the left-right check."""
    levels = len(s)
    valid = [k for k in range(levels) if not inv[k]]
    if outside:
        code = 9
    elif not valid:
        code = 8
    else:
        code = None
    if not valid:
        return 0, 0, code
    kstar = valid[0]
    for k in valid:
        if s[k] < s[kstar]:
            kstar = k
    dint = desc.dmin + kstar
    others = [s[k] for k in valid if abs(k - kstar) > 1]
    second = min(others) if others else None
    if code is None and desc.uniq_en and second is not None \
            and 16 * second < (16 + desc.uniq_ratio) * s[kstar]:
        code = 10
    if code is not None:
        return 0, dint, code
    if desc.conf_en:
        margin = no_second if second is None else second - s[kstar]
        code = min(7, margin >> desc.conf_shift)
    else:
        code = 0
    disp16 = 16 * dint
    if desc.subpix_en and (kstar - 1) in valid and (kstar + 1) in valid:
        c0, c1, c2 = s[kstar - 1], s[kstar], s[kstar + 1]
        den = c0 + c2 - 2 * c1
        if den != 0:
            num = 16 * (c0 - c2) + den
            off = num // (2 * den)
            assert -8 <= off <= 8
            disp16 += off
    return disp16, dint, code


def scalar_right_winner(desc, sums, inv, y, xr):
    w, levels = len(sums[0]), len(sums[0][0])
    best = None
    for k in range(levels):
        x = xr + desc.dmin + k
        if x > w - 1 or inv[y][x][k]:
            continue
        if best is None or sums[y][x][k] < sums[y][best + xr + desc.dmin][best]:
            best = k
    return (False, 0) if best is None else (True, desc.dmin + best)


def scalar_job(desc, left, right, lmesh, rmesh):
    """Whole job with plain loops: map, histogram and signatures."""
    left_rect = scalar_rectify(desc, left.tolist(), lmesh.tolist())
    right_rect = scalar_rectify(desc, right.tolist(), rmesh.tolist())
    lpix, lflag = left_rect[0], left_rect[1]
    cost, inv = scalar_costs(desc, lpix, lflag, right_rect[0], right_rect[1])
    paths = scalar_paths(desc, cost, lpix)
    h, w, levels = len(cost), len(cost[0]), len(cost[0][0])
    sums = [[[sum(p[y][x][k] for p in paths) for k in range(levels)] for x in range(w)]
            for y in range(h)]
    extra = {}
    no_second = 2047
    if desc.eight_path:
        # Reverse pass, records and the 12-bit sum
        left_rev = scalar_rectify_reverse(desc, left.tolist(), lmesh.tolist())
        right_rev = scalar_rectify_reverse(desc, right.tolist(), rmesh.tolist())
        cost_rev, _ = scalar_costs(desc, left_rev[0], left_rev[1], right_rev[0], right_rev[1])
        paths_rev = scalar_paths(desc, cost_rev, left_rev[0], BF_REVERSE_STEPS)
        sums_rev = [[[sum(p[y][x][k] for p in paths_rev) for k in range(levels)]
                     for x in range(w)] for y in range(h)]
        records = [[scalar_record(sums_rev[y][x], levels) for x in range(w)] for y in range(h)]
        expanded = [[scalar_expand(records[y][x], levels) for x in range(w)] for y in range(h)]
        forward = sums
        sums = [[[forward[y][x][k] + expanded[y][x][k] for k in range(levels)] for x in range(w)]
                for y in range(h)]
        no_second = 4095
        extra = dict(left_rev=left_rev, right_rev=right_rev, cost_rev=cost_rev,
                     sums_rev=sums_rev, records=records, expanded=expanded,
                     sums_forward=forward)
    sel = [[scalar_select_pixel(desc, sums[y][x], inv[y][x], lflag[y][x], no_second)
            for x in range(w)] for y in range(h)]
    disp = [[sel[y][x][0] for x in range(w)] for y in range(h)]
    code = [[sel[y][x][2] for x in range(w)] for y in range(h)]
    if desc.lr_en:
        for y in range(h):
            for x in range(w):
                if code[y][x] < 8:
                    dint = sel[y][x][1]
                    found, d_right = scalar_right_winner(desc, sums, inv, y, x - dint)
                    assert found
                    if abs(dint - d_right) > desc.lr_thresh:
                        code[y][x], disp[y][x] = 11, 0
    final = [row[:] for row in disp]
    if desc.median_en:
        for y in range(h):
            for x in range(w):
                if code[y][x] >= 8:
                    continue
                window = []
                for yy in range(y - 1, y + 2):
                    for xx in range(x - 1, x + 2):
                        cy, cx = scalar_clamp(yy, 0, h - 1), scalar_clamp(xx, 0, w - 1)
                        window.append(disp[cy][cx] if code[cy][cx] < 8 else disp[y][x])
                final[y][x] = sorted(window)[4]
    out_map = [[(code[y][x] << 12) | final[y][x] for x in range(w)] for y in range(h)]
    hist = [0] * 256
    for row in out_map:
        for value in row:
            if (value >> 12) < 8:
                hist[(value & 0xFFF) >> 4] += 1
    row_crcs = []
    for row in out_map:
        data = []
        for value in row:
            data += [value & 0xFF, value >> 8]
        row_crcs.append(scalar_crc32(data))
    folded = []
    for value in row_crcs:
        folded += [(value >> (8 * b)) & 0xFF for b in range(4)]
    return dict(left_rect=left_rect, right_rect=right_rect, cost=cost, inv=inv, paths=paths, sums=sums,
                sel=sel, map=out_map, hist=hist,
                crc_left=scalar_crc32([v for row in lpix for v in row]),
                crc_right=scalar_crc32([v for row in right_rect[0] for v in row]),
                crc_map=scalar_crc32(folded), **extra)


# Random small cases
def random_case(seed, groups=1, features=True):
    rng = np.random.default_rng(seed)
    width = int(rng.choice([16, 32, 48]))
    height = int(rng.choice([1, 2, 3, 5, 7, 9]))
    desc = m.Desc(
        tag=int(rng.integers(256)), width=width, height=height, groups=groups,
        dmin=int(rng.choice([0, 1, 3, int(rng.integers(0, 12))])),
        weight_census=int(rng.integers(16)), weight_sad=int(rng.integers(16)),
        cost_shift=int(rng.integers(16)), p1=int(rng.integers(256)),
        p2=[int(v) for v in rng.integers(0, 256, 16)])
    if rng.random() < 0.5:
        desc.p1 = int(rng.integers(0, 24))
        desc.cost_shift = int(rng.integers(2, 7))
    if features:
        desc.subpix_en = desc.uniq_en = desc.lr_en = desc.median_en = desc.conf_en = 1
        desc.uniq_ratio = int(rng.integers(16))
        desc.lr_thresh = int(rng.integers(4))
        desc.conf_shift = int(rng.integers(6))
    desc = m.layout(desc)
    levels = rng.choice([2, 4, 256])
    left = (rng.integers(0, levels, (height, width)) * (255 // (levels - 1))).astype(np.uint8)
    right = np.roll(left, -int(rng.integers(0, 8)), axis=1)
    noise = rng.integers(-8, 9, right.shape)
    right = np.clip(right.astype(int) + noise * (levels == 256), 0, 255).astype(np.uint8)
    lmesh = m.random_mesh(width, height, rng, jitter=float(rng.choice([0.5, 3.0, 12.0])))
    rmesh = m.random_mesh(width, height, rng, jitter=float(rng.choice([0.5, 3.0, 12.0])))
    return desc, left, right, lmesh, rmesh


BRUTE_SEEDS = list(range(12))


@pytest.fixture(scope="module")
def brute_cases():
    cases = []
    for seed in BRUTE_SEEDS:
        desc, left, right, lmesh, rmesh = random_case(seed, groups=2 if seed == 5 else 1)
        cases.append((desc, left, right, lmesh, rmesh, scalar_job(desc, left, right, lmesh, rmesh)))
    return cases


def model_intermediates(desc, left, right, lmesh, rmesh):
    left_rect = m.rectify(desc, left, lmesh)
    right_rect = m.rectify(desc, right, rmesh)
    cost, inv = m.cost_volume(desc, left_rect.pix, left_rect.flag, right_rect.pix, right_rect.flag)
    paths = m.path_costs(desc, cost, inv, left_rect.pix)
    sums = m.path_sum(desc, cost, inv, left_rect.pix)
    return left_rect, right_rect, cost, inv, paths, sums


def test_brute_force_rectify(brute_cases):
    for desc, left, right, lmesh, rmesh, scalar in brute_cases:
        for src, mesh, ref in ((left, lmesh, scalar["left_rect"]), (right, rmesh, scalar["right_rect"])):
            got = m.rectify(desc, src, mesh)
            assert got.pix.tolist() == ref[0], desc
            assert got.flag.tolist() == ref[1]
            assert got.base.tolist() == ref[2]
            assert got.any.tolist() == ref[5]
            assert [lo for lo, a in zip(got.lo.tolist(), ref[5]) if a] == \
                [lo for lo, a in zip(ref[3], ref[5]) if a]
            assert [hi for hi, a in zip(got.hi.tolist(), ref[5]) if a] == \
                [hi for hi, a in zip(ref[4], ref[5]) if a]


TALL_MESHES = [
    ("spread", lambda w, h, rng: m.spread_mesh(w, h, rows=100)),
    ("zoom", lambda w, h, rng: m.zoom_mesh(w, h, 1.8)),
    ("flip", lambda w, h, rng: m.zoom_mesh(w, h, -1.0)),
    ("rotated", lambda w, h, rng: m.rotated_mesh(w, h, 35)),
    ("jitter", lambda w, h, rng: m.random_mesh(w, h, rng, jitter=40.0)),
]


@pytest.mark.parametrize("name,maker", TALL_MESHES)
def test_brute_force_rectify_tall(name, maker):
    # Tall images with meshes that span more than the 64-row window
    rng = np.random.default_rng(len(name))
    window_flags = 0
    for width, height in ((64, 100), (48, 141)):
        desc = m.Desc(width=width, height=height)
        src = rng.integers(0, 256, (height, width), dtype=np.uint8)
        mesh = maker(width, height, rng)
        got = m.rectify(desc, src, mesh)
        ref = scalar_rectify(desc, src.tolist(), mesh.tolist())
        assert got.pix.tolist() == ref[0]
        assert got.flag.tolist() == ref[1]
        assert got.base.tolist() == ref[2]
        window_flags += int(np.sum(got.flag & ~outside_only(desc, mesh)))
    if name in ("spread", "jitter"):
        assert window_flags > 0


def test_brute_force_flags_present(brute_cases):
    # The random meshes must exercise flagged pixels, or the checks above prove little
    flagged = sum(int(np.sum(scalar["left_rect"][1])) for *_, scalar in brute_cases)
    inside = sum(int(np.size(scalar["left_rect"][1]) - np.sum(scalar["left_rect"][1])) for *_, scalar in brute_cases)
    assert flagged > 20 and inside > 500


def test_brute_force_cost_volume(brute_cases):
    for desc, left, right, lmesh, rmesh, scalar in brute_cases:
        left_rect, right_rect, cost, inv, _, _ = model_intermediates(desc, left, right, lmesh, rmesh)
        assert inv.tolist() == scalar["inv"]
        assert cost.tolist() == scalar["cost"]


def test_brute_force_path_costs(brute_cases):
    for desc, left, right, lmesh, rmesh, scalar in brute_cases:
        _, _, _, _, paths, sums = model_intermediates(desc, left, right, lmesh, rmesh)
        for path in range(4):
            assert paths[path].tolist() == scalar["paths"][path], (desc, path)
        assert sums.tolist() == scalar["sums"]


def test_brute_force_select(brute_cases):
    for desc, left, right, lmesh, rmesh, scalar in brute_cases:
        left_rect, _, _, inv, _, sums = model_intermediates(desc, left, right, lmesh, rmesh)
        disp16, dint, code = m.select(desc, sums, inv, left_rect.flag)
        h, w = code.shape
        for y in range(h):
            for x in range(w):
                ref = scalar["sel"][y][x]
                assert (int(disp16[y, x]), int(code[y, x])) == (ref[0], ref[2]), (desc, x, y)
                if ref[2] != 8 and ref[2] != 9:
                    assert int(dint[y, x]) == ref[1]


def test_brute_force_right_winners(brute_cases):
    for desc, left, right, lmesh, rmesh, scalar in brute_cases:
        _, _, _, inv, _, sums = model_intermediates(desc, left, right, lmesh, rmesh)
        found, d_right = m.right_winners(desc, sums, inv)
        h, w = found.shape
        for y in range(h):
            for xr in range(w):
                ref = scalar_right_winner(desc, scalar["sums"], scalar["inv"], y, xr)
                assert (bool(found[y, xr]), int(d_right[y, xr])) == ref


def test_brute_force_whole_job(brute_cases):
    for desc, left, right, lmesh, rmesh, scalar in brute_cases:
        memory = m.Memory()
        memory.place_job(desc, left, right, lmesh, rmesh)
        result = m.run_job(desc, memory)
        assert result.status.cause == m.CAUSE_OK
        assert result.map.tolist() == scalar["map"], desc
        assert result.hist.tolist() == scalar["hist"]
        assert (result.crc_left, result.crc_right, result.crc_map) == \
            (scalar["crc_left"], scalar["crc_right"], scalar["crc_map"])
        assert memory.read_map(desc).tolist() == scalar["map"]
        assert memory.read_hist(desc).tolist() == scalar["hist"]


@pytest.mark.parametrize("strip_rows", [1, 2, 3])
def test_strips_match_brute_force(brute_cases, monkeypatch, strip_rows):
    # Large frames run in strips of rows, which must not change any result
    for desc, left, right, lmesh, rmesh, scalar in brute_cases:
        monkeypatch.setattr(m, "STRIP_ELEMENTS", strip_rows * desc.width * desc.levels)
        result = m.run_images(desc, left, right, lmesh, rmesh, keep=True)
        assert result.map.tolist() == scalar["map"]
        assert result.sums.tolist() == scalar["sums"]


def test_brute_force_codes_exercised(brute_cases):
    # Every code the spec defines must appear somewhere in the random cases
    codes = set()
    subpixel = 0
    for *_, scalar in brute_cases:
        for row in scalar["map"]:
            for value in row:
                codes.add(value >> 12)
                subpixel += (value >> 12) < 8 and (value & 15) != 0
    assert {8, 9, 10, 11} <= codes
    assert len(codes & set(range(8))) >= 3
    assert subpixel > 0


def test_brute_force_ties():
    # Two grey levels make many equal sums, so the lowest-k rule decides
    for seed in (100, 101):
        rng = np.random.default_rng(seed)
        desc = m.layout(m.Desc(width=16, height=3, dmin=int(rng.integers(3)), p1=0,
                               p2=[0] * 16, weight_census=0, weight_sad=0,
                               subpix_en=1, uniq_en=1, lr_en=1, median_en=1, conf_en=1))
        image = (rng.integers(0, 2, (3, 16)) * 200).astype(np.uint8)
        mesh = m.identity_mesh(16, 3)
        scalar = scalar_job(desc, image, image, mesh, mesh)
        memory = m.Memory()
        memory.place_job(desc, image, image, mesh, mesh)
        assert m.run_job(desc, memory).map.tolist() == scalar["map"]


# Signatures
def test_crc_check_value():
    assert m.crc32(b"123456789") == 0xCBF43926
    assert scalar_crc32(b"123456789") == 0xCBF43926


def test_crc_random_and_step():
    rng = np.random.default_rng(7)
    for n in (0, 1, 5, 16, 1000):
        data = rng.integers(0, 256, n, dtype=np.uint8).tobytes()
        assert m.crc32(data) == scalar_crc32(data)
        assert m.crc32_step(0xFFFFFFFF, data) ^ 0xFFFFFFFF == scalar_crc32(data)


def test_crc_of_map_two_steps():
    out_map = np.array([[0x1234, 0xABCD], [0x0001, 0x9000]], np.uint16)
    rows = [scalar_crc32(bytes([0x34, 0x12, 0xCD, 0xAB])), scalar_crc32(bytes([0x01, 0x00, 0x00, 0x90]))]
    folded = b"".join(v.to_bytes(4, "little") for v in rows)
    assert m.crc_of_map(out_map) == scalar_crc32(folded)


# Rectification
@pytest.mark.parametrize("width,height", [(16, 1), (48, 33), (64, 64), (1920, 3)])
def test_identity_mesh_is_transparent(width, height):
    rng = np.random.default_rng(width + height)
    src = rng.integers(0, 256, (height, width), dtype=np.uint8)
    desc = m.Desc(width=width, height=height)
    out = m.rectify(desc, src, m.identity_mesh(width, height))
    assert not out.flag.any()
    assert np.array_equal(out.pix, src)


@pytest.mark.parametrize("du,dv", [(5, 0), (-3, 0), (0, 2), (7, -4)])
def test_shifted_mesh_shifts(du, dv):
    width, height = 64, 40
    rng = np.random.default_rng(3)
    src = rng.integers(0, 256, (height, width), dtype=np.uint8)
    out = m.rectify(m.Desc(width=width, height=height), src,
                    m.shifted_mesh(width, height, du, dv))
    for y in range(height):
        for x in range(width):
            sx, sy = x + du, y + dv
            if 0 <= sx < width and 0 <= sy < height:
                assert not out.flag[y, x] and out.pix[y, x] == src[sy, sx]
            else:
                assert out.flag[y, x] and out.pix[y, x] == 0


def test_half_pixel_shift_interpolates():
    width, height = 32, 4
    src = np.tile(np.arange(width, dtype=np.uint8) * 4, (height, 1))
    out = m.rectify(m.Desc(width=width, height=height), src, m.shifted_mesh(width, height, 0.5))
    # (8 a + 8 b + 128) >> 8 on the 1/16 weights, the last column is outside
    assert out.pix[0, :-1].tolist() == [(128 * 4 * x + 128 * 4 * (x + 1) + 128) >> 8
                                          for x in range(width - 1)]
    assert out.flag[:, -1].all() and not out.flag[:, :-1].any()


def test_far_column_keeps_window():
    # One node column far outside must not move the window away from the image rows
    width, height = 128, 96
    rng = np.random.default_rng(4)
    src = rng.integers(0, 256, (height, width), dtype=np.uint8)
    out = m.rectify(m.Desc(width=width, height=height), src,
                    m.far_column_mesh(width, height, column=0))
    # Only in-image positions set the bounds, so the window follows row y
    assert np.all(out.base <= np.arange(height))
    assert np.all(out.base >= np.arange(height) - 63)
    assert not out.flag[:, 32:].any()
    assert np.array_equal(out.pix[:, 32:], src[:, 32:])
    assert out.flag[:, 0].all()


def test_spread_mesh_flags_rows_beyond_window():
    width, height = 256, 128
    desc = m.Desc(width=width, height=height)
    mesh = m.spread_mesh(width, height, rows=100)
    out = m.rectify(desc, np.full((height, width), 77, np.uint8), mesh)
    assert (out.flag & ~outside_only(desc, mesh)).any()
    assert np.all(out.pix[~out.flag] == 77)


def outside_only(desc, mesh):
    qu, qv = m.mesh_positions(desc, mesh)
    ui, au, vi, av = qu >> 4, qu & 15, qv >> 4, qv & 15
    w, h = desc.width, desc.height
    return ((ui < 0) | (vi < 0) | (ui > w - 1) | (vi > h - 1) | ((au != 0) & (ui == w - 1))
            | ((av != 0) & (vi == h - 1)))


def test_window_base_never_moves_back():
    for maker in (lambda w, h: m.rotated_mesh(w, h, 10), lambda w, h: m.barrel_mesh(w, h, 0.2),
                  lambda w, h: m.zoom_mesh(w, h, 1.8), lambda w, h: m.outside_mesh(w, h)):
        desc = m.Desc(width=192, height=130)
        out = m.rectify(desc, np.zeros((130, 192), np.uint8), maker(192, 130))
        assert np.all(np.diff(out.base) >= 0)
        assert out.flag.any()


# Matching and selection
@pytest.mark.parametrize("disparity,dmin,groups", [(10, 0, 1), (37, 5, 1), (100, 20, 2)])
def test_constant_disparity_scene(disparity, dmin, groups):
    width, height = 256, 24
    scene = m.constant_scene(width, height, disparity, seed=disparity)
    desc = m.layout(m.Desc(width=width, height=height, dmin=dmin, groups=groups))
    memory = m.Memory()
    mesh = m.identity_mesh(width, height)
    memory.place_job(desc, scene.left, scene.right, mesh, mesh)
    result = m.run_job(desc, memory)
    interior = result.map[4:-4, disparity + 8:-8]
    assert np.all(interior >> 12 == 0)
    assert np.all((interior & 0xFFF) == 16 * disparity)


def test_flat_scene_lowest_disparity_wins():
    width, height = 96, 9
    scene = m.flat_scene(width, height, 90)
    for dmin in (0, 4):
        desc = m.layout(m.Desc(width=width, height=height, dmin=dmin, groups=1, p1=10,
                               p2=[40] * 16))
        memory = m.Memory()
        mesh = m.identity_mesh(width, height)
        memory.place_job(desc, scene.left, scene.right, mesh, mesh)
        result = m.run_job(desc, memory)
        codes = result.map >> 12
        assert np.all(codes[:, :dmin] == m.CODE_NO_MATCH)
        assert np.all(codes[:, dmin:] == 0)
        assert np.all((result.map[:, dmin:] & 0xFFF) == 16 * dmin)


def test_path_cost_bound():
    rng = np.random.default_rng(11)
    for trial in range(6):
        width, height = 48, 12
        desc = m.Desc(width=width, height=height, groups=1 + trial % 3 if trial < 3 else 1,
                      dmin=0, p1=int(rng.integers(256)), p2=[int(v) for v in rng.integers(0, 256, 16)],
                      weight_census=15, weight_sad=15, cost_shift=int(rng.integers(0, 6)))
        lpix = rng.integers(0, 256, (height, width), dtype=np.uint8)
        rpix = rng.integers(0, 256, (height, width), dtype=np.uint8)
        lflag = rng.random((height, width)) < 0.05
        rflag = rng.random((height, width)) < 0.05
        lpix[lflag] = 0
        rpix[rflag] = 0
        cost, inv = m.cost_volume(desc, lpix, lflag, rpix, rflag)
        paths = m.path_costs(desc, cost, inv, lpix).astype(np.int32)
        limit = 255 + np.asarray(desc.p2)[m.p2_indices(desc, lpix)]
        assert paths.min() >= 0
        assert np.all(paths <= limit[..., None])
        assert paths.max() <= 511
        assert m.path_sum(desc, cost, inv, lpix).max() <= 2047


def test_subpixel_offset_range():
    rng = np.random.default_rng(12)
    desc = m.Desc(width=16, height=1, subpix_en=1)
    sums = rng.integers(0, 2048, (1, 16, 64))
    inv = np.zeros((1, 16, 64), bool)
    disp16, dint, code = m.select(desc, sums, inv, np.zeros((1, 16), bool))
    off = disp16 - 16 * dint
    assert np.all((off >= -8) & (off <= 8))


# Accuracy against ground truth and the float SGM, with the requirements' limits
BAD_PIXEL_LIMIT = 0.04
FLOAT_AGREEMENT = 0.99


FLAT_PATCH_ISSUE = ("known issue: a textureless quarter of a slanted plane gives about 7.6% "
                    "bad pixels, because SGM fills it from its borders and the slant does not")


@pytest.mark.parametrize("width,height,dmin,groups,flat", [
    (320, 48, 10, 1, False),
    (384, 40, 0, 2, False),
    pytest.param(384, 40, 0, 2, True, marks=pytest.mark.xfail(reason=FLAT_PATCH_ISSUE)),
])
def test_accuracy(width, height, dmin, groups, flat):
    desc = m.layout(m.Desc(width=width, height=height, dmin=dmin, groups=groups, subpix_en=1,
                           uniq_en=1, lr_en=1, median_en=1, conf_en=1, uniq_ratio=1,
                           lr_thresh=1, conf_shift=2))
    scene = m.plane_scene(width, height, seed=width, dmin=dmin, levels=64 * groups, flat=flat)
    mesh = m.identity_mesh(width, height)
    memory = m.Memory()
    memory.place_job(desc, scene.left, scene.right, mesh, mesh)
    result = m.run_job(desc, memory)
    bad, bad_valid, valid_share = float_sgm.bad_pixel_rate(result.map, scene.disparity,
                                                           scene.nonoccluded)
    agreement = float_sgm.float_agreement(
        result.map, float_sgm.disparity(desc, scene.left, scene.right, mesh, mesh))
    print(f"{width}x{height}: bad {bad:.4f} (valid only {bad_valid:.4f}, "
          f"valid {valid_share:.4f}), float agreement {agreement:.4f}")
    assert bad <= BAD_PIXEL_LIMIT
    assert agreement >= FLOAT_AGREEMENT
    assert valid_share > 0.9


def test_bad_pixel_metric():
    out_map = np.array([[16 * 5, 16 * 7, 8 << 12, 16 * 3 + 8]], np.uint16)
    truth = np.array([[5.5, 5.0, 4.0, 3.0]])
    mask = np.array([[True, True, True, False]])
    # Pixel 1 is off by two and pixel 2 is invalid
    assert float_sgm.bad_pixel_rate(out_map, truth, mask) == (2 / 3, 1 / 2, 2 / 3)
    assert float_sgm.float_agreement(out_map, np.array([[5.0, 9.0, 4.0, 3.4]])) == 2 / 3


# Descriptor check
def valid_desc():
    return m.layout(m.Desc(width=64, height=32, groups=1))


LIMIT_CASES = [
    ("width", 16, True), ("width", 1920, True), ("width", 0, False), ("width", 1936, False),
    ("width", 24, False), ("height", 1, True), ("height", 1280, True), ("height", 0, False),
    ("height", 1281, False), ("groups", 1, True), ("groups", 3, True), ("groups", 0, False),
    ("watchdog", 1, True), ("watchdog", 0, False),
]


@pytest.mark.parametrize("name,value,ok", LIMIT_CASES)
def test_descriptor_limits(name, value, ok):
    desc = valid_desc()
    setattr(desc, name, value)
    desc = m.layout(desc)
    if name == "watchdog":
        desc.watchdog = value
    assert m.check_descriptor(desc) == ok, m.descriptor_errors(desc)


@pytest.mark.parametrize("groups,dmin,ok", [(1, 192, True), (1, 193, False), (3, 64, True),
                                            (3, 65, False), (2, 128, True), (2, 129, False)])
def test_descriptor_disparity_limit(groups, dmin, ok):
    desc = valid_desc()
    desc.groups, desc.dmin = groups, dmin
    assert m.check_descriptor(desc) == ok


@pytest.mark.parametrize("name", m.ADDRESS_FIELDS)
def test_descriptor_alignment(name):
    desc = valid_desc()
    assert m.check_descriptor(desc)
    setattr(desc, name, getattr(desc, name) + 16)
    if name.endswith("_stride") or name == "hist_base":
        assert m.check_descriptor(desc)
    setattr(desc, name, getattr(desc, name) + 8)
    assert not m.check_descriptor(desc)


@pytest.mark.parametrize("region,row_bytes", [("left", 64), ("right", 64), ("map", 128),
                                              ("lmesh", 16), ("rmesh", 16)])
def test_descriptor_stride_minimum(region, row_bytes):
    desc = valid_desc()
    setattr(desc, region + "_stride", row_bytes)
    assert m.check_descriptor(desc)
    setattr(desc, region + "_stride", row_bytes - 16)
    assert not m.check_descriptor(desc)


def test_descriptor_mesh_row_bytes():
    # NC = ceil(W / 32) + 1 nodes of 4 bytes, read as whole beats
    for width, row_bytes in ((16, 16), (96, 16), (128, 32), (1920, 256)):
        desc = m.layout(m.Desc(width=width, height=8))
        assert m.mesh_row_bytes(desc) == row_bytes
        desc.lmesh_stride = row_bytes
        assert m.check_descriptor(desc)
        desc.lmesh_stride = row_bytes - 16
        assert not m.check_descriptor(desc)


@pytest.mark.parametrize("region,rows,row_bytes", [("left", 32, 64), ("right", 32, 64),
                                                   ("map", 32, 128), ("lmesh", 2, 16),
                                                   ("rmesh", 2, 16)])
def test_descriptor_wrap(region, rows, row_bytes):
    desc = valid_desc()
    stride = getattr(desc, region + "_stride")
    last = (1 << 32) - stride * (rows - 1) - row_bytes
    setattr(desc, region + "_base", last)
    assert m.check_descriptor(desc), m.descriptor_errors(desc)
    setattr(desc, region + "_base", last + 16)
    assert not m.check_descriptor(desc)


def test_descriptor_hist_wrap():
    desc = valid_desc()
    desc.hist_base = (1 << 32) - 1024
    assert m.check_descriptor(desc)
    desc.hist_base += 16
    assert not m.check_descriptor(desc)


@pytest.mark.parametrize("enable,bit", [("subpix_en", m.FEAT_SUBPIX), ("uniq_en", m.FEAT_UNIQUE),
                                        ("lr_en", m.FEAT_LR), ("median_en", m.FEAT_MEDIAN),
                                        ("conf_en", m.FEAT_CONF)])
def test_descriptor_features(enable, bit):
    desc = valid_desc()
    setattr(desc, enable, 1)
    assert m.check_descriptor(desc, features=bit)
    assert not m.check_descriptor(desc, features=m.FEATURES_ALL & ~bit)
    assert m.check_descriptor(valid_desc(), features=0)


def test_bad_descriptor_job():
    desc = valid_desc()
    desc.width = 24
    memory = m.Memory()
    result = m.run_job(desc, memory)
    assert result.status.cause == m.CAUSE_BAD_DESC
    assert (result.crc_left, result.crc_right, result.crc_map) == (0, 0, 0)
    assert result.status.word == desc.tag | 4 << 8 | 1 << 31
    assert not memory.written(desc.map_base, 64).any()


def test_field_range_is_enforced():
    desc = valid_desc()
    desc.weight_sad = 16
    with pytest.raises(ValueError):
        m.check_descriptor(desc)


# Case generator
def test_gen_cases_round_trip(tmp_path):
    # The written memory image, run again from the hex file, gives the expected files
    import subprocess
    root = Path(__file__).resolve().parents[2]
    out = tmp_path / "case"
    subprocess.run([sys.executable, str(root / "dv" / "tests" / "gen_cases.py"), "--case",
                    "back_to_back", "--seed", "4", "--width", "64", "--height", "6",
                    "--features", "0", "--out", str(out)], check=True, capture_output=True)
    memory = m.Memory.from_hex(out / "memory.hex")
    blocks = (out / "jobs.txt").read_text().split("job\n")[1:]
    assert len(blocks) == 4
    for index, block in enumerate(blocks):
        fields = {}
        for line in block.splitlines():
            name, *values = line.split()
            if name == "p2":
                fields[name] = [int(v, 0) for v in values]
            elif values and not name.startswith("expect"):
                fields[name] = int(values[0], 0)
            elif values:
                fields[name] = int(values[0], 0)
        expected = m.Memory.from_hex(out / f"expect_{index}.hex")
        desc = m.Desc(**{k: v for k, v in fields.items() if not k.startswith("expect")})
        result = m.run_job(desc, memory, features=0)
        assert fields["expect_word"] == result.status.word == (1 << 31) | desc.tag
        assert fields["expect_crc_map"] == result.crc_map
        assert np.array_equal(expected.read_map(desc), result.map)
        assert np.array_equal(expected.read_hist(desc), result.hist)
        assert result.hist.sum() > 0


# Memory and registers
def test_memory_hex_round_trip(tmp_path):
    memory = m.Memory()
    memory.write(0x0FFE, bytes([1, 2, 3, 4]))
    memory.write(0x20000, bytes(range(40)))
    path = tmp_path / "mem.hex"
    memory.to_hex(path)
    lines = path.read_text().split("\n")
    assert "@00000ffe" in lines and "@00020000" in lines
    back = m.Memory.from_hex(path)
    assert back.read(0x0FFE, 4) == bytes([1, 2, 3, 4])
    assert back.read(0x20000, 40) == bytes(range(40))
    assert not back.written(0x1002, 1).any()


def test_mesh_encoding():
    mesh = np.array([[[-16, 32767], [-32768, 5]]])
    rows = m.encode_mesh(mesh)
    assert rows.tolist() == [[0xF0, 0xFF, 0xFF, 0x7F, 0x00, 0x80, 0x05, 0x00]]
    assert m.decode_mesh(rows, 2).tolist() == mesh.tolist()


def test_desc_registers():
    desc = valid_desc()
    desc.p2 = list(range(16))
    desc.width, desc.height, desc.dmin, desc.groups = 1920, 1280, 7, 3
    desc.lr_en, desc.uniq_ratio, desc.lr_thresh, desc.conf_shift = 1, 5, 2, 9
    regs = m.desc_registers(desc)
    assert regs[0x044] == 1920 | 1280 << 16
    assert regs[0x048] == 7 | 3 << 16
    assert regs[0x04C] == 4 | 5 << 8 | 2 << 12 | 9 << 16
    assert regs[0x058] == 0x03020100 and regs[0x064] == 0x0F0E0D0C
    assert regs[0x068] == desc.left_base and regs[0x090] == desc.hist_base


# Run time of the strips the performance tests use
@pytest.mark.parametrize("height", [32, 64])
def test_strip_run_time(height):
    desc = m.layout(m.Desc(width=1920, height=height, groups=3))
    scene = m.plane_scene(1920, height, seed=1, levels=192)
    memory = m.Memory()
    mesh = m.identity_mesh(1920, height)
    memory.place_job(desc, scene.left, scene.right, mesh, mesh)
    start = time.monotonic()
    result = m.run_job(desc, memory)
    elapsed = time.monotonic() - start
    print(f"run_job 1920x{height} at 192 levels: {elapsed:.2f} s")
    assert result.status.cause == m.CAUSE_OK
    assert elapsed < 60


# Eight-path mode: records
def scalar_record(sb, levels):
    """Record of one pixel as an integer, with plain loops."""
    table = [0, 8, 16, 32, 64, 128, 256, 512]
    kb = 0
    for k in range(levels):
        if sb[k] < sb[kb]:
            kb = k
    record = kb | sb[kb] << 8
    for n, j in enumerate((-2, -1, 1, 2)):
        k = kb + j
        fine = 63 if k < 0 or k >= levels else min(63, sb[k] - sb[kb])
        record |= fine << (19 + 6 * n)
    for b in range(24):
        least = None
        for k in range(8 * b, 8 * b + 8):
            if k < levels and abs(k - kb) > 2:
                delta = sb[k] - sb[kb]
                least = delta if least is None else min(least, delta)
        code = 0
        if least is not None:
            for c in range(1, 8):
                if table[c] - least < least - table[c - 1]:
                    code = c
        record |= code << (43 + 3 * b)
    return record


def scalar_expand(record, levels):
    table = [0, 8, 16, 32, 64, 128, 256, 512]
    kb = record & 0xFF
    sb_kb = (record >> 8) & 0x7FF
    out = []
    for k in range(levels):
        if k == kb:
            step = 0
        elif abs(k - kb) <= 2:
            n = {-2: 0, -1: 1, 1: 2, 2: 3}[k - kb]
            step = (record >> (19 + 6 * n)) & 63
        else:
            step = table[(record >> (43 + 3 * (k >> 3))) & 7]
        out.append(min(2047, sb_kb + step))
    return out


def pack_record(kb, sb_kb, fine, codes):
    value = kb | sb_kb << 8
    for n, f in enumerate(fine):
        value |= f << (19 + 6 * n)
    for b, c in enumerate(codes):
        value |= c << (43 + 3 * b)
    return value


def test_record_layout_constants():
    assert (m.REC_FINE_W, m.REC_BIN_W, m.REC_BINS) == (6, 3, 24)
    assert m.REC_BIN_TABLE == (0, 8, 16, 32, 64, 128, 256, 512)
    assert m.REC_FINE_LSB == 19 and m.REC_BIN_LSB == 43
    assert m.REC_BIN_LSB + m.REC_BINS * m.REC_BIN_W == 115


def test_record_kb_at_zero():
    sb = [1000] * 64
    sb[0], sb[1], sb[2], sb[5], sb[9] = 100, 110, 163, 108, 300
    # Bin 1 holds 200, which is 56 below 256 and 72 above 128
    codes = [1, 6] + [7] * 6 + [0] * 16
    expected = pack_record(0, 100, [63, 63, 10, 63], codes)
    assert m.record_encode(sb, 64) == expected
    assert expected == scalar_record(sb, 64)
    e = m.record_expand(expected, 64)
    assert e[:4].tolist() == [100, 110, 163, 108]
    assert e[9] == 100 + 256 and e[8] == 356 and e[16] == 612 and e[63] == 612


def test_record_kb_at_last_level():
    sb = [500] * 64
    sb[63], sb[62], sb[61], sb[60] = 10, 12, 73, 18
    # 490 is past the last midpoint, 384
    codes = [7] * 7 + [1] + [0] * 16
    expected = pack_record(63, 10, [63, 2, 63, 63], codes)
    assert m.record_encode(sb, 64) == expected
    assert expected == scalar_record(sb, 64)
    e = m.record_expand(expected, 64)
    assert e[63] == 10 and e[62] == 12 and e[61] == 73 and e[60] == 18 and e[0] == 522


def test_record_ties_take_lowest_level():
    sb = [400] * 128
    sb[5] = sb[6] = sb[40] = sb[100] = 50
    record = m.record_encode(sb, 128)
    assert record & 0xFF == 5 and (record >> 8) & 0x7FF == 50
    assert (record >> 31) & 63 == 0
    # Bins holding another minimum get code 0, the others 350 -> code 6
    codes = [(record >> (43 + 3 * b)) & 7 for b in range(24)]
    assert codes == [6, 6, 6, 6, 6, 0, 6, 6, 6, 6, 6, 6, 0, 6, 6, 6] + [0] * 8
    assert record == scalar_record(sb, 128)
    e = m.record_expand(record, 128)
    assert e[40] == 50 and e[100] == 50 and e[6] == 50


def test_record_saturated_fine_deltas():
    sb = [2047] * 64
    sb[20], sb[18], sb[19], sb[21], sb[22] = 1000, 1064, 1063, 1500, 1001
    record = m.record_encode(sb, 64)
    fine = [(record >> (19 + 6 * n)) & 63 for n in range(4)]
    assert fine == [63, 63, 63, 1]
    e = m.record_expand(record, 64)
    # Expansion loses the saturated deltas and saturates the sum at 2047
    assert e[18:23].tolist() == [1063, 1063, 1000, 1063, 1001]
    assert e[0] == min(2047, 1000 + 512) == 1512
    # Every code at 7
    e = m.record_expand(pack_record(3, 2000, [63] * 4, [7] * 24), 64)
    assert e[3] == 2000 and e[4] == 2047 and e[40] == 2047


def test_record_bins_next_to_winner():
    # kb = 8 leaves levels 6 and 7 out of bin 0 and 8 to 10 out of bin 1
    sb = [900] * 64
    sb[8], sb[6], sb[7], sb[9], sb[10] = 100, 101, 102, 103, 104
    sb[3], sb[11] = 133, 117
    record = m.record_encode(sb, 64)
    codes = [(record >> (43 + 3 * b)) & 7 for b in range(24)]
    assert codes[0] == 3 and codes[1] == 2
    assert record == scalar_record(sb, 64)
    e = m.record_expand(record, 64)
    assert e[6:11].tolist() == [101, 102, 100, 103, 104]
    assert e[0] == 132 and e[12] == 116


MIDPOINTS = (4, 12, 24, 48, 96, 192, 384)


def midpoint_sums(offset):
    # kb = 0 at 100, and bin b from 1 to 7 holds midpoint b - 1 plus offset
    sb = [1000] * 64
    sb[0] = 100
    for b in range(1, 8):
        sb[8 * b + 4] = 100 + MIDPOINTS[b - 1] + offset
    return sb


def test_record_bins_on_midpoints():
    # A tie takes the lower code, which is also the floor code
    sb = midpoint_sums(0)
    codes = [7, 0, 1, 2, 3, 4, 5, 6] + [0] * 16
    expected = pack_record(0, 100, [63] * 4, codes)
    assert m.record_encode(sb, 64) == expected
    assert expected == scalar_record(sb, 64)
    floor = m.RecordLayout(rounding="floor")
    assert m.decode_records(m.encode_records(np.array(sb), floor), floor).codes.tolist() == codes
    e = m.record_expand(expected, 64)
    assert e[12] == 100 and e[20] == 108 and e[60] == 100 + 256


def test_record_bins_above_midpoints():
    sb = midpoint_sums(1)
    codes = [7, 1, 2, 3, 4, 5, 6, 7] + [0] * 16
    expected = pack_record(0, 100, [63] * 4, codes)
    assert m.record_encode(sb, 64) == expected
    assert expected == scalar_record(sb, 64)
    # Floor still rounds these down
    floor = m.RecordLayout(rounding="floor")
    fields = m.decode_records(m.encode_records(np.array(sb), floor), floor)
    assert fields.codes.tolist() == [7, 0, 1, 2, 3, 4, 5, 6] + [0] * 16
    e = m.record_expand(expected, 64)
    assert e[12] == 108 and e[20] == 116 and e[60] == 100 + 512


@pytest.mark.parametrize("levels", [64, 128, 192])
def test_record_bins_past_range(levels):
    sb = [1500] * levels
    sb[levels // 2] = 0
    record = m.record_encode(sb, levels)
    codes = [(record >> (43 + 3 * b)) & 7 for b in range(24)]
    assert codes[:levels // 8] == [7] * (levels // 8)
    assert codes[levels // 8:] == [0] * (24 - levels // 8)
    assert record >> 115 == 0


@pytest.mark.parametrize("levels", [64, 128, 192])
def test_records_against_scalar(levels):
    rng = np.random.default_rng(levels)
    for spread in (4, 80, 2048):
        sb = rng.integers(0, spread, (3, 7, levels))
        sb[0, 0, :] = 2047
        records = m.encode_records(sb)
        assert records.shape == (3, 7, 16) and records.dtype == np.uint8
        expanded = m.expand_records(records, levels)
        for y in range(3):
            for x in range(7):
                ref = scalar_record(sb[y, x].tolist(), levels)
                assert m.record_bytes(ref) == records[y, x].tobytes()
                assert expanded[y, x].tolist() == scalar_expand(ref, levels)
        # E is exact at kb and never below it
        kb = sb.argmin(axis=2)
        assert np.array_equal(np.take_along_axis(expanded, kb[..., None], 2),
                              np.take_along_axis(sb, kb[..., None], 2))
        assert np.all(expanded >= sb.min(axis=2, keepdims=True))

        # Nearest rounding can land above a bin's minimum, by less than half the
        # top step (512 - 256), while floor never does.
        assert np.all(expanded < sb + 128)
        floor = m.RecordLayout(rounding="floor")
        assert np.all(m.expand_records(m.encode_records(sb, floor), levels, floor) <= sb)


def test_record_rejects_wide_sums():
    with pytest.raises(ValueError):
        m.record_encode([2048] + [0] * 63, 64)


def test_record_bytes_and_crc():
    record = pack_record(0x12, 0x345, [1, 2, 3, 4], [5] * 24)
    data = m.record_bytes(record)
    assert len(data) == 16 and data[0] == 0x12 and data[1] == 0x45 & 0xFF
    assert int.from_bytes(data, "little") == record
    tail = bytes([0x34, 0x12, 0x07, 0x00])
    assert m.record_crc(record, 0x1234, 7) == scalar_crc32(data + tail)
    assert m.record_crc(data, 0x1234, 7) == m.record_crc(record, 0x1234, 7)


def test_record_sum_over_frame():
    rng = np.random.default_rng(9)
    records = m.encode_records(rng.integers(0, 2048, (3, 16, 64)))
    total = 0
    for y in range(3):
        for x in range(16):
            crc = scalar_crc32(records[y, x].tobytes() + bytes([x, 0, y, 0]))
            total += crc * crc
    assert m.record_sum(records) == total % (1 << 64)

    # Two records trading places or one bit flipped in two records change the sum
    swapped = records.copy()
    swapped[1, [3, 4]] = swapped[1, [4, 3]]
    assert m.record_sum(swapped) != m.record_sum(records)
    flipped = records.copy()
    flipped[0, 2, 5] ^= 4
    flipped[2, 9, 5] ^= 4
    assert m.record_sum(flipped) != m.record_sum(records)

    # A burst of equal records trading places with the burst below it, which
    # a plain sum of CRCs cannot see
    uniform = records.copy()
    uniform[0, :] = uniform[0, 0]
    uniform[1, :] = uniform[1, 5]
    moved = uniform.copy()
    moved[[0, 1]] = moved[[1, 0]]
    assert m.record_sum(moved) != m.record_sum(uniform)
    plain = sum(int(crc) for crc in m.record_crcs(uniform).reshape(-1))
    plain_moved = sum(int(crc) for crc in m.record_crcs(moved).reshape(-1))
    assert plain == plain_moved


# Eight-path mode: reverse window
def scalar_rectify_reverse(desc, src, mesh):
    """L' or R' with the reverse window rule: (pix, flag)."""
    w, h = desc.width, desc.height
    pos = [[scalar_position(desc, mesh, x, y) for x in range(w)] for y in range(h)]
    pix = [[0] * w for _ in range(h)]
    flag = [[False] * w for _ in range(h)]
    base = 0
    for y in range(h - 1, -1, -1):
        inside = []
        for x in range(w):
            qu, qv = pos[y][x]
            ui, au, vi, av = qu >> 4, qu & 15, qv >> 4, qv & 15
            if (ui < 0 or vi < 0 or ui > w - 1 or vi > h - 1 or (au != 0 and ui == w - 1)
                    or (av != 0 and vi == h - 1)):
                flag[y][x] = True
            else:
                inside.append((x, ui, au, vi, av))
        if inside:
            hi = max(vi + (1 if av else 0) for _, _, _, vi, av in inside)
            base = max(base, h - 1 - hi)
        for x, ui, au, vi, av in inside:
            if h - 1 - vi - (1 if av else 0) < base or h - 1 - vi > base + 63:
                flag[y][x] = True
                continue
            total = (16 - au) * (16 - av) * int(src[vi][ui]) + 128
            if au:
                total += au * (16 - av) * int(src[vi][ui + 1])
            if av:
                total += (16 - au) * av * int(src[vi + 1][ui])
            if au and av:
                total += au * av * int(src[vi + 1][ui + 1])
            pix[y][x] = total >> 8
    return pix, flag


def scalar_reverse_flags(desc, mesh):
    src = [[0] * desc.width for _ in range(desc.height)]
    return scalar_rectify_reverse(desc, src, mesh)[1]


def step_back_mesh(width, height):
    # Node column 0 stays on source row 100, the others start at row 150 and
    # drop 5 rows per output row, so lo(10) = 100 and lo(11) = 95
    node_rows, node_cols = m.mesh_dims(m.Desc(width=width, height=height))
    mesh = np.zeros((node_rows, node_cols, 2), np.int64)
    mesh[..., 0] = np.arange(node_cols)[None, :] * 32 * 16
    mesh[..., 1] = 100 * 16
    mesh[0, 1:, 1] = 150 * 16
    mesh[1, 1:, 1] = -10 * 16
    return mesh


def test_reverse_window_example():
    width, height = 64, 160
    desc = m.Desc(width=width, height=height)
    rng = np.random.default_rng(3)
    src = rng.integers(1, 256, (height, width), dtype=np.uint8)
    mesh = step_back_mesh(width, height)
    forward = m.rectify(desc, src, mesh)
    reverse = m.rectify(desc, src, mesh, reverse=True)
    assert forward.lo[10] == 100 and forward.lo[11] == 95 and forward.base[11] == 100

    # Forward flags exactly the positions of row 11 on source rows 95 to 99
    _, qv = m.mesh_positions(desc, mesh)
    low, high = qv[11] >> 4, (qv[11] >> 4) + ((qv[11] & 15) != 0)
    assert np.array_equal(forward.flag[11], low < 100)
    assert forward.flag[11].any()
    assert not reverse.flag[10].any() and not reverse.flag[11].any()
    assert np.all(high[~forward.flag[11]] <= 100 + 63)

    # Both passes sample alike wherever neither window flags
    both = ~forward.flag & ~reverse.flag
    assert np.array_equal(forward.pix[both], reverse.pix[both])
    assert np.all(reverse.pix[reverse.flag] == 0)
    assert reverse.flag.tolist() == scalar_reverse_flags(desc, mesh.tolist())


@pytest.mark.parametrize("name,maker", TALL_MESHES)
def test_reverse_window_against_scalar(name, maker):
    rng = np.random.default_rng(len(name) + 50)
    for width, height in ((64, 100), (48, 141)):
        desc = m.Desc(width=width, height=height)
        src = rng.integers(0, 256, (height, width), dtype=np.uint8)
        mesh = maker(width, height, rng)
        forward = m.rectify(desc, src, mesh)
        reverse = m.rectify(desc, src, mesh, reverse=True)
        assert reverse.flag.tolist() == scalar_reverse_flags(desc, mesh.tolist())
        both = ~forward.flag & ~reverse.flag
        assert np.array_equal(forward.pix[both], reverse.pix[both])
        assert np.all(reverse.pix[reverse.flag] == 0)
        assert np.all(np.diff(reverse.base[::-1]) >= 0)
        assert np.array_equal(forward.lo, reverse.lo) and np.array_equal(forward.hi, reverse.hi)


def test_reverse_window_identity_matches_forward():
    width, height = 96, 70
    rng = np.random.default_rng(8)
    src = rng.integers(0, 256, (height, width), dtype=np.uint8)
    desc = m.Desc(width=width, height=height)
    mesh = m.identity_mesh(width, height)
    forward = m.rectify(desc, src, mesh)
    reverse = m.rectify(desc, src, mesh, reverse=True)
    assert np.array_equal(forward.pix, reverse.pix) and not reverse.flag.any()
    assert reverse.base.tolist() == [height - 1 - y for y in range(height)]


# Eight-path mode: whole jobs
EIGHT_SEEDS = [100, 101, 102, 103, 104, 105, 106]


@pytest.fixture(scope="module")
def eight_cases():
    cases = []
    for seed in EIGHT_SEEDS:
        desc, left, right, lmesh, rmesh = random_case(seed, groups=2 if seed == 104 else 1)
        desc = m.layout(desc.copy(eight_path=1))
        if seed == 105:
            desc.conf_shift = 9
        cases.append((desc, left, right, lmesh, rmesh, scalar_job(desc, left, right, lmesh, rmesh)))
    return cases


def test_eight_path_intermediates(eight_cases):
    for desc, left, right, lmesh, rmesh, scalar in eight_cases:
        result = m.run_images(desc, left, right, lmesh, rmesh, keep=True)
        assert result.left_rev.pix.tolist() == scalar["left_rev"][0]
        assert result.left_rev.flag.tolist() == scalar["left_rev"][1]
        assert result.right_rev.pix.tolist() == scalar["right_rev"][0]
        assert result.right_rev.flag.tolist() == scalar["right_rev"][1]
        assert result.cost_rev.tolist() == scalar["cost_rev"]
        assert result.sums_rev.tolist() == scalar["sums_rev"]
        assert [[int.from_bytes(r.tobytes(), "little") for r in row] for row in result.records] \
            == scalar["records"]
        assert result.expanded.tolist() == scalar["expanded"]
        assert result.sums_forward.tolist() == scalar["sums_forward"]
        assert result.sums.tolist() == scalar["sums"]
        assert int(result.sums.max()) <= 4095


def test_eight_path_whole_job(eight_cases):
    for desc, left, right, lmesh, rmesh, scalar in eight_cases:
        memory = m.Memory()
        memory.place_job(desc, left, right, lmesh, rmesh)
        result = m.run_job(desc, memory)
        assert result.status.cause == m.CAUSE_OK and result.status.eight_path == 1
        assert result.status.word == desc.tag | 1 << 15 | 1 << 31
        assert result.map.tolist() == scalar["map"], desc
        assert result.hist.tolist() == scalar["hist"]
        assert (result.crc_left, result.crc_right, result.crc_map) == \
            (scalar["crc_left"], scalar["crc_right"], scalar["crc_map"])
        assert memory.read_map(desc).tolist() == scalar["map"]

        # Records in the scratch region and both sums
        stored = m.read_records(desc, memory)
        assert np.array_equal(stored, result.records)
        total = 0
        for y in range(desc.height):
            for x in range(desc.width):
                data = m.record_bytes(scalar["records"][y][x])
                crc = scalar_crc32(data + bytes([x & 255, x >> 8, y & 255, y >> 8]))
                total += crc * crc
                assert memory.read(desc.scratch_base + y * desc.scratch_stride + 16 * x, 16) == data
        assert result.rec_write_sum == result.rec_read_sum == total % (1 << 64)


@pytest.mark.parametrize("strip_rows", [1, 2])
def test_eight_path_strips(eight_cases, monkeypatch, strip_rows):
    for desc, left, right, lmesh, rmesh, scalar in eight_cases:
        monkeypatch.setattr(m, "STRIP_ELEMENTS", strip_rows * desc.width * desc.levels)
        result = m.run_images(desc, left, right, lmesh, rmesh, keep=True)
        assert result.map.tolist() == scalar["map"]
        assert result.sums_rev.tolist() == scalar["sums_rev"]


def test_eight_path_changes_results(eight_cases):
    # The reverse sums must reach the map, or the checks above prove little
    changed = 0
    for desc, left, right, lmesh, rmesh, scalar in eight_cases:
        four = m.run_images(desc.copy(eight_path=0), left, right, lmesh, rmesh)
        changed += int(np.sum(four.map != np.asarray(scalar["map"])))
        assert np.asarray(scalar["expanded"]).max() > 0
    assert changed >= 5


def test_eight_path_does_not_touch_four_path_layout():
    desc = m.Desc(width=64, height=32)
    four = m.layout(desc)
    eight = m.layout(desc.copy(eight_path=1))
    assert (four.scratch_base, four.scratch_stride) == (0, 0)
    for name in m.ADDRESS_FIELDS:
        assert getattr(four, name) == getattr(eight, name)
    assert eight.scratch_base % 256 == 0 and eight.scratch_stride == 1024
    assert eight.scratch_base >= eight.hist_base + m.HIST_BYTES
    assert m.check_descriptor(eight)


def test_eight_path_confidence_margin():
    # Only k* and its neighbours valid: no second cost
    desc = m.Desc(width=16, height=1, conf_en=1, conf_shift=9)
    sums = np.full((1, 16, 64), 500, np.int32)
    invalid = np.ones((1, 16, 64), bool)
    invalid[..., 10:13] = False
    sums[..., 11] = 100
    flags = np.zeros((1, 16), bool)
    assert m.select_detail(desc, sums, invalid, flags).code.tolist() == [[3] * 16]
    desc.eight_path = 1
    assert m.select_detail(desc, sums, invalid, flags).code.tolist() == [[7] * 16]
    desc.conf_shift = 10
    assert m.select_detail(desc, sums, invalid, flags).code.tolist() == [[3] * 16]


def damage_cases(desc, records):
    """Record frames changed the ways a memory fault could change them."""
    swapped = records.copy()
    swapped[1, [3, 4]] = swapped[1, [4, 3]]
    moved = records.copy()
    moved[1, 0:16] = records[0, 0:16]
    flipped = records.copy()
    flipped[0, 2, 7] ^= 0x10
    flipped[1, 9, 7] ^= 0x10
    single = records.copy()
    single[0, 0, 15] ^= 0x80
    return {"swapped": swapped, "moved": moved, "flipped": flipped, "single": single}


def test_damaged_records_set_mismatch():
    rng = np.random.default_rng(12)
    width, height = 32, 4
    desc = m.layout(m.Desc(width=width, height=height, eight_path=1, tag=9))
    left = rng.integers(0, 256, (height, width), dtype=np.uint8)
    right = np.roll(left, -3, axis=1)
    mesh = m.identity_mesh(width, height)
    memory = m.Memory()
    memory.place_job(desc, left, right, mesh, mesh)
    result = m.run_job(desc, memory)
    assert result.status.word == 9 | 1 << 15 | 1 << 31
    assert m.damaged_status(result, m.read_records(desc, memory)).word == result.status.word
    for name, damaged in damage_cases(desc, result.records).items():
        status = m.damaged_status(result, damaged)
        assert (status.rec_mismatch, status.corrupt, status.cause) == (1, 1, m.CAUSE_OK), name
        assert status.word == 9 | 1 << 12 | 1 << 14 | 1 << 15 | 1 << 31
        rerun = m.run_images(desc, left, right, mesh, mesh, records=damaged)
        assert rerun.status.word == status.word
        assert rerun.rec_read_sum == m.record_sum(damaged)
    # Four-path jobs and jobs with another cause keep their status
    four = m.run_images(desc.copy(eight_path=0), left, right, mesh, mesh)
    assert m.damaged_status(four, result.records).word == 9 | 1 << 31


# Eight-path mode: descriptor and registers
def eight_desc(**changes):
    return m.layout(m.Desc(width=64, height=32, groups=1, eight_path=1)).copy(**changes)


def test_eight_path_needs_feature():
    desc = eight_desc()
    assert m.descriptor_errors(desc, features=m.FEAT_EIGHT_PATH) == []
    assert m.descriptor_errors(desc, features=m.FEATURES_ALL & ~m.FEAT_EIGHT_PATH) == ["eight_path"]
    result = m.run_job(desc, m.Memory(), features=0)
    assert result.status.cause == m.CAUSE_BAD_DESC
    assert result.status.word == desc.tag | 4 << 8 | 1 << 15 | 1 << 31


@pytest.mark.parametrize("name,value,error", [
    ("scratch_base", 0x40_0010, "scratch_base alignment"),
    ("scratch_base", 0x40_0080, "scratch_base alignment"),
    ("scratch_stride", 1024 + 16, "scratch_stride alignment"),
    ("scratch_stride", 768, "scratch stride"),
    ("scratch_stride", 0, "scratch stride"),
])
def test_scratch_rules(name, value, error):
    desc = eight_desc(scratch_base=0x40_0000, scratch_stride=1024)
    assert m.check_descriptor(desc)
    setattr(desc, name, value)
    assert error in m.descriptor_errors(desc)
    # Four-path jobs never check the scratch fields
    assert m.check_descriptor(desc.copy(eight_path=0))


def test_scratch_wrap():
    desc = eight_desc(scratch_stride=1024)
    end = 1024 * 31 + 16 * 64
    desc.scratch_base = (1 << 32) - end
    assert m.check_descriptor(desc)
    desc.scratch_base += 256
    assert "scratch wrap" in m.descriptor_errors(desc)
    assert m.check_descriptor(desc.copy(eight_path=0))


REGION_SPANS = [
    ("left", "left_base", "left_stride", 32, 64),
    ("right", "right_base", "right_stride", 32, 64),
    ("lmesh", "lmesh_base", "lmesh_stride", 2, 16),
    ("rmesh", "rmesh_base", "rmesh_stride", 2, 16),
    ("map", "map_base", "map_stride", 32, 128),
]


@pytest.mark.parametrize("region,base_name,stride_name,rows,row_bytes", REGION_SPANS)
def test_scratch_overlap(region, base_name, stride_name, rows, row_bytes):
    desc = eight_desc(scratch_base=0x80_0000, scratch_stride=1024)
    scratch_end = 0x80_0000 + 1024 * 31 + 1024
    stride = getattr(desc, stride_name)
    span = stride * (rows - 1) + row_bytes
    # Region just below, touching, and one beat into the scratch span
    for base, overlaps in ((0x80_0000 - span, False), (0x80_0000 - span + 16, True),
                           (scratch_end, False), (scratch_end - 16, True),
                           (0x80_0000 + 2048, True)):
        setattr(desc, base_name, base)
        errors = m.descriptor_errors(desc)
        assert ("scratch overlaps " + region in errors) == overlaps, (base, errors)
        assert m.check_descriptor(desc.copy(eight_path=0))


def test_scratch_overlap_hist():
    desc = eight_desc(scratch_base=0x80_0000, scratch_stride=1024)
    scratch_end = 0x80_0000 + 1024 * 32
    for base, overlaps in ((0x80_0000 - 1024, False), (0x80_0000 - 1008, True),
                           (scratch_end, False), (scratch_end - 16, True)):
        desc.hist_base = base
        assert ("scratch overlaps hist" in m.descriptor_errors(desc)) == overlaps
    # The rows between records count as the scratch span
    desc.scratch_stride = 4096
    desc.hist_base = 0x80_0000 + 2048
    assert "scratch overlaps hist" in m.descriptor_errors(desc)


def test_eight_path_registers_and_status():
    desc = eight_desc(scratch_base=0x1234_5600, scratch_stride=0x0000_0400, conf_en=1)
    regs = m.desc_registers(desc)
    assert regs[0x04C] == 1 << 4 | 1 << 5 | 1 << 12
    assert regs[0x098] == 0x1234_5600 and regs[0x09C] == 0x400
    assert m.FIELD_BITS["eight_path"] == 1 and m.FIELD_BITS["scratch_base"] == 32
    assert m.FEATURES_ALL == 0x3F and m.FEAT_EIGHT_PATH == 1 << 5
    assert m.ECC_REV == 9 and m.ECC_SOURCES == 10
    status = m.Status(tag=3, cause=m.CAUSE_OK, corrupt=1, rec_mismatch=1, eight_path=1)
    assert status.word == 3 | 1 << 12 | 1 << 14 | 1 << 15 | 1 << 31
    with pytest.raises(ValueError):
        m.desc_registers(desc.copy(eight_path=2))


# Run time of the eight-path strip the performance tests use
def test_eight_path_strip_run_time():
    height = 32
    desc = m.layout(m.Desc(width=1920, height=height, groups=3, eight_path=1))
    scene = m.plane_scene(1920, height, seed=1, levels=192)
    memory = m.Memory()
    mesh = m.identity_mesh(1920, height)
    memory.place_job(desc, scene.left, scene.right, mesh, mesh)
    start = time.monotonic()
    result = m.run_job(desc, memory)
    elapsed = time.monotonic() - start
    print(f"run_job eight-path 1920x{height} at 192 levels: {elapsed:.2f} s")
    assert result.status.cause == m.CAUSE_OK and result.rec_write_sum == result.rec_read_sum
    assert elapsed < 90


def test_record_layout_can_be_replaced(monkeypatch):
    # A layout with 3-bit fine deltas and 4-bit bin codes fills bits 30 to 126
    table = (0, 4, 8, 12, 16, 24, 32, 48, 64, 96, 128, 192, 256, 384, 512, 768)
    other = m.RecordLayout(fine_w=3, bin_w=4, table=table)
    other.check()
    assert other.bin_lsb == 31 and other.fine_max == 7
    sb = np.full(64, 900)
    sb[20], sb[21], sb[30] = 100, 105, 300
    fields = m.decode_records(m.encode_records(sb, other), other)
    assert fields.fine.tolist() == [7, 7, 5, 7] and fields.codes[3] == 11
    monkeypatch.setattr(m, "RECORD_LAYOUT", other)
    assert m.expand_records(m.encode_records(sb), 64)[30] == 100 + 192
    with pytest.raises(ValueError):
        m.RecordLayout(fine_w=6, bin_w=4, table=table).check()


def test_expanded_sums_pick_the_exact_winner():
    # The record keeps Sb(kb), so the map follows eight-path SGM on exact sums
    width, height = 160, 32
    scene = m.plane_scene(width, height, seed=3, levels=64)
    desc = m.layout(m.Desc(width=width, height=height, eight_path=1, subpix_en=1, uniq_en=1,
                           lr_en=1, median_en=1, conf_en=1, uniq_ratio=1))
    mesh = m.identity_mesh(width, height)
    result = m.run_images(desc, scene.left, scene.right, mesh, mesh, keep=True)
    exact = m.select_detail(desc, result.sums_forward + result.sums_rev, result.invalid,
                            result.left.flag)
    valid = exact.code < m.CODE_FIRST_INVALID
    assert valid.mean() > 0.9
    close = np.abs(exact.dint - result.selection.dint) <= 1
    assert close[valid].mean() >= 0.99
    assert np.all(result.expanded < result.sums_rev + 128)


def test_record_constants_match_package():
    import re
    text = (Path(__file__).resolve().parents[2] / "rtl" / "common" / "cnk_pkg.sv").read_text()

    def value(name):
        match = re.search(rf"localparam int unsigned {name} = (\d+);", text)
        assert match, name
        return int(match.group(1))

    assert value("REC_W") == m.REC_BITS and value("REC_FINE_W") == m.REC_FINE_W
    assert value("REC_BIN_W") == m.REC_BIN_W and value("REC_BINS") == m.REC_BINS
    assert value("REC_BIN_DISP") == m.REC_BIN_DISP and value("REC_FINE") == m.REC_FINE
    assert value("REC_FINE_LSB") == m.REC_FINE_LSB and value("REC_SB_LSB") == m.REC_SB_LSB
    assert value("ECC_REV") == m.ECC_REV and value("ECC_SOURCES") == m.ECC_SOURCES
    assert value("FEAT_EIGHT_PATH") == m.FEAT_EIGHT_PATH.bit_length() - 1
    table = re.search(r"REC_BIN_TABLE = \{([^}]*)\}", text).group(1)
    entries = [int(v) for v in re.findall(r"'d(\d+)", table)]
    assert tuple(reversed(entries)) == m.REC_BIN_TABLE


# 384-level mode
def wide_desc(**changes):
    desc = m.Desc(width=64, height=8, dmin=4, groups=3, coarse_fine=1)
    return m.layout(desc.copy(**changes))


def scalar_fit(level):
    return min(3, max(0, level // 64 - 1))


def scalar_decimate(pix, flag):
    h, w = len(pix) // 2, len(pix[0]) // 2
    out = [[0] * w for _ in range(h)]
    out_flag = [[False] * w for _ in range(h)]
    for y in range(h):
        for x in range(w):
            samples = [(2 * y + j, 2 * x + i) for j in range(2) for i in range(2)]
            if any(flag[yy][xx] for yy, xx in samples):
                out_flag[y][x] = True
            else:
                out[y][x] = (sum(pix[yy][xx] for yy, xx in samples) + 2) >> 2
    return out, out_flag


def scalar_guide_start(level, valid, x, y, default_start):
    h, w = len(level), len(level[0])
    found = []
    for yy in range(y - 1, y + 2):
        for xx in range(x - 1, x + 2):
            cy, cx = scalar_clamp(yy, 0, h - 1), scalar_clamp(xx, 0, w - 1)
            if valid[cy][cx]:
                found.append(level[cy][cx])
    if not found:
        return default_start
    lo, hi = min(found), max(found)
    s1 = scalar_fit((lo + hi) >> 1)
    if (lo >= 64 * s1 + 16 or s1 == 0) and (hi <= 64 * s1 + 175 or s1 == 3):
        return s1
    if valid[y][x]:
        return scalar_fit(level[y][x])
    return scalar_fit(hi)


def scalar_wide_paths(desc, cost, lpix, starts):
    """Path costs as one dict a -> L per pixel, holding the levels of its window only."""
    h, w = len(cost), len(cost[0])
    paths = []
    for dx, dy in BF_STEPS:
        lr = [[None] * w for _ in range(h)]
        for y in range(h):
            for x in range(w):
                window = range(64 * starts[y][x], 64 * starts[y][x] + 192)
                qx, qy = x + dx, y + dy
                if not (0 <= qx < w and 0 <= qy < h):
                    lr[y][x] = {a: cost[y][x][a] for a in window}
                    continue
                prev = lr[qy][qx]
                low = min(prev.values())
                p2 = desc.p2[abs(lpix[y][x] - lpix[qy][qx]) >> 4]
                here = {}
                for a in window:
                    terms = [low + p2]
                    if a in prev:
                        terms.append(prev[a])
                    if a - 1 in prev:
                        terms.append(prev[a - 1] + desc.p1)
                    if a + 1 in prev:
                        terms.append(prev[a + 1] + desc.p1)
                    here[a] = cost[y][x][a] + min(terms) - low
                lr[y][x] = here
        paths.append(lr)
    return paths


def scalar_checked(desc, sums, inv, lflag, no_second=2047):
    """Selection and left-right check of every pixel, (sel, disp16, code)."""
    h, w = len(sums), len(sums[0])
    sel = [[scalar_select_pixel(desc, sums[y][x], inv[y][x], lflag[y][x], no_second)
            for x in range(w)] for y in range(h)]
    disp = [[sel[y][x][0] for x in range(w)] for y in range(h)]
    code = [[sel[y][x][2] for x in range(w)] for y in range(h)]
    if desc.lr_en:
        for y in range(h):
            for x in range(w):
                if code[y][x] < 8:
                    dint = sel[y][x][1]
                    found, d_right = scalar_right_winner(desc, sums, inv, y, x - dint)
                    assert found
                    if abs(dint - d_right) > desc.lr_thresh:
                        code[y][x], disp[y][x] = 11, 0
    return sel, disp, code


def scalar_median(desc, disp, code):
    h, w = len(disp), len(disp[0])
    final = [row[:] for row in disp]
    if desc.median_en:
        for y in range(h):
            for x in range(w):
                if code[y][x] >= 8:
                    continue
                window = []
                for yy in range(y - 1, y + 2):
                    for xx in range(x - 1, x + 2):
                        cy, cx = scalar_clamp(yy, 0, h - 1), scalar_clamp(xx, 0, w - 1)
                        window.append(disp[cy][cx] if code[cy][cx] < 8 else disp[y][x])
                final[y][x] = sorted(window)[4]
    return final


def scalar_wide_job(desc, left, right, lmesh, rmesh):
    """Whole 384-level job with plain loops, both passes."""
    w, h = desc.width, desc.height
    lpix, lflag = scalar_rectify(desc, left.tolist(), lmesh.tolist())[:2]
    rpix, rflag = scalar_rectify(desc, right.tolist(), rmesh.tolist())[:2]

    # Coarse pass as a 192-level job of half size
    coarse = desc.copy(width=w // 2, height=h // 2, dmin=desc.dmin // 2, subpix_en=0, median_en=0,
                       coarse_fine=0)
    lc, lcf = scalar_decimate(lpix, lflag)
    rc, rcf = scalar_decimate(rpix, rflag)
    cost, inv = scalar_costs(coarse, lc, lcf, rc, rcf)
    paths = scalar_paths(coarse, cost, lc)
    sums = [[[sum(p[y][x][k] for p in paths) for k in range(192)] for x in range(w // 2)]
            for y in range(h // 2)]
    sel, _, code = scalar_checked(coarse, sums, inv, lcf)
    valid = [[c < 8 for c in row] for row in code]
    level = [[2 * (sel[y][x][1] - coarse.dmin) if valid[y][x] else 0 for x in range(w // 2)]
             for y in range(h // 2)]
    guide = [[0] * (w // 2) for _ in range(h // 2)]
    for y in range(h // 2):
        for x in range(w // 2):
            s = scalar_guide_start(level, valid, x, y, desc.default_start)
            dc = sel[y][x][1] if valid[y][x] else 0
            guide[y][x] = s | dc << 4 | code[y][x] << 12

    # Fine pass over the windows of the guide
    starts = [[guide[y >> 1][x >> 1] & 3 for x in range(w)] for y in range(h)]
    cost, inv = scalar_costs(desc.copy(groups=6), lpix, lflag, rpix, rflag)
    paths = scalar_wide_paths(desc, cost, lpix, starts)
    sums = [[[0] * 384 for _ in range(w)] for _ in range(h)]
    usable = [[[True] * 384 for _ in range(w)] for _ in range(h)]
    for y in range(h):
        for x in range(w):
            for a in paths[0][y][x]:
                sums[y][x][a] = sum(p[y][x][a] for p in paths)
                usable[y][x][a] = inv[y][x][a]
    sel, disp, code = scalar_checked(desc, sums, usable, lflag)
    field = [[(value + 1) >> 1 for value in row] for row in disp]
    final = scalar_median(desc, field, code)
    out_map = [[(code[y][x] << 12) | final[y][x] for x in range(w)] for y in range(h)]
    hist = [0] * 256
    for row in out_map:
        for value in row:
            if (value >> 12) < 8:
                hist[(value & 0xFFF) >> 4] += 1
    return dict(coarse=(lc, lcf, rc, rcf), guide=guide, starts=starts, cost=cost, paths=paths,
                sums=sums, sel=sel, map=out_map, hist=hist,
                crc_left=scalar_crc32([v for row in lpix for v in row]))


def test_decimation_examples():
    pix = np.array([[10, 11, 10, 11, 7, 7], [12, 12, 12, 13, 9, 9]], np.uint8)
    flag = np.zeros(pix.shape, bool)
    flag[1, 5] = True
    coarse, coarse_flag = m.decimate(pix, flag)
    assert coarse.tolist() == [[11, 12, 0]]
    assert coarse_flag.tolist() == [[False, False, True]]


def test_decimation_against_scalar():
    rng = np.random.default_rng(40)
    pix = rng.integers(0, 256, (6, 10)).astype(np.uint8)
    flag = rng.random((6, 10)) < 0.1
    pix[flag] = 0
    coarse, coarse_flag = m.decimate(pix, flag)
    expect, expect_flag = scalar_decimate(pix.tolist(), flag.tolist())
    assert coarse.tolist() == expect and coarse_flag.tolist() == expect_flag


def test_fit_start():
    assert m.fit_start(127) == 0 and m.fit_start(128) == 1
    assert [int(m.fit_start(v)) for v in (0, 191, 192, 255, 256, 382, 383)] == [0, 1, 2, 2, 3, 3, 3]


def guide_case(levels, centre=None):
    """3x3 coarse levels holding the given levels, centre valid only if given."""
    level = np.zeros((3, 3), np.int64)
    valid = np.zeros((3, 3), bool)
    cells = [(0, 0), (0, 2), (2, 0), (2, 2), (0, 1), (1, 0), (1, 2), (2, 1)]
    for (y, x), value in zip(cells, levels):
        level[y, x], valid[y, x] = value, True
    if centre is not None:
        level[1, 1], valid[1, 1] = centre, True
    return level, valid


def test_guide_rule_examples():
    level, valid = guide_case([100, 140, 120])
    assert m.guide_starts(level, valid, 3)[1, 1] == 0
    level, valid = guide_case([60, 260], centre=250)
    assert m.guide_starts(level, valid, 0)[1, 1] == 2
    level, valid = guide_case([60, 260])
    assert m.guide_starts(level, valid, 0)[1, 1] == m.fit_start(260) == 3
    level, valid = guide_case([])
    assert m.guide_starts(level, valid, 2)[1, 1] == 2

    # The margin of 16 levels at both ends of the window, else the nearest level
    for lo, hi, expect in ((80, 200, 1), (79, 200, 2), (80, 239, 1), (80, 240, 2)):
        level, valid = guide_case([lo, hi])
        got = m.guide_starts(level, valid, 0)[1, 1]
        assert got == scalar_guide_start(level.tolist(), valid.tolist(), 1, 1, 0) == expect


def test_guide_rule_against_scalar():
    rng = np.random.default_rng(41)
    for trial in range(20):
        h, w = int(rng.integers(1, 6)), int(rng.integers(1, 8))
        level = 2 * rng.integers(0, 192, (h, w))
        if trial % 3 == 0:
            level = np.clip(level // 8 + int(rng.integers(0, 380)), 0, 382) // 2 * 2
        valid = rng.random((h, w)) < [0.1, 0.5, 0.9][trial % 3]
        default = int(rng.integers(4))
        got = m.guide_starts(level, valid, default)
        for y in range(h):
            for x in range(w):
                assert got[y, x] == scalar_guide_start(level.tolist(), valid.tolist(), x, y, default)


def test_guide_pixel_layout():
    guide = m.guide_pixels(np.array([2, 1, 3]), np.array([200, 17, 99]), np.array([5, 10, 0]))
    assert guide.tolist() == [2 | 200 << 4 | 5 << 12, 1 | 10 << 12, 3 | 99 << 4]
    assert [v.tolist() for v in m.guide_fields(guide)] == [[2, 1, 3], [200, 0, 99], [5, 10, 0]]


def random_starts(rng, h, w):
    """Window starts with every neighbour pattern, starts 0 and 3 side by side included."""
    kind = int(rng.integers(4))
    if kind == 0:
        return rng.integers(0, 4, (h, w))
    if kind == 1:
        return 3 * ((np.arange(h)[:, None] + np.arange(w)[None, :]) % 2)
    if kind == 2:
        return np.repeat(rng.integers(0, 4, (h, 1)), w, axis=1)
    return np.repeat(rng.choice([0, 3], (1, w)), h, axis=0)


def test_windowed_recurrence_against_scalar():
    rng = np.random.default_rng(42)
    for trial in range(8):
        h, w = int(rng.integers(1, 5)), int(rng.integers(2, 7))
        desc = wide_desc(p1=int(rng.integers(0, 64)), p2=[int(v) for v in rng.integers(0, 256, 16)])
        cost = rng.integers(0, 256, (h, w, 384))
        if trial % 2:
            cost = rng.integers(0, 40, (h, w, 384))
        invalid = rng.random((h, w, 384)) < 0.1
        lpix = rng.integers(0, 256, (h, w))
        starts = random_starts(rng, h, w)
        paths = m.fine_path_costs(desc, cost, invalid, starts, lpix)
        sums = m.fine_path_sum(desc, cost, invalid, starts, lpix)
        used = np.where(invalid, 255, cost).tolist()
        expect = scalar_wide_paths(desc, used, lpix.tolist(), starts.tolist())
        for path in range(4):
            for y in range(h):
                for x in range(w):
                    window = expect[path][y][x]
                    got = paths[path, y, x]
                    assert {a: int(got[a]) for a in window} == window
                    assert np.all(np.delete(got, list(window)) == m.ABSENT)
        for y in range(h):
            for x in range(w):
                for a in expect[0][y][x]:
                    assert sums[y, x, a] == sum(expect[p][y][x][a] for p in range(4))
                assert (sums[y, x] == m.ABSENT).sum() == 192


def test_wide_recur_step():
    # Starts 0 and 3 share no level, so only m + P2 is left
    rng = np.random.default_rng(43)
    prev = rng.integers(0, 300, (1, 384))
    cost = rng.integers(0, 256, (1, 384))
    step = m.wide_recur(prev, [0], cost, [3], 10, [70])
    low = prev[0, :192].min()
    assert step[0, :192].tolist() == [m.ABSENT] * 192
    assert step[0, 192:].tolist() == (cost[0, 192:] + 70).tolist()

    # Starts 1 and 2: level 127 has its lower neighbour 127 - 1, level 320 has none above
    step = m.wide_recur(prev, [1], cost, [2], 10, [70])
    low = prev[0, 64:256].min()
    best = min(prev[0, 128], prev[0, 127] + 10, prev[0, 129] + 10, low + 70)
    assert step[0, 128] == cost[0, 128] + best - low
    best = min(prev[0, 255], prev[0, 254] + 10, low + 70)
    assert step[0, 255] == cost[0, 255] + best - low
    assert step[0, 256] == cost[0, 256] + min(prev[0, 255] + 10, low + 70) - low
    assert step[0, 300] == cost[0, 300] + 70


def test_windowed_path_bound():
    rng = np.random.default_rng(44)
    for trial in range(4):
        h, w = 6, 24
        desc = wide_desc(p1=int(rng.integers(256)), p2=[int(v) for v in rng.integers(0, 256, 16)])
        cost = rng.integers(0, 256, (h, w, 384))
        invalid = rng.random((h, w, 384)) < 0.05
        lpix = rng.integers(0, 256, (h, w))
        starts = random_starts(rng, h, w)
        paths = m.fine_path_costs(desc, cost, invalid, starts, lpix).astype(np.int64)
        present = paths != m.ABSENT
        limit = 255 + np.asarray(desc.p2)[m.p2_indices(desc, lpix)]
        assert np.all(np.where(present, paths, 0) <= limit[..., None])
        assert present.sum() == 4 * h * w * 192
        sums = m.fine_path_sum(desc, cost, invalid, starts, lpix)
        assert sums[sums != m.ABSENT].max() <= 2047


def test_eighth_field_rounding():
    dint = 300
    fields = [int(m.eighth_field(16 * dint + off)) for off in range(-8, 9)]
    assert fields[8] == 8 * dint
    assert fields[9] == 8 * dint + 1 and fields[7] == 8 * dint
    assert fields == [(16 * dint + off + 1) // 2 for off in range(-8, 9)]
    assert m.eighth_field(0) == 0 and m.eighth_field(16 * 511 + 8) == 4092


def test_fine_core_with_start_zero_is_the_four_path_core():
    for seed in (45, 46, 47):
        desc, left, right, lmesh, rmesh = random_case(seed, groups=3)
        desc = desc.copy(dmin=2 * (desc.dmin // 2))
        four = m.run_images(desc, left, right, lmesh, rmesh, keep=True)
        starts = np.zeros((desc.height, desc.width), np.int64)
        fine = m.fine_pass(desc.copy(coarse_fine=1), four.left, four.right, starts, keep=True)
        assert np.array_equal(fine["cost"][..., :192], m.cost_volume(
            desc, four.left.pix, four.left.flag, four.right.pix, four.right.flag)[0])
        assert np.array_equal(fine["sums"][..., :192], four.sums)
        assert np.all(fine["sums"][..., 192:] == m.ABSENT)
        cost, invalid = m.cost_volume(desc, four.left.pix, four.left.flag, four.right.pix,
                                      four.right.flag)
        assert np.array_equal(fine["paths"][..., :192], m.path_costs(desc, cost, invalid,
                                                                      four.left.pix))
        for name in m.Selection._fields:
            assert np.array_equal(getattr(fine["selection"], name), getattr(four.selection, name))
        assert np.array_equal(fine["d_right"], four.d_right)
        assert np.array_equal(fine["code"], four.code)
        assert np.array_equal(fine["map"] >> 12, four.map >> 12)
        assert np.array_equal(fine["map"] & 0xFFF, ((four.map & 0xFFF) + 1) >> 1)


def layered_pair(rng, width, height, steps):
    """Left and right images of 2x2-block texture whose disparity steps up along x.

    steps lists (first column, disparity) pairs. Left columns whose match
    falls off the right image keep their own texture.
    """
    blocks = rng.integers(20, 236, (height // 2, width // 2))
    right = np.repeat(np.repeat(blocks, 2, axis=0), 2, axis=1)
    right = np.clip(right + rng.integers(-2, 3, right.shape), 0, 255)
    left = np.clip(np.repeat(np.repeat(rng.integers(20, 236, (height // 2, width // 2)), 2, axis=0),
                             2, axis=1), 0, 255)
    for x in range(width):
        d = [disp for first, disp in steps if x >= first][-1]
        if x - d >= 0:
            left[:, x] = right[:, x - d]
    left = np.clip(left + rng.integers(-2, 3, left.shape), 0, 255)
    return left.astype(np.uint8), right.astype(np.uint8)


WIDE_CASES = [
    # seed, width, height, dmin, default start, disparity steps
    (50, 256, 4, 0, 3, [(0, 40), (128, 170)]),
    (51, 320, 2, 0, 1, [(0, 20), (100, 110), (200, 300)]),
    (52, 192, 4, 128, 2, [(0, 140), (150, 150)]),
]


@pytest.fixture(scope="module")
def wide_cases():
    cases = []
    for seed, width, height, dmin, default, steps in WIDE_CASES:
        rng = np.random.default_rng(seed)
        desc = m.Desc(width=width, height=height, dmin=dmin, groups=3, coarse_fine=1,
                      default_start=default, subpix_en=1, uniq_en=1, lr_en=1,
                      median_en=1, conf_en=1, uniq_ratio=1, lr_thresh=1, conf_shift=2,
                      weight_census=3, weight_sad=1, cost_shift=3, p1=12,
                      p2=[56, 48, 42, 37, 34, 31, 28, 26, 24, 22, 21, 20, 19, 18, 17, 16])
        desc = m.layout(desc)
        left, right = layered_pair(rng, width, height, steps)
        lmesh = m.identity_mesh(width, height)
        rmesh = m.random_mesh(width, height, rng, jitter=0.3) if seed == 52 else lmesh
        cases.append((desc, left, right, lmesh, rmesh,
                      scalar_wide_job(desc, left, right, lmesh, rmesh)))
    return cases


def test_wide_job_against_scalar(wide_cases):
    for desc, left, right, lmesh, rmesh, scalar in wide_cases:
        result = m.run_images(desc, left, right, lmesh, rmesh, keep=True)
        coarse = result.coarse
        assert [coarse.left.tolist(), coarse.left_flag.tolist(), coarse.right.tolist(),
                coarse.right_flag.tolist()] == list(scalar["coarse"])
        assert result.guide.tolist() == scalar["guide"]
        assert result.starts.tolist() == scalar["starts"]
        assert result.cost.tolist() == scalar["cost"]
        sums = result.sums
        for y in range(desc.height):
            for x in range(desc.width):
                for a in scalar["paths"][0][y][x]:
                    assert sums[y, x, a] == scalar["sums"][y][x][a]
        assert result.selection.dint.tolist() == [[s[1] for s in row] for row in scalar["sel"]]
        assert result.map.tolist() == scalar["map"]
        assert result.hist.tolist() == scalar["hist"]
        assert result.crc_left == scalar["crc_left"]
        assert result.status.word == desc.tag | 1 << 16 | 1 << 31


def test_wide_cases_reach_every_window(wide_cases):
    # The scalar comparison proves little unless the windows and codes vary
    starts = set()
    codes = set()
    highest = 0
    for desc, left, right, lmesh, rmesh, scalar in wide_cases:
        starts |= {s for row in scalar["starts"] for s in row}
        codes |= {v >> 12 for row in scalar["map"] for v in row}
        highest = max(highest, max(((v & 0xFFF) >> 3) - desc.dmin for row in scalar["map"]
                                   for v in row if v >> 12 < 8))
    assert starts == {0, 1, 2, 3} and highest >= 256
    assert {7, 8, 10, 11}.issubset(codes) and min(codes) < 7


@pytest.mark.parametrize("strip_rows", [1, 3])
def test_wide_strips(wide_cases, monkeypatch, strip_rows):
    for desc, left, right, lmesh, rmesh, scalar in wide_cases[:2]:
        monkeypatch.setattr(m, "STRIP_ELEMENTS", strip_rows * desc.width * m.WIDE_LEVELS)
        result = m.run_images(desc, left, right, lmesh, rmesh)
        assert result.map.tolist() == scalar["map"]
        assert result.guide.tolist() == scalar["guide"]


def test_wide_job_in_memory(wide_cases):
    desc, left, right, lmesh, rmesh, scalar = wide_cases[1]
    memory = m.Memory()
    memory.place_job(desc, left, right, lmesh, rmesh)
    assert m.run_job(desc, memory).status.cause == m.CAUSE_BAD_DESC
    result = m.run_job(desc, memory, features=m.FEATURES_COARSE_FINE)
    assert result.status.cause == m.CAUSE_OK and result.status.coarse_fine == 1
    assert memory.read_map(desc).tolist() == scalar["map"]
    total = 0
    for j in range(desc.height // 2):
        for x in range(desc.width // 2):
            value = scalar["guide"][j][x]
            addr = desc.scratch_base + j * desc.scratch_stride + 2 * x
            assert memory.read(addr, 2) == bytes([value & 255, value >> 8])
        for n in range(desc.width // 16):
            beat = memory.read(desc.scratch_base + j * desc.scratch_stride + 16 * n, 16)
            crc = scalar_crc32(beat + bytes([8 * n & 255, 8 * n >> 8, j & 255, j >> 8]))
            total += crc * crc
    assert result.guide_write_sum == total % (1 << 64)
    assert result.guide_read_sums == (result.guide_write_sum, result.guide_write_sum)
    # Nothing is written past the W bytes of each guide row
    gap = desc.scratch_base + desc.width
    assert not memory.written(gap, desc.scratch_stride - desc.width).any()


def test_guide_signature_catches_damage(wide_cases):
    desc, left, right, lmesh, rmesh, scalar = wide_cases[0]
    result = m.run_images(desc, left, right, lmesh, rmesh)
    guide = result.guide
    clean = m.guide_sum(guide)
    assert m.guide_status(result, guide).word == result.status.word

    def beats_of(value):
        return m.guide_beats(value).copy()

    def from_beats(beats):
        return beats.reshape(beats.shape[0], -1).view("<u2").astype(np.uint16)

    # Two different beats of a row trade places
    beats = beats_of(guide)
    first = 0
    second = next(n for n in range(beats.shape[1]) if not np.array_equal(beats[0, n], beats[0, 0]))
    beats[0, [first, second]] = beats[0, [second, first]]
    swapped = from_beats(beats)

    # A beat moved to another row
    beats = beats_of(guide)
    beats[1, 2] = beats[0, 2]
    moved = from_beats(beats)

    # The same bit flipped in two beats, which an XOR of CRCs would miss
    beats = beats_of(guide)
    beats[0, 3, 4] ^= 0x10
    beats[1, 5, 4] ^= 0x10
    flipped = from_beats(beats)
    xor_clean = xor_flipped = 0
    for j in range(beats.shape[0]):
        for n in range(beats.shape[1]):
            xor_clean ^= m.guide_beat_crc(m.guide_beats(guide)[j, n].tobytes(), n, j)
            xor_flipped ^= m.guide_beat_crc(beats[j, n].tobytes(), n, j)
    assert xor_clean == xor_flipped

    for damaged in (swapped, moved, flipped):
        assert not np.array_equal(damaged, guide)
        assert m.guide_sum(damaged) != clean
        status = m.guide_status(result, damaged)
        assert status.guide_mismatch == 1 and status.corrupt == 1

    # Damage that only lane B reads: the fine pass uses it on odd rows only
    lane_b = flipped
    damaged = m.run_images(desc, left, right, lmesh, rmesh, guide=(guide, lane_b))
    assert damaged.guide_read_sums == (clean, m.guide_sum(lane_b))
    assert damaged.status.guide_mismatch == 1 and damaged.status.corrupt == 1
    assert damaged.status.word == desc.tag | 1 << 12 | 1 << 16 | 1 << 17 | 1 << 31
    assert np.array_equal(damaged.starts[0::2], result.starts[0::2])
    assert m.guide_status(result, guide, lane_b).guide_mismatch == 1


def test_wide_descriptor_check():
    desc = wide_desc()
    features = m.FEATURES_COARSE_FINE
    assert m.descriptor_errors(desc, features) == []
    assert m.descriptor_errors(desc) == ["coarse_fine"]
    assert "coarse_fine with eight_path" in m.descriptor_errors(desc.copy(eight_path=1), features)
    for groups in (1, 2):
        assert m.descriptor_errors(desc.copy(groups=groups), features) == ["groups"]
    for dmin, ok in ((126, True), (127, False), (128, True), (130, False), (64, True), (66, True)):
        assert m.check_descriptor(m.layout(desc.copy(dmin=dmin)), features) == ok, dmin
        assert m.check_descriptor(m.layout(desc.copy(dmin=dmin, coarse_fine=0))) == (dmin <= 64)
    assert m.descriptor_errors(m.layout(desc.copy(width=48)), features) == ["width"]
    assert m.descriptor_errors(m.layout(desc.copy(width=96)), features) == []
    assert m.descriptor_errors(m.layout(desc.copy(height=7)), features) == ["height"]

    # Guide region alignment, stride and wrap
    assert desc.scratch_stride == 256 and desc.scratch_base % 256 == 0
    assert "scratch_base alignment" in m.descriptor_errors(
        desc.copy(scratch_base=desc.scratch_base + 16), features)
    assert "scratch_stride alignment" in m.descriptor_errors(desc.copy(scratch_stride=272),
                                                             features)
    wide = m.layout(desc.copy(width=512))
    assert m.descriptor_errors(wide.copy(scratch_stride=512), features) == []
    assert m.descriptor_errors(wide.copy(scratch_stride=256), features) == ["scratch stride"]
    rows = desc.height // 2
    top = (1 << 32) - 256 * (rows - 1) - desc.width
    at_top = desc.copy(scratch_base=top // 256 * 256)
    assert m.scratch_span(at_top)[1] <= 1 << 32
    assert m.descriptor_errors(at_top, features) == []
    assert m.descriptor_errors(at_top.copy(scratch_base=at_top.scratch_base + 256),
                               features) == ["scratch wrap"]

    # Overlap with the map, using the span end base + stride (H/2 - 1) + W
    below_map = desc.map_base - 256 * (rows - 1) - desc.width
    assert "scratch overlaps map" not in m.descriptor_errors(
        desc.copy(scratch_base=below_map // 256 * 256), features)
    assert "scratch overlaps map" in m.descriptor_errors(
        desc.copy(scratch_base=desc.map_base // 256 * 256), features)
    assert "scratch overlaps hist" in m.descriptor_errors(
        desc.copy(scratch_base=desc.hist_base // 256 * 256), features)


def test_wide_registers_and_status():
    desc = wide_desc(default_start=3, dmin=100)
    regs = m.desc_registers(desc)
    assert regs[0x048] == 100 | 3 << 16 | 3 << 20
    assert regs[0x04C] == 1 << 6 | 1 << 12
    assert m.FEAT_COARSE_FINE == 1 << 6 and m.FEATURES_COARSE_FINE == 0x7F
    with pytest.raises(ValueError):
        m.desc_registers(desc.copy(default_start=4))
    status = m.Status(tag=9, cause=m.CAUSE_OK, corrupt=1, coarse_fine=1, guide_mismatch=1)
    assert status.word == 9 | 1 << 12 | 1 << 16 | 1 << 17 | 1 << 31
    refused = m.run_job(desc.copy(height=7), m.Memory(), features=m.FEATURES_COARSE_FINE)
    assert refused.status.cause == m.CAUSE_BAD_DESC
    assert refused.status.word == 9 - 8 | m.CAUSE_BAD_DESC << 8 | 1 << 16 | 1 << 31


def test_coarse_desc():
    desc = wide_desc(width=128, height=10, dmin=40, subpix_en=1, median_en=1, uniq_en=1)
    coarse = m.coarse_desc(desc)
    assert (coarse.width, coarse.height, coarse.dmin, coarse.groups) == (64, 5, 20, 3)
    assert (coarse.subpix_en, coarse.median_en, coarse.eight_path, coarse.coarse_fine) == (0, 0, 0, 0)
    assert (coarse.map_base, coarse.map_stride) == (desc.scratch_base, desc.scratch_stride)
    assert coarse.uniq_en == 1 and coarse.p2 == desc.p2


def test_wide_constants_match_package():
    import re
    text = (Path(__file__).resolve().parents[2] / "rtl" / "common" / "cnk_pkg.sv").read_text()

    def value(name):
        match = re.search(rf"localparam int unsigned {name} = (\d+);", text)
        assert match, name
        return int(match.group(1))

    assert value("WIDE_GROUPS") == m.WIDE_GROUPS and value("WIDE_DMIN_MAX") == m.WIDE_DMIN_MAX
    assert value("GUIDE_MARGIN") == m.GUIDE_MARGIN and value("GUIDE_W") == m.GUIDE_BITS
    assert value("GUIDE_START_LSB") == m.GUIDE_START_LSB
    assert value("GUIDE_DINT_LSB") == m.GUIDE_DINT_LSB
    assert value("GUIDE_CODE_LSB") == m.GUIDE_CODE_LSB
    assert value("FEAT_COARSE_FINE") == m.FEAT_COARSE_FINE.bit_length() - 1
