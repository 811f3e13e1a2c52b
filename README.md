# Chinook-SGM

Chinook-SGM is a stereo depth engine in SystemVerilog. It reads a left and a
right 8-bit luma image of up to 1920x1280 pixels over AXI4, rectifies both
through per-camera warp meshes, matches them with a census and SAD cost at 64
disparities per cycle, aggregates the costs along four semi-global paths and
writes a 16-bit disparity map and a 256-bin histogram back to memory. A job
in eight-path mode runs the frame twice: a reverse pass aggregates four more
paths and stores one 128-bit record per pixel in a scratch region, and the
forward pass adds each pixel's expanded record to its four-path sum. Jobs are
queued through APB4 registers, and each job ends with one status entry that
carries CRC-32 signatures of both rectified images and of the map. The whole
block runs on one 425 MHz clock on ASAP7.

```
 APB4 --> cnk_csr <----> cnk_safe  (job sequencer, drain, watchdog, ECC counters, CRCs)
                            |  descriptor, start, clear, stop_issue
                            v
 AXI4 AR/R  cnk_rdma --> cnk_mesh L --> cnk_rect L --+
            6 streams    cnk_mesh R --> cnk_rect R --+--> cnk_cost --> cnk_dsi (64 cost leaves)
                 |                                                        |
                 +--- records (forward pass) ---> cnk_rev <-- cnk_sgm <---+
                                                     |   (4 paths per pass)
 AXI4 AW/W/B  cnk_wdma <-- cnk_post <-- cnk_sel <----+
                 ^                                   |
                 +--- records (reverse pass) --------+
```

The ports and registers are specified in the Chinook-SGM interface
specification. Chinook-SGM architecture explains the design, Verification
holds the test plan with its results, and Design review keeps the review of
the plan with the test that covers each finding. All four are in doc/.

This tree is release 1.1 (four-path and eight-path jobs) with the 384-level
coarse-to-fine mode added, and its `VERSION` register already reads 1.2
(0x00010002). The build offers every mode (`FEATURES` reads 0x7F). A 384-level
job runs a coarse pass over images averaged over 2x2 blocks, writes a guide
map to the scratch region and then runs a fine pass in which every pixel
searches three of six 64-level groups around its guide. It is bit-exact with
the reference model in every 384-level test of `make test`. Four-path and
eight-path jobs stay bit-exact with the reference model and within their rate
limits. Release 1.2 will be stated once `sel_rwin` and `wdma`, the two blocks
whose RTL changed for the mode and which have not passed layout, pass it
(Known issues). Every figure below is of this tree unless a row says
otherwise, and Known issues lists every miss, waiver and weakness still open.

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
| RAM arrays above 4,096 bits on ASAP7 fakeram or fakeregfile macros, whole-engine synthesis and timing | built (`make synth`), with five arrays above that size kept in flops (Known issues) |
| eight-path mode: reverse pass through every unit, records in a scratch region, 12-bit sums, squared record signature, `REC_MISMATCH` | built, 6.258 cycles per pixel on 1920x32 at 192 levels (`make perf`), about 28 frame pairs per second at 1920x1280, below the 30 of four-path mode |
| 24 read and 24 write bursts outstanding, record streams on read IDs 4 and 5 and write ID 1 | built |
| 384-level mode: coarse pass over images averaged over 2x2 blocks, guide map in the scratch region, fine pass over three of six 64-level groups per pixel, 1/8-pixel field, guide signature with one read sum per lane, `GUIDE_MISMATCH` | built, 4.052 cycles per pixel on 1920x32 (`make perf`), about 46 frame pairs per second at 1920x1280, bit-exact at gate level in one 32x2 job (`make gls`), two of its changed blocks not yet through layout (Known issues) |
| place and route of single blocks at a reduced width | built (`make pnr`). Fifteen blocks pass with this tree and four more with the release 1.1 RTL. Of the blocks whose RTL changed, `wdma` fails fast-corner hold and `sel_rwin` is not yet routed (Layout) |

## Running

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with
bitwuzla, Python 3 with NumPy and pytest, OpenSTA with the ASAP7 platform of
the OpenROAD flow scripts, and Icarus Verilog 13. `.ci/run` installs NumPy
and pytest into build/venv and runs the CI command.

```
make lint test elab mutants coverage formal   # the CI command
make formal                   # SymbiYosys proofs of dv/formal and their table
make coverage                 # line, branch and cover point coverage of the RTL over the make test list
make perf                     # strip performance and the derived frame rate
make accuracy                 # bad pixels and float SGM agreement of the model on the scene set
make timing                   # every unit alone on ASAP7, slow corner, RAMs as black boxes
make synth                    # the whole engine on ASAP7 with the RAMs on macros (not in CI)
make gls                      # the make synth netlist from X in Icarus and three top-level jobs (not in CI)
make test-layout              # the rect and mesh bench at the layout width (also run by make test)
make pnr BLOCK=rect           # place and route of one block at the layout width (not in CI)
```

`make test` runs `make test-layout` first and then the lists in dv/tests on
one Verilator binary that holds every bench, with fixed seeds and random
initial state. A test that fails for a reason under Known issues is named in
dv/tests/known_failures.txt and does not fail the run. `make mutants` applies
the 96 deliberate one-line faults of dv/mutants/mutants.tsv, each to a copy of
the tree. The pass rules of every check are in Verification.

## Measured results

Performance figures come from jobs with 200 cycles of memory latency and 75%
random ready on every channel, counted from the first descriptor write to the
status push. The figures of `make perf`, `make accuracy`, `make test`,
`make timing`, `make synth` and `make gls` come from runs of the RTL as it
stands. The timing method is in Chinook-SGM architecture (Synthesis and
layout).

| figure | target | measured | make target |
| --- | --- | --- | --- |
| cycles per output pixel, 1920x32, 192 levels, integer | at most 3.2 | 3.106 | `make perf` (also `top_perf_1920x32` in `make test`) |
| cycles per output pixel, 1920x32, all five features, 192 levels | at most 3.2 | 3.123 | `make perf` (also `top_perf_feat_1920x32` in `make test`) |
| the same at 128 and 64 levels | | 3.123, 3.122 | `make perf` |
| cycles per output pixel, 1920x64, 192 levels, integer | | 3.053 | `make perf` |
| frame pairs per second at 1920x1280, derived from the two strips | 30 with margin | 57.6 | `make perf` |
| cycles per output pixel, eight-path, 1920x32, 192 levels, integer | at most 6.4 | 6.258 | `make perf` (also `top_perf_8path_1920x32` in `make test`) |
| eight-path frame pairs per second at 1920x1280 and 1920x1080, from the strip rate alone | below 30 at 1920x1280 by decision | 27.6 and 32.7 | `make perf` |
| cycles per output pixel, eight-path, 1920x32, 192 levels, at the specification's 850 cycles of latency, and the read bursts outstanding at the peak | | 6.459, 24 read bursts (the engine's limit) | `make perf` (`top_perf_8path_1920x32_lat850`) |
| cycles per output pixel, 384 levels, 1920x32, integer, coarse and fine pass | at most 4.2 | 4.052 | `make perf` (also `top_perf_384_1920x32` in `make test`) |
| the same on 1920x64 | | 3.902 | `make perf` |
| 384-level budget of the 1920x32 strip: coarse start-up to the first guide AW, coarse rows, coarse tail and clear, fine pass to the histogram AW, fine-pass tail | | 12,548, 45,304, 217, 190,515 and 284 cycles | `make perf` |
| 384-level frame pairs per second at 1920x1280, derived from the two strips | at least 36 | 46.0 | `make perf` |
| rectifier samples per cycle, near-identity mesh, 1920 wide | | 1.94 and 1.90 (two cameras), 1.96 and 1.89 in the reverse pass, 1.94 and 1.90 in the coarse pass of a 384-level job | `make test` (`rect_rate_1920`, `rect_rate_1920_rev`, `rect_coarse_rate_1920`) |
| read rate per image stream at 850 cycles of latency | | 2.20 B per cycle | `make test` (`rdma_bandwidth_s1`) |
| cycles from an error, watchdog expiry, refused descriptor or abort to the start of the next queued job | at most 4,000 | at most 1,114 seen (138 events in 39 `err_`, `err8_` and `err384_` tests), 872 after 384-level jobs | `make test` (`err_`, `err8_` and `err384_` tests) |
| cycles from an error, watchdog expiry or abort to its status | | at most 1,111 seen, 869 in 384-level jobs | `make test` (`err_`, `err8_` and `err384_` tests) |
| cycles from an error, watchdog expiry or abort to the last new AR or AW | at most 3 | at most 3, checked at every event | `make test` (`err_` and `err8_` tests) |
| worst setup slack, cnk_sgm | 0 or more | +529.3 ps | `make timing-sgm` |
| worst setup slack, cnk_dsi | 0 or more | +420.3 ps | `make timing-dsi` |
| standard cells and flops of cnk_dsi, with the 384-column windows | | 602,675 cells and 108,411 flops | `make timing-dsi` |
| worst setup slack, cnk_cost | 0 or more | +374.3 ps | `make timing-cost` |
| worst setup slack, cnk_rev | 0 or more | +655.6 ps | `make timing-rev` |
| standard cells and flops of cnk_rev | | 78,560 cells and 13,648 flops (123,390 and 22,516 with the record queues in flops) | `make timing-rev` |
| worst setup slack, cnk_sel, cnk_post | 0 or more | +339.7 ps, +483.2 ps | `make timing-sel`, `make timing-post` |
| standard cells and flops of cnk_post | | 30,816 cells and 5,171 flops, 8 RAM black boxes (212,651 and 40,693 with the queues and rings in flops) | `make timing-post` |
| worst setup slack, cnk_rect, cnk_mesh | 0 or more | +751.3 ps, +856.9 ps | `make timing-rect`, `make timing-mesh` |
| worst setup slack, cnk_rdma, cnk_wdma | 0 or more | +884.4 ps, +706.3 ps | `make timing-rdma`, `make timing-wdma` |
| standard cells and flops of cnk_wdma | | 63,074 cells and 11,075 flops (109,930 and 20,097 with the record slots) | `make timing-wdma` |
| worst setup slack, cnk_csr, cnk_safe | 0 or more | +368.3 ps, +732.6 ps | `make timing-csr`, `make timing-safe` |
| worst setup slack of the whole engine, RAMs on macros | 0 or more | +181.3 ps inside cnk_sgm (into a path-buffer macro), +223.1 ps port to port (`o_apb_prdata`) | `make synth` |
| standard cells and area of the whole engine | | 1,457,121 cells, 888,663 um2, of which cnk_dsi 602,675 cells and cnk_post 31,877 | `make synth` |
| macros | | 340 (199 fakeram7_2048x39, 60 fakeram7_256x32, 30 fakeram7_64x21, 12 fakeram7_64x28, 36 fakeregfile_128x64, 3 fakeregfile_64x64), 700,933 um2 | `make synth` |
| wall time and peak memory of `make synth` (3 units at once, on a machine shared with a layout) | | 14 min 41 s, 4.4 GB | `make synth` |
| whole synthesized netlist (1,457,121 cells, 340 macros) reset from X in Icarus | every control output known after reset | every control port known from the end of reset | `make gls` |
| the same netlist running the smallest four-path job (16x1) | the job passes | bit-exact in 502 cycles, as on the RTL | `make gls` |
| the same netlist running the smallest eight-path job (16x2, both passes) | the job passes | bit-exact in 968 cycles, as on the RTL | `make gls` |
| the same netlist running the smallest 384-level job (32x2, both passes) | the job passes | bit-exact in 994 cycles, as on the RTL | `make gls` |
| every unit netlist reset from X on its own | every control output known after reset | known in all twelve units | `make gls` |
| Icarus build of the whole netlist, the eight-path and 384-level jobs on it, on a machine shared with a CI run | | 4 min 3 s and 17.4 GB, 28 min 16 s, 22 min 50 s (6.9 GB each run) | `make gls GLS_MEM_KB=19000000` |
| `make test` | every test passes | 57 passed at the layout width and 722 passed at 1920 (the model self-checks among them), 1 known failure (`top8_outstanding_850`, Known issues) | `make test` |
| `make mutants` | every row killed, proved equivalent or waived (at most two) | 96 rows: 74 killed, 17 equivalent, 2 waived, 3 survivors (rows 71, 94 and 97, Known issues) | `make mutants` |
| `make formal` | every proof passes | 19 full proofs pass, among them the path-cost bound of an upper path and of the left path (also with the neighbour terms of any window starts), the record order of eight-path jobs and the guide order of 384-level jobs (no read while a write waits for its response), and the path buffer banks of cnk_sgm with free window starts | `make formal` |
| RTL lines hit, after the exclusions of dv/coverage/exclusions.tsv | at least 90% | 99.3% (2097 of 2111) | `make coverage` |
| RTL branches hit, after the exclusions | at least 90% | 99.1% (2329 of 2349) | `make coverage` |
| test plan cover points hit | every point | 114 of 117, 3 excluded as unreachable, among them 22 of eight-path mode and 27 of 384-level mode | `make coverage` |
| wall time of the CI command in a clean clone with an empty HOME, pinned to 2 cores | half an hour aimed at, 120 minutes at most | 3934 s (65.6 min, of which tests 1,570 s, mutants 1,460 s and formal 151 s), with `make gls`, `make timing`, `make perf`, `make accuracy`, three layouts and floorplans on the other six cores, on an earlier tree (bcdab0e), whose files read by CI differ from this tree's by the tests `top_reset_one_cycle`, `csr_drain_timeout_two_pass` and the five `drain_late` tests, the held responses of the memory model, the reset guards of 24 assertions and the pass flags of cnk_safe held through a drain time-out | `.ci/run` (`make lint test elab mutants coverage formal`) |
| the same on all 8 cores, this tree, alone on the machine | half an hour aimed at, 120 minutes at most | 1793 s (29.9 min, of which mutants 524 s and formal 181 s), the same mutant, coverage and proof results as the 2-core run and seven tests more | `.ci/run` (`make lint test elab mutants coverage formal`) |

Neither the requirements nor the specification give a figure for the
rectifier rate or the read rate of one stream. The two tests fail below 1.8
samples and 2.0 B per cycle. The CI runs are described in Verification (CI
run).

The record buffers of cnk_rev moved from flops into its two-port record RAMs,
and cnk_wdma lost its record slots (Chinook-SGM architecture, Eight-path
mode). `make timing-rev` prints the cells of each submodule from a pass that
keeps the hierarchy, whose total is a little above the flat count that the
slack row is of:

| part of cnk_rev | cells, queues in flops | cells, records in the RAMs |
| --- | --- | --- |
| output queues, two lanes | 22,796 | removed |
| fill queues, two lanes | 19,381 | removed |
| register queues, two lanes | 10,134 | removed |
| record RAM wrappers with SECDED, two lanes | 3,290 | in cnk_rev_buf |
| cnk_rev_buf, two lanes (RAM wrapper, head queue, burst ring) | | 14,548 |
| cnk_rev_encode | 37,085 | 37,174 |
| cnk_rev_decode | 12,993 | 12,973 |
| cnk_beat_sig, two (now in rtl/common) | 17,954 | 17,780 |
| cnk_rev in all, hierarchical pass (flat) | 124,399 (123,390) | 82,725 (78,512) |

### Layout

`make pnr BLOCK=<name>` takes one block through the OpenROAD flow scripts on
ASAP7, on 4 cores unless `PNR_CORES` says otherwise, and fails on a missing
report, an unrouted net, a router violation, or negative setup or hold slack
at the slow (WC) or fast (BC) corner. The blocks are laid out at a width of
512 pixels (set only through `CNK_LAYOUT_MAX_WIDTH`), and the lane window of
cnk_dsi (`dsi_window`) at a reduced size of 64 levels (set only through
`CNK_LAYOUT_WINDOW_LEVELS`), one group instead of six. The cut into blocks,
the port delays and every run are in Chinook-SGM architecture (Synthesis and
layout).

| block | standard cells | macros | core, um2 | utilization | setup WC | hold WC | setup BC | hold BC | router violations | wall time | peak memory | make target |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `rect` (cnk_rect with its decimator, whose row RAM is in flops at this width) | 60,546 | 40 fakeram7_256x32 | 44,273 | 51.3% | +195.4 ps | +58.7 ps | +656.0 ps | +18.9 ps | 0, no unrouted net | 65 min on 2 and 8 cores, in two parts | 22.5 GB | `make pnr BLOCK=rect PNR_CORES=8` |
| `rect_decim` (the decimator of cnk_rect, its row RAM in flops at this width) | 21,513 | none | 5,529 | 56.1% | +379.7 ps | +48.7 ps | +781.5 ps | +14.7 ps | 0, no unrouted net | 47 min on 2 cores | 6.3 GB | `make pnr BLOCK=rect_decim PNR_CORES=2` |
| `dsi_window` (one cnk_dsi lane window at 64 levels) | 45,764 | none | 13,630 | 45.2% | +181.9 ps | +76.7 ps | +642.4 ps | +21.6 ps | 0, no unrouted net | 64 min on 4 cores, detailed route restarted | 14.8 GB | `make pnr BLOCK=dsi_window` |
| `safe` (cnk_safe) | 32,909 | none | 8,002 | 58.5% | +30.0 ps | +39.2 ps | +409.5 ps | +9.0 ps | 0, no unrouted net | 48 min on 3 cores | 9.2 GB | `make pnr BLOCK=safe PNR_CORES=3` |
| `csr` (cnk_csr) | 41,316 | none | 10,099 | 56.5% | +8.5 ps | +36.8 ps | +241.3 ps | +6.8 ps | 0, no unrouted net | 78 min on 2 and 3 cores, in two parts | 11.7 GB | `make pnr BLOCK=csr PNR_CORES=3` |
| `rdma` (cnk_rdma) | 31,981 | none | 8,011 | 56.2% | +275.6 ps | +22.4 ps | +351.1 ps | +11.0 ps | 0, no unrouted net | 50 min on 2 and 3 cores, in two parts | 9.0 GB | `make pnr BLOCK=rdma PNR_CORES=3` |
| `cost_lane` (one cnk_cost lane) | 28,847 | none | 7,151 | 58.2% | +24.6 ps | +46.5 ps | +478.2 ps | +17.7 ps | 0, no unrouted net | 38 min on 3 cores | 8.2 GB | `make pnr BLOCK=cost_lane PNR_CORES=3` |
| `cost_linebuf` (the line buffers of one cnk_cost image) | 18,224 | 30 fakeram7_64x28 | 11,863 | 41.4% | +234.6 ps | +38.8 ps | +538.0 ps | +3.8 ps | 0, no unrouted net | 35 min on 3 cores | 7.0 GB | `make pnr BLOCK=cost_linebuf PNR_CORES=3` |
| `sgm_path` (the recurrence of one cnk_sgm path) | 29,140 | none | 7,256 | 57.4% | +25.2 ps | +56.5 ps | +583.0 ps | +29.1 ps | 0, no unrouted net | 44 min on 2 and 3 cores, in two parts | 8.5 GB | `make pnr BLOCK=sgm_path PNR_CORES=3` |
| `rev_decode` (the record decoder of cnk_rev) | 17,686 | none | 4,674 | 61.4% | +279.8 ps | +23.7 ps | +741.1 ps | +21.2 ps | 0, no unrouted net | 37 min on 2 cores | 5.6 GB | `make pnr BLOCK=rev_decode PNR_CORES=2` |
| `post_fill` (input buffer, left-right check and word assembly of one cnk_post lane, with its queues and ring on 12 fakeregfile macros) | 7,913 | 12 fakeregfile_128x64 | 10,722 | 41.7% | +253.8 ps | +71.3 ps | +594.1 ps | +25.3 ps | 0, no unrouted net | 22 min on 2 cores | 4.2 GB | `make pnr BLOCK=post_fill PNR_CORES=2` |
| `post_emit` (row emitter and median of one cnk_post lane) | 10,296 | none | 2,506 | 56.8% | +142.5 ps | +42.6 ps | +514.6 ps | +11.3 ps | 0, no unrouted net | 24 min on 2 cores | 3.5 GB | `make pnr BLOCK=post_emit PNR_CORES=2` |
| `sel_second` (second pass of cnk_sel) | 9,739 | none | 1,897 | 58.9% | +569.7 ps | +54.7 ps | +950.8 ps | +18.3 ps | 0, no unrouted net | 24 min on 2 cores | 3.0 GB | `make pnr BLOCK=sel_second PNR_CORES=2` |
| `beat_sig` (one of the two record signature blocks of cnk_rev) | 6,615 | none | 1,567 | 56.9% | +587.7 ps | +67.0 ps | +888.6 ps | +23.2 ps | 0, no unrouted net | 11 min on 2 cores | 2.4 GB | `make pnr BLOCK=beat_sig PNR_CORES=2` |
| `sel_refine` (codes and sub-pixel divider of cnk_sel) | 2,899 | none | 751 | 58.1% | +110.6 ps | +44.5 ps | +679.0 ps | +13.4 ps | 0, no unrouted net | 7 min on 2 cores | 1.7 GB | `make pnr BLOCK=sel_refine PNR_CORES=2` |
| `mesh` (cnk_mesh), release 1.1 RTL, unchanged since | 18,292 | 6 fakeram7_64x28 | 5,457 | 56.8% | +541.0 ps | +54.5 ps | +864.9 ps | +12.2 ps | 0, no unrouted net | 19 min on 4 cores | 5.8 GB | `make pnr BLOCK=mesh PNR_CORES=4` |
| `sgm_bank` (one of the three group banks of cnk_sgm_pbuf), release 1.1 RTL, unchanged since | 15,816 | 6 fakeram7_256x256 | 36,280 | 51.6% | +323.6 ps | +81.6 ps | +724.9 ps | +3.0 ps | 0, no unrouted net | 59 min on 8 cores | 13.6 GB | `make pnr BLOCK=sgm_bank PNR_CORES=8` |
| `rev_encode` (the record encoder of cnk_rev), release 1.1 RTL, unchanged since | 39,354 | none | 10,383 | 57.4% | +485.7 ps | +31.4 ps | +792.4 ps | +18.0 ps | 0, no unrouted net | 54 min on 4 cores | 12.2 GB | `make pnr BLOCK=rev_encode` |
| `rev_buf` (the record buffer of one cnk_rev lane), release 1.1 RTL, unchanged since | 9,490 | 6 fakeregfile_128x64 | 7,015 | 42.1% | +207.8 ps | +63.8 ps | +525.6 ps | +15.5 ps | 0, no unrouted net | 14 min on 4 cores | 6.3 GB | `make pnr BLOCK=rev_buf` |

syn/pnr/check.py reads the cells, core, utilization and slacks from the
figures that the flow's final report writes at both corners, the router
violations from the detailed route log, and the wall time and peak memory from
the run's `time.txt`. The targets are those of the specification at 2353 ps.
The runs of this tree shared the machine with other layouts, so their wall
times are long for their size. `dsi_window` was ended by the machine running
out of memory in detailed route, beside other layouts, and its detailed route
was restarted from the global route of the same run. `csr`, `rdma`, `sgm_path`
and `rect` were run up to global route and finished later in the same folder
(the flow's `grt` and `finish` targets, which `make pnr` runs in one go), so
that the low-memory steps of several blocks could share the machine. For these
five runs the table gives the sum of the wall times of both parts and the
larger of their peaks. The `mesh`, `sgm_bank`, `rev_encode` and `rev_buf` rows
are of the release 1.1 RTL, and their module files have not changed since.
`mesh`, `rev_encode` and `rev_buf` import cnk_pkg, which has gained the
definitions of the 384-level mode, and `rev_encode` and `rev_buf` also
cnk_rev_pkg, which has lost three unused constants. `rect`, `post_fill`,
`mesh`, `sgm_bank` and the four blocks of cnk_rev have the 20 ps hold repair
margin. cnk_rev is laid out part by part, because its parts meet only in its
small body.

The blocks below have not passed layout with the RTL of this tree. Known
issues and Chinook-SGM architecture (Layout results) give the reasons.

| block | state |
|---|---|
| `sel_rwin` (right-view winners of one cnk_sel lane) | not routed. The winner windows of the 384-level search bring it to 71,915 cells and a core of 18,021 um2 at 55%, which needs about 20 GB in detailed route and the machine alone. A run up to global route with the even split on its descriptor inputs left -15.6 ps of setup from `i_width`. With those inputs at the 400 ps of a register port (Chinook-SGM architecture, Port delays) a run up to global route left +348.4 ps |
| `wdma` (cnk_wdma) | routed once with the 400 ps budget on its descriptor, 65,848 cells, 56.5% of 17,833 um2, 0 router violations, setup met at both corners (+92.5 ps WC, +367.6 ps BC) and 15.4 ps of slow-corner hold, but -27.9 ps of fast-corner hold from a histogram write register into a fakeregfile data pin (19.3 GB, 65 min on 2 and 8 cores in two parts, `make pnr BLOCK=wdma PNR_CORES=8`). It now has the 20 ps hold repair margin of the other blocks with macro inputs, which has not been run |
| `sel_argmin`, `post_rows`, `dsi_pe` | floorplan only. Their RTL has not changed since release 1.1 |

The whole path buffer of one upper path (`sgm_pbuf`, 20 macros) has not been
routed. Its fourth run passed global route with setup and hold met, but its
detailed router grew to 24.3 GB, on 3 threads as on 6, and was ended by the
machine running out of memory. The router's memory grows with the core (5.8 GB
for the 5,457 um2 of `mesh`, 8.2 GB for the 7,151 um2 of `cost_lane`, 14.8 GB
for the 13,630 um2 of `dsi_window`, 13.6 GB for the 36,280 um2 of `sgm_bank`
with its six macros, and 22.5 GB for the 44,273 um2 of `rect` at 50%, which at
40% passed 24 GB), and `sgm_pbuf` needs a core of about 136,000 um2 at 40%, so
the path buffer is laid out one group bank at a time instead. Its 18
fakeram7_256x256 are in the three banks. Its row-minimum RAM (2
fakeram7_256x32) and event counts are in no block.

## Accuracy

`make accuracy` runs the bit-exact model with all five features and the
recommended settings over 36 synthetic scenes of 640x120 pixels, and one more
outside the target set, in four-path and in eight-path mode. Each mode is
compared with a floating-point SGM of the same paths. A pixel is bad when its
disparity is more than one pixel from the truth. Only non-occluded pixels
count, and an invalid one counts as bad. The model of 384-level mode runs on
17 scenes of 1600x48 pixels of its own, against a floating-point SGM with the
same coarse pass and guide rule, and the agreement with a floating-point SGM
over all 384 levels is reported without a target. The engine's own map is
checked on one 384-level scene of its own by `top_accuracy_ci_384`.
Verification (Accuracy) describes the scenes, the metric and the
floating-point SGM.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| bad pixels per scene, invalid counted as bad | at most 4% | 0.01% to 3.77% on 35 scenes, 4.57% on `planes_n8_warp_192` | `make accuracy` |
| bad pixels over the 36 scenes of the target set | | 0.99% | `make accuracy` |
| bad pixels, textureless box outside the target set | | 21.29% | `make accuracy` |
| valid share of non-occluded pixels | | 96.97% to 99.99%, 99.34% overall | `make accuracy` |
| valid pixels within one disparity of the float SGM | at least 99% | 99.97% to 100.00% per scene | `make accuracy` |
| bad share among valid non-occluded pixels | | 0.00% to 1.59% per scene of the target set, 0.33% over the set | `make accuracy` |
| wall time, two processes, 37 scenes in both modes and 17 scenes in 384-level mode, on a machine shared with CI and `make gls` | | 227 s | `make accuracy` |
| both figures on the engine's own map, 160x32 at 64 levels | at most 4%, at least 99% | 2.49%, 100.00% | `make test` (`top_accuracy_ci`) |
| eight-path mode: bad pixels per scene, invalid counted as bad | at most 4% | at most 2.70% (`planes_n8_warp_192`), every scene of the target set passes | `make accuracy` |
| eight-path mode: bad pixels over the target set | | 0.56% | `make accuracy` |
| eight-path mode: bad pixels, textureless box outside the target set | | 21.33% | `make accuracy` |
| eight-path mode: valid share of non-occluded pixels | | at least 97.92% per scene, 99.55% overall | `make accuracy` |
| eight-path mode: valid pixels within one disparity of the eight-path float SGM | at least 99% | 99.94% to 100.00% per scene, 99.99% over the set | `make accuracy` |
| eight-path mode: both figures on the engine's own map, 160x32 at 64 levels | at most 4%, at least 99% | 1.66%, 99.98% | `make test` (`top_accuracy_ci_eight`) |
| 384-level mode, model: bad pixels per scene, invalid counted as bad | at most 4% | 0.02% to 2.79% on 12 scenes, 4.26% to 6.64% on five warped scenes (Known issues) | `make accuracy` |
| 384-level mode, model: bad pixels over the 17 scenes | | 2.37% | `make accuracy` |
| 384-level mode, model: valid share of non-occluded pixels | | 94.53% to 99.98% per scene, 97.99% overall | `make accuracy` |
| 384-level mode, model: valid pixels within one disparity of the float SGM with the same coarse pass and guide rule | at least 99% | 99.50% to 100.00% per scene, 99.85% over the set | `make accuracy` |
| 384-level mode, model: valid pixels within one disparity of the float SGM over all 384 levels | | 98.37% to 100.00% per scene, 99.48% over the set | `make accuracy` |
| 384-level mode: both figures on the engine's own map, 1024x16 at 384 levels with boxes near levels 230 and 330 | at most 4%, at least 99% | 0.56%, 99.95% | `make test` (`top_accuracy_ci_384`) |

The record layout (6-bit fine deltas, 3-bit bin codes, nearest rounding) was
chosen by `make accuracy` from two splits and two roundings. The comparison
is in the interface specification (Recommended settings).

## Known issues

Layout and sign-off, detailed in Chinook-SGM architecture (Synthesis and
layout):

- Release 1.2 is not yet stated. Of the blocks whose RTL changed for the
  384-level mode, `wdma` fails fast-corner hold by 27.9 ps from a histogram
  write register into a macro data pin, and `sel_rwin` has not been routed
  (Layout). Each needs about 20 GB in detailed route and so the build machine
  alone.
- `sel_rwin` (71,915 cells), `wdma` (68,044), `rect` (62,377) and `csr`
  (42,231, all in the flow's synthesis) are laid out whole, although they are
  above the specification's 40,000 cells past which a design is laid out at
  reduced size or unit by unit. The units are laid out one by one, and a unit
  is cut into parts only where its detailed router would need more than the
  24 GB of the build machine.
- `rect` with its decimator routes at 50% utilization in 22.5 GB, close to
  the 24 GB of the build machine, after its run at 40% ran out of memory in
  detailed route. At the layout width the row RAM of the decimator (256
  words) stays below the macro threshold and is built from flops. The
  decimator is also routed on its own (`rect_decim`).
- The whole path buffer of one upper path (`sgm_pbuf`) is not routed,
  because its detailed router needs more than the 24 GB of the build machine.
  It is laid out as three copies of one group bank (`sgm_bank`), and its
  row-minimum RAM and event counts are in no block.
- `sgm_bank` passes fast-corner hold by only 3.0 ps, although its hold
  repair aims at 20 ps, on an input into a macro data pin.
- `mesh` and `rect` pass fast-corner hold by only 12.2 ps and 18.9 ps
  against the 20 ps that their hold repair aims at.
- cnk_rev is laid out part by part. `rev_buf` and `rev_encode` pass
  fast-corner hold by only 15.5 ps and 18.0 ps against the 20 ps that their
  hold repair aims at. The body of cnk_rev (pass flags, signature compare,
  ECC register) is in no block.
- The lane window of cnk_dsi is laid out at 64 levels (39,715 cells in the
  flow's synthesis), because at all 384 levels it is several times the size
  of one layout run.
- The bodies of cnk_cost, cnk_sel, cnk_post and cnk_dsi and the glue of
  cnk_sgm are in no block, and cnk_dsi needs RTL changes to be cut.
- The reset enters at the engine port and reaches every unit without a flop.
  `csr` times it with the 700 ps of the APB4 inputs beside it, and every
  other block with half the cycle. Neither budget is checked, because
  `make synth` does not time the reset. Before the reset had its own budget,
  the floorplan of `csr` failed setup by 266.6 ps from the reset through the
  APB decode to the abort request. The routed `csr` passes setup by 8.5 ps,
  on the read of the running job's tag from `i_run_tag` to `o_prdata`, a
  port of the even split through the APB read mux to a port of the SoC.
- `csr`, `safe` and `cost_linebuf` pass fast-corner hold by only 6.8 ps,
  9.0 ps and 3.8 ps. They have no hold repair margin.
- Ports whose other end is a register of the neighbouring unit get a 400 ps
  budget in the block SDC (Chinook-SGM architecture, Port delays), which
  brought the floorplans of `cost_lane`, `safe`, `cost_linebuf`, `wdma` and
  `post_fill` from -473.7 to -199.2 ps up to +123.8 to +465.1 ps. The
  neighbour's own layout keeps the even split on its end of such a port, so
  nothing yet checks that its register and gates fit in the 400 ps. The paths
  from held descriptor fields have a two-cycle exception in the block SDC,
  which rests on cnk_safe clearing every job before the next start, checked
  in simulation only.
- The fakeram macros have one liberty view, and some fast-corner arcs of the
  ASAP7 simple cells may go untimed (STA-1111).
- `make synth` leaves hold to the clock tree (-9.4 ps before it), and its Yosys
  mapping can use cells that the platform excludes.
- Only cnk_mesh and cnk_rect are simulated at the layout width. Of
  `sgm_bank` only the macro tiling is, in the tiling bench (Verification,
  Macro models and the tiling bench).
- The Icarus build of the whole netlist for `make gls` needs 17.4 GB, so it
  cannot share the build machine with a layout in detailed route. No routed
  netlist has been simulated (Verification, Gate-level simulation).

Design, detailed in Chinook-SGM architecture:

- The path-cost bound assertion is off for the rest of a job after an
  uncorrectable read, because the minimum is then meaningless (Memories).
- Five arrays above the 4,096 bits past which the specification puts an array
  on a macro stay in flops: the right census and SAD column windows of
  cnk_dsi, which shift every pixel and are read at 64 places, the group delay
  line of cnk_sel, the raw-sum store of cnk_rev_encode, which is read whole
  in one cycle (Storage arrays), and the right-view winner windows of cnk_sel
  (384 x 22 bits per lane for the 384-level search), where every group updates
  64 entries along the diagonal in one cycle (384-level mode).
- After an uncorrectable error in a pending-queue entry of cnk_post, that
  lane skips the left-right check for the rest of the job, which is already
  marked `CORRUPT`, because the damaged disparity could make the pixel wait
  for a winner that never comes in time (Memories). The new RAMs of cnk_post
  have their flips in the post bench only, not at the top level.
- The single-port row array of cnk_post can briefly be asked for more than
  its port gives. The measured rate shows no loss (Memories).
- cnk_sel relies on the slot schedule to drain a row's winners in time, which
  only assertions check (Unit interfaces).
- The histogram's fakeregfile macros are connected with an assumed polarity,
  because their liberty files give none (Memories).

Eight-path mode, detailed in Chinook-SGM architecture (Eight-path mode) and
Verification (Eight-path tests):

- The eight-path frame rate at 1920x1280 is 27.6 frame pairs per second,
  below the 30 of four-path mode, by decision (Design review, row 32). It is
  derived from the 1920x32 strip rate alone, and no full frame has run.
- At gate level the eight-path logic runs one job of 16x2 at 64 levels
  (`make gls`), so only one record burst per lane and the shortest priming
  are simulated on the netlist. Its records are checked there only through
  the record signature, not word for word.
- The check that an eight-path descriptor needs `FEATURES.EIGHT_PATH` cannot
  be reached, because this build implements every feature.
- The record signature adds the squares of the record CRCs. A damaged record
  can still leave it unchanged for rare values, so the damage generator
  checks with the model that each case it plants changes the signature.
- The saturation of the expanded reverse sum at 2047 is reached only by
  damaged or foreign records. It is tested in the cnk_rev bench with random
  records, not at the top.
- A double-bit error in a record RAM word marks the job `CORRUPT`, and the
  record is used with its data bits as read, or written to the scratch region
  so in the reverse pass.
- The priming of the reverse pass is not hidden behind other work. In the
  dsi bench at 640 wide and 192 levels 3.4% of the slots are empty while both
  lanes are busy, against about 1.7% for rows of 1920 pixels (Chinook-SGM
  architecture, Eight-path mode).
- The record buffer of cnk_rev offers a lane's bursts in the order they were
  opened and asserts that they complete in that order, which the encoder's
  scan order gives. It keeps one burst of its ring in reserve, so about 14
  complete bursts can wait before record credits are held back.
- cnk_wdma sends a record burst's W beats without waiting on cnk_rev's beat
  valid, which the interface rule and its assertions guarantee, and its take
  and pop reach cnk_rev in the same cycle as WREADY. A lane working alone
  leaves four cycles between its record bursts.
- `err8_ecc_rec_a` and `err8_ecc_rec_b` flip a record RAM word written in the
  reverse pass. A flip in a record that the decoder reads in the forward
  pass is tested only in the cnk_rev bench (`rev_ecc_single`,
  `rev_ecc_double`).
- The switch points of eight-path mode are reached in the engine by timing,
  with watchdog and abort sweeps in `err8_switch` and a mesh that leaves
  source rows unused in `err8_switch_read`. A change of reverse-pass timing
  can move them off the switch, and `make coverage` then fails on that test.
  The record buffer points use the ports of cnk_rev and the AR channel, not
  the buffer's own storage (Cover points).

384-level mode, detailed in Chinook-SGM architecture (384-level mode) and
Verification (Reference model, Accuracy and 384-level unit tests):

- The model misses the 4% bad-pixel limit on five of its 17 scenes, all with
  warped meshes: `steps_n8_warp_384` (6.64%), `near_far_n8_warp_384`
  (6.21%), `near_far_n2_warp_384` (4.47%), `steps_n2_warp_384` (4.32%) and
  `slanted_wide_n8_warp_384` (4.26%), in `make accuracy`. On these scenes
  1.0% to 2.4% of the non-occluded pixels have their true level outside the
  window the guide gave them, and 2.8% to 5.4% are matching failures, mostly
  pixels rejected by uniqueness or the left-right check. A plain 192-level
  search at full resolution misses on the same scenes, and even a perfect
  coarse pass leaves two of them above 4% (4.59% and 6.09%). Guide margins of
  24 and 32, a different choice where the neighbourhood disagrees, a default
  start of 1 and a 5x5 fallback were tried in the model, and the best of them
  brings only `slanted_wide_n8_warp_384` under the limit (3.48%), so the
  specification's guide rule is unchanged. The top-level test
  `top_accuracy_ci_384` uses identity meshes, because warped pairs of 16 rows
  miss the limit in the model itself.
- The guide sums take eight cycles to settle after the last guide beat. The
  fine pass reads every guide row long before it writes its last map row, so
  they have settled at the status push of a real job, but only an assertion
  checks it (`a_guide_sums_settled`).
- At gate level the mode is checked by one job of 32x2 (`make gls`). At that
  width every pixel has window start 0, so no window move is simulated on a
  netlist.
- The decimator row RAMs and the guide buffers are not yet in the ECC tests
  of the top level. The decimator RAM has its single and double flips in the
  rect bench only.
- Mutant rows 94 and 97 survive. Row 94 changes the left-path minimum of the
  row-above register of cnk_sgm, which nothing reads, and row 97 the reset
  value of that register, which is always written before it is read. A
  miter of row 94 ran out of memory before its solver started, and none was
  tried for row 97 (Survivors).
- The lone-sample branch of the decimator cannot be reached in the engine,
  because the sampler always sends pixel pairs. Its mutant row 100 is proved
  equivalent through an input gate.
- The switch points of 384-level mode are reached by timing, with the sweeps
  of `err384_switch` and the failing rows of `err384_switch_read`, and a
  pixel held for its guide only by the latency draws of the memory seed of
  `top384_guide_wait`. A change of timing can move them, and `make coverage`
  then fails on the point (Cover points). The sequencer never sees guide
  writes outstanding at the switch, because cnk_wdma reports the coarse pass
  done only after every guide response, so that point is taken in cnk_wdma.
- The tiling bench still tests the row-minimum RAM at 1920 x 14, while the
  row minimum is now 1920 x 16 with the window start.

Verification, detailed in the section of Verification that each item names:

- Of the rule that AWVALID and WVALID wait for a complete burst, only the
  gap-free W burst shows at the ports and is checked. The specification gives
  no bound from an AW to its first W beat, which the engine presents 1 to 3
  cycles later (AXI burst rules).
- `top8_outstanding_850` fails. At the specification's 850 cycles of latency
  an eight-path job keeps 24 read bursts outstanding but at most 19 write
  bursts, because the reverse pass makes a record burst only about every 48
  cycles. The engine holds at most 24 of each, exactly the specification's
  minimum, and the same job reached 24 writes with 1,200 cycles of write
  latency on a copy of the memory model. The read peak of 24 is reached as
  the reverse pass starts, and the forward-pass peak is printed, not
  checked (AXI burst rules).
- At the specification's 850 cycles of latency an eight-path 1920x32 job
  takes 6.459 cycles per pixel, against 6.258 at 200 cycles, for which the
  specification sets its limit of 6.4. Its read bursts reach the engine's
  limit of 24, the specification's minimum, as the reverse pass starts, and
  on a copy of the tree of release 1.1 with 32 read bursts the same job took
  6.339 (`make perf`, `top_perf_8path_1920x32_lat850`, and a run outside the
  project for the copy).
- The abort while idle (`spec_abort_idle`), the abort from two cycles before
  to three after the take of its tag (`spec_abort_take`) and FATAL alone
  enabled (`spec_irq_fatal`) are checked at the top level, but the take cycle
  is read from the queue pop net of cnk_top, which no port shows (Abort
  around the take).
- No harness covers a reset of one unit alone, and of the concurrent forms
  only `a_min_link`, `a_record_read_after_writes`, `a_guide_read_after_writes`
  and `a_p2_index_steady` have been run against a planted fault (What the
  proofs leave out).
- The scripts of six harnesses name units as cut points, but `read_slang`
  elaborates flat and the names match no module, so those units are proved
  whole (Formal proofs).
- The concurrent form of the left-path link `a_min_link` (`cnk_sgm_sva`)
  checks that the minimum is not above any predecessor cost, so a minimum that
  is too low or from the wrong lane is left to the scoreboard (Concurrent
  forms).
- The upper-path bound assumes that the path buffer returns a matching word
  and minimum, and the harnesses copy the glue of cnk_sgm (Path-cost bound).
- Some harnesses bound the descriptor, and neither the arrival of winners at
  the left-right check nor the stop at the APB port is proved (Formal proofs).
- The equivalent mutants are proved by prove.py in the way of mcy, and by
  netlist comparison, not with eqy or mcy (Equivalence proofs).
- Mutant row 48 (the mesh node arbiter grants the walker served last) is
  killed only through `a_round_robin`, because no rate or map shows its
  fault. The assertion makes no claim about the first grant after a reset or
  a clear (Survivors).
- Mutant row 31 is killed only through `a_clear_drops_write`, because no port
  shows its fault (Survivors).
- Mutant row 71 (cnk_dsi sets the priming flags at reset) survives. It only
  shifts data that is not reset into the right windows before a job, and no
  proof was tried (Survivors).
- The miter of row 49 was proved again with two new invariants on the deeper
  response queue of cnk_wdma, but whether it can still catch a fault (gate
  widths a multiple of 4) has not been checked again since the record path
  was added (Equivalence proofs).
- Mutant row 47 was added outside the draws, because no drawn row touched the
  path recurrence.
- The P2 index of a pixel is checked from group to group in simulation only
  (`a_p2_index_steady` in cnk_sgm), on the register that the table lookup
  reads and not on the lookup itself (What the proofs leave out).
- Coverage counts only the lines that Verilator instruments, which are a
  small part of the about 17,900 lines of RTL (Coverage).
- CI runs the list on the coverage binary only, so the plain binary of
  `make test` and `make perf` is not built there (Coverage).
- The coverage stamp sees a change of cnk_pkg.sv, which two generators read,
  only once the binary is rebuilt (Coverage).
- The two cover points of ECC source 4 are excluded, because cnk_sel has no
  RAM behind that source.
- The job phase of an error event comes from the AXI ports, so a job between
  two source row reads counts as write only (Cover points).
- The top-level testbench reads five internal nets of cnk_top, and the ECC
  tests flip bits through fixed instance paths (Testbench components).
- `top8_reset_reverse` and `top384_reset_coarse` reset the engine in the
  second pass of their job, not in the reverse or coarse pass that their
  names give, because their scripts wait for traffic after the pass is
  reached. A reset inside the reverse pass and inside the coarse pass is
  tested only as the one-cycle resets of `top_reset_one_cycle`.
- That a response arriving after a drain time-out leads no unit to read a
  RAM word that its job did not write is checked only through the ECC
  counters. The RAM models start with random words, so such a read would
  almost always be counted as an error (Late responses).
- The outputs during reset are checked only while the reset has been low for
  two rising edges, so a one-cycle reset gets no check of its outputs in
  reset. The one-cycle reset at power-up in `top_reset_one_cycle` starts from
  the one random initial state of its seed.
- `S_CYCLES` is checked within one cycle of the rule of Jobs and status, so
  the check is one cycle looser than the specification.
- Assertions that name `i_clear` or `i_start` in their `disable iff` still
  read the clear or start cycle through `$past` in the cycle after it. None
  fires in `make test`.
- With the median on, the post benches accept one to three ECC events per
  injected error (Test lists).
- Some older all-feature top tests hardly exercise parts of their features
  (Older all-feature jobs).
- No test counts idle slots at row starts (Cover points).
- The sub-pixel rule for den = 0 cannot be reached, so no test covers it.
- Yosys' slang front end read a signed index in cnk_sel_rwin wrongly, and the
  RTL now avoids the construct (Survivors).
- `.ci/run` expects Verilator, `verilator_coverage`, slang, Yosys, sby and
  bitwuzla in the machine image and fails when one is missing, but does not
  install them (CI run).
- Pinned to 2 cores the CI command took 65.6 minutes on an earlier tree,
  above the half hour that the requirements aim at. On all 8 cores it took
  29.9 minutes on this tree (CI run).
- `planes_n8_warp_192` misses the 4% limit with 4.57%, mostly near depth
  edges, and no cost blend or P2 table that was tried reaches it (Accuracy).
- The reference model gives 7.6% on a slanted plane with a textureless
  quarter, an expected failure of its self-check.
- The float SGM has no line-cache window, which no accuracy scene needs.
