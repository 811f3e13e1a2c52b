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
| every array above 4,096 bits on ASAP7 fakeram or fakeregfile macros, whole-engine synthesis and timing | built (`make synth`) |
| place and route of single blocks at a reduced width | flow built (`make pnr`); see Layout for which blocks are routed. The path buffer block is not routed yet |

## Running

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with
bitwuzla for the formal and mutant proofs, Python 3 with NumPy and pytest, and for timing
OpenSTA with the ASAP7 platform of the OpenROAD flow scripts, and Icarus
Verilog 13 for the gate-level run. `.ci/run` installs NumPy and pytest into a
virtual environment in build/venv, because Debian's system Python refuses pip
installs into itself, and runs the CI command with that environment first on
the path. It also sets `TEST_COVERAGE=1`, so the test list runs only once in
CI: `make test` then builds the coverage binary in build/cov instead of the
plain one and runs the lists on it with the same seeds, plusargs and
known-failure list, and `make coverage` reports on the data of that run. A
developer's plain `make test` and `make coverage` each work on their own
binary.

```
make lint test elab mutants coverage formal   # the CI command
make formal                   # SymbiYosys proofs of dv/formal and their table
make coverage                 # line, branch and cover point coverage of the RTL over the make test list
make perf                     # strip performance and the derived frame rate
make accuracy                 # bad pixels and float SGM agreement of the model on the scene set
make timing                   # every unit alone on ASAP7, slow corner, RAMs as black boxes
make synth                    # the whole engine on ASAP7 with the RAMs on macros (not in CI)
make gls                      # the make synth netlist from X in Icarus and one top-level job (not in CI)
make test-layout              # the rect and mesh bench at the layout width (also run by make test)
make pnr BLOCK=rect           # place and route of one block at the layout width (not in CI)
```

`make test` builds one Verilator binary that holds the top-level testbench
and every unit bench, and runs the test lists in dv/tests with fixed seeds and
random initial state. It ends with a line `tests: N passed, N failed`. Tests
that fail for a reason listed under Known issues are named in
dv/tests/known_failures.txt and do not fail the run. Before the main lists it
runs `make test-layout`, which builds the rect and mesh bench alone at the
layout width of 512 and runs the rect cases up to 512 pixels wide, because
every other build is at 1920. `make lint` and `make elab` check the whole
engine at both widths. `make mutants` applies
the 47 deliberate one-line faults of dv/mutants/mutants.tsv, each to a copy of
the tree, and fails unless every row is killed by its test, proved equivalent
or one of the two waived rows (doc/verification.rst, Mutants). A row marked
`survivor` is reported without failing the run and is listed under Known
issues. `make formal`
runs the SymbiYosys proofs of dv/formal, three at a time (`FORMAL_JOBS`), and
prints a table of every proof with its mode, depth, result and time. It fails
when a proof fails, is undecided or runs past its time limit
(doc/verification.rst, Formal proofs).

`make coverage` builds a second binary in build/cov with Verilator line and
user coverage, runs the `make test` list on it with the same seeds and
plusargs (under `TEST_COVERAGE=1` it takes the run of `make test`), merges
the per-test data with verilator_coverage and prints a per-unit table of
lines and branches and the count of every cover point (doc/verification.rst,
Coverage). Every run of the list leaves a stamp with hashes of the binary,
the lists and each test's data, and the report fails when the stamp is
missing or does not match. It also fails below 90% of the RTL's lines or
branches, on a cover point that was not hit, and on any line of the coverage
data that it cannot parse.

## Measured results

Performance figures come from the 1920x32 and 1920x64 jobs with 200 cycles
of memory latency and 75% random ready on every channel, counted from the
first descriptor write to the status push. Unit timing (`make timing-<unit>`)
is synthesis with Yosys and ASAP7 RVT cells at the slow corner, timed with
OpenSTA at 2353 ps, before placement, with every RAM as a black box whose
read data arrives 500 ps after the clock. The cell count and the worst path
of every unit are listed in Chinook-SGM architecture (Synthesis and layout).
The figures of `make perf`, `make accuracy`, `make timing` and `make synth`
come from runs of the RTL as it stands. `make synth` synthesizes every unit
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
| worst setup slack, cnk_sgm | 0 or more | +566 ps | `make timing-sgm` |
| worst setup slack, cnk_dsi | 0 or more | +474 ps | `make timing-dsi` |
| worst setup slack, cnk_cost | 0 or more | +415 ps | `make timing-cost` |
| worst setup slack, cnk_sel, cnk_post | 0 or more | +366 ps, +476 ps | `make timing-sel`, `make timing-post` |
| worst setup slack, cnk_rect, cnk_mesh | 0 or more | +982 ps, +892 ps (cnk_mesh 13,756 cells, node RAM as a black box) | `make timing-rect`, `make timing-mesh` |
| worst setup slack, cnk_rdma, cnk_wdma | 0 or more | +1201 ps, +861 ps | `make timing-rdma`, `make timing-wdma` |
| worst setup slack, cnk_csr, cnk_safe | 0 or more | +336 ps, +748 ps | `make timing-csr`, `make timing-safe` |
| worst setup slack of the whole engine, RAMs on macros | 0 or more | +204 ps | `make synth` |
| standard cells and area of the whole engine | | 1,139,338 cells, 830,056 um2 | `make synth` |
| macros | | 274 (199 fakeram7_2048x39, 60 fakeram7_256x32, 12 fakeram7_64x28, 3 fakeregfile_64x64), 689,340 um2 | `make synth` |
| wall time and peak memory of `make synth`, 2 units at once, 8 cores shared with two layout runs and CI | fits 24 GB, 2 to 8 cores | 23 min 17 s, 3.2 GB | `make synth` |
| synthesized netlist: one top-level job, and reset from X in Icarus | the job passes, every control output known after reset | both pass on the whole netlist (1,140,134 cells, 274 macros): every control port known from the end of reset, and the 16x1 job bit-exact in 484 cycles, as on the RTL. Every unit reset from X on its own has its control outputs known. Icarus build 25 min, 13.6 GB; whole run about 1 h 40 min. Run on the netlist of the tree before the last RTL changes (see Known issues) | `make gls` |
| `make test` | every test passes | 22 passed at the layout width and 378 passed at 1920, 0 failed, no known failure | `make test` |
| `make mutants` | every row killed, proved equivalent or waived (at most two) | 47 rows: 37 killed, 8 equivalent by proof, 2 waived, no survivor | `make mutants` |
| `make formal` | every proof passes | 13 full proofs pass, among them the path-cost bound of an upper path and of the left path | `make formal` |
| RTL lines hit, after the exclusions of dv/coverage/exclusions.tsv | at least 90% | 99.9% (1478 of 1480) | `make coverage` |
| RTL branches hit, after the exclusions | at least 90% | 99.3% (1639 of 1651) | `make coverage` |
| test plan cover points hit | every point | 62 of 65, 3 excluded as unreachable | `make coverage` |
| wall time of `.ci/run` (`make lint test elab mutants coverage formal`) in a clean clone with an empty HOME, 8 cores | about 30 minutes, within CI's 120 | 1437 s (mutants 454 s, formal 96 s) on this tree with nothing else running; 1652 s on the tree before the two left-path proofs with `make synth` and two layouts on the machine | `.ci/run` |
| the same pinned to 2 cores | within CI's 120 minutes, 75 aimed at | 3756 s (62.6 min): lint about 40 s, the layout-width bench 40 s, coverage binary build 526 s, the test list 1658 s, elab 167 s, mutants 1209 s, coverage report 27 s, formal 109 s, with a layout run and other builds on the other six cores | `.ci/run` |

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

| block | standard cells | macros | core, um2 | utilization | setup WC | hold WC | setup BC | hold BC | router violations | wall time | peak memory | make target |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `rect` (cnk_rect) | 41,848 | 40 fakeram7_256x32 | 47,771 | 41.8% | +199.6 ps | +40.8 ps | +497.0 ps | +7.7 ps | 0, no unrouted net | 3 h 12 min | 19.4 GB | `make pnr BLOCK=rect` |
| `mesh` (cnk_mesh), fails hold BC | 15,480 | 6 fakeram7_64x28 | 4,826 | 56.6% | +583.3 ps | +36.1 ps | +844.6 ps | -5.4 ps | 0, no unrouted net | 39 min | 5.5 GB | `make pnr BLOCK=mesh` |

The figures are those that syn/pnr/check.py reads from the final reports.
The standard cells include the buffers that the flow adds. The `rect` run
placed 1,790 hold buffers, and its detailed router took 2 h 27 min and six
iterations and held about 18 GB for most of that time. Targets are those of
the requirements (every net routed, no router violation, no negative setup or
hold slack at either corner, at 2353 ps).

The `rect` row is of an earlier tree. Since then the line cache address of
cnk_rect was fixed for the layout width (it had placed its half rows 60 words
apart at every width, which at 512 wraps the bank address), and the block
SDC now counts every port delay from a flop clock pin of the block. The
routed `rect` therefore no longer matches the RTL and SDC and has to be run
again.

`mesh` is laid out at 512 like every other block and misses one target
after two runs. The first, with the output hold figure of the SDC of that
time, routed cleanly but failed hold at the fast corner by 26.3 ps on an
output. The second, with every port delay counted from a flop clock pin of
the block, routed with no violation and passes setup at both corners and hold
at the slow one, but fails hold at the fast corner by 5.4 ps, from the input
`i_beat[4]` into the data pin of a node RAM macro, whose clock arrives 16 ps
later than the reference flop's and whose liberty hold time is 50 ps. The row
above is the second run.

`sgm_pbuf` has no layout yet. Its first run stopped in clock tree synthesis,
where the hold repair found 3,669 failing endpoints (-478 ps at the slow
corner) under the fixed input hold figure of the SDC of that time and
reached its buffer limit. The second run took the same placement on to
clock tree synthesis with the input delays counted from a flop clock pin (55
hold buffers) and was stopped in global route after 55 minutes and 17 extra
iterations to remove overflow, because the 530 signal pins on each
fakeram7_256x256 edge do not escape through a 6 um gap. A third run with
the macros 12 um apart at 40% utilization (now in syn/pnr/blocks.mk) passed
clock tree synthesis with 1,291 hold buffers and was still removing overflow
in global route after 8 extra iterations when it was stopped, so that the
second `mesh` run could have the machine, because its detailed router could
not have finished in the time that was left. None of the three reached the
detailed router, so we do not count them as attempts at the block's targets.

The blocks that have not been laid out are listed below with the
standard cells and macros of the flow's synthesis and the core area at the
block's utilization, from `make pnr-floorplan BLOCK=<name>`. A block with
several copies in the engine is laid out once, with the parameters of lane A
or of the left image.

| block | top module | copies | standard cells | macros | core, um2 | floorplan |
|---|---|---|---|---|---|---|
| `sgm_pbuf` | cnk_sgm_pbuf | 3 | 28,000 | 18 fakeram7_256x256, 2 fakeram7_256x32 | 136,347 at 40% | passed, global route not finished (see above) |
| `sgm_path` | cnk_sgm_path | 4 | 27,759 | none | 6,934 at 55% | passed |
| `wdma` | cnk_wdma | 1 | 60,880 | 3 fakeregfile_64x64 | 16,193 at 55% | passed |
| `cost_linebuf` | cnk_cost_linebuf | 2 | 18,166 | 30 fakeram7_64x28 | 11,863 at 40% | passed |
| `cost_lane` | cnk_cost_lane | 2 | 28,215 | none | 7,124 at 55% | passed |
| `sel_argmin` | cnk_sel_argmin | 1 | 5,292 | none | 1,092 at 55% | passed |
| `sel_second` | cnk_sel_second | 1 | 8,634 | none | 1,788 at 55% | passed |
| `sel_refine` | cnk_sel_refine | 1 | 2,608 | none | 694 at 55% | passed |
| `sel_rwin` | cnk_sel_rwin | 2 | 33,860 | none | 8,289 at 55% | passed |
| `post_fill` | cnk_post_fill | 2 | 50,145 | none | 12,410 at 55% | passed |
| `post_emit` | cnk_post_emit | 2 | 8,925 | none | 2,137 at 55% | passed |
| `post_rows` | cnk_post_rows | 1 | 1,975 | 8 fakeram7_128x64 | 7,819 at 40% | passed |
| `dsi_pe` | cnk_cost_pe | 64 | 4,643 | none | 1,053 at 55% | passed |
| `dsi_window` | cnk_dsi_window | 2 | 67,136 | none | 20,819 at 55% | passed, above one layout run |

`csr`, `safe` and `rdma` are in the block table and have not been run, for
lack of time, because one layout of this size takes several hours on the
build machine.

cnk_cost (89,574 cells and 60 macros at the layout width), cnk_sel (87,084
cells) and cnk_post (122,833 cells and 8 macros) are cut into the blocks
above at their submodules. What
each unit holds in its own body is in no block, and neither are the left
path, the sums and the row-minimum selection between the paths of cnk_sgm.
cnk_wdma is
just above the size of one layout run and is kept whole for now. cnk_dsi
cannot be cut below that size without changes to its RTL, and only its cost
leaves fit as they are. doc/architecture.rst (Synthesis and layout) gives the
reasons.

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
| bad pixels per scene, invalid counted as bad | at most 4% | 0.01% to 3.77% on 35 scenes, 4.57% on `planes_n8_warp_192` | `make accuracy` |
| bad pixels over the 36 scenes of the target set | | 0.99% | `make accuracy` |
| bad pixels, textureless box outside the target set | | 21.29% | `make accuracy` |
| valid share of non-occluded pixels | | 96.97% to 99.99%, 99.34% overall | `make accuracy` |
| valid pixels within one disparity of the float SGM | at least 99% | 99.97% to 100.00% per scene | `make accuracy` |
| bad share among valid non-occluded pixels | | 0.00% to 1.59% per scene of the target set, 0.33% over the set | `make accuracy` |
| wall time, two processes, 37 scenes, 8 cores shared with a layout run and other builds | about 20 minutes | 339 s | `make accuracy` |
| both figures on the engine's own map, 160x32 at 64 levels | at most 4%, at least 99% | 2.49%, 100.00% | `make test` (`top_accuracy_ci`) |

`top_accuracy_ci` runs one scene of dv/tests/cases/accuracy_ci.json (a
background plane and a nearer full-height box, warped meshes, noise 2) through
the RTL, compares the map with the model bit for bit, then reads the map back
from the testbench's memory model and checks both figures against the same
limits. The engine's map is bit-exact with the model's and gives 2.49% bad
pixels and 100.00% agreement. The box
spans the full height because a horizontal depth edge in a 32-row image
weighs far more than in a full frame.

## Known issues

- The path-cost bound assertion in cnk_sgm is switched off for the rest of a
  job once one of its RAM reads is uncorrectable, because the corrupted minimum
  makes the recurrence meaningless. Such a job reports ``CORRUPT``.
- Place and route covers single blocks at the layout width of 512 (see
  Layout), and only the blocks of its result table have been routed. The
  blocks cut from cnk_cost, cnk_sel and cnk_post and the cost leaves of
  cnk_dsi have passed synthesis and floorplan only, and what each of those
  units holds in its own body is in no block. A window of cnk_dsi (67,136
  cells) is above one layout run, and its body (group select and leaf
  registers, 75,256 cells) is in no block; both need RTL changes to be cut
  (doc/architecture.rst, Synthesis and layout). Of the units only cnk_mesh
  and cnk_rect are simulated at the layout width (`make test-layout`); the
  others are checked there by lint, the elaboration check and the flow's
  synthesis. `make synth` times the macros at their only (typical) corner, leaves hold
  to the clock tree (the worst hold slack before it is -9 ps, from an input
  port into a cnk_rdma flop) and uses ASAP7 cells that the flow's platform
  configuration excludes. No routed netlist has been simulated.
- In the floorplans of `cost_lane`, `post_emit`, `post_fill`,
  `cost_linebuf` and `wdma` the worst path runs from an input port straight
  to an output port (in `cost_lane` from i_height to o_right_read, -850 ps
  before placement), so it is charged both port budgets of block.sdc. Those
  inputs are descriptor fields that hold still for a whole job, and the SDC
  has no exception for them yet. In the engine the same paths are timed by
  `make synth`.
- `make gls` ran on the netlists of a `make synth` run of the tree before the
  layout-width changes to cnk_rect, cnk_mesh, cnk_sgm and cnk_post_fill. The
  whole test list passes before and after them, but the current netlist has
  796 standard cells fewer (in cnk_post and cnk_rect) and has not been
  simulated at gate level.
- `make gls` needs about 14 GB for the Icarus build of the whole netlist
  (about 12 KB per cell) and 5.3 GB to run it, so it cannot share the 24 GB
  build machine with a layout in detailed route. Its one job is the smallest
  the specification allows (16x1 pixels at 64 levels), because the netlist
  runs at about one cycle per second after about five minutes of loading,
  and the specification gives no
  minimum reset length, so reset is held for one clock edge. Verilator
  cannot stand in for Icarus on the netlists: it simulates the ASAP7 flop
  model with a race (a chain of three flops instantiated last to first
  passes a new value through all three on one edge), and a build of the
  whole netlist would need about 30 GB.
- The fakeram macros have one liberty view, so the layout times them with
  their typical figures at both corners. The platform's fast-corner library of
  simple cells is a later release than its slow-corner one, and OpenSTA warns
  that some arcs of the half adder, XOR and XNOR cells in the former have no
  match in the latter (STA-1111). Those arcs may go untimed at the fast
  corner, which has not been examined further.
- The `rect` layout passed with a thin fast-corner hold margin (+7.7 ps) and
  a detailed router that peaked at 19.4 GB, close to the 24 GB of the build
  machine. It was made from an earlier tree whose line cache aliased rows at
  the layout width and with the SDC of that time, so it has to be run again
  (see Layout). The path buffer block `sgm_pbuf` has no layout: three runs
  stopped before the detailed router, the last two in global route, whose
  overflow from the pins of the 18 fakeram7_256x256 had not cleared after 17
  and 8 extra iterations. Release 1.0 needs both blocks routed, so it is not
  stated yet.
- `make pnr BLOCK=mesh` fails hold at the fast corner by 5.4 ps (its best of
  two runs), from an input port into a node RAM data pin (see Layout). The
  flow's hold repair runs with no margin, and the macro's clock arrives later
  than the flop the port delays are counted from.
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
- The fakeregfile macros of the histogram are connected from the pin names
  of their liberty files, with active-high enables and a write mask tied
  high. The liberty files give no polarity, and the platform's Verilog model
  of them does not compile. `ram_tiles` runs the tilings, the histogram's
  among them, on macro models of our own written from the liberty files
  (Verification, Macro models and the tiling bench), so the connection is
  simulated, but only against the polarity we assumed.
- The review's case for finding 2 is run (`top_feat_lr_stall`,
  `top_feat_lr_stall_row_end`). The ports cannot show that both lanes waited
  at a row end together, so a cover point in cnk_post counts it in `make
  coverage`. No test counts idle slots at row starts.
- Some of the older all-feature top tests run on random texture where
  uniqueness rejects most pixels (`top_feat_all_r128`,
  `top_feat_lr_stall_row_end`) or every valid pixel has one or two confidence
  levels, so parts of their features hardly act. Their counts without a floor
  are listed in doc/verification.rst (Feature tests on scenes). The
  `top_scene_` tests run each feature alone and all five together on rendered
  scenes at 64, 128 and 192 levels, with floors on every count.
- The sub-pixel rule for den = 0 is never used. The lowest-disparity tie rule
  makes c0 larger than c1, so den is at least 1, and no test can reach that
  case. The feature test generator counts such fits and finds none.
- Mutant row 31 (cnk_sgm_pbuf, a clear that no longer cancels a path
  buffer write) cannot be seen at the ports, because the next job's first
  row does not read the path buffer and every later row reads only columns
  that the row before it wrote in the same job. `err_abort_mid_row` kills it
  through the assertion of the unit's clear rule (`a_clear_drops_write`), not
  through a wrong map. A miter proof at a width of 64 did not get past the
  first cycle after reset within 5 minutes (Verification, Mutants,
  Survivors). Rows 1 and 19 carry the two waivers.
- Mutant row 47 was added by hand to put a fault into the path recurrence
  (the subtraction of the minimum), because no drawn row touched it. It is
  marked so in the table.
- No assertion checks that group 0 of a pixel in cnk_sgm is followed by the
  rest of its groups. `a_group_sequence` checks only the backward direction,
  and the waiver of row 1 rests on the forward rule.
- When a mutant proof of `make mutants` runs past its time limit, the Yosys
  process that sby started can keep running after sby itself is ended.
- Mutant rows 34, 38 and 42 lie in the macro view of cnk_ram_1p and
  cnk_ram_tiles, which only synthesis reads. Rows 34 and 42 are equivalent for
  the engine's own RAM sizes, shown by comparing the elaborated netlists. Row
  38 sends the mesh node RAM to the fakeram7_256x34 branch, which still works,
  and leaves a RAM of that shape with no macro. Its test is now `ram_tiles`,
  which killed it in a run of that row alone. The mutant results above are
  from the last full `make mutants` run, made before that test existed.
- The second mutant draw left out rtl/mesh and rtl/wdma/cnk_wdma_hist.sv,
  which were being rewritten. Rows 21 and 30 were relocated by hand after
  cnk_post_fill moved.
- Yosys' slang front end took `drain_pointer_r[LEVEL_W-1:0]` in cnk_sel_rwin
  as a signed index and elaborated the reads of drain entries 128 to 191 as
  undefined. cnk_sel_rwin now reads the window through an unsigned net, and
  the `make synth` figures above come from a run with that change. A search
  of the RTL for other part-selects used as an index found only unsigned
  vectors.
- The formal proofs are full proofs by k-induction, but some run on
  harnesses that bound the descriptor (the post proofs at 16 to 24 pixels and
  at most 12 rows) and that turn the descriptor check, the ECC counters, the
  signatures, the write row assemblers, the histogram, the median network and
  the row array RAMs into free cut points (doc/verification.rst, Formal
  proofs).
- The path-cost bound (a path cost never exceeds 255 + P2) is proved for an
  upper path and for the left path. The upper proof assumes that the path
  buffer returns, for one column, the costs and the minimum that were written
  together, which no proof covers. The left-path proof is compositional: one
  proof shows that cnk_sgm_min gives each group a minimum at or below the
  predecessor costs it used, and the other assumes exactly that and proves
  the bound (Verification, Path-cost bound). The harnesses copy the glue of
  cnk_sgm (stage offsets, left-path store, lane choice of the minimum, path
  buffer addresses) instead of instantiating it, so a fault in that glue is
  left to simulation.
- The left-right proof shows only that nothing but a missing winner holds the
  head pixel back. That the winners always arrive, which rests on the credits
  between cnk_post, cnk_sel and cnk_dsi, is not proved formally.
- The stop proof takes the watchdog expiry and the abort where cnk_safe sees
  them, one combinational step after the APB access phase for the abort,
  not at the APB port.
- The cover point `c_third_row_waits` of cnk_wdma first asked for a third
  row while two rows were still arriving, which cnk_post never sends, because
  it has at most two rows in flight. It now asks for a new row that waits while
  the assemblers hold finished rows, which `wdma_row_pileup_s1` and `_s2`
  produce. Source 4 of the ECC counters has no RAM behind it (cnk_sel keeps
  its state in flops), so its two cover points are excluded as unreachable.
- CI runs the test list on the coverage binary only (`TEST_COVERAGE=1`), so
  the plain binary of `make test`, `make perf` and `make gls` is not built or
  run in CI. The two differ by the coverage counters, the cover point modules
  of dv/coverage and the start-up code at `-O0`. The coverage stamp hashes the
  binary, the lists and the data, but not the test generators or the model,
  so a report run by hand after a generator change would take the old data.
- The job phase of an error event in the cover points is taken from the AXI
  ports, and the read and write phase needs a read burst outstanding or
  presented in the event's cycle. A job between two source row reads counts
  as write only.
- The top-level testbench observes five internal nets of cnk_top (start,
  descriptor, queue pop, status push and status entry), and the ECC tests
  flip bits through fixed instance paths.
- The reference model shows 7.6% bad pixels on a slanted plane with a
  textureless quarter (expected failure in its self-check), above the 4%
  figure of the requirements, which applies to textured scenes.
- `planes_n8_warp_192` misses the bad-pixel limit with 4.57% (limit 4%) at the
  recommended settings, 322 bad pixels too many. Three quarters of its bad
  pixels lie within 5 pixels of a depth edge, 45% in the row of a horizontal
  depth edge and the four rows below it, and 13% in the top three rows, where
  the downward paths have no history. Two thirds of them are pixels rejected
  by the uniqueness test or the left-right check. We searched the cost blend
  and the P2 table together over 32 settings (census weights 1 to 15, shifts 1
  to 5, flat tables and tables falling with the intensity step from 24 to 96),
  and the best gave 4.57% with `WC` 3, `WS` 1, `SHIFT` 3 and the recommended
  table. Tables that start lower or higher or fall more steeply were worse,
  and a flat table of 56 gave 4.60%. The table cannot single out the depth
  edges of these scenes, because the intensity step across them is hardly
  larger than inside a plane (P2 index 0 for 65% of the steps across a
  vertical depth edge against 75% overall). `P1` of 8 or 16 or a left-right
  threshold of 2 gave 4.55% to 4.70%, and switching the uniqueness test off
  gave 4.28%.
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
| dv/mutants | mutant table, draw script, runner, the reset miter proofs and the elaboration check |
| dv/coverage | coverage build configuration, cover point bindings, exclusions and the coverage report |
| doc/ | specification, architecture, verification plan, design review |
| syn/ | elaboration check, unit timing flow, whole-engine synthesis with macro tiling and its SDC, and in syn/pnr the layout flow (one ORFS config, one SDC, the block table, the macro rows and the report check) |
| sw/ | register header and driver |
