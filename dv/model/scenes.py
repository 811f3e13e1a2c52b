"""Synthetic stereo scenes of textured planes, rendered through warp meshes."""

from __future__ import annotations

import json
import math
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

MESH_SPACING = 32
SUBPIXEL = 16
NEWTON_STEPS = 12
NEWTON_TOLERANCE = 1e-6
NEAR = 1e-6


# Warp meshes
@dataclass
class Warp:
    """Source position of rectified pixel (x, y), about the image centre.

    The rectified point is rotated by rotate degrees, scaled by scale and
    by 1 + barrel r^2 (r normalised to the larger half size), then shifted.
    """

    rotate: float = 0.0
    scale: float = 1.0
    barrel: float = 0.0
    shift_u: float = 0.0
    shift_v: float = 0.0

    def source(self, x, y, width, height):
        cx, cy = (width - 1) / 2, (height - 1) / 2
        norm = max(cx, cy, 1.0)
        angle = math.radians(self.rotate)
        dx, dy = x - cx, y - cy
        radial = self.scale * (1 + self.barrel * (dx * dx + dy * dy) / norm ** 2)
        u = cx + radial * (math.cos(angle) * dx - math.sin(angle) * dy) + self.shift_u
        v = cy + radial * (math.sin(angle) * dx + math.cos(angle) * dy) + self.shift_v
        return u, v

    def is_identity(self):
        return self == Warp()


def mesh_shape(width, height):
    return -(-height // MESH_SPACING) + 1, -(-width // MESH_SPACING) + 1


def make_mesh(warp, width, height):
    """Nodes (NR, NC, 2) of u and v in 1/16 pixel."""
    rows, cols = mesh_shape(width, height)
    ys, xs = np.meshgrid(np.arange(rows) * float(MESH_SPACING),
                         np.arange(cols) * float(MESH_SPACING), indexing="ij")
    u, v = warp.source(xs, ys, width, height)
    return np.stack([np.round(u * SUBPIXEL), np.round(v * SUBPIXEL)], axis=-1).astype(np.int64)


def mesh_map(mesh, x, y):
    """Real source position of rectified (x, y) by bilinear weights of the nodes.

    Also returns the Jacobian terms, so that the map can be inverted. Points
    past the last node extrapolate from the border cell.
    """
    nodes = np.asarray(mesh, np.float64) / SUBPIXEL
    rows, cols = nodes.shape[:2]
    j = np.clip(np.floor(x / MESH_SPACING).astype(np.int64), 0, cols - 2)
    i = np.clip(np.floor(y / MESH_SPACING).astype(np.int64), 0, rows - 2)
    fx = (x - MESH_SPACING * j) / MESH_SPACING
    fy = (y - MESH_SPACING * i) / MESH_SPACING
    n00, n01 = nodes[i, j], nodes[i, j + 1]
    n10, n11 = nodes[i + 1, j], nodes[i + 1, j + 1]
    fx, fy = fx[..., None], fy[..., None]
    top = n00 + (n01 - n00) * fx
    bottom = n10 + (n11 - n10) * fx
    position = top + (bottom - top) * fy
    along_x = ((n01 - n00) * (1 - fy) + (n11 - n10) * fy) / MESH_SPACING
    along_y = (bottom - top) / MESH_SPACING
    return position, along_x, along_y


def invert_mesh(mesh, u, v):
    """Rectified position whose mesh position is source (u, v), by Newton steps."""
    x, y = np.array(u, np.float64), np.array(v, np.float64)
    for _ in range(NEWTON_STEPS):
        position, along_x, along_y = mesh_map(mesh, x, y)
        eu, ev = position[..., 0] - u, position[..., 1] - v
        det = along_x[..., 0] * along_y[..., 1] - along_y[..., 0] * along_x[..., 1]
        x = x - (along_y[..., 1] * eu - along_y[..., 0] * ev) / det
        y = y - (along_x[..., 0] * ev - along_x[..., 1] * eu) / det
    position, _, _ = mesh_map(mesh, x, y)
    error = np.max(np.abs(position[..., 0] - u)) + np.max(np.abs(position[..., 1] - v))
    if not error < NEWTON_TOLERANCE:
        raise ValueError(f"mesh inversion did not converge (error {error:g} pixel)")
    return x, y


# Texture
def value_noise(seed, x, y, octaves):
    """Smooth value noise at real coordinates, about 0 to 1.

    Each octave is (period in pixels, weight). The lattice is hashed from the
    integer cell corners, so the texture has no extent and every view of one
    surface sees the same values.
    """
    total = np.zeros(np.broadcast(x, y).shape)
    for number, (period, weight) in enumerate(octaves):
        gx, gy = x / period, y / period
        x0, y0 = np.floor(gx), np.floor(gy)
        fx, fy = gx - x0, gy - y0
        fx, fy = fx * fx * (3 - 2 * fx), fy * fy * (3 - 2 * fy)
        x0, y0 = x0.astype(np.int64), y0.astype(np.int64)
        salt = seed * 7919 + number * 104729

        def corner(cx, cy):
            h = (cx * 0x27D4EB2F + cy * 0x165667B1 + salt) & 0xFFFFFFFF
            h = ((h ^ (h >> 15)) * 0x2C1B3C6D) & 0xFFFFFFFF
            h = ((h ^ (h >> 12)) * 0x297A2D39) & 0xFFFFFFFF
            return ((h ^ (h >> 15)) & 0xFFFF) / 65535.0

        top = corner(x0, y0) * (1 - fx) + corner(x0 + 1, y0) * fx
        bottom = corner(x0, y0 + 1) * (1 - fx) + corner(x0 + 1, y0 + 1) * fx
        total = total + weight * (top * (1 - fy) + bottom * fy)
    return total


# Planes
@dataclass
class Plane:
    """Disparity a + b x + c y in pixels over a rectangle of the left view."""

    a: float
    b: float = 0.0
    c: float = 0.0
    x0: float = -math.inf
    x1: float = math.inf
    y0: float = -math.inf
    y1: float = math.inf
    seed: int = 0
    flat: bool = False

    def disparity(self, x, y):
        return self.a + self.b * x + self.c * y

    def covers(self, x, y):
        return (x >= self.x0) & (x < self.x1) & (y >= self.y0) & (y < self.y1)

    def left_x(self, xr, y):
        """Left column of this plane that matches right column xr."""
        return (xr + self.a + self.c * y) / (1.0 - self.b)


@dataclass
class SceneSpec:
    name: str
    width: int
    height: int
    dmin: int
    groups: int
    noise: float
    planes: list
    left_warp: Warp = field(default_factory=Warp)
    right_warp: Warp = field(default_factory=Warp)
    octaves: tuple = ((1.6, 0.45), (3.5, 0.35), (9.0, 0.2))
    contrast: float = 200.0
    offset: float = 28.0
    seed: int = 1
    target: bool = True

    @property
    def levels(self):
        return 64 * self.groups


@dataclass
class Scene:
    """Source images and meshes of both cameras, truth in rectified left coordinates."""

    spec: SceneSpec
    left: np.ndarray
    right: np.ndarray
    lmesh: np.ndarray
    rmesh: np.ndarray
    disparity: np.ndarray
    nonoccluded: np.ndarray


def surface(spec, x, y, right):
    """Texture value and disparity of the nearest plane at rectified (x, y)."""
    best = np.full(np.shape(x), -math.inf)
    value = np.zeros(np.shape(x))
    for plane in spec.planes:
        x_left = plane.left_x(x, y) if right else x
        d = plane.disparity(x_left, y)
        visible = plane.covers(x_left, y) & (d > best)
        if plane.flat:
            texture = np.full(np.shape(x), 0.5)
        else:
            texture = value_noise(plane.seed, x_left, y, spec.octaves)
        value = np.where(visible, texture, value)
        best = np.where(visible, d, best)
    return spec.offset + spec.contrast * value, best


def render_source(spec, mesh, right, rng):
    """Source image whose rectification through mesh gives the intended view."""
    v, u = np.meshgrid(np.arange(spec.height, dtype=np.float64),
                       np.arange(spec.width, dtype=np.float64), indexing="ij")
    x, y = invert_mesh(mesh, u, v)
    value, _ = surface(spec, x, y, right)
    if spec.noise:
        value = value + rng.normal(0.0, spec.noise, value.shape)
    return np.clip(np.round(value), 0, 255).astype(np.uint8)


def inside_source(spec, mesh):
    """Rectified pixels whose float mesh position lies inside the source image."""
    y, x = np.meshgrid(np.arange(spec.height, dtype=np.float64),
                       np.arange(spec.width, dtype=np.float64), indexing="ij")
    position, _, _ = mesh_map(mesh, x, y)
    u, v = position[..., 0], position[..., 1]
    return (u >= 0) & (v >= 0) & (u <= spec.width - 1) & (v <= spec.height - 1)


def ground_truth(spec, lmesh, rmesh):
    """Disparity of every rectified left pixel and the mask of pixels that can match.

    A pixel is occluded when its match falls left of the right view, when a
    nearer plane hides its match in the right view, when either camera sees
    it from outside its source image, or when its disparity is outside the
    job's range.
    """
    y, x = np.meshgrid(np.arange(spec.height, dtype=np.float64),
                       np.arange(spec.width, dtype=np.float64), indexing="ij")
    _, truth = surface(spec, x, y, right=False)
    xr = x - truth
    hidden = xr < 0
    for plane in spec.planes:
        x_other = plane.left_x(xr, y)
        hidden |= plane.covers(x_other, y) & (plane.disparity(x_other, y) > truth + NEAR)

    left_inside = inside_source(spec, lmesh)
    right_inside = inside_source(spec, rmesh)
    column = np.clip(np.round(xr), 0, spec.width - 1).astype(np.int64)
    seen = left_inside & np.take_along_axis(right_inside, column, axis=1)
    in_range = (truth >= spec.dmin) & (truth <= spec.dmin + spec.levels - 1)
    return truth, ~hidden & seen & in_range


def render(spec):
    rng = np.random.default_rng(spec.seed)
    lmesh = make_mesh(spec.left_warp, spec.width, spec.height)
    rmesh = make_mesh(spec.right_warp, spec.width, spec.height)
    left = render_source(spec, lmesh, False, rng)
    right = render_source(spec, rmesh, True, rng)
    truth, nonoccluded = ground_truth(spec, lmesh, rmesh)
    return Scene(spec, left, right, lmesh, rmesh, truth, nonoccluded)


# Parameter files
def _plane(entry, spec_range, width, height, seed):
    """A plane from fractions of the range and of the image.

    at is the disparity at the image centre as a fraction of the range
    above dmin, slope_x and slope_y are in pixels of disparity per pixel,
    box gives x0, x1, y0, y1 as fractions of the image, and flat makes the
    plane one grey level.
    """
    dmin, levels = spec_range
    slope_x = entry.get("slope_x", 0.0)
    slope_y = entry.get("slope_y", 0.0)
    centre = dmin + entry["at"] * levels
    a = centre - slope_x * (width - 1) / 2 - slope_y * (height - 1) / 2
    x0, x1, y0, y1 = entry.get("box", (None, None, None, None))
    return Plane(a=a, b=slope_x, c=slope_y,
                 x0=-math.inf if x0 is None else x0 * width,
                 x1=math.inf if x1 is None else x1 * width,
                 y0=-math.inf if y0 is None else y0 * height,
                 y1=math.inf if y1 is None else y1 * height,
                 seed=seed, flat=entry.get("flat", False))


def load_specs(path):
    """Scene specs of a parameter file, in a fixed order.

    The file names geometries, warps, camera pairs, noise levels and
    ranges, and the scene set is every combination of them, over the
    geometries listed in "crossed". Scenes under "extra" are single entries
    with the same fields, and those marked "target": false are reported
    outside the target set.
    """
    text = json.loads(Path(path).read_text(encoding="utf-8"))
    width, height = text["size"]
    entries = []
    for geometry in text.get("crossed", list(text["geometries"])):
        for noise in text["noise"]:
            for pair in text["camera_pairs"]:
                for span in text["ranges"]:
                    entries.append({"geometry": geometry, "noise": noise, "pair": pair,
                                    "levels": span["levels"], "dmin": span["dmin"]})
    entries += text.get("extra", [])

    texture = text.get("texture", {})
    octaves = tuple(tuple(octave) for octave in texture.get("octaves", SceneSpec.octaves))
    specs = []
    for number, entry in enumerate(entries):
        levels = entry["levels"]
        if levels not in (64, 128, 192, 384):
            raise ValueError(f"{entry}: levels must be 64, 128, 192 or 384")
        seed = text["seed"] + number
        name = entry.get("name") or (f"{entry['geometry']}_n{entry['noise']:g}_{entry['pair']}"
                                     f"_{levels}")
        planes = [_plane(plane, (entry["dmin"], levels), width, height, seed * 16 + index)
                  for index, plane in enumerate(text["geometries"][entry["geometry"]])]
        left_name, right_name = text["camera_pairs"][entry["pair"]]
        specs.append(SceneSpec(
            name=name, width=width, height=height, dmin=entry["dmin"], groups=levels // 64,
            noise=entry["noise"], planes=planes, left_warp=Warp(**text["warps"][left_name]),
            right_warp=Warp(**text["warps"][right_name]), octaves=octaves,
            contrast=texture.get("contrast", SceneSpec.contrast),
            offset=texture.get("offset", SceneSpec.offset), seed=seed,
            target=entry.get("target", True)))
    return specs
