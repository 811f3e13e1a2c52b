#!/usr/bin/env python3
"""Top-level vectors of one accuracy scene, with its truth and float SGM result."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import accuracy  # noqa: E402
import gen_top  # noqa: E402
from accuracy import float_sgm, model, scenes  # noqa: E402

TAG = 60


def place_scratch(desc, allocator, memory, rng):
    """Eight-path mode with a scratch region after the other regions, filled at random."""
    desc.eight_path = 1
    desc.scratch_stride = model.REC_BYTES * desc.width
    size = desc.scratch_stride * desc.height
    start = allocator.take(size + model.SCRATCH_ALIGN)
    desc.scratch_base = (start + model.SCRATCH_ALIGN - 1) // model.SCRATCH_ALIGN * model.SCRATCH_ALIGN
    memory.write(desc.scratch_base, rng.integers(0, 256, size, dtype=np.uint8).tobytes())


def write(out, spec, seed, eight_path=False):
    os.makedirs(out, exist_ok=True)
    scene = scenes.render(spec)
    rng = np.random.default_rng(seed)
    memory = model.Memory()
    fields = dict(accuracy.RECOMMENDED)
    fields.update(accuracy.ALL_FEATURES)
    job = gen_top.Job(TAG, spec.width, spec.height, groups=spec.groups, dmin=spec.dmin, **fields)
    allocator = gen_top.Allocator(rng)
    desc = gen_top.build_desc(job, rng, allocator, memory)
    if eight_path:
        place_scratch(desc, allocator, memory, rng)
    memory.place_job(desc, scene.left, scene.right, scene.lmesh, scene.rmesh)
    memory.to_hex(os.path.join(out, "mem.hex"))

    result = model.run_job(desc, memory, features=model.FEATURES_ALL)
    if result.status.cause != model.CAUSE_OK:
        raise SystemExit(f"{spec.name}: model status cause {result.status.cause}")
    map_low, map_high = gen_top.region_span(desc.map_base, desc.map_stride, desc.height,
                                            2 * desc.width)
    expect = model.Memory()
    expect.write(0, memory.read(map_low, map_high - map_low))
    hist_offset = (map_high - map_low + 15) // 16 * 16
    expect.write(hist_offset, memory.read(desc.hist_base, model.HIST_BYTES))
    expect.to_hex(os.path.join(out, "expect.hex"))
    checks = [
        f"status {desc.tag} {result.status.cause}",
        gen_top.start_line(desc),
        *gen_top.eight_lines(desc),
        f"map {desc.tag} {map_low} {desc.map_stride} {desc.width} {desc.height} 0",
        f"hist {desc.tag} {desc.hist_base} {hist_offset}",
    ]
    with open(os.path.join(out, "checks.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(checks) + "\n")
    with open(os.path.join(out, "jobs.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(gen_top.job_lines(desc, result)) + "\n")

    # Truth and the float SGM for the check of the map the engine writes
    reference = float_sgm.run(desc, scene.left, scene.right, scene.lmesh, scene.rmesh)
    np.savez(os.path.join(out, "truth.npz"), tag=desc.tag, disparity=scene.disparity,
             nonoccluded=scene.nonoccluded, float_disparity=reference.disparity)
    counts = accuracy.Counts.of(result.map, scene.disparity, scene.nonoccluded,
                                reference.disparity)
    mode = "eight-path" if eight_path else "four-path"
    print(f"{spec.name} ({mode}): {spec.width}x{spec.height}, dmin {spec.dmin}, {spec.levels} levels, "
          f"model map: bad {100 * counts.bad_rate:.2f}%, valid {100 * counts.valid_share:.2f}%, "
          f"float agreement {100 * counts.agreement:.2f}%")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scenes", required=True)
    parser.add_argument("--name", help="scene of the file, the first one by default")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--eight-path", action="store_true", help="run the job in eight-path mode")
    args = parser.parse_args()
    specs = scenes.load_specs(args.scenes)
    chosen = [spec for spec in specs if args.name in (None, spec.name)]
    if not chosen:
        raise SystemExit(f"no scene {args.name} in {args.scenes}")
    write(args.out, chosen[0], args.seed, args.eight_path)


if __name__ == "__main__":
    main()
