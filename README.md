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
| uniqueness test, parabolic sub-pixel fit through a pipelined divider, confidence codes | built |
| right-view winners along the diagonal, left-right check, 3x3 median | built |
| every array above 4,096 bits on ASAP7 fakeram macros, whole-engine synthesis and timing | built (`make synth`) |
| place and route of single blocks at a reduced width | flow built (`make pnr`), no block finished, see Layout |

## Running

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with
bitwuzla for the mutant proofs, Python 3 with NumPy and pytest, and for timing
OpenSTA with the ASAP7 platform of the OpenROAD flow scripts.

```
make lint test elab mutants   # the CI command
make perf                     # strip performance and the derived frame rate
make accuracy                 # bad pixels and float SGM agreement of the model on the scene set
make timing                   # every unit alone on ASAP7, slow corner, RAMs as black boxes
make synth                    # the whole engine on ASAP7 with the RAMs on macros (not in CI)
make pnr BLOCK=rect           # place and route of one block at the layout width (not in CI)
```

`make test` builds one Verilator binary that holds the top-level testbench
and every unit bench, and runs the test lists in dv/tests with fixed seeds and
random initial state. It ends with a line `tests: N passed, N failed`. Tests
that fail for a reason listed under Known issues are named in
dv/tests/known_failures.txt and do not fail the run. `make mutants` applies
the 30 deliberate one-line faults of dv/mutants/mutants.tsv, each to a copy of
the tree, and fails unless every row is killed by its test, proved equivalent
or one of the two waived rows (doc/verification.rst, Mutants).

## Measured results

Performance figures come from the 1920x32 and 1920x64 jobs with 200 cycles
of memory latency and 75% random ready on every channel, counted from the
first descriptor write to the status push. Unit timing (`make timing-<unit>`)
is synthesis with Yosys and ASAP7 RVT cells at the slow corner, timed with
OpenSTA at 2353 ps, before placement, with every RAM as a black box whose
read data arrives 500 ps after the clock. `make synth` synthesizes every unit
with its RAMs tiled onto fakeram macros, links the whole engine and times it
at 2353 ps with separate input and output delays on every port, after the
platform resizer and before placement. The macros are timed at the one
corner their liberty files give.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| cycles per output pixel, 1920x32, 192 levels, integer | at most 3.2 | 3.105 | `make perf` (also `top_perf_1920x32` in `make test`) |
| cycles per output pixel, 1920x32, all five features, 192 levels | at most 3.2 | 3.123 | `make perf` (also `top_perf_feat_1920x32` in `make test`) |
| the same at 128 and 64 levels | | 3.121, 3.122 | `make perf` |
| cycles per output pixel, 1920x64, 192 levels, integer | | 3.053 | `make perf` |
| frame pairs per second at 1920x1280, derived from the two strips | 30 with margin | 57.6 | `make perf` |
| rectifier samples per cycle, near-identity mesh, 1920 wide | above 1.8 | 1.94 and 1.89 (two cameras) | `make test` (`rect_rate_1920`) |
| read rate per image stream at 850 cycles of latency | 2 B per cycle | 2.20 B per cycle | `make test` (`rdma_bandwidth_s1`) |
| cycles from an error or abort to its status | at most 4,000 | at most 831 seen | `make test` (`err_` tests) |
| cycles from an error, watchdog expiry or abort to the last new AR or AW | at most 3 | 3 seen | `make test` (`err_` tests) |
| worst setup slack, cnk_sgm | 0 or more | +550 ps | `make timing-sgm` |
| worst setup slack, cnk_dsi | 0 or more | +474 ps | `make timing-dsi` |
| worst setup slack, cnk_cost | 0 or more | +415 ps | `make timing-cost` |
| worst setup slack, cnk_sel, cnk_post | 0 or more | +403 ps, +591 ps | `make timing-sel`, `make timing-post` |
| worst setup slack, cnk_rect, cnk_mesh | 0 or more | +888 ps, +882 ps | `make timing-rect`, `make timing-mesh` |
| worst setup slack, cnk_rdma, cnk_wdma | 0 or more | +1201 ps, +791 ps | `make timing-rdma`, `make timing-wdma` |
| worst setup slack, cnk_csr, cnk_safe | 0 or more | +309 ps, +807 ps | `make timing-csr`, `make timing-safe` |
| worst setup slack of the whole engine, RAMs on macros | 0 or more | +204 ps | `make synth` |
| standard cells and area of the whole engine | | 1,324,901 cells, 848,321 um2 | `make synth` |
| macros | | 259 (199 fakeram7_2048x39, 60 fakeram7_256x32), 687,749 um2 | `make synth` |
| wall time and peak memory of `make synth`, 8 cores | fits 24 GB, 2 to 8 cores | 12 min 47 s, 3.7 GB | `make synth` |
| `make test` | every test passes | 336 passed, 1 known failure (`post_features_ecc_single_bits`) | `make test` |
| `make mutants` | every row killed, proved equivalent or waived (at most two) | 25 killed, 3 equivalent by proof, 2 waived | `make mutants` |
| wall time of `make lint test elab mutants` in a clean clone, 8 cores | about 30 minutes | 516 s (mutants 176 s) | `.ci/run` |

### Layout

`make pnr BLOCK=<name>` takes one block through the OpenROAD flow scripts on
ASAP7, from synthesis to detailed route and the final report, and
syn/pnr/check.py then reads the reports. The run fails on a missing report or
figure, an unrouted net, a router violation, or negative setup or hold slack
at the slow (WC) or fast (BC) corner. The clock is 2353 ps and the port
delays are described in doc/architecture.rst (Synthesis and layout). The
blocks are laid out at a width of 512 pixels (`MAX_WIDTH`, set only by the
layout flow through `CNK_LAYOUT_MAX_WIDTH`), because at 512 every
width-derived RAM depth is a power of two that tiles onto 256-word macros and
each block stays near 40,000 cells. All other builds keep 1920. The flow runs
on 4 cores (`PNR_CORES`), and wall time and peak memory are those of the whole
flow as /usr/bin/time reports them.

No block has completed `make pnr` yet, so the table of results (cells,
macros, core area, utilization, worst setup and hold slack at WC and BC,
router DRC count, wall time and peak memory, each from `make pnr BLOCK=<name>`)
has no rows. Blocks that have not been laid out:

- `rect` (cnk_rect, 40,116 standard cells and 40 fakeram7_256x32 after
  synthesis, 47,771 um2 of core at 40% utilization). The first run was still
  in detailed route when this was written, and it used an earlier SDC without
  the tree delay, so it cannot pass (see Known issues).
- `sgm_pbuf` (cnk_sgm_pbuf, 28,000 standard cells and 20 macros after
  synthesis) and `sgm_path` (cnk_sgm_path, 28,215 cells) have passed
  synthesis and floorplan (`make pnr-floorplan`) but not yet a full layout,
  because only one layout runs at a time on the build machine.
- `csr`, `safe` and `rdma` are in the block table and have not been run, for
  lack of time.
- cnk_dsi, cnk_post, cnk_wdma, cnk_cost, cnk_mesh and cnk_sel are above one
  layout run and have not been cut into blocks. Of cnk_sgm, the left path,
  the sums and the row-minimum selection between the paths are in no block.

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
| both figures on the engine's own map, 160x32 at 64 levels | at most 4%, at least 99% | 2.54%, 99.95% | `make test` (`top_accuracy_ci`) |

`top_accuracy_ci` runs one scene of dv/tests/cases/accuracy_ci.json (a
background plane and a nearer full-height box, warped meshes, noise 2) through
the RTL, compares the map with the model bit for bit, then reads the map back
from the testbench's memory model and checks both figures against the same
limits. The engine's map is bit-exact with the model's and gives 2.54% bad
pixels and 99.95% agreement. The box
spans the full height because a horizontal depth edge in a 32-row image
weighs far more than in a full frame.

## Known issues

- The path-cost bound assertion in cnk_sgm is switched off for the rest of a
  job once one of its RAM reads is uncorrectable, because the corrupted minimum
  makes the recurrence meaningless. Such a job reports ``CORRUPT``.
- Place and route covers single blocks at the layout width of 512 (see
  Layout), and only the blocks in its table have been run. `make synth` times
  the macros at their only (typical) corner, leaves hold to the clock tree
  (the worst hold slack before it is -9 ps, from an input port into a cnk_rdma
  flop) and uses ASAP7 cells that the flow's platform configuration excludes.
  Neither the synthesized nor a routed netlist has been simulated, so the
  gate-level test from X is not set up. cnk_dsi (419k cells at full size),
  cnk_post (111k), cnk_wdma (99k), cnk_cost (87k), cnk_mesh (85k) and cnk_sel
  (82k) are above the size of one layout run and have not been cut into
  blocks, and cnk_dsi may need RTL changes for that (doc/architecture.rst,
  Synthesis and layout).
- The fakeram macros have one liberty view, so the layout times them with
  their typical figures at both corners. The platform's fast-corner library of
  simple cells is a later release than its slow-corner one, and OpenSTA warns
  that some arcs of the half adder, XOR and XNOR cells in the former have no
  match in the latter (STA-1111). Those arcs may go untimed at the fast
  corner, which has not been examined further.
- The first `make pnr BLOCK=rect` run counted every port delay from the ideal
  clock edge without the clock tree's insertion delay (about 460 ps at the
  slow corner). Its outputs lost that time, the o_ecc popcount missed setup by
  123 ps after global route, and its inputs took about 7,000 hold buffers
  after clock tree synthesis. The synthesis of that run also gave ABC no clock
  period. Both are fixed in syn/pnr/block.sdc, and the block has to be run
  again. The detailed router of that run passed 16 GB of resident memory
  (20.1 GB in its second iteration, with about 10,000 violations left after
  the first), on a machine with 24 GB.
- At the layout width, Verilator and slang warn that cnk_sgm and
  cnk_post_fill truncate a column number to a RAM address. Columns stay below
  `MAX_WIDTH`, so the truncation is harmless, and `make lint` runs at the full
  width only.
- The unit timing figures of cnk_dsi, cnk_mesh, cnk_rdma, cnk_wdma, cnk_csr
  and cnk_safe come from runs before the RAM granule change and the new
  features. Those units changed little or not at all, and `make synth` times
  them again as part of the whole engine.
- cnk_post keeps about 17 kbit of per-lane queues in flops (each array below
  4,096 bits). The pending queue of the left-right check is 256 deep where
  about 200 places are used at 192 levels.
- The disparity row array of cnk_post is single-port. Writes win over the
  emitters' reads, and two emitters at full output rate together with both
  lanes' row-end writes can briefly want more than the port gives. The
  measured rate shows no loss.
- cnk_sel drains a finished row's winners before the lane's next output only
  because a lane's pixels are at least two cycles apart. The slot schedule
  guarantees that and assertions check it, but nothing in cnk_sel enforces it.
- With the median on, the post benches accept between one and three ECC
  events per injected error, because every read counts and the number of
  reads of a row word depends on where the row meets the others.
- `post_features_ecc_single_bits` fails because its bench places only 9 of
  its 12 single-bit flips in this short job (its own check of placed flips),
  while the map is bit-exact. It is listed in dv/tests/known_failures.txt.
- The review's case for finding 2 is run (`top_feat_lr_stall`,
  `top_feat_lr_stall_row_end`), but the ports cannot show that both lanes
  waited at a row end together, and no test counts idle slots at row starts.
- In the feature test scenes (random texture under shifted meshes) the
  uniqueness test at ratio 1 marks most pixels at 192 levels, so the all-feature
  top tests carry only a few hundred valid pixels for sub-pixel, median and
  confidence. The unit benches cover those stages with crafted sums.
- Two mutants are waived (rows 1 and 19) and three are equivalent by a reset
  miter: row 10 by a full proof, row 27 bounded at depth 12 and row 25 bounded
  at depth 8, both above module level (doc/verification.rst, Mutants). The
  table has no row in cnk_sel, because it was drawn before cnk_sel was rebuilt,
  and rows 21 and 30 were relocated by hand after cnk_post_fill moved.
- Coverage collection and the formal target are not set up.
- The top-level testbench observes five internal nets of cnk_top (start,
  descriptor, queue pop, status push and status entry), and the ECC tests
  flip bits through fixed instance paths.
- The reference model shows 7.6% bad pixels on a slanted plane with a
  textureless quarter (expected failure in its self-check), above the 4%
  figure of the requirements, which applies to textured scenes.
- `planes_n8_warp_192` misses the bad-pixel limit with 4.63% (limit 4%).
  Three quarters of its bad pixels lie within 5 pixels of a depth edge of the
  nearer planes and one eighth in the top three rows, where the downward
  paths have no history. The model's default P1 of 8 gave 4.76%, and P1 of 12
  or 16 or a left-right threshold of 2 gave 4.55% to 4.63%.
- The float SGM has no line-cache window, so a mesh that moves the window
  differs from the engine there by more than rounding. No accuracy scene
  does this.

## Repository

| folder | contents |
| --- | --- |
| rtl/ | one folder per unit with its file list, rtl/common for the shared leaves, rtl/cnk_top.f for the whole design |
| dv/tb | testbench root, unit benches, top-level testbench, AXI4 memory model, APB host and its C glue |
| dv/model | bit-exact reference model, floating-point SGM, scene generator and their self-checks |
| dv/tests | test lists, generators, the performance and accuracy reports, scene parameters in dv/tests/cases |
| dv/mutants | mutant table, draw script, runner and the reset miter proofs |
| doc/ | specification, architecture, verification plan, design review |
| syn/ | elaboration check, unit timing flow, whole-engine synthesis with macro tiling and its SDC, and in syn/pnr the layout flow (one ORFS config, one SDC, the block table, the macro rows and the report check) |
| sw/ | register header and driver |
