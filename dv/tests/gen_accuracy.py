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
    coarse_fine = spec.levels == model.WIDE_LEVELS
    features = model.FEATURES_ALL
    if coarse_fine:
        if eight_path:
            raise SystemExit(f"{spec.name}: a 384-level job cannot run in eight-path mode")
        fields.update(coarse_fine=1, default_start=accuracy.WIDE_DEFAULT_START)
        features = model.FEATURES_COARSE_FINE
    groups = model.MAX_GROUPS if coarse_fine else spec.groups
    job = gen_top.Job(TAG, spec.width, spec.height, groups=groups, dmin=spec.dmin, **fields)
    allocator = gen_top.Allocator(rng)
    desc = gen_top.build_desc(job, rng, allocator, memory)
    if eight_path:
        place_scratch(desc, allocator, memory, rng)
    memory.place_job(desc, scene.left, scene.right, scene.lmesh, scene.rmesh)
    memory.to_hex(os.path.join(out, "mem.hex"))

    result = model.run_job(desc, memory, features=features)
    if result.status.cause != model.CAUSE_OK:
        raise SystemExit(f"{spec.name}: model status cause {result.status.cause}")

    # Expected regions one after another: the guide rows of a 384-level job, the map, the histogram
    expect = model.Memory()
    offset = 0
    region_checks = []
    if coarse_fine:
        guide_low, guide_high = gen_top.guide_span(desc)
        expect.write(offset, memory.read(guide_low, guide_high - guide_low))
        region_checks.append(f"guide {desc.tag} {guide_low} {desc.scratch_stride} {desc.width // 2} "
                             f"{desc.height // 2} {offset}")
        offset = (offset + guide_high - guide_low + 15) // 16 * 16
    map_low, map_high = gen_top.region_span(desc.map_base, desc.map_stride, desc.height,
                                            2 * desc.width)
    expect.write(offset, memory.read(map_low, map_high - map_low))
    region_checks.append(f"map {desc.tag} {map_low} {desc.map_stride} {desc.width} {desc.height} {offset}")
    offset = (offset + map_high - map_low + 15) // 16 * 16
    expect.write(offset, memory.read(desc.hist_base, model.HIST_BYTES))
    region_checks.append(f"hist {desc.tag} {desc.hist_base} {offset}")
    expect.to_hex(os.path.join(out, "expect.hex"))
    checks = [
        f"status {desc.tag} {result.status.cause}",
        gen_top.start_line(desc),
        *gen_top.eight_lines(desc),
        *gen_top.coarse_lines(desc),
        *region_checks,
    ]
    with open(os.path.join(out, "checks.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(checks) + "\n")
    with open(os.path.join(out, "jobs.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(gen_top.job_lines(desc, result)) + "\n")

    # Truth and the float SGM for the check of the map the engine writes
    # A 384-level job is compared with the float SGM of the same coarse pass and guide rule
    reference = float_sgm.run(desc, scene.left, scene.right, scene.lmesh, scene.rmesh)
    subpixel = 8 if coarse_fine else 16
    np.savez(os.path.join(out, "truth.npz"), tag=desc.tag, disparity=scene.disparity,
             nonoccluded=scene.nonoccluded, float_disparity=reference.disparity, subpixel=subpixel)
    counts = accuracy.Counts.of(result.map, scene.disparity, scene.nonoccluded,
                                reference.disparity, subpixel=subpixel)
    mode = "384-level" if coarse_fine else "eight-path" if eight_path else "four-path"
    print(f"{spec.name} ({mode}): {spec.width}x{spec.height}, dmin {spec.dmin}, {spec.levels} levels, "
          f"model map: bad {100 * counts.bad_rate:.2f}%, valid {100 * counts.valid_share:.2f}%, "
          f"float agreement {100 * counts.agreement:.2f}%")
    if coarse_fine:
        # The scene must reach past the 192 levels that the other modes search
        measured = scene.nonoccluded & np.isfinite(scene.disparity)
        high = int(np.count_nonzero(measured & (scene.disparity - spec.dmin > 192)))
        starts = np.bincount(result.starts.ravel(), minlength=model.MAX_START + 1)
        print(f"{spec.name}: {high} of {int(measured.sum())} measured pixels above level 192, "
              f"window starts 0 to {model.MAX_START} on {' '.join(str(int(n)) for n in starts)} pixels")
        if high == 0:
            raise SystemExit(f"{spec.name}: no measured pixel above level 192")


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
