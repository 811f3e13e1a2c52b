# Chinook-SGM

Chinook-SGM is a stereo depth engine in SystemVerilog. It reads a left and a
right 8-bit luma image of up to 1920x1280 pixels over AXI4, rectifies both
through per-camera warp meshes, matches them with a census and SAD cost at 64
disparities per cycle, aggregates the costs along four semi-global paths and
writes a 16-bit disparity map and a 256-bin histogram back to memory. Jobs are
queued through APB4 registers, and each job ends with one status entry that
carries CRC-32 signatures of both rectified images and of the map. The whole
block runs on one 425 MHz clock on ASAP7.

```
 APB4 --> cnk_csr <----> cnk_safe  (job sequencer, drain, watchdog, ECC counters, CRCs)
                            |  descriptor, start, clear, stop_issue
                            v
 AXI4 AR/R  cnk_rdma --> cnk_mesh L --> cnk_rect L --+
            4 streams    cnk_mesh R --> cnk_rect R --+--> cnk_cost --> cnk_dsi (64 cost leaves)
                                                                          |
 AXI4 AW/W/B  cnk_wdma <-- cnk_post <-- cnk_sel <-- cnk_sgm (4 paths) <----+
```

The specification is doc/interface.rst, the design is explained in
doc/architecture.rst, and doc/design_review.rst keeps the review of the plan
with the test that covers each finding.

## Features

| feature | state |
| --- | --- |
| APB4 registers, four-deep descriptor queue, status queue with per-job cause, error address and CRCs | built |
| descriptor check, interrupt, error log, `CTRL.STOP` and `STATUS.IDLE` | built |
| AXI4 reads of both images and both meshes, 2D strided, reserve-before-issue credits | built |
| mesh interpolation, 64-row line cache, bilinear sampling at up to two samples per cycle | built |
| 9x7 census and 5x5 SAD cost, 64 disparities per cycle, ranges of 64, 128 and 192 levels | built |
| four-path SGM with P1 and a 16-entry P2 table, lagged-pair schedule | built |
| integer argmin with the lowest-disparity tie rule, invalid codes, histogram | built |
| SECDED on every RAM with per-source counters and the corrupt flag | built |
| watchdog, error responses and software abort ending a job through one drain | built |
| sub-pixel fit, uniqueness test, left-right check, 3x3 median, confidence | specified, not built; the descriptor check refuses jobs that enable them |
| ASAP7 SRAM macros and place and route | not started |

## Running

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with
bitwuzla for the mutant proofs, Python 3 with NumPy and pytest, and for timing
OpenSTA with the ASAP7 platform of the OpenROAD flow scripts.

```
make lint test elab     # the CI command
make perf               # strip performance and the derived frame rate
make accuracy           # bad pixels and float SGM agreement of the model on the scene set
make timing             # cnk_sgm and cnk_dsi alone on ASAP7, slow corner
```

`make test` builds one Verilator binary that holds the top-level testbench
and every unit bench, and runs the test lists in dv/tests with fixed seeds and
random initial state. It ends with a line `tests: N passed, N failed`. Tests
that fail for a reason listed under Known issues are named in
dv/tests/known_failures.txt and do not fail the run.

## Measured results

Performance figures come from the 1920x32 and 1920x64 jobs at 192 levels with
200 cycles of memory latency and 75% random ready on every channel, counted
from the first descriptor write to the status push. Timing is synthesis with
Yosys and ASAP7 RVT cells at the slow corner, timed with OpenSTA at 2353 ps,
before placement, with every RAM as a black box whose read data arrives 500 ps
after the clock.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| cycles per output pixel, 1920x32 | at most 3.2 | 3.105 | `make perf` (also `top_perf_1920x32` in `make test`) |
| cycles per output pixel, 1920x64 | | 3.053 | `make perf` |
| frame pairs per second at 1920x1280, derived from the two strips | 30 with margin | 57.6 | `make perf` |
| rectifier samples per cycle, near-identity mesh, 1920 wide | above 1.8 | 1.94 and 1.89 (two cameras) | `make test` (`rect_rate_1920`) |
| read rate per image stream at 850 cycles of latency | 2 B per cycle | 2.20 B per cycle | `make test` (`rdma_bandwidth_s1`) |
| cycles from an error or abort to its status | at most 4,000 | at most 619 seen | `make test` (`err_` tests) |
| worst setup slack, cnk_sgm | 0 or more | +586 ps | `make timing-sgm` |
| worst setup slack, cnk_dsi | 0 or more | +474 ps | `make timing-dsi` |
| worst setup slack, cnk_cost | 0 or more | +316 ps | `make timing-cost` |
| worst setup slack, cnk_sel, cnk_post | 0 or more | +999 ps, +961 ps | `make timing-sel`, `make timing-post` |
| worst setup slack, cnk_rect, cnk_mesh | 0 or more | +733 ps, +882 ps | `make timing-rect`, `make timing-mesh` |
| worst setup slack, cnk_rdma, cnk_wdma | 0 or more | +1201 ps, +791 ps | `make timing-rdma`, `make timing-wdma` |
| worst setup slack, cnk_csr, cnk_safe | 0 or more | +309 ps, +807 ps | `make timing-csr`, `make timing-safe` |
| `make test` | every test passes | 215 passed, 0 failed | `make test` |
| wall time of `make lint test elab` in a clean clone, 8 cores | about 10 minutes | 471 s | `.ci/run` |

## Accuracy

`make accuracy` runs the bit-exact model with all five features on and the
recommended settings of the specification over 36 synthetic scenes of 640x120
pixels, and over one more scene outside the target set. Each scene is a set
of textured planes with a known disparity, rendered into both source images
so that rectification through each camera's mesh gives the intended pair,
with Gaussian noise added to the source images.
The set crosses three geometries (one fronto-parallel plane, one slanted
plane, and four planes at different depths with occlusion edges), two noise
levels (2 and 8 grey levels on a texture of about 16 grey levels standard
deviation), identity and warped meshes for both cameras, and ranges of 64
levels from 8, 128 from 0 and 192 from 0. The scene outside the target set
has a textureless box in front of a textured plane. The generator is
dv/model/scenes.py, and its parameters are in dv/tests/cases.

A pixel is bad when its disparity is more than one pixel from the truth. We
measure on non-occluded pixels only, that is pixels whose match is not hidden
by a nearer plane, not left of the right image and inside both source images.
A non-occluded pixel that the engine marks invalid (no match, uniqueness or
left-right check) counts as bad. Rejecting a pixel then never improves the
figure, so a map cannot pass by giving up on hard pixels. The share of valid
pixels and the bad share among valid pixels are printed next to it. A scene
that misses a limit is printed with MISS and stays in the set. The run fails
only when a scene cannot be run or a figure cannot be computed.

The floating-point SGM in dv/model/float_sgm.py is written from the
specification and shares no code with the model. It keeps the algorithm
(census and SAD, four paths with P1 and the P2 table, the lowest-disparity
tie rule, uniqueness, left-right check, median) and drops the fixed-point
arithmetic: mesh positions and samples are real, the cost blend has no floor
and no 255 ceiling, path costs are real and unbounded, and the sub-pixel
offset is the real vertex of the parabola. Its agreement with the model
therefore measures what the fixed-point choices cost, not how good the
algorithm is.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| bad pixels per scene, invalid counted as bad | at most 4% | 0.02% to 3.84% on 35 scenes, 4.63% on `planes_n8_warp_192` | `make accuracy` |
| bad pixels over the 36 scenes of the target set | | 1.01% | `make accuracy` |
| bad pixels, textureless box outside the target set | | 21.29% | `make accuracy` |
| valid share of non-occluded pixels | | 97.05% to 99.98%, 99.35% overall | `make accuracy` |
| valid pixels within one disparity of the float SGM | at least 99% | 99.98% to 100.00% per scene | `make accuracy` |
| wall time, two processes, 37 scenes | about 20 minutes | 110 s | `make accuracy` |
| both figures on the engine's own map, 160x32 at 64 levels | at most 4%, at least 99% | not measured, the descriptor is refused | `make test` (`top_accuracy_ci`) |

`top_accuracy_ci` runs one scene of dv/tests/cases/accuracy_ci.json (a
background plane and a nearer full-height box, warped meshes, noise 2) through
the RTL, compares the map with the model bit for bit, then reads the map back
from the testbench's memory model and checks both figures against the same
limits. The model gives 2.51% bad pixels and 99.93% agreement on it. The box
spans the full height because a horizontal depth edge in a 32-row image
weighs far more than in a full frame.

## Known issues

- Sub-pixel refinement, the uniqueness test, the left-right check, the median
  and the confidence codes are specified and modelled but not built.
  ``FEATURES`` reads 0, and the descriptor check refuses a job that enables
  any of them (the `top_feat_` tests check that refusal). Review finding 2,
  the left-right deadlock, cannot be exercised until the check is built.
- The path-cost bound assertion in cnk_sgm is switched off for the rest of a
  job once one of its RAM reads is uncorrectable, because the corrupted minimum
  makes the recurrence meaningless. Such a job reports ``CORRUPT``.
- Timing is measured per unit, before placement, at the slow corner only, with
  the RAMs as black boxes. The margins rely on synthesis buffering the wide
  window-shift and buffer-select nets. The full design has not been
  synthesized as one block, the RAMs are not mapped to ASAP7 macros and no
  place and route has been run.
- No test drives more than 7 ECC events of one unit in one cycle or an event
  on a saturated counter; these cases rest on assertions only.
- Coverage collection and the formal target are not set up.
- Mutant 25 (reset value of ``ok_r`` in cnk_csr_desc_queue) survives its test
  and its reset miter is too slow to finish, so ``make mutants`` fails. The
  miter of cnk_rdma for mutant 27 is a bounded proof of depth 12.
- The top-level testbench observes five internal nets of cnk_top (start,
  descriptor, queue pop, status push and status entry), and the ECC tests
  flip bits through fixed instance paths.
- The reference model shows 7.6% bad pixels on a slanted plane with a
  textureless quarter (expected failure in its self-check), above the 4%
  figure of the requirements, which applies to textured scenes.
- The specification does not bound the delay from an error or abort to the
  last new AR or AW. The testbench accepts 8 cycles.
- `planes_n8_warp_192` misses the bad-pixel limit with 4.63% (limit 4%).
  Three quarters of its bad pixels lie within 5 pixels of a depth edge of the
  nearer planes and one eighth in the top three rows, where the downward
  paths have no history. The model's default P1 of 8 gave 4.76%, and P1 of 12
  or 16 or a left-right threshold of 2 gave 4.55% to 4.63%.
- `top_accuracy_ci` fails until the five features are built in the RTL,
  because the engine refuses its descriptor with ``BAD_DESC``. It is listed in
  dv/tests/known_failures.txt.
- The float SGM has no line-cache window, so a mesh that moves the window
  differs from the engine there by more than rounding. No accuracy scene
  does this.

## Repository

| folder | contents |
| --- | --- |
| rtl/ | one folder per unit with its file list, rtl/common for the shared leaves, rtl/cnk_top.f for the whole design |
| dv/tb | testbench root, unit benches, top-level testbench, AXI4 memory model, APB host and its C glue |
| dv/model | bit-exact reference model, floating-point SGM and their self-checks |
| dv/tests | test lists, generators and the performance report |
| doc/ | specification, architecture, verification plan, design review |
| syn/ | elaboration check and the unit timing flow |
| sw/ | register header and driver |
