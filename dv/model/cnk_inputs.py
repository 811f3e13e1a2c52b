"""Meshes and synthetic stereo scenes for Chinook-SGM tests."""

from __future__ import annotations

import math
from dataclasses import dataclass

import numpy as np

MESH_SPACING = 32
SUBPIXEL = 16
COORD_MIN = -32768
COORD_MAX = 32767


def mesh_dims(width: int, height: int) -> tuple:
    """Node rows and node columns (NR, NC)."""
    return -(-height // MESH_SPACING) + 1, -(-width // MESH_SPACING) + 1


def _node_grid(width: int, height: int) -> tuple:
    rows, cols = mesh_dims(width, height)
    ys, xs = np.meshgrid(np.arange(rows) * MESH_SPACING, np.arange(cols) * MESH_SPACING,
                         indexing="ij")
    return xs.astype(np.float64), ys.astype(np.float64)


def _to_mesh(u: np.ndarray, v: np.ndarray) -> np.ndarray:
    """Source positions in pixels to a mesh in 1/16 pixel, clipped to 16 bits."""
    mesh = np.stack([np.round(u * SUBPIXEL), np.round(v * SUBPIXEL)], axis=-1)
    return np.clip(mesh, COORD_MIN, COORD_MAX).astype(np.int64)


# Meshes
def identity_mesh(width: int, height: int) -> np.ndarray:
    xs, ys = _node_grid(width, height)
    return _to_mesh(xs, ys)


def shifted_mesh(width: int, height: int, du: float, dv: float = 0.0) -> np.ndarray:
    """Output pixel (x, y) samples source (x + du, y + dv)."""
    xs, ys = _node_grid(width, height)
    return _to_mesh(xs + du, ys + dv)


def rotated_mesh(width: int, height: int, degrees: float) -> np.ndarray:
    """Rotation about the image centre."""
    xs, ys = _node_grid(width, height)
    cx, cy = (width - 1) / 2, (height - 1) / 2
    angle = math.radians(degrees)
    c, s = math.cos(angle), math.sin(angle)
    return _to_mesh(cx + c * (xs - cx) - s * (ys - cy), cy + s * (xs - cx) + c * (ys - cy))


def zoom_mesh(width: int, height: int, factor: float, centre_row: float = None) -> np.ndarray:
    """Vertical zoom about one row. A factor above 1 spreads the source rows."""
    xs, ys = _node_grid(width, height)
    cy = (height - 1) / 2 if centre_row is None else centre_row
    return _to_mesh(xs, cy + factor * (ys - cy))


def barrel_mesh(width: int, height: int, strength: float = 0.08) -> np.ndarray:
    """Radial lens distortion, positive strength pushes the corners outwards."""
    xs, ys = _node_grid(width, height)
    cx, cy = (width - 1) / 2, (height - 1) / 2
    norm = max(cx, cy, 1.0)
    r2 = ((xs - cx) ** 2 + (ys - cy) ** 2) / norm ** 2
    scale = 1 + strength * r2
    return _to_mesh(cx + (xs - cx) * scale, cy + (ys - cy) * scale)


def outside_mesh(width: int, height: int, scale: float = 1.4) -> np.ndarray:
    """Zoom out about the centre so that every border points outside the image."""
    xs, ys = _node_grid(width, height)
    cx, cy = (width - 1) / 2, (height - 1) / 2
    return _to_mesh(cx + scale * (xs - cx), cy + scale * (ys - cy))


def far_column_mesh(width: int, height: int, column: int = 0) -> np.ndarray:
    """Identity, except one node column at (u, v) = (-100, y - 80) pixels."""
    xs, ys = _node_grid(width, height)
    xs[:, column] = -100
    ys[:, column] = ys[:, column] - 80
    return _to_mesh(xs, ys)


def spread_mesh(width: int, height: int, rows: float = 80.0) -> np.ndarray:
    """Vertical shear whose rows span the given number of source rows."""
    xs, ys = _node_grid(width, height)
    return _to_mesh(xs, ys + rows * xs / max(width - 1, 1) - rows / 2)


def random_mesh(width: int, height: int, rng: np.random.Generator,
                jitter: float = 6.0) -> np.ndarray:
    """Identity plus random node offsets in pixels, some of them outside."""
    xs, ys = _node_grid(width, height)
    u = xs + rng.uniform(-jitter, jitter, xs.shape)
    v = ys + rng.uniform(-jitter, jitter, ys.shape)
    return _to_mesh(u, v)


# Textures
def _value_noise(rng: np.random.Generator, xs: np.ndarray, ys: np.ndarray,
                 extent: tuple, scales=(1.0, 2.5, 6.0), weights=(0.5, 0.3, 0.2)) -> np.ndarray:
    """Sum of bilinear value-noise octaves at real coordinates, about 0 to 1."""
    x_min, x_max, y_min, y_max = extent
    total = np.zeros(np.broadcast(xs, ys).shape)
    for scale, weight in zip(scales, weights):
        cols = int(math.ceil((x_max - x_min) / scale)) + 3
        rows = int(math.ceil((y_max - y_min) / scale)) + 3
        grid = rng.random((rows, cols))
        gx = (xs - x_min) / scale + 1
        gy = (ys - y_min) / scale + 1
        x0 = np.clip(np.floor(gx).astype(np.int64), 0, cols - 2)
        y0 = np.clip(np.floor(gy).astype(np.int64), 0, rows - 2)
        fx = np.clip(gx - x0, 0, 1)
        fy = np.clip(gy - y0, 0, 1)
        top = grid[y0, x0] * (1 - fx) + grid[y0, x0 + 1] * fx
        bottom = grid[y0 + 1, x0] * (1 - fx) + grid[y0 + 1, x0 + 1] * fx
        total = total + weight * (top * (1 - fy) + bottom * fy)
    return total


def _to_pixels(values: np.ndarray, rng: np.random.Generator, noise: float,
               contrast: float = 200.0, offset: float = 28.0) -> np.ndarray:
    noisy = offset + contrast * values + rng.normal(0.0, noise, values.shape) if noise else \
        offset + contrast * values
    return np.clip(np.round(noisy), 0, 255).astype(np.uint8)


# Scenes
@dataclass
class Scene:
    """A stereo pair with its ground truth, all H x W in left coordinates."""

    left: np.ndarray
    right: np.ndarray
    disparity: np.ndarray
    nonoccluded: np.ndarray


@dataclass
class Plane:
    """Disparity a + b x + c y over a rectangle of the left image."""

    a: float
    b: float = 0.0
    c: float = 0.0
    x0: float = -math.inf
    x1: float = math.inf
    y0: float = -math.inf
    y1: float = math.inf

    def disparity(self, x, y):
        return self.a + self.b * x + self.c * y

    def covers(self, x, y):
        return (x >= self.x0) & (x < self.x1) & (y >= self.y0) & (y < self.y1)

    def left_x(self, xr, y):
        """Left column whose match on this plane is right column xr."""
        return (xr + self.a + self.c * y) / (1.0 - self.b)


def render_planes(width: int, height: int, planes: list, seed: int,
                  noise: float = 2.0, flat_box: tuple = None) -> Scene:
    """Render planes (nearer means larger disparity) into both views.

    flat_box (x0, x1, y0, y1) in left coordinates makes the background
    texture one grey level there, in both views.
    """
    rng = np.random.default_rng(seed)
    ys, xs = np.meshgrid(np.arange(height, dtype=np.float64),
                         np.arange(width, dtype=np.float64), indexing="ij")
    reach = max(abs(p.a) + abs(p.b) * width + abs(p.c) * height for p in planes)
    extent = (-8.0, width + reach + 8.0, -8.0, height + 8.0)
    texture_seeds = [int(value) for value in rng.integers(1 << 62, size=len(planes))]

    def view(columns):
        best = np.full(xs.shape, -math.inf)
        values = np.zeros(xs.shape)
        for plane, texture_seed in zip(planes, texture_seeds):
            x_left = columns(plane)
            d = plane.disparity(x_left, ys)
            visible = plane.covers(x_left, ys) & (d > best)
            # The same seed in both views keeps the texture on the surface
            texture = _value_noise(np.random.default_rng(texture_seed), x_left, ys, extent)
            if flat_box is not None and plane is planes[0]:
                x0, x1, y0, y1 = flat_box
                inside = (x_left >= x0) & (x_left < x1) & (ys >= y0) & (ys < y1)
                texture = np.where(inside, 0.5, texture)
            values = np.where(visible, texture, values)
            best = np.where(visible, d, best)
        return values, best

    left_values, truth = view(lambda plane: xs)
    right_values, _ = view(lambda plane: plane.left_x(xs, ys))

    # Occlusion: some nearer plane hides the matching right pixel
    xr = xs - truth
    occluded = xr < 0
    for plane in planes:
        x_other = plane.left_x(xr, ys)
        nearer = plane.covers(x_other, ys) & (plane.disparity(x_other, ys) > truth + 1e-6)
        occluded |= nearer
    return Scene(_to_pixels(left_values, rng, noise), _to_pixels(right_values, rng, noise),
                 truth, ~occluded)


def plane_scene(width: int, height: int, seed: int, dmin: int = 0, levels: int = 64,
                noise: float = 2.0, foreground: int = 2, flat: bool = False) -> Scene:
    """A slanted textured background with nearer slanted rectangles.

    With flat set, a quarter of the background has no texture at all.
    """
    rng = np.random.default_rng(seed)
    low = dmin + 0.15 * levels
    high = dmin + 0.85 * levels
    # Slopes are capped so that a 9x7 window sees less than one level of change
    background = Plane(a=low, b=min((high - low) * 0.25 / max(width, 1), 0.03),
                       c=min((high - low) * 0.15 / max(height, 1), 0.05))
    planes = [background]
    for _ in range(foreground):
        w = rng.uniform(0.15, 0.35) * width
        h = rng.uniform(0.3, 0.8) * height
        x0 = rng.uniform(0.1 * width, width - w)
        y0 = rng.uniform(0, height - h)
        d = rng.uniform(low + 0.3 * (high - low), high)
        planes.append(Plane(a=d, b=rng.uniform(-0.02, 0.02), c=rng.uniform(-0.05, 0.05),
                            x0=x0, x1=x0 + w, y0=y0, y1=y0 + h))
    flat_box = (0.5 * width, 0.75 * width, 0.0, float(height)) if flat else None
    return render_planes(width, height, planes, seed, noise, flat_box)


def _world(width: int, height: int, disparity: int, rng: np.random.Generator,
           noise: float) -> np.ndarray:
    """Texture over the W + d columns that either view can see."""
    ys, xs = np.meshgrid(np.arange(height, dtype=np.float64),
                         np.arange(width + disparity, dtype=np.float64), indexing="ij")
    values = _value_noise(rng, xs, ys, (0.0, width + disparity, 0.0, height))
    return _to_pixels(values, rng, noise)


def _shifted_pair(world: np.ndarray, width: int, disparity: int) -> Scene:
    """Left sees world columns 0 to W - 1, right sees d to d + W - 1."""
    height = world.shape[0]
    truth = np.full((height, width), float(disparity))
    nonoccluded = np.broadcast_to(np.arange(width) >= disparity, (height, width)).copy()
    return Scene(world[:, :width].copy(), world[:, disparity:disparity + width].copy(),
                 truth, nonoccluded)


def constant_scene(width: int, height: int, disparity: int, seed: int,
                   noise: float = 0.0) -> Scene:
    """Fronto-parallel texture at one integer disparity, R(x - d) = L(x)."""
    rng = np.random.default_rng(seed)
    return _shifted_pair(_world(width, height, disparity, rng, noise), width, disparity)


def flat_scene(width: int, height: int, value: int = 128) -> Scene:
    """Both views one grey level, so every valid disparity ties."""
    image = np.full((height, width), value, np.uint8)
    truth = np.full((height, width), np.nan)
    return Scene(image, image.copy(), truth, np.zeros((height, width), bool))


def left_edge_scene(width: int, height: int, disparity: int, seed: int,
                    edge_columns: int = 8) -> Scene:
    """Mild texture with a high-contrast random pattern at the left edge of both views."""
    rng = np.random.default_rng(seed)
    world = (_world(width, height, disparity, rng, 0.0) // 4 + 96).astype(np.uint8)
    band = min(edge_columns + disparity, world.shape[1])
    world[:, :band] = rng.choice(np.array([10, 245], np.uint8), size=(height, band))
    return _shifted_pair(world, width, disparity)
