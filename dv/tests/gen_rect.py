#!/usr/bin/env python3
"""Write the vectors of one cnk_mesh and cnk_rect test from the reference model."""

import argparse
import os
import sys

import numpy as np

REPO = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(REPO, "dv"))

from model import cnk_inputs as inputs  # noqa: E402
from model import cnk_model as model  # noqa: E402

CAMERAS = 2
BEAT_BYTES = 16


def make_mesh(kind, width, height, camera, rng):
    """Mesh of the named kind, the second camera with a slightly different one."""
    sign = 1 if camera == 0 else -1
    if kind == "identity":
        return inputs.identity_mesh(width, height)
    if kind == "shifted":
        return inputs.shifted_mesh(width, height, 3.3 * sign, -1.7 * sign)
    if kind == "rotated":
        return inputs.rotated_mesh(width, height, 2.5 * sign)
    if kind == "zoom":
        return inputs.zoom_mesh(width, height, 1.3 if camera == 0 else 0.7)
    if kind == "barrel":
        return inputs.barrel_mesh(width, height, 0.08 if camera == 0 else -0.06)
    if kind == "outside":
        return inputs.outside_mesh(width, height, 1.4 if camera == 0 else 1.2)
    if kind == "far_column":
        column = 0 if camera == 0 else model.mesh_dims(model.Desc(width=width, height=height))[1] // 2
        return inputs.far_column_mesh(width, height, column)
    if kind == "spread":
        return inputs.spread_mesh(width, height, 80.0 if camera == 0 else 100.0)
    if kind == "near_identity":
        return inputs.rotated_mesh(width, height, 0.05 * sign) + np.array([5 * sign, 3])
    if kind == "random":
        return inputs.random_mesh(width, height, rng)
    if kind == "edge":
        # Camera 0 lands column 0 half a pixel inside the right edge and
        # camera 1 lands row 0 half a pixel inside the bottom edge, so the far
        # neighbour of those samples is just past the image
        if camera == 0:
            return inputs.shifted_mesh(width, height, width - 0.5, 0.0)
        return inputs.shifted_mesh(width, height, 0.0, height - 0.5)
    if kind == "extreme":
        rows, cols = model.mesh_dims(model.Desc(width=width, height=height))
        return rng.choice(np.array([-32768, -32767, -1, 0, 1, 32766, 32767]), (rows, cols, 2))
    raise SystemExit(f"unknown mesh kind {kind}")


def beats(rows):
    """Rows of bytes to 128-bit hex words, byte 0 in the low bits."""
    rows = np.asarray(rows, np.uint8)
    words = rows.reshape(-1, BEAT_BYTES)[:, ::-1]
    return ["".join(f"{b:02x}" for b in word) for word in words]


def write_lines(path, lines):
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines))
        handle.write("\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--mesh", required=True)
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--height", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    desc = model.Desc(width=args.width, height=args.height)
    node_rows, node_cols = model.mesh_dims(desc)
    mesh_beats = -(-node_cols // 4)
    summary = []

    for camera in range(CAMERAS):
        mesh = make_mesh(args.mesh, args.width, args.height, camera, rng)
        mesh = np.clip(np.asarray(mesh, np.int64), -32768, 32767)
        source = rng.integers(0, 256, (args.height, args.width), dtype=np.uint8)

        # Inputs as the beats cnk_rdma would deliver
        mesh_bytes = np.zeros((node_rows, mesh_beats * BEAT_BYTES), np.uint8)
        encoded = model.encode_mesh(mesh)
        mesh_bytes[:, :encoded.shape[1]] = encoded
        write_lines(os.path.join(args.out, f"mesh{camera}.hex"), beats(mesh_bytes))
        write_lines(os.path.join(args.out, f"image{camera}.hex"), beats(source))

        # Expected positions, bounds and pixels
        qu, qv = model.mesh_positions(desc, mesh)
        result = model.rectify(desc, source, mesh)
        pairs = []
        positions = []
        for y in range(args.height):
            for x in range(0, args.width, 2):
                pairs.append(f"{int(result.flag[y, x]):x}{int(result.pix[y, x]):02x}"
                             f"{int(result.flag[y, x + 1]):x}{int(result.pix[y, x + 1]):02x}")
                fields = [qu[y, x], qv[y, x], qu[y, x + 1], qv[y, x + 1]]
                positions.append("".join(f"{int(value) & 0xFFFF:04x}" for value in fields))
        bounds = [f"{int(result.any[y]):x}{int(result.lo[y]):03x}{int(result.hi[y]):03x}"
                  for y in range(args.height)]
        write_lines(os.path.join(args.out, f"pix{camera}.hex"), pairs)
        write_lines(os.path.join(args.out, f"pos{camera}.hex"), positions)
        write_lines(os.path.join(args.out, f"bounds{camera}.hex"), bounds)
        summary.append(f"camera {camera}: {int(result.flag.sum())} flagged pixels, "
                       f"base {int(result.base[0])} to {int(result.base[-1])}, "
                       f"{int((~result.any).sum())} rows without an inside position")

    write_lines(os.path.join(args.out, "config.hex"), [f"{args.width:x}", f"{args.height:x}"])
    print(f"rect vectors: mesh {args.mesh}, {args.width}x{args.height}, seed {args.seed}")
    for line in summary:
        print(line)


if __name__ == "__main__":
    main()
