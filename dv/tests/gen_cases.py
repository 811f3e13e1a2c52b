#!/usr/bin/env python3
"""Chinook-SGM test case generator (inputs, job file, expected outputs)."""

import argparse
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
import cnk_model as m  # noqa: E402

JOB_FIELDS = [
    "tag", "width", "height", "dmin", "groups", "subpix_en", "uniq_en", "lr_en",
    "median_en", "conf_en", "uniq_ratio", "lr_thresh", "conf_shift", "weight_census",
    "weight_sad", "cost_shift", "p1", "p2", "left_base", "left_stride", "right_base",
    "right_stride", "lmesh_base", "lmesh_stride", "rmesh_base", "rmesh_stride",
    "map_base", "map_stride", "hist_base", "watchdog",
]
REGION_ALIGN = 4096
FIRST_BASE = 0x0001_0000


# FEATURES as the interface specification gives it for this build
FEATURES_SPEC = 0x7F


def build_features(text: str) -> int:
    """FEATURES of the build: a number, or 'spec' for the specified value."""
    if text == "spec":
        return FEATURES_SPEC
    return int(text, 0)


class Job:
    def __init__(self, desc, left, right, lmesh, rmesh, scene=None):
        self.desc, self.left, self.right = desc, left, right
        self.lmesh, self.rmesh, self.scene = lmesh, rmesh, scene


def place(jobs_args, rng):
    """Give every job its own regions, one after the other."""
    jobs = []
    base = FIRST_BASE
    for tag, (desc, left, right, lmesh, rmesh, scene) in enumerate(jobs_args, start=1):
        desc = m.layout(desc.copy(tag=tag), base=base,
                        gap=16 * int(rng.integers(0, 3)))
        jobs.append(Job(desc, left, right, lmesh, rmesh, scene))
        end = desc.hist_base + m.HIST_BYTES
        base = (end + REGION_ALIGN - 1) // REGION_ALIGN * REGION_ALIGN
    return jobs


def scene_job(desc, scene, lmesh=None, rmesh=None):
    w, h = desc.width, desc.height
    lmesh = m.identity_mesh(w, h) if lmesh is None else lmesh
    rmesh = m.identity_mesh(w, h) if rmesh is None else rmesh
    return desc, scene.left, scene.right, lmesh, rmesh, scene


def make_case(name, seed, width, height, dmin, groups):
    """Return the job list of one named case."""
    rng = np.random.default_rng(seed)
    levels = 64 * groups

    def desc(**fields):
        base = dict(width=width, height=height, dmin=dmin, groups=groups)
        base.update(fields)
        return m.Desc(**base)

    def planes(w=width, h=height, d0=dmin, lv=levels, s=seed):
        return m.plane_scene(w, h, s, dmin=d0, levels=lv)

    if name == "planes":
        return [scene_job(desc(), planes())]
    if name == "flat":
        return [scene_job(desc(), m.flat_scene(width, height, int(rng.integers(20, 230))))]
    if name == "left_edge":
        scene = m.left_edge_scene(width, height, dmin + int(rng.integers(0, 4)), seed)
        return [scene_job(desc(), scene)]
    if name == "features":
        return [scene_job(desc(subpix_en=1, uniq_en=1, lr_en=1, median_en=1, conf_en=1,
                               uniq_ratio=3, lr_thresh=1, conf_shift=3), planes())]
    meshes = {
        "shifted": lambda w, h: m.shifted_mesh(w, h, 3.25, -1.5),
        "rotated": lambda w, h: m.rotated_mesh(w, h, 4.0),
        "barrel": lambda w, h: m.barrel_mesh(w, h, 0.1),
        "zoom": lambda w, h: m.zoom_mesh(w, h, 1.6),
        "outside": lambda w, h: m.outside_mesh(w, h),
        "far_column": lambda w, h: m.far_column_mesh(w, h),
        "spread": lambda w, h: m.spread_mesh(w, h, 100),
    }
    if name in meshes:
        mesh = meshes[name](width, height)
        return [scene_job(desc(), planes(), mesh, mesh)]
    if name == "back_to_back":
        out = []
        for w, h, d0, g in ((width, height, dmin, groups), (64, 5, 0, 1),
                            (max(16, width // 2), 2 * height + 1, 30, 2), (320, 1, 64, 3)):
            out.append(scene_job(m.Desc(width=w, height=h, dmin=d0, groups=g),
                                 m.plane_scene(w, h, seed + w, dmin=d0, levels=64 * g)))
        return out
    if name == "bad_desc":
        good = scene_job(desc(), planes())
        bad = list(scene_job(desc(), planes()))
        bad[0] = bad[0].copy(width=width + 8)
        return [bad, good]
    raise SystemExit(f"gen_cases: unknown case {name}")


CASES = ["planes", "flat", "left_edge", "features", "shifted", "rotated", "barrel", "zoom",
         "outside", "far_column", "spread", "back_to_back", "bad_desc"]


def job_block(job, result):
    lines = ["job"]
    for name in JOB_FIELDS:
        value = getattr(job.desc, name)
        if name == "p2":
            lines.append("p2 " + " ".join(str(v) for v in value))
        elif name.endswith(("_base", "_stride")) or name == "watchdog":
            lines.append(f"{name} 0x{value:08x}")
        else:
            lines.append(f"{name} {value}")
    lines.append(f"expect_word 0x{result.status.word:08x}")
    lines.append(f"expect_err_addr 0x{result.status.err_addr:08x}")
    lines.append(f"expect_crc_left 0x{result.crc_left:08x}")
    lines.append(f"expect_crc_right 0x{result.crc_right:08x}")
    lines.append(f"expect_crc_map 0x{result.crc_map:08x}")
    lines.append("end")
    return lines


def write_case(out: Path, jobs, features: int, truth: bool) -> list:
    """Write the case files into out.

    memory.hex holds both images and both meshes of every job, jobs.txt one
    block per job in the run_jobs format with the expected status and
    signatures, expect_<n>.hex the expected map and histogram bytes of job n
    at their addresses, and truth_<n>.npz (with --truth) the ground-truth
    disparity and non-occluded mask. Every expected value comes from
    dv/model/cnk_model.py.
    """
    out.mkdir(parents=True, exist_ok=True)
    inputs = m.Memory()
    for job in jobs:
        inputs.place_job(job.desc, job.left, job.right, job.lmesh, job.rmesh)
    inputs.to_hex(out / "memory.hex")

    lines = [f"# generated by dv/tests/gen_cases.py, features 0x{features:02x}"]
    summary = []
    for index, job in enumerate(jobs):
        result = m.run_job(job.desc, inputs, features=features, write=False)
        lines += job_block(job, result)
        expected = m.Memory()
        if result.map is not None:
            expected.write_rows(job.desc.map_base, job.desc.map_stride,
                                result.map.astype("<u2").view(np.uint8))
            expected.write(job.desc.hist_base, result.hist.astype("<u4").tobytes())
        expected.to_hex(out / f"expect_{index}.hex")
        if truth and job.scene is not None:
            np.savez_compressed(out / f"truth_{index}.npz", disparity=job.scene.disparity,
                                nonoccluded=job.scene.nonoccluded)
        summary.append((job.desc, result))
    (out / "jobs.txt").write_text("\n".join(lines) + "\n")
    return summary


def main():
    parser = argparse.ArgumentParser(
        description=__doc__,
        epilog="example: python3 dv/tests/gen_cases.py --case planes --seed 3 --out {out}")
    parser.add_argument("--case", required=True, choices=CASES)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--width", type=int, default=128)
    parser.add_argument("--height", type=int, default=16)
    parser.add_argument("--dmin", type=int, default=0)
    parser.add_argument("--groups", type=int, default=1)
    parser.add_argument("--features", default="spec",
                        help="FEATURES of the build, a number or 'spec' (default)")
    parser.add_argument("--truth", action="store_true", help="also write ground truth")
    args = parser.parse_args()

    features = build_features(args.features)
    rng = np.random.default_rng(args.seed)
    jobs = place(make_case(args.case, args.seed, args.width, args.height, args.dmin,
                           args.groups), rng)
    for desc, result in write_case(args.out, jobs, features, args.truth):
        print(f"job tag {desc.tag} {desc.width}x{desc.height} dmin {desc.dmin} "
              f"groups {desc.groups}: cause {result.status.cause} word 0x{result.status.word:08x}")


if __name__ == "__main__":
    main()
