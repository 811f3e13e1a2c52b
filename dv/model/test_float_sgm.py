"""Self-checks of the scene generator and the floating-point SGM."""

import sys
from pathlib import Path
from types import SimpleNamespace

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
import float_sgm  # noqa: E402
import scenes  # noqa: E402

WARP_LEFT = scenes.Warp(rotate=0.3, scale=0.95, barrel=0.01, shift_u=0.7)
WARP_RIGHT = scenes.Warp(rotate=-0.2, scale=0.94, shift_v=0.3)


def settings(width, height, **changes):
    desc = SimpleNamespace(
        width=width, height=height, dmin=0, groups=1, weight_census=2, weight_sad=1,
        cost_shift=3, p1=8, p2=[64, 56, 48, 44, 40, 36, 32, 32, 28, 28, 24, 24, 24, 20, 20, 20],
        subpix_en=1, uniq_en=1, uniq_ratio=1, lr_en=1, lr_thresh=1, median_en=1)
    for name, value in changes.items():
        setattr(desc, name, value)
    return desc


def one_plane(disparity, left_warp=scenes.Warp(), right_warp=scenes.Warp(), noise=0.0):
    return scenes.SceneSpec(name="plane", width=160, height=40, dmin=0, groups=1, noise=noise,
                            planes=[scenes.Plane(a=disparity, seed=3)], left_warp=left_warp,
                            right_warp=right_warp, seed=5)


def test_mesh_inversion_round_trip():
    mesh = scenes.make_mesh(WARP_LEFT, 160, 40)
    v, u = np.meshgrid(np.arange(40.0), np.arange(160.0), indexing="ij")
    x, y = scenes.invert_mesh(mesh, u, v)
    position, _, _ = scenes.mesh_map(mesh, x, y)
    assert np.max(np.abs(position[..., 0] - u)) < 1e-6
    assert np.max(np.abs(position[..., 1] - v)) < 1e-6


@pytest.mark.parametrize("warp", [scenes.Warp(), WARP_LEFT, WARP_RIGHT])
def test_rectified_source_gives_the_view(warp):
    # Resampling blurs the finest octave, so only the mean error is tight
    spec = one_plane(12.0, left_warp=warp)
    scene = scenes.render(spec)
    image, outside = float_sgm.rectify(settings(160, 40), scene.left, scene.lmesh)
    y, x = np.meshgrid(np.arange(40.0), np.arange(160.0), indexing="ij")
    want, _ = scenes.surface(spec, x, y, right=False)
    assert not outside.any()
    error = np.abs(image - want)
    limit = 0.5 if warp.is_identity() else 6.0
    assert error.mean() < limit


def test_ground_truth_of_a_nearer_box():
    box = scenes.Plane(a=30.0, x0=80, x1=120, y0=-np.inf, y1=np.inf, seed=4)
    spec = scenes.SceneSpec(name="box", width=160, height=16, dmin=0, groups=1, noise=0.0,
                            planes=[scenes.Plane(a=10.0, seed=3), box])
    scene = scenes.render(spec)
    assert np.all(scene.disparity[:, 80:120] == 30.0)
    assert np.all(scene.disparity[:, 120:] == 10.0)
    # The box hides right columns 50 to 89, which background columns 60 to 79 would match
    assert not scene.nonoccluded[:, 60:80].any()
    assert scene.nonoccluded[:, 10:60].all()
    assert scene.nonoccluded[:, 80:].all()
    assert not scene.nonoccluded[:, :10].any()


@pytest.mark.parametrize("shift", [9, 23])
def test_float_sgm_recovers_an_integer_shift(shift):
    scene = scenes.render(one_plane(float(shift)))
    result = float_sgm.run(settings(160, 40), scene.left, scene.right, scene.lmesh, scene.rmesh)
    mask = scene.nonoccluded
    assert mask.sum() > 0.8 * (160 - shift) * 40
    assert result.valid[mask].mean() > 0.99
    # A few columns next to the left edge see clamped windows
    assert np.mean(np.abs(result.disparity[mask] - shift) < 0.5) > 0.995


def test_float_sgm_through_warped_meshes():
    scene = scenes.render(one_plane(12.4, WARP_LEFT, WARP_RIGHT, noise=2.0))
    result = float_sgm.run(settings(160, 40), scene.left, scene.right, scene.lmesh, scene.rmesh)
    error = np.abs(result.disparity - 12.4)[scene.nonoccluded]
    assert np.mean(error < 0.5) > 0.99
    assert abs(np.median(result.disparity[scene.nonoccluded]) - 12.4) < 0.25


def test_float_sgm_without_subpixel_is_integer():
    scene = scenes.render(one_plane(12.4))
    result = float_sgm.run(settings(160, 40, subpix_en=0, median_en=0), scene.left,
                           scene.right, scene.lmesh, scene.rmesh)
    values = result.disparity[np.isfinite(result.disparity)]
    assert np.all(values == np.round(values))


def test_scene_file_loads():
    path = Path(__file__).resolve().parents[1] / "tests" / "cases" / "accuracy_scenes.json"
    specs = scenes.load_specs(path)
    names = [spec.name for spec in specs]
    assert len(names) == len(set(names))
    assert {spec.levels for spec in specs} == {64, 128, 192}
    assert all(spec.width >= 640 for spec in specs)


def loop_paths(desc, cost, left, steps):
    """Sum of real path costs with plain loops, each path in its own scan order."""
    height, width, levels = cost.shape
    total = np.zeros_like(cost)
    for dx, dy in steps:
        path = np.zeros_like(cost)
        rows = range(height - 1, -1, -1) if dy < 0 else range(height)
        columns = range(width - 1, -1, -1) if dx < 0 else range(width)
        for y in rows:
            for x in columns:
                qx, qy = x - dx, y - dy
                if not (0 <= qx < width and 0 <= qy < height):
                    path[y, x] = cost[y, x]
                    continue
                previous = path[qy, qx]
                low = previous.min()
                index = min(15, int(abs(left[y, x] - left[qy, qx]) // 16))
                p2 = desc.p2[index]
                for k in range(levels):
                    best = min(previous[k], low + p2)
                    if k > 0:
                        best = min(best, previous[k - 1] + desc.p1)
                    if k < levels - 1:
                        best = min(best, previous[k + 1] + desc.p1)
                    path[y, x, k] = cost[y, x, k] + best - low
        total += path
    return total


def test_float_paths_against_loops():
    # Steps point from the predecessor to the pixel
    forward = [(1, 0), (1, 1), (0, 1), (-1, 1)]
    reverse = [(-1, 0), (-1, -1), (0, -1), (1, -1)]
    rng = np.random.default_rng(7)
    desc = settings(9, 6)
    cost = rng.uniform(0, 60, (6, 9, 5))
    left = rng.uniform(0, 255, (6, 9))
    four = float_sgm.aggregate(desc, cost, left)
    assert np.allclose(four, loop_paths(desc, cost, left, forward))
    assert np.allclose(float_sgm.aggregate_reverse(desc, cost, left), loop_paths(desc, cost, left, reverse))
    desc.eight_path = 1
    assert np.allclose(float_sgm.aggregate(desc, cost, left),
                       loop_paths(desc, cost, left, forward + reverse))


def test_float_eight_path_plane():
    scene = scenes.render(one_plane(12.0, noise=2.0))
    desc = settings(160, 40, eight_path=1)
    result = float_sgm.run(desc, scene.left, scene.right, scene.lmesh, scene.rmesh)
    four = float_sgm.run(settings(160, 40), scene.left, scene.right, scene.lmesh, scene.rmesh)
    measured = result.valid & np.isfinite(scene.disparity)
    assert measured.sum() > 0.8 * measured.size
    assert np.mean(np.abs(result.disparity[measured] - scene.disparity[measured]) <= 1.0) > 0.98
    assert not np.array_equal(np.nan_to_num(result.disparity), np.nan_to_num(four.disparity))


# 384-level mode
def test_float_decimation():
    image = np.array([[10.0, 11.0, 4.0, 4.0], [12.0, 13.0, 4.0, 4.0]])
    outside = np.zeros(image.shape, bool)
    outside[0, 3] = True
    coarse, out = float_sgm.decimate(image, outside)
    assert coarse.tolist() == [[11.5, 0.0]] and out.tolist() == [[False, True]]


def test_float_guide_rule_examples():
    def centre(levels, centre_level=None, default=0):
        level = np.zeros((3, 3), np.int64)
        valid = np.zeros((3, 3), bool)
        for (y, x), value in zip([(0, 0), (0, 2), (2, 0), (2, 2)], levels):
            level[y, x], valid[y, x] = value, True
        if centre_level is not None:
            level[1, 1], valid[1, 1] = centre_level, True
        return float_sgm.guide_starts(level, valid, default)[1, 1]

    assert centre([100, 140]) == 0
    assert centre([60, 260], 250) == 2
    assert centre([60, 260]) == 3
    assert centre([], default=2) == 2
    assert float_sgm.fit_start(127) == 0 and float_sgm.fit_start(128) == 1


def test_windowed_float_sgm_with_start_zero():
    # With every window at start 0 the windowed sums are the plain 192-level sums
    spec = one_plane(20.0, noise=2.0)
    scene = scenes.render(spec)
    desc = settings(160, 40, groups=3)
    left, lout = float_sgm.rectify(desc, scene.left, scene.lmesh)
    right, rout = float_sgm.rectify(desc, scene.right, scene.rmesh)
    wide = settings(160, 40, groups=6)
    cost, invalid = float_sgm.cost_volume(wide, left, lout, right, rout)
    window = np.zeros(cost.shape, bool)
    window[..., :192] = True
    windowed = float_sgm.aggregate_windowed(wide, cost, left, window)
    plain = float_sgm.aggregate_forward(desc, cost[..., :192].copy(), left)
    assert np.allclose(windowed[..., :192], plain)
    assert np.all(np.isinf(windowed[..., 192:]))


def test_float_coarse_fine_finds_a_near_plane():
    # A plane at 300 levels lies outside any one 192-level job, the guide must place it
    spec = scenes.SceneSpec(name="near", width=640, height=16, dmin=0, groups=6, noise=2.0,
                            planes=[scenes.Plane(a=300.0, seed=3)], seed=5)
    scene = scenes.render(spec)
    desc = settings(640, 16, groups=3, coarse_fine=1, default_start=0, eight_path=0)
    both = float_sgm.coarse_fine(desc, scene.left, scene.right, scene.lmesh, scene.rmesh)
    seen = scene.nonoccluded
    assert np.all(both.starts[seen] >= 2)
    close = np.abs(both.result.disparity - scene.disparity) <= 1
    assert close[seen & both.result.valid].mean() > 0.99
    assert (seen & both.result.valid).sum() > 0.9 * seen.sum()
