#!/usr/bin/env python3
"""Write the vectors of one cnk_mesh and cnk_rect test from the reference model,
for the forward pass, in scan order for the reverse pass, and decimated for the
coarse pass of a 384-level job."""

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
    if kind == "step_back":
        # Identity with one node pulled up by many rows, so that the lowest
        # source row falls by several rows from one output row to the next
        # above it and rises as fast below it
        mesh = np.asarray(inputs.identity_mesh(width, height), np.int64).copy()
        rows, cols = mesh.shape[:2]
        row = min(4, rows - 2)
        col = cols // 3 if camera == 0 else (2 * cols) // 3
        mesh[row, col, 1] -= 16 * (150 if camera == 0 else 100)
        return mesh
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


def decimate(pix, flag):
    """Coarse pixels of the coarse pass, written here from the specification
    (384-level mode, Coarse pass) as a check independent of the model: the
    rounded mean of each 2x2 block, flagged with value 0 when any of its four
    samples is flagged."""
    pix = np.asarray(pix, np.int64)
    flag = np.asarray(flag, bool)
    rows = pix.shape[0] // 2 * 2
    cols = pix.shape[1] // 2 * 2
    pix = pix[:rows, :cols]
    flag = flag[:rows, :cols]
    total = pix[0::2, 0::2] + pix[0::2, 1::2] + pix[1::2, 0::2] + pix[1::2, 1::2]
    coarse_flag = flag[0::2, 0::2] | flag[0::2, 1::2] | flag[1::2, 0::2] | flag[1::2, 1::2]
    coarse_pix = np.where(coarse_flag, 0, (total + 2) >> 2)
    return coarse_pix, coarse_flag


def check_decimate():
    """The two examples of the specification."""
    for values, expected in (((10, 11, 12, 12), 11), ((10, 11, 12, 13), 12)):
        block = np.array(values).reshape(2, 2)
        got, _ = decimate(block, np.zeros((2, 2), bool))
        assert int(got[0, 0]) == expected, (values, int(got[0, 0]), expected)
    got, got_flag = decimate(np.full((2, 2), 200), np.array([[False, False], [False, True]]))
    assert int(got[0, 0]) == 0 and bool(got_flag[0, 0])


def beats(rows):
    """Rows of bytes to 128-bit hex words, byte 0 in the low bits."""
    rows = np.asarray(rows, np.uint8)
    words = rows.reshape(-1, BEAT_BYTES)[:, ::-1]
    return ["".join(f"{b:02x}" for b in word) for word in words]


def write_lines(path, lines):
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines))
        handle.write("\n")


def write_expected(out, suffix, width, height, qu, qv, result, pixels=None):
    """Pixel pairs, position pairs and row bounds in the order the units emit
    them. The arrays are already in scan order for the reverse pass. pixels,
    as (pix, flag), replaces the pixels of result."""
    flag = np.asarray(result.flag if pixels is None else pixels[1], np.int64)
    pix = np.asarray(result.pix if pixels is None else pixels[0], np.int64)
    pair_words = ((flag[:, 0::2] << 20) | (pix[:, 0::2] << 12) | (flag[:, 1::2] << 8)
                  | pix[:, 1::2])
    pairs = [f"{value:06x}" for value in pair_words.ravel().tolist()]
    fields = [(np.asarray(value, np.int64) & 0xFFFF).astype(np.uint64)
              for value in (qu[:, 0::2], qv[:, 0::2], qu[:, 1::2], qv[:, 1::2])]
    position_words = ((fields[0] << np.uint64(48)) | (fields[1] << np.uint64(32))
                      | (fields[2] << np.uint64(16)) | fields[3])
    positions = [f"{value:016x}" for value in position_words.ravel().tolist()]
    bounds = [f"{int(result.any[y]):x}{int(result.lo[y]):03x}{int(result.hi[y]):03x}"
              for y in range(height)]
    write_lines(os.path.join(out, f"pix{suffix}.hex"), pairs)
    write_lines(os.path.join(out, f"pos{suffix}.hex"), positions)
    write_lines(os.path.join(out, f"bounds{suffix}.hex"), bounds)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--mesh", required=True)
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--height", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    check_decimate()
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

        # Expected positions, bounds and pixels of the forward pass
        qu, qv = model.mesh_positions(desc, mesh)
        result = model.rectify(desc, source, mesh)
        write_expected(args.out, str(camera), args.width, args.height, qu, qv, result)

        # The reverse pass in scan order: rows from the bottom, each right to
        # left, with real positions and real row bounds
        back = model.rectify(desc, source, mesh, reverse=True)
        scan = model.Rectified(back.pix[::-1, ::-1], back.flag[::-1, ::-1], back.base[::-1],
                               back.lo[::-1], back.hi[::-1], back.any[::-1])
        write_expected(args.out, f"_rev{camera}", args.width, args.height, qu[::-1, ::-1],
                       qv[::-1, ::-1], scan)
        differ = int((result.flag != back.flag).sum())
        summary.append(f"camera {camera}: {int(result.flag.sum())} flagged pixels forward, "
                       f"{int(back.flag.sum())} reverse, {differ} flags differ, "
                       f"base {int(result.base[0])} to {int(result.base[-1])}, mirrored base "
                       f"{int(back.base[-1])} to {int(back.base[0])}, "
                       f"{int((~result.any).sum())} rows without an inside position")

        # The coarse pass, with the positions and bounds of the forward pass, for
        # widths whose coarse rows split into pairs
        if args.width % 4 == 0:
            coarse_pix, coarse_flag = decimate(result.pix, result.flag)
            write_expected(args.out, f"_coarse{camera}", args.width, args.height, qu, qv, result,
                           (coarse_pix, coarse_flag))
            summary.append(f"camera {camera}: {int(coarse_flag.sum())} flagged of "
                           f"{coarse_flag.size} coarse pixels")

    write_lines(os.path.join(args.out, "config.hex"), [f"{args.width:x}", f"{args.height:x}"])
    print(f"rect vectors: mesh {args.mesh}, {args.width}x{args.height}, seed {args.seed}")
    for line in summary:
        print(line)


if __name__ == "__main__":
    main()
