Verification
============

The engine is checked against one transaction-level reference model, written
in Python from the Chinook-SGM interface specification without reading the RTL
bodies. The model takes a descriptor, the two source images and the two meshes
and returns the map, the histogram, the three CRCs, the status word and, for an
eight-path job, every record of the scratch region. Its intermediate arrays
(rectified images, cost volume, path costs and sums) are the expected values of
the unit benches. Where the model and the RTL disagree, the specification
decides which one is fixed.

Everything runs in one Verilator build, whose root ``cnk_tb`` holds the
top-level testbench and every unit bench, selected by ``+bench=``, so CI
compiles the 64-wide datapath once. Every run starts from random initial state
(``+verilator+rand+reset+2``, RAM models filled with random words) with the
concurrent assertions enabled.

Reference model
---------------

``dv/model/cnk_model.py`` is vectorised with NumPy and runs a 1920x32 job at
192 levels in a few seconds. ``dv/model/test_model.py`` compares it with a
separate scalar implementation in plain loops (every stage of four- and
eight-path jobs with every feature on), the CRC-32 check value, known shifts,
constant disparities and both sides of every descriptor limit, with one
expected failure (Accuracy). Inputs come from fixed seeds through
``dv/model/cnk_inputs.py``, and scenes from ``dv/model/scenes.py`` and the
parameters in ``dv/tests/cases``.

In 384-level mode the model keeps costs, path costs and sums over all 384
absolute levels, and a level outside a pixel's window holds 4096
(``ABSENT``), which is above every path cost plus P1, so the next step of a
path leaves it out of its minimum. The scalar implementation in
``test_model.py`` runs both passes of a 384-level job on three cases of 192
to 320 columns that reach every window start and levels up to 300, and a
windowed recurrence on random costs and starts, among them neighbours at
starts 0 and 3, which share no level. The file also checks the decimation
and guide-rule examples of the specification, the path bound of 255 + P2,
the 1/8-pixel rounding, that window starts of 0 reproduce the four-path core
bit for bit, and that the guide signature changes for two swapped beats, a
beat moved to another row, one bit flipped in two beats and damage that only
lane B reads.

Testbench components
--------------------

============================== ==========================================================================
component                      role
============================== ==========================================================================
``cnk_axi_mem``                AXI4 memory with 0 to 850 cycles of latency, random backpressure on every
                               channel from a fixed seed, SLVERR and DECERR by address range, W beats
                               before their AW, damage of the scratch region between the passes or of
                               one beat as one read ID receives it, the R data of one chosen read burst
                               or the B response of one chosen write burst held until the test releases
                               it, and protocol checks (stable valid and payload, burst length, 4 KB and
                               256-byte crossings, WLAST)
``cnk_axi_burst_monitor``      gap-free W bursts and peak outstanding bursts (AXI burst rules)
``cnk_apb_host``               APB4 requester that runs the C test sequences on the sw/ driver (DPI-C)
``cnk_ram_1p``, ``cnk_ram_2p`` RAM models with random power-up contents and a ``flip_bit`` task
``dv/run_tests.py``            runs the lists of dv/tests and prints ``tests: N passed, N failed``
============================== ==========================================================================

The top-level testbench is not a pure port-level bench. It observes five
internal nets of cnk_top (start, descriptor, queue pop, status push and status
entry), and the ECC tests flip bits through fixed instance paths of the RAM
models, so a change of hierarchy needs the bench changed with it.

Test lists
----------

Each unit list runs the bench of its name (``tb_csr`` for csr.tests), and the
last six lists run ``tb_top``. Every top-level test compares the map,
histogram, CRCs and status with the model.

================ ==========================================================================================
list             what it checks
================ ==========================================================================================
common.tests     SECDED at 64, 72 and 128 bits, ECC RAM latency and events, FIFO, skid buffer, CRC-32
csr.tests        registers, queues, interrupt, error log, stop, idle, descriptor check, abort, watchdog,
                 drain time-out, reset in mid-traffic, events in either pass and at the switch
rdma.tests,      burst shapes, credits, order, 24 bursts outstanding at 850 cycles, error addresses, stop,
wdma.tests       drain, histogram ECC, reset, reverse row order, record streams and bursts of both lanes,
                 guide rows of the coarse pass without a histogram
rect.tests       meshes (identity, shifted, rotated, zooming, barrel, outside), rate, ECC, clears and reset
                 in mid-job, 64 clears that meet node pairs in flight, every case in the reverse pass
dsi.tests        cost volume, invalid mask, priming, schedule, credits, reverse pass at DMIN 0 to 3,
                 fine pass with guide beats early, late and random, window starts 0 to 3, no guide
                 grant from a clear or reset until the next start
sgm.tests        path sums with random empty and full slots, all ranges, widths 16 to 1920, ECC, and
                 fine-pass window starts that step by 0 to 3 against every neighbour, with path costs
sel.tests        winners, codes, features and right-view winners from crafted sums, 12-bit sums above
                 2047, the margin of 4095, fine passes of 384-level jobs with random window starts
post.tests       cnk_sel with cnk_post, feature combinations, ``LR_THRESH`` 0 to 3, median at heights 1
                 and 2, row order, credits, long stalls, ECC of the row array and of the lane RAMs,
                 guide pixels of the coarse pass, the left-right wait of the 384-level fine pass
rev.tests        records and signatures against the model, record RAM flips, and a model of cnk_wdma's
                 side of the burst interface with random takes and pops
safe.tests       ECC counters of every source, 63 events of one source in a cycle, saturation, clears
ram_tiles.tests  macro tilings on the macro models
top.tests        sizes, ranges, meshes, latency, backpressure, queues, reset, features, long AW and W
                 stalls, scenes, ``top8_`` and ``top384_`` jobs
err.tests        error responses, watchdog, abort, drain time-out, ECC, random campaigns, ``err8_`` and
                 ``err384_`` events
phase.tests      events while reads and writes overlap and in the last write burst
perf.tests       1920x32 and 1920x64 strips at 192 levels, all features at each range, an eight-path strip,
                 1920x32 and 1920x64 strips at 384 levels
accuracy.tests   one 160x32 scene in four-path and eight-path mode, one 1024x16 scene in 384-level mode
                 (Accuracy)
spec.tests       register and same-cycle rules at the top
================ ==========================================================================================

``dv/tests/perf.py`` derives the frame rates from the perf strips. The post
bench draws its stimulus from its own xorshift generator, so that a RAM added
to any bench cannot shift it. With the median on, the post benches accept one
to three ECC events per injected error, because the number of reads of a row
word depends on where the row meets the others. The ``post_lane_ecc_`` cases
and ``post_coarse_lane_ecc`` and ``post_fine384_lane_ecc`` flip one bit, or
two bits of one code word, in the input queue, pending queue and winner ring
of either lane in turn (``+lane_flips``, ``+lane_double_flips``): a queue word
that the RAM still holds, or the ring slot that the head pixel reads at the
next edge. The bench watches the read port of each of these RAMs and expects
one event for each read of a flipped word until a write replaces it, so a
single flip is corrected in a bit-exact map and a double flip is reported,
with the next job bit-exact. ``make test`` first runs
``make test-layout``, the 49 cases of rect.tests at most 512 wide
(``dv/tests/layout.list``) on ``tb_rect`` built alone at the layout width of
512, because the line cache address depends on the bank depth.

The ``post_coarse_`` cases run a coarse pass through cnk_sel and cnk_post and
expect guide pixels. Their winners are crafted so that every rule of the
guide (no valid neighbour, the range fits, the centre, the highest level), the
examples of the specification and both ends of the level range occur, and the
generator stops when a case lacks the rules it asks for. The ``post_fine384_``
cases drive cnk_post alone with the winners of a 384-level fine pass, at
DMIN 0 and 128 and widths up to 1920. The bench issues pixels under the credit
count of cnk_dsi and releases right winner xr once left column xr + DMIN + 383
of its row has gone in or the row has ended, one per lane and cycle, as
cnk_sel does. With ``+max_credit_waits=0`` the full-rate cases fail if a slot
ever finds no credit. The expected map comes from the check, median and
packing of the model on the generated winners. The model has no guide rule
yet, so ``gen_post.py`` computes the guide pixels with its own implementation
of the Guide rule of the specification.

A failing test stays in its list, is named with its reason in
``dv/tests/known_failures.txt`` and in the known issues of the README, and does
not fail the run. ``top8_outstanding_850`` is listed (AXI burst rules).

Eight-path tests
----------------

The eight-path tests compare the map, histogram, status, CRCs and every record
with the model. The top bench also checks that reverse pass rows come in
decreasing order with no record read, that each record burst is written once,
whole, on ID 1, and that no record read comes before the last record write
response. The memory model can damage the scratch region after a given number
of record write responses, and fails the test if a record read comes first.

================== =========================================================================================
requirement        tests
================== =========================================================================================
ranges and sizes   ``top8_range64``, ``top8_range128``, ``top8_range192``, ``top8_dmin_limit``,
                   ``top8_width16``, ``top8_width48``, ``top8_width1920``, ``top8_height1``,
                   ``top8_height2``, ``top8_height_odd``
features           ``top8_feat_none``, ``top8_feat_subpix``, ``top8_feat_unique``, ``top8_feat_lr``,
                   ``top8_feat_median``, ``top8_feat_conf``, ``top8_feat_all``
mixed queue        ``top8_mixed_queue`` (both modes queued four deep), ``top8_scratch_ignored`` (a
                   four-path job whose scratch fields break every rule)
latency, R timing  ``top8_lat850``, ``top8_lat_random``, ``top8_lat0_backpressure``, ``top8_r_timing``
                   (record bursts back to back at random times), ``rev_beats_*``
meshes             ``top8_mesh_outside``, ``top8_mesh_stepback`` (the generator stops unless the passes
                   flag different pixels)
record damage      ``top8_damage_swap_beats``, ``top8_damage_move_burst``, ``top8_damage_flip_one``,
                   ``top8_damage_flip_two``, each ending with ``CORRUPT`` and ``REC_MISMATCH``, and
                   ``top8_damage_read_swap`` (made at the first record read) and ``top8_damage_lane_b``
                   (a record of an odd row flipped as ID 5 receives it, memory left as it was), which
                   check the read-triggered damage that the 384-level tests use
events             ``err8_bus``, ``err8_watchdog``, ``err8_abort`` and their ``_lat850`` forms (on image,
                   record and map traffic in each pass and while the last record responses are held),
                   ``err8_switch`` and ``err8_switch_read`` (Cover points), each event with one status and
                   the next job bit-exact and started within 4,000 cycles
record RAM ECC     ``err8_ecc_rec_a``, ``err8_ecc_rec_b`` (single and double flips on a word written in
                   the reverse pass), ``rev_ecc_single``, ``rev_ecc_double`` (on a record being decoded)
descriptor checks  ``top8_bad_desc`` (one per scratch rule), 61 eight-path cases of ``csr_desc_check``
reset in each pass ``top_reset_one_cycle`` (one cycle, in the reverse pass), ``top8_reset_reverse`` and
                   ``top8_reset_forward`` (both in the forward pass, Known issues), each followed by an APB
                   access in the first cycle
rate, outstanding  ``top_perf_8path_1920x32`` (at most 6.4 cycles per pixel), ``top8_outstanding_850``
accuracy           ``top_accuracy_ci_eight``
================== =========================================================================================

The damage generator asks the model whether each damage changes the record
signature and stops if one does not. A plain sum of record CRCs cannot see a
burst of equal records moved to the next row, so the signature adds the squares
of the CRCs (Design review).

384-level unit tests
--------------------

The descriptor check, the pass sequence and the guide traffic of 384-level mode
are tested in the csr and rdma benches. The csr bench instantiates cnk_csr
without parameters, as the engine does, so it checks the descriptor rules of
the product. Expected verdicts and status words come from ``gen_csr.py``. Its
384-level rules are written from the interface specification, and it stops when
the reference model's check gives another verdict for any descriptor. Both take
``FEATURES`` as the register map gives it (0x0000007F), and ``csr_regmap``
reads that value back. The stand-in datapath emits guide rows in the coarse
pass, feeds every guide beat to both lanes in the fine pass, damages one beat
of one lane on request and computes the guide signature itself.

==================== ==========================================================================================
requirement          tests
==================== ==========================================================================================
descriptor rules     ``csr_wide_check``: DMIN 0 to 254 (126, 127, 128, 129 and 130 among them), GROUPS 0 to 2,
                     ``EIGHT_PATH``, widths 16 to 1920, odd and even heights, strides W - 256, W - 16, W and
                     above, misaligned bases and strides, the guide region ending at the top or wrapping by
                     256 bytes, and each other span just before, just after and 16 bytes into the guide span
FEATURES             ``csr_regmap`` (0x0000007F, unchanged by a write)
pass sequence        ``csr_wide_random_*``: four-path, eight-path and 384-level jobs, events in the coarse
                     pass, at the switch and in the fine pass, watchdog expiry in either pass, ECC events,
                     refused descriptors, with ``o_core_desc`` checked at every start
guide signature      ``csr_wide_random_*``: a flipped bit in one beat of lane A or of lane B ends an OK job
                     with ``CORRUPT`` and ``GUIDE_MISMATCH``
guide reads          ``rdma_guide_basic``, ``rdma_guide_split`` (a 1920-wide row as seven 16-beat bursts
                     and one of 8), ``rdma_guide_credit`` (random credits, R latency and readiness),
                     ``rdma_guide_outstanding``, ``rdma_guide_slverr``, ``rdma_guide_coarse`` (no guide
                     read in the coarse pass whatever the credits), ``rdma_guide_passes``,
                     ``rdma_guide_stop``, ``rdma_guide_reset``
==================== ==========================================================================================

384-level tests
---------------

The 384-level tests compare the map, histogram, status, CRCs and the guide
rows left in the scratch region with the model. The top bench takes the
second start of a running 384-level job as the start of its fine pass, and
checks at that point that every guide beat has been written and every guide
burst answered, with nothing outstanding. It also checks that the coarse
pass writes only guide rows on ID 0, each row once in increasing address
order with at most two rows open, that no guide read comes before the fine
pass, and that lane A (ID 4) and lane B (ID 5) each read every guide beat
once in increasing address order. The image and mesh streams start again
from row 0 in the fine pass.

The generator prints the window starts that the guide gives and stops when a
case does not get what it is for: every start from 0 to 3 and neighbours
whose starts differ by 3 (``top384_windows``), or guide pixels with no valid
coarse neighbour, which must hold ``DEFAULT_START`` (``top384_textureless``,
``top384_mesh_outside``). For example, in ``top384_windows`` a band at level
335 over the upper half of the frame, next to and above the background at
level 40, gives starts 3 and 0 on neighbouring columns and rows.

=================== ========================================================================================
requirement         tests
=================== ========================================================================================
features            ``top384_feat_none``, ``top384_feat_all``, ``top384_windows_feat``
window starts       ``top384_windows``, ``top384_windows_feat`` (bands whose windows start at 0 to 3, and
                    neighbours along a row and down a column whose windows do not overlap)
DMIN and sizes      ``top384_dmin`` (DMIN 0 and 128), ``top384_min_size`` (32x2, the smallest legal job)
default start       ``top384_textureless`` (a flat quarter rejected by uniqueness, ``DEFAULT_START`` 2),
                    ``top384_mesh_outside`` (flagged coarse pixels, ``DEFAULT_START`` 1 and 3)
mixed queue         ``top384_mixed_queue``, ``top384_lat0_backpressure`` (384-level, four-path and
                    eight-path jobs of different sizes in a drawn order)
latency             ``top384_lat850``, ``top384_guide_wait`` (the jobs of ``top384_min_size`` with read
                    latency drawn from 0 to 850 per burst, so that a lane's first pixels wait for its
                    guide, Cover points)
guide damage        ``top384_damage_swap_beats``, ``top384_damage_move_burst``, ``top384_damage_flip_two``
                    (made in memory at the first guide read), ``top384_damage_lane_b`` (one bit of one
                    beat as ID 5 receives it), each ending with ``CORRUPT`` and ``GUIDE_MISMATCH`` and
                    followed by a clean 384-level job that ends OK
events              ``err384_bus``, ``err384_abort`` and their ``_lat850`` forms, ``err384_watchdog``
                    (image, guide and map traffic in each pass, the last guide burst at the switch, and
                    an abort while the last guide responses are held), ``err384_switch`` (watchdog and
                    abort sweeps around the start of the fine pass of a reference job),
                    ``err384_switch_read`` (SLVERR and DECERR on reads still out at the switch, Cover
                    points)
descriptor checks   ``err384_bad_desc`` (DMIN 126 and 128 run, DMIN 127 and 130, ``GROUPS`` 2,
                    ``EIGHT_PATH``, W 48, H 5, a scratch stride below W, a wrapping guide region and
                    one overlap with each other region are refused)
reset in each pass  ``top_reset_one_cycle`` (one cycle, in the coarse pass), ``top384_reset_coarse`` and
                    ``top384_reset_fine`` (both in the fine pass, Known issues)
rate                ``top_perf_384_1920x32`` (at most 4.2 cycles per pixel), ``top_perf_384_1920x64``
accuracy            ``top_accuracy_ci_384``
=================== ========================================================================================

The damage generator asks the model whether each damage changes a guide
signature, and the model must give ``CORRUPT`` and ``GUIDE_MISMATCH`` for it.
The flips hit a window start bit, so the fine pass changes too. A job that
ends with another cause may have ``GUIDE_MISMATCH`` set or clear, so the error
tests compare ``S_WORD`` without that bit. A job that ends OK is compared with
the model's whole ``S_WORD``, so ``REC_MISMATCH`` must be clear in a 384-level
job, as it must in a four-path job, although the specification leaves that
bit free outside eight-path mode. ``make perf`` prints five budget
lines of each 384-level strip from the events that the ports show (first and
last guide AW, start of the fine pass, histogram AW and status push) and
derives the 1920x1280 frame rate from the two strips, which must reach 36
frame pairs per second.

The tests of this section run on the engine as built, which offers the mode,
and compare every map, guide row, histogram and status word with the model.
The decimator row RAMs and the guide buffers are not yet in the ECC tests of
the top level.

Specification coverage
----------------------

The table maps the rules of the interface specification to the tests that
check them against the model or a value that the specification gives. "Every
top test" means the port monitor of tb_top (bus rules, job and status counts,
the stop after an event) with the burst monitor. csr.tests and safe.tests run
cnk_csr and cnk_safe against a stand-in datapath.

========================================= ===============================================================================
rule                                      tests and notes
========================================= ===============================================================================
PREADY in every access phase              every top test, csr_reset
PSLVERR only on a full push or empty pop  csr_regmap, csr_queue, spec_regs, spec_meet
unmapped addresses read 0, ignore writes  csr_regmap, twelve addresses among them 0xFFC and gaps of every block
writes to read-only registers ignored     csr_regmap, every read-only register and ECC_CORR_2
PSTRB on register fields                  csr_regmap, seven registers and a W1C write without strobes. A write-only
                                          register written with no strobe is not checked
PPROT and PADDR bits 1:0 ignored          spec_regs, with PPROT 7 throughout
AXI burst shape, attributes, IDs, order   every top test (WSTRB all ones, RREADY and BREADY high), rdma and wdma tests
24 read and 24 write bursts outstanding   rdma and wdma tests, top8_outstanding_850 (fails on writes), eight in
                                          top_outstanding and top_outstanding_lat_random
AWVALID and WVALID for complete bursts    every top test, gap-free W burst only (AXI burst rules)
outputs in reset, first access after it   every top test, top_reset_mid, top_reset_idle, csr_reset
reset of one rising edge                  top_reset_one_cycle, at power-up, in the reverse pass of an eight-path job and
                                          in the coarse pass of a 384-level job, then a job of each mode
reset values of every register            spec_regs (after a job, a corrected ECC error, a refused descriptor and set
                                          enables), csr_reset, top_reset_mid
engine reset alone by the safe sequence   top_reset_idle, err_stop_reset, spec_regs
ID, VERSION, FEATURES, RW fields          csr_regmap (all ones, a pattern, zero), every top test
P2 byte order in D_P2_n                   every bit-exact top test, random descending tables
STATUS fields                             csr_stop, csr_queue, csr_queue_jobs, csr_drain_timeout, top_reset_idle,
                                          err_stop_reset. IDLE is checked against the outstanding transactions
                                          whenever tb_top polls
write-one-to-clear, write-only registers  csr_regmap, spec_regs (ABORT, ERR_CLEAR, ECC_CLEAR, D_PUSH, S_POP, data 0)
D_PUSH keeps the staging registers        spec_regs, a second push that rewrites only tag and bases
status registers show the queue head      every top test, csr_queue, spec_regs (all six 0 when empty)
S_CYCLES                                  every top test, within one cycle of the push cycle minus the take cycle, so
                                          the check is one cycle looser than the rule of Jobs and status
error log, first entry kept               csr_irq_errlog, csr_queue, every err and phase test
ECC counters, granules, saturation,       safe tests, err_ecc_*, csr_irq_errlog. At the top a count between the flips
ECC_CLEAR                                 and the reads of the flipped words is accepted
interrupt bits, o_irq                     csr_queue, csr_irq_errlog, err_drain_timeout, every err test, spec_regs,
                                          spec_meet, spec_irq_fatal (FATAL alone enabled, o_irq low through DONE, ECC,
                                          ERROR and OVERFLOW, high from two cycles after the drain time-out status
                                          until FATAL is cleared)
descriptor limits, both sides             csr_desc_check, top_bad_desc, top8_bad_desc, err_campaign_feat_*, verdicts
                                          from the model. The feature enables cannot fail in this build, which
                                          implements every feature
refused descriptor, no transfer, zero CRC top_bad_desc, csr_queue
overlapping regions, one status           spec_overlap (map over the left image, histogram inside the map)
memory layout, rows once and in order     every bit-exact top test, strides with random gaps and fill
datapath, map, histogram, CRCs, codes     unit tests, every bit-exact top test, a cover point per code and range
the five features                         sel and post tests, top_feat_*, top_scene_*
when a descriptor is taken                csr_queue, csr_queue_jobs, csr_stop, csr_drain_timeout
one status per job, nothing outstanding   every top test, cnk_status_formal
SLVERR and DECERR, first failing address  err_rd_*, err_wr_*, err_phase_bus, err_campaign_*
WATCHDOG and its event cycle              err_watchdog, err_watchdog_sweep (limits from a reference job's S_CYCLES),
                                          err_phase_watchdog, csr_watchdog
ABORT, DRAIN_TIMEOUT, halt, NOT_STARTED   err_abort, err_abort_aw_hold, err_drain_timeout, csr_abort,
                                          csr_drain_timeout, err8_drain_late*, err384_drain_late*
halted engine, response after the         err8_drain_late, err8_drain_late_mesh, err8_drain_late_b,
drain time-out                            err384_drain_late, err384_drain_late_b (Late responses),
                                          csr_drain_timeout_two_pass
kill in mid-row, then narrower and wider  err_abort_mid_row, err_watchdog_mid_row
first event sets the cause                csr_irq_errlog, csr_watchdog, csr_abort, err_abort
CORRUPT on a double error, job goes on    err_ecc_*, csr_irq_errlog
abort of another tag or while idle        err_abort, csr_abort, spec_abort_idle (both queues empty, a status waiting,
                                          tags behind STOP, o_irq held low)
the drain after an event                  every err and phase test, cnk_stop_formal (no new burst after 3 cycles,
                                          status within 4,000 cycles at 850 cycles of latency)
next queued job within 4,000 cycles       every err and phase test (Restart after an event)
same cycle, queue and log accesses        spec_meet (push into a full queue and a take, pop of an empty queue and a
                                          push, IRQ_STATUS or ERR_CLEAR and a new event)
same cycle, ECC_CLEAR and a new event     safe_ecc_burst_1, safe_ecc_burst_2
same cycle, ABORT and the completion      err_abort_race (-5 to +2 and +5 cycles from the push), csr_abort
same cycle, ABORT and a take of its tag   csr_abort, spec_abort_take (Abort around the take)
same cycle, CTRL.STOP while a job runs    csr_stop
3.2 cycles per pixel, 1920x32, 192 levels top_perf_1920x32, top_perf_feat_1920x32
========================================= ===============================================================================

``spec_meet`` aims each access at a queue pop or status push seen on the nets
of cnk_top. For a pop of an empty queue and the two log rules it makes one
trial per delay of 0 to 15 cycles after STOP is released, and each rule fails
when no trial meets its event. For a push into a full queue a job runs in
front of four queued descriptors, and its write responses are held and let
through so that the last one is taken on a chosen cycle. A first job measures
how many cycles after that response its status is pushed and the next
descriptor is taken. Six more jobs then each aim one write of a train of
``D_PUSH`` writes, two cycles apart, at one of those two cycles, three jobs at
each. Every aimed write must land on its cycle and be refused, and each write
of the train must be refused exactly when no descriptor was taken before its
cycle. The test therefore does not depend on the length of a job.

``err_abort_race`` places its aborts the same way. A first job completes with
its last write response on a known cycle and gives the cycles from that
response to its status push. Each later job is aborted at an offset from that
push, from -5 to +2 and at +5, and the test fails unless one abort lands in
the cycle of the status push and one in the cycle after it.

Abort around the take
~~~~~~~~~~~~~~~~~~~~~

``spec_abort_take`` writes ``ABORT`` with the tag of a queued job from two
cycles before to three after that job is taken, with the running job's write
responses held so that the take lands on a known cycle. The take is the queue
pop on the nets of cnk_top, which no port shows, and an abort in the cycle of
the start net, one after the pop, counts as written while the job runs. Up to
the take the abort must be ignored and the job end OK with the model's
results, and after it the job must end with ``ABORT`` and ``ABORTED`` within
the drain limit. The test fails unless offsets -1, 0 and +1 are each reached.

Late responses
~~~~~~~~~~~~~~

AXI sets no bound on response latency, so a response can arrive after a drain
time-out has halted the engine. The ``drain_late`` cases of ``gen_err.py``
have ``cnk_axi_mem`` hold one response of the job: the R data of a read burst
or the B response of a write burst, picked by its count among the address
handshakes of a set of IDs. Later bursts of the same ID wait behind it and the
other IDs go on, as AXI ordering allows. A reference copy of the job gives its
length, and ``D_WATCHDOG`` is set to a fraction of it, so the job expires in
its reverse or coarse pass while it waits for the held response. The test
fails if the event lands anywhere else (``wait_job`` point ``early``).

After the ``DRAIN_TIMEOUT`` status we check ``HALTED`` with ``IDLE`` clear,
``IRQ_STATUS`` at exactly ``DONE``, ``ERROR`` and ``FATAL``, and every ECC
counter at zero. The response is then released, and once ``IDLE`` rises and a
few hundred cycles have passed the same registers are read again, together
with the ``NOT_STARTED`` status of a job queued behind the victim and of one
pushed after the release, and the error log. A reset of the engine with its
memory follows, and the same job runs bit-exact with the counters still at
zero. No RAM bit is flipped, so a counter above zero means that a RAM word was
read before the job wrote it (the RAM models start with random words).

===================== ==================================== =====================================
test                  job                                  held response
===================== ==================================== =====================================
err8_drain_late       eight-path 16x1, 192 levels, DMIN 59 R data of the fifth read burst
err8_drain_late_mesh  eight-path 64x6, 128 levels, DMIN 78 R data of the first right mesh burst
err8_drain_late_b     eight-path 64x6, 128 levels, DMIN 10 B response of the second record burst
err384_drain_late     384-level 64x4, DMIN 24              R data of the sixth read burst
err384_drain_late_b   384-level 64x4, DMIN 24              B response of the first guide burst
===================== ==================================== =====================================

The ``cnk_csr`` bench has the same case at unit level
(``csr_drain_timeout_two_pass``). An eight-path and a 384-level job are stuck
at the switch of their passes until the drain limit, and the bench fails the
test if ``o_rev`` or ``o_coarse`` moves before the reset.

AXI burst rules
~~~~~~~~~~~~~~~

The specification raises ``awvalid`` and ``wvalid`` only for a burst whose data
is complete, and the ports show only part of that. Once a beat has been taken
nothing can hold the next one back, so ``cnk_axi_burst_monitor`` fails the test
when ``WVALID`` is low between the first beat's handshake and the ``WLAST``
handshake. The specification gives no bound from an AW to its first W beat, so
that time is printed and not checked (1 to 3 cycles in the top-level lists).
The engine has not been seen presenting a beat before its AW, so only the wdma
bench covers that path of the memory model.

A burst is outstanding from its AR or AW handshake to its last R or its B
handshake. Every top test prints the peak of each side and of each ID and the
cycles in which AxVALID waited, and ``+min_outstanding_reads=N`` or
``+min_outstanding_writes=N`` fails it when a peak stays below N.
``top_outstanding`` (16x128, 850 cycles, 85% ready) and
``top_outstanding_lat_random`` (16x96, 400 to 850 cycles, 70% ready) require
eight, the requirements' figure. Their map is 16 pixels wide, because a
1920-pixel row gives a 16-beat burst only about every 384 cycles.
``top8_outstanding_850`` requires the specification's 24 each way on the job of
``top_perf_8path_1920x32`` with 850 cycles of latency and every ready at 100%,
so a peak below 24 comes from the engine.

====== ======================================== ======================================= ======
side   peak                                     peak of each ID                         waits
====== ======================================== ======================================= ======
read   24, also with record reads outstanding   14, 13, 4, 4, 13 and 13 on IDs 0 to 5   0
write  19                                       7 on ID 0, 19 on ID 1                   0
====== ======================================== ======================================= ======

The test fails on the write side and is a known issue. The reverse pass makes
a 16-beat record burst about every 48 cycles, so only about 18 are in flight
over 850 cycles, while no credit limit is reached. On a copy of the memory
model, outside the make targets, the same job reached exactly 24 write bursts
with 1,200 and 1,500 cycles of write latency, and never more, and the read
check fails when asked for 25. The job takes 6.45 cycles per pixel here, which
is not checked, because the 6.4 limit applies under the conditions of
Performance.

Restart after an event
~~~~~~~~~~~~~~~~~~~~~~

With ``+err_checks`` tb_top fails a test when an event with a job queued behind
it takes more than ``EVENT_TO_NEXT_START_LIMIT`` (4,000 cycles) to the start of
that job, from the event cycle of the specification, or the take of a refused
descriptor, to the start net one cycle after the pop (or the pop of a refused
next descriptor). An event counts only when the next descriptor can be taken at
once (queued, STOP clear, room in the status queue, not halted), and others are
logged with the reason. A bound passed with no start or an event still waiting
at the end also fails. Each event prints a line such as::

   NEXT_START tag=16 cause=1 next=17 started event_to_take=120 event_to_start=121

and each test ends with a ``NEXT_START SUMMARY`` line. The README (Measured
results) gives the longest time. Note that the status check counts a watchdog
expiry from the start net, one cycle short.

Macro models and the tiling bench
---------------------------------

With ``CNK_RAM_MACROS``, as in synthesis, every RAM above 4,096 bits is tiled
onto ASAP7 macros by ``cnk_ram_tiles`` or ``cnk_ram_2p_tiles``. The platform's
fakeregfile models compile in neither Icarus nor Verilator and its fakeram7
models OR the write data into the word, so ``dv/tb/macros`` holds a model of
each macro of ``syn/fakeram7_bb.sv`` around ``cnk_fakeram_model`` and
``cnk_fakeregfile_model``, which compile in Verilator and ``iverilog -g2012``.
The liberty files give no polarity and no value for a read during a write, so
the models assume these:

================== ======================================= ======================================
behaviour          fakeram7 (single port)                  fakeregfile (1R1W)
================== ======================================= ======================================
clock, enables     ``clk`` rising, ``ce_in`` and ``we_in`` ``rclk`` and ``wclk`` rising, ``ren_in``
                   active high                             and ``wen_in`` active high
write              whole word                              bits whose ``wmask_in`` bit is set
read               word after the edge, held until the     word after the edge, held until the
                   next enabled edge, X after a write      next read, the old word if it is being
                                                           written
initial contents   none (X in Icarus, random in Verilator) none
unknown enable or  X on the output, and in every word      as fakeram7, per port
address            that could be written
================== ======================================= ======================================

``tb_ram_tiles`` instantiates the two tiling modules directly. It tiles the
engine's RAMs at 1920, the path buffer bank at 512 and one RAM for every other
macro that the footprint rule can pick. Each RAM is written at every address,
then gets 4,000 cycles of random traffic (never a read and a write of one word
in a cycle, which ``cnk_ram_2p`` leaves undefined), and every read is compared
with an array model. The macro of each tiling is checked against a table in the
bench, worked out apart from the RTL. The engine's RAMs, with check bits, tile
as follows:

================================= =========== =================== ========
RAM                               depth x     macro               rows x
                                  width                           columns
================================= =========== =================== ========
cnk_sgm path buffer bank          1920 x 702  fakeram7_2048x39    1 x 18
the same at 512 (``sgm_bank``)    512 x 702   fakeram7_256x256    2 x 3
cnk_rect line cache bank          1920 x 156  fakeram7_2048x39    1 x 4
cnk_post rows, cnk_sgm row min    1920 x 39,  fakeram7_2048x39    1 x 1
                                  1920 x 14
cnk_post input queue, pending     512 x 22,   fakeregfile_128x64  4 x 1
queue and winner ring, per lane   512 x 15,
                                  512 x 14
cnk_cost line buffer slot         240 x 80    fakeram7_256x32     1 x 3
cnk_mesh node rows                64 x 156    fakeram7_64x28      1 x 6
cnk_wdma histogram bins           64 x 156    fakeregfile_64x64   1 x 3
================================= =========== =================== ========

The footprint rule never picks fakeram7_64x256, so the bench runs that model
alone. It does not reach the macro branch of ``cnk_ram_1p`` and ``cnk_ram_2p``
(the 4,096-bit threshold, the port connections) and cannot show X, and how far
the models match the real macros rests on the liberty files alone.

Feature tests on scenes
-----------------------

On random texture a feature can pass a test while it hardly acts, because
uniqueness rejects most pixels of some jobs and confidence sits at level 7. The
``top_scene_<feature>_r<levels>`` tests run each feature alone, and all five,
at each range on 256x16 scenes of ``dv/tests/cases/feature_scenes.json`` with
the texture of the accuracy set (``depth``, a slanted background with two
nearer boxes and their occluded strips, and ``flatbox``, a slanted plane behind
a textureless box). ``gen_top.py`` counts the pixels each feature acts on in
the model's map (rejects and passes of uniqueness and of the left-right check,
median changes, fits, the rarest offset and confidence level) and stops before
simulation when a count is below its floor, half of the model's count, so a
change that halves what a feature does fails the test. ``SCENE_CASES`` holds
each test's scene, floors and changes from ``SCENE_SETTINGS``, the recommended
settings. The all-feature tests use ``CONF_SHIFT`` 5, because at 2 nearly every
valid pixel is at level 7. The generator also checks the model's offsets
against the formula of the specification and prints ``fits_den_zero``, 0 in
every job (Exclusions). The RTL map is then compared bit for bit.

Older all-feature jobs
~~~~~~~~~~~~~~~~~~~~~~

The older all-feature jobs run on random texture and carry floors in
``EXISTING_FLOORS`` of the generator, by case and seed, at half of every count
of at least 50 (at least 2 per offset or level). Counts below that have no
floor, so these jobs do not show those features acting, and the generator
names the gaps of each case. Confidence levels are missing in ``top_feat_all``
(0 to 2), ``top_feat_all_r192`` (0 and 1), ``top_perf_feat_1920x32`` (0 to 3
and 5), ``top_feat_all_1920`` and job 65 of ``top_feat_queue`` (all but 6 and
7), and ``top_feat_lr_stall`` and ``top_perf_feat_1920x32_r128`` (all but 7).
In ``top_feat_all_r128`` uniqueness rejects 1504 of 2095 pixels with a match,
leaving 17 left-right fails, offset +7 once and only level 7, and in
``top_feat_lr_stall_row_end`` it rejects 13,355 of 13,433, leaving 7 left-right
fails, no median change, 57 fits and only level 7. Jobs 75 to 77 of
``top_feat_dmin_limit`` (41 left-right fails, 19 and 25 median changes, 41
rejects), jobs 62 and 63 (64x8) of ``top_feat_mesh_outside`` and job 69 (16x4)
of ``top_feat_queue`` stay below 50 in some counts or miss offsets.

``top_feat_all_r64``, ``top_feat_ties`` and ``top_perf_feat_1920x32_r64`` have
a floor on every count. The one-feature tests only check that their feature
changes a pixel, and their counts show each feature acting on 75 pixels or
more and every offset and level occurring, except levels 3 to 6 in
``top_feat_conf_r192`` (4 and 5 never, 3 and 6 once).

Accuracy
--------

``make accuracy`` runs the bit-exact model with all five features and the
recommended settings, in four-path and in eight-path mode, over 36 synthetic
scenes of 640x120 pixels and a textureless box in front of a textured plane
outside the target set. A scene is a set of textured planes with known
disparity, rendered through each camera's mesh with Gaussian noise. The set
crosses three geometries (one fronto-parallel plane, one slanted plane, four
planes at different depths with occlusion edges), noise of 2 and 8 grey levels
on a texture of about 16 grey levels standard deviation, identity and warped
meshes, and ranges of 64 levels from 8, 128 from 0 and 192 from 0. The README
(Accuracy) gives the results.

A pixel is bad when its disparity is more than one pixel from the truth. Only
non-occluded pixels count (match not hidden by a nearer plane, not left of the
right image, inside both source images), and an invalid one counts as bad, so
a map cannot pass by giving up on hard pixels. A scene that misses a limit is
printed with MISS and stays in the set, and the run fails only when a scene
cannot be run or a figure cannot be computed.

The floating-point SGM in ``dv/model/float_sgm.py`` is written from the
specification and shares no code with the model. It keeps the algorithm and
drops the fixed-point arithmetic (real positions and samples, a cost blend
without floor or 255 ceiling, unbounded path costs, the real vertex of the
parabola), so its agreement with the model measures what the fixed-point
choices cost. It has no line-cache window, which no accuracy scene needs.
``top_accuracy_ci`` and ``top_accuracy_ci_eight`` check both figures on the
RTL's map of ``dv/tests/cases/accuracy_ci.json`` (a plane and a nearer
full-height box, warped meshes, noise 2, 160x32 at 64 levels). The box spans
the full height because a horizontal depth edge weighs far more in 32 rows
than in a frame.

In four-path mode ``planes_n8_warp_192`` misses the 4% limit by 322 bad pixels.
Three quarters of them lie within 5 pixels of a depth edge, 45% in the row of a
horizontal depth edge and the four below it, and 13% in the top three rows,
where the downward paths have no history. Two thirds are rejected by uniqueness
or the left-right check. No cost blend or P2 table tried (census weights 1 to
15, shifts 1 to 5, flat tables and tables falling from 24 to 96) reaches the
limit, because the intensity step across these edges is hardly larger than
inside a plane (P2 index 0 for 65% of the steps across a vertical depth edge
against 75% overall). The interface specification (Recommended settings) lists
the comparisons, which ``dv/tests/accuracy.py --set`` reruns.

The model's self-check gives 7.6% bad pixels on a slanted plane with a
textureless quarter, an expected failure, because the 4% figure of the
requirements applies to textured scenes.

384-level mode has its own scenes (``dv/tests/cases/accuracy_wide_scenes.json``),
1600x48 pixels wide so that 76% of the pixels see all 384 levels. They cross
four geometries with noise of 2 and 8 and identity and warped meshes, at DMIN
0, and one more scene runs at DMIN 128:

================ ================================================================
geometry         planes, in levels
================ ================================================================
``near_far``     a far plane at about 38 and a near box at about 276 in the same
                 rows, over 35% of the width
``steps``        a far plane at 19 and four boxes at 115, 211, 307 and 376
``slanted_wide`` one plane slanted from 31 to 353 across the width
``near_wall``    one plane at 381
================ ================================================================

The map's field is in 1/8 pixel there, and the metric reads it as it reads the
1/16 field of the other modes. The reference of the 99% figure is the float
SGM with the same coarse pass and guide rule (``float_sgm.coarse_fine``): 2x2
means of the real rectified images, a float 192-level job on them, its integer
winners through the guide rule of the specification, and a fine pass whose
recurrence leaves out the levels outside the predecessor's window. The
agreement with a float SGM over all 384 levels at full resolution
(``float_sgm.run_full_range``) is printed beside it with no limit.
``DEFAULT_START`` is 0 in these runs, the lowest window, because the
specification recommends no value.

Like ``top_accuracy_ci``, ``top_accuracy_ci_384`` checks both figures on the
engine's own map, here of a 384-level job. Its scene
(``dv/tests/cases/accuracy_ci_384.json``) is 1024x16 at DMIN 0 with noise 2
and holds a far plane at about 35 and two full-height boxes at about 230 and
330, so the guide gives window starts 0, 2 and 3 and most of the measured
pixels lie above level 192. The test first checks the guide rows, map,
histogram, CRCs and status against the model bit for bit. It then reads the
1/8-pixel field of the map and checks both figures, with the float SGM of the
same coarse pass and guide rule as the reference of the 99% figure. The
generator prints how many measured pixels lie above level 192 and which window
starts occur, and stops when no measured pixel lies above level 192. The
meshes are identity meshes. With the warped pair of ``accuracy_ci.json`` the
model itself misses the 4% limit on 16-row scenes of this kind by a wide
margin, so such a scene could not pass on a correct engine.

Mutants
-------

``make mutants`` checks that the tests can see a fault. ``dv/mutants/mutants.tsv``
holds 96 one-line faults, each with the test that must fail when it is present.
These are deliberate test bugs, only ever applied to a copy of the tree under
the build folder.

``dv/mutants/draw.py`` lists the statement and condition lines of the units,
without comments, declarations, instance connections, assertions and code under
``ifndef SYNTHESIS``. A line that tests a condition or assigns state, a valid,
ready, credit, count or select is a control line, and any other a data line.
The script draws from each class with ``shuf`` from a seeded source and gives
each line one fault, picked with the same seed from the operators that apply
(``invert_condition``, ``swap_eq_ne``, ``swap_lt_le``, ``swap_and_or``,
``swap_plus_minus``, ``drop_term``, ``constant_by_one``, ``stick_bit`` and
``swap_ternary``). Each draw records its seed and scope in a comment line above
its rows, which were committed before any was run. Later draws take only lines
added or changed since an earlier draw, so that new code gets its share.

======= ====== ========= =======================================================
rows    seed   control,  drawn from
               data
======= ====== ========= =======================================================
1-30    4711   15, 15    every line of the eleven units
31-46   2609   8, 8      the eleven units and ``rtl/common``, without
                         ``rtl/mesh`` and ``cnk_wdma_hist.sv``
48-55   1221   4, 4      ``rtl/mesh`` and ``cnk_wdma_hist.sv``
56-71   5309   8, 8      the twelve units with cnk_rev, lines of eight-path mode
72-74   5203   2, 1      lines of ``rtl/wdma`` changed when the record slots went
75-78   7301   2, 2      lines of ``rtl/rev`` changed when the record buffers
                         moved into the record RAMs
79-80   79     2, 0      lines of ``rtl/rev`` changed when the decoder's pop
                         moved into a flop
81-100  3841   10, 10    lines of the 384-level mode in the units and
                         ``rtl/common``, without ``cnk_post.sv``,
                         ``cnk_rev_sig.sv``, ``rtl/csr`` and ``rtl/top``
======= ====== ========= =======================================================

Rows 60, 62, 63 and 67 left the table with the record slots of cnk_wdma and the
record queues of cnk_rev, because their lines are gone. Rows 64 and 69 were
drawn in the signature block while it was part of rtl/rev. The block has since
moved to ``rtl/common/cnk_beat_sig.sv``, and the rows keep their unit and text
with the new path and line numbers. Row 47 was not drawn.
No draw reached the recurrence of cnk_sgm_path, so a ``swap_plus_minus`` on the
subtraction of the predecessor minimum was added there, with a comment line in
the table, and ``sgm_g3_96x9`` kills it. Each row's test is chosen after the
draw, for the fourth draw the fastest test of the unit's bench that reaches the
line, and for rows 81 to 100 a short fine-pass or coarse-pass test of the
unit's bench (``csr_wide_random_1`` for cnk_safe).

``dv/mutants/run.py`` finds each row's line by its old text within 60 lines of
the recorded number (rows 13, 21 and 30 had their numbers updated). It first
runs every named test without a fault, which must pass. Then for each row it
copies the tree, replaces the line, builds that row's bench alone
(``--top-module tb_<bench>``) and runs the test on the seeds of ``make test``.
A row is killed when its test fails with ``TEST FAILED``, an assertion or the
bench's cycle watchdog. A build error, a wall-clock time-out (four times the
unmutated run plus two minutes), a crash and a missing line never count as
kills. The ``outcome`` column is empty for a row that must be killed, and
``waived``, ``equivalent`` or ``survivor`` with a reason for the others, with at
most two waived. ``make mutants`` fails when a row without an outcome survives,
an equivalence proof does not pass or a row cannot be run. A ``survivor`` is an
open known issue in the README and does not fail the run. The README (Measured
results) gives the result, and ``dv/mutants/results.tsv``, which ``run.py``
writes, holds the outcome of every row in the 2-core CI run of this tree.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A row marked ``equivalent`` is proved by ``dv/mutants/prove.py`` in the way of
mcy, without running mcy. The miter holds the module, or its user where the
proof needs it, and a renamed copy with the fault, drives both from the same
free inputs and arbitrary state, asserts reset in the first cycle and every
output equal from the next, and every other register equal after the first
cycle. Where the mutated register differs after reset, an invariant file in
``dv/mutants/equiv`` relates the copies. Each miter is a 2-induction with
bitwuzla under the limits of ``dv/mutants/equiv/proofs.tsv``, and only a PASS
counts. eqy does not fit, because it starts from any matched state rather than
from reset. Rows 34 and 42 lie in the macro tiling, which only synthesis reads,
and are equivalent because the engine elaborated in the view of ``make synth``
gives the same 1030 modules with and without the fault, which says nothing
about other sizes.

======= ========================= ================================================================
row     miter top                 why no output changes
======= ========================= ================================================================
10      cnk_safe                  ``err_addr_r`` is read only with ``cause_set_r``, and both are
                                  written when a fault is taken
25      ``cnk_desc_head_gate``    ``o_head_ok`` matters only with ``o_head_valid``, and the gate
                                  shows their AND
27      cnk_rdma                  a stream's burst word is read only on a grant
39, 45  cnk_sel_refine,           only a pixel that asks for a fit uses the numerator, and
        cnk_sel_divider           undecided quotient bits never reach the result
43      ``cnk_rwin_groups_gate``  only found entries are used, with drains inside window and row
49      ``cnk_wdma_rows_gate``    see below
54      cnk_wdma_hist             the decode stage holds no pixel at reset
66      cnk_rdma                  the start that activates a stream loads its placement
82, 92  cnk_dsi_guide             the burst count and last-burst length are read only through a
                                  grant, and the start that activates the buffer loads both
96      cnk_dsi_guide_issue_gate  the scheduler reads ``o_ready`` only while it runs, and the
                                  start that ends the stuck state empties the queue
99      cnk_rdma                  a scratch stream's walk flag is read only on a grant
86, 100 cnk_rect_decim_pairs_gate ``pending_valid_r`` feeds only an assertion, and the blend stage
                                  never sends a lone sample
34, 42  cnk_top, synthesis view   synthesis-only tiling code
======= ========================= ================================================================

Rows 25 and 27 fail as miters of the module alone, so the proof is placed at
the user of the output. Without their invariants the induction steps of rows
25, 27, 39 and 45 end as UNKNOWN. Row 49 drops the take stage from ``o_busy``
of cnk_wdma_hist, which cnk_wdma reads only to see that the map is flushed.
Widths are a multiple of 16, so while the last pixel is in the take stage its
row's last burst is still in cnk_wdma_row. ``cnk_wdma_rows_gate.sv`` feeds
cnk_wdma as cnk_csr and cnk_post do (widths a multiple of 16, a free pick
between the two lowest unfinished rows, ``i_rev`` low, record inputs zero), and
its invariants keep both 5-bit pointers of the 24-entry response queue below
24. The proof rests on the width rule of the descriptor check. With gate widths
a multiple of 4 it gives a counterexample (Faults planted in copies), but that
has not been checked again since the record path and the pointer invariants
were added. The miter of row 66 has not been run with a visible fault, and no
such run of row 43 is recorded.

Row 96 sets the guide buffer's ``active_r`` at reset, so a miter of the buffer
alone fails at once on ``o_ready``. ``cnk_dsi_guide_issue_gate.sv`` issues as
cnk_dsi_sched does, only while it runs and only with ``o_ready``, shows
``o_start`` only on an issue, and masks guide beats until the first start after
reset, because cnk_rdma is reset with cnk_dsi. ``cnk_rect_decim_pairs_gate.sv``
ties the pair flag of every sample high, as the blend stage sends it, and holds
the width within ``MIN_WIDTH`` to ``MAX_WIDTH``. Without that bound, and the
invariants of rows 86 and 100 that keep the row RAM address below its depth,
both miters end as UNKNOWN on the RAM's read data, because the two copies read
different undefined words past the end. Row 100 also shows that the
lone-sample branch of cnk_rect_decim cannot be reached in the engine. The gate
of row 96 was run with the fault of row 81 and gives a counterexample at step
1. The other new miters have not been run with a visible fault.

Survivors
~~~~~~~~~

These rows survived the test first named for them.

===== ============== ==================================================================
row   unit           fault and outcome
===== ============== ==================================================================
1     cnk_sgm_path   ``i_valid`` stuck at 1. Waived, because by the input contract of
                     cnk_sgm ``prev_last_r`` is used only by a valid group other than
                     0 and ``best_r`` only after a valid group. ``a_group_sequence``
                     checks the half of that contract the waiver needs
19    cnk_mesh       reset value of ``tail_pairs_minus1_r``. Waived, because it is
                     written at every start and read only into spans pushed after it.
                     A reset miter fails on the helper assertions for ``node_top_r`` and
                     ``node_bottom_r`` of ``u_scan``, not on an output, for a cause not known
12    cnk_mesh       ``<=`` for ``<`` in the right-edge bound. Killed by
                     ``rect_right_edge``, written for it
31    cnk_sgm_pbuf   a clear no longer cancels a write of the same cycle. Killed by
                     ``err_abort_mid_row`` through ``a_clear_drops_write`` only
38    cnk_ram_tiles  the 256x34 shape, used by no RAM of the engine, goes to no macro.
                     Killed by ``ram_tiles``
43    cnk_sel_rwin   a level of 1 for an entry not found. Proved equivalent
48    cnk_mesh_nodes the node store grants the walker served last. Killed by
                     ``rect_random`` through ``a_round_robin`` only
50    cnk_mesh_walk  a walker's count of pairs in flight kept across a clear. Killed by
                     the cycle watchdog of ``rect_clear_inflight`` (64 clears of a
                     1920 x 16 job, each walker meeting pairs in flight at four or more)
71    cnk_dsi        each lane's priming flag set at reset. Survivor, a known issue
91    cnk_dsi_guide  a clear leaves the guide buffer active, so it keeps granting
                     bursts until the next start. Killed by ``dsi_fine_clear_early``,
                     written for it, through the bench's check that no guide grant
                     comes between a clear and the next start
94    cnk_sgm        the left path's neighbour minimum stuck at 1s, a field nothing
                     reads. Survivor, a known issue
97    cnk_sgm        reset value of ``near_r``. Survivor, a known issue
===== ============== ==================================================================

Row 31 writes one stale word after a clear, which no port shows, because the
next job never reads a column before writing it. ``err_abort_mid_row`` and
``err_watchdog_mid_row`` clear a 128 x 16 job six times each, every clear
meeting a write request. A miter would need ghost bits and the cnk_dsi schedule
as assumptions, and none is tried.

Row 43 showed that read_slang takes ``drain_pointer_r[LEVEL_W-1:0]`` of a signed
variable as a signed index, so synthesis read drain entries 128 to 191 as
undefined. cnk_sel_rwin now uses an unsigned net, a search of the RTL found no
other such index, and the ``make synth`` figures include the change.

Row 48 still grants whenever a walker asks, so only the cycle of each position
moves, rates stay within 0.001 samples per cycle and a reset miter cannot pass.
The round robin is a rule of the design, so ``a_round_robin`` of cnk_mesh_nodes
states it: while another walker asks, the walker granted last gets no grant. It
keeps its own copy of the last grant, cleared by reset and clear, and makes no
claim about the first grant after them. It fails in ``rect_random`` with the
row applied, so the kill rests on the assertion and not on the map, and the
product passes it in rect.tests, ``make test-layout`` and the eight-path mesh
tests.

Row 91 passed ``dsi_fine_clear_mid_frame`` even with the new check, because
that clear comes after every guide burst of the 160 x 8 job has been granted.
``dsi_fine_clear_early`` clears a 256 x 16 job at cycle 400, while six of its
eight guide rows are still to be granted.

Rows 94 and 97 lie in cnk_sgm. Row 94 writes 1s into ``near_r[PATH_LEFT].min``,
which nothing reads, because the left path takes its minimum from its own loop.
Row 97 sets ``near_r`` at reset, which the first valid group 0 overwrites before
any read under the cnk_dsi to cnk_sgm contract. A reset miter of cnk_sgm for
row 94 ended with SIGKILL after 13 minutes while Yosys built its model, with
the path buffer RAMs in both copies, so neither row is proved and no miter of
row 97 was tried.

Row 71 shifts each lane's priming entry into its right window during reset and
the cycle after. Both hold unreset data, so the window is one the product could
hold too, and ``dsi_rev_r64_dmin0_w16`` and 18 more dsi tests pass. A reset
miter would need invariants over every window column, and none is tried.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs of ``dv/formal/proofs.tsv``, three at
a time unless ``FORMAL_JOBS`` says otherwise. A harness drives the unit's inputs
freely under its input contract (``assume``) and holds the properties as
immediate assertions, because Yosys takes only those or a clocked
``assert property`` of one expression. Every proof is a full k-induction proof
with smtbmc and bitwuzla, and none is bounded. The run fails when a proof
fails, is undecided, passes its time limit or cannot run, and no proof is
listed as a known failure. The README (Measured results) gives the result.
``dv/process_session.py`` starts sby as the leader of a new session, so that on
a time-out every process left in it gets SIGKILL five seconds after SIGTERM,
and the run reports an error if any outlives that (``--sby-timeout`` tries this
on one proof). Mutant proofs and builds are ended the same way.

Most harnesses use the usual argument for queues, in which one entry, picked by
a free input and carrying a free value, must leave exactly when every entry
ahead of it has left, with its own value. Assertions named ``h_`` are induction
helpers, proved with the properties. Where a unit takes its sizes from the
package, the harness bounds the descriptor.

The scripts of the bank, status, stop, write DMA, record and guide proofs
name units for ``blackbox`` and ``cutpoint -blackbox``, but ``read_slang``
elaborates the design flat, so the names match no module (Yosys warns, for
example ``Selection "cnk_wdma_hist" did not match any module``) and those
units are proved whole. The proofs are therefore of the RTL as it is, with
fewer free values than the scripts suggest.

====================== ================================= ===== =========================================================================
proof                  harness, task                     depth property
====================== ================================= ===== =========================================================================
``fifo_depth4``,       ``cnk_fifo_formal``               4     cnk_fifo loses, duplicates and reorders nothing, with 4 and with 3
``fifo_depth3``                                                entries
``skid``               ``cnk_skid_formal``               3     the same for cnk_skid
``status``             ``cnk_status_formal``             4     with cnk_csr and cnk_safe, every pushed job is queued, running or has
                                                               exactly one status entry with its tag, and no entry is lost
``rdma_drain``         ``cnk_rdma_formal``               4     cnk_rdma is idle only when every issued read ID has its last beat, with
                                                               at most OUTSTANDING bursts open
``wdma_drain``         ``cnk_wdma_formal``               4     cnk_wdma is idle only when every burst has its last W beat and response
``stop_delay``         ``cnk_stop_formal``               8     with cnk_safe and both DMA units, no new AR or AW more than 3 cycles
                                                               after an event, except the one read burst queued behind a stalled AR
``record_order``       ``cnk_record_formal``, ``order``  8     no record read (AR ID 4 or 5) while a record write (AW ID 1) waits for
                                                               its handshake or response or while ``o_rev`` is high, and record writes
                                                               first presented only while ``o_rev`` is high
``guide_order``        ``cnk_record_formal``, ``guide``  8     the same with 384-level jobs, and no guide read (AR ID 4 or 5 in a
                                                               384-level job) in the coarse pass, before cnk_wdma is done in it, or
                                                               while a guide write waits for its handshake or response
``rdma_order``         ``cnk_rdma_order_formal``         4     each read stream's beats return in walk order, one per R beat of its ID
                                                               with its data, only for granted rows
``post_banks``         ``cnk_post_banks_formal``         3     only the row's lane writes a claimed bank, in word order, emitters read
                                                               only words written since the claim, and a bank is released only when no
                                                               emitter will read it again
``post_lr_wait``       ``cnk_post_lr_formal``            4     a lane's left-right wait ends in the cycle after the head pixel's winner
                                                               arrives, at once if no check, or once the head shows, which a head
                                                               still in the pending queue's RAM does within three cycles
``sgm_banks``          ``cnk_sgm_banks_formal``          3     no group bank and no row-minimum RAM of an upper path in cnk_sgm is read
                                                               and written in the same cycle, with any window starts (Path buffer banks)
``sgm_bound_upper``    ``cnk_sgm_bound_formal``,         3     a path cost never exceeds 255 + P2 on an upper path with a free buffer
                       ``upper``
``sgm_bound_fine``     ``cnk_sgm_bound_formal``,         3     the same with the neighbour's word and each boundary level present or
                       ``absent``                              absent at will (window starts of 384-level mode)
``sgm_left_min``       ``cnk_sgm_left_formal``, ``min``  2     the left-path link (Path-cost bound)
``sgm_left_loop``      ``cnk_sgm_left_formal``, ``loop`` 3     the bound on the left path, given the link
``sgm_left_min_fine``  ``cnk_sgm_left_formal``,          2     the left-path link with three groups and the boundary levels that wrap
                       ``min_fine``                            around the slot
``sgm_left_loop_fine`` ``cnk_sgm_left_formal``,          3     the bound on the left path, given that link, with the terms present or
                       ``loop_fine``                           absent at will
====================== ================================= ===== =========================================================================

Parameters and input contracts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The DMA harnesses use OUTSTANDING of 8, the smallest the units accept, and a
read tracker depth of 2. The memory answers only IDs with an open burst, writes
only after both the address and the last beat, and cnk_safe starts and clears
the DMAs only when they are idle. The read order harness answers each ID in
order, interleaves IDs freely, takes any size the descriptor check accepts and
never lowers the row credits during a job. The status harness drives the APB
port freely, names the descriptor check, ECC counters and signatures as cut
points (not applied, as said above), and leaves the sequencer's idle, done and
error inputs free, so an eight-path job can switch passes, or end, in any
cycle. It also asserts that no status is pushed between the passes, that the
forward pass starts only after the reverse pass with both DMA units idle, and
that ``o_rev`` moves only at a start or after a clear.

The stop harness counts as events the R or B handshake of an error response
and the cycles in which the sequencer sees a watchdog expiry or a matching
abort (the APB access phase of the write). The write DMA and stop harnesses
name ``cnk_wdma_row`` and ``cnk_wdma_hist`` as cut points, and the stop harness
also the ECC counters and signatures, none of them applied. The bank harness
takes 16 to 24 pixels and 1 to 12 rows, and names the left-right check, the
median and the row RAMs as cut points, which are not applied either. The
left-right harness takes 16 to 20 pixels and rows 0 to 7 in column order, with
a checked pixel's match inside the row.

Record order
~~~~~~~~~~~~

AXI does not order a read behind a write to the same address, so no record read
may be issued before every record write of the job has its response.
``cnk_record_formal`` holds the sequencer of cnk_safe with both DMA units and
feeds ``o_rev`` back as cnk_top does. It assumes only the reset in the first
cycle and the memory contract of the stop harness for six read and two write
IDs, and everything else, the descriptor included, is free and unbounded. A
record write is open from the first cycle of its AW, and the assertion is on
ARVALID, so it also covers a stalled read. The switch waits for the record
write responses through both the done and the idle flag of cnk_wdma, so a fault
that breaks the order needs two changes (Faults planted in copies). Task
``reach``, a cover run outside ``make formal``, reaches the record write of a
one-row job at step 21, and its cover of a record read after a write response
is still undecided at step 44.

Guide order
~~~~~~~~~~~

The guide of a 384-level job is written in the coarse pass and read in the
fine pass, and the same AXI rule applies. Task ``guide`` of
``cnk_record_formal`` (``GUIDE`` set) feeds ``o_coarse`` back to cnk_rdma and
cnk_wdma, gives cnk_wdma ``o_core_desc`` as cnk_top does, and leaves the guide
credits of cnk_dsi free. The descriptor is free apart from the one rule of the
descriptor check that a 384-level job has no eight paths, so eight-path,
four-path and 384-level jobs meet in one run, and the record properties are
proved again on all of them.

A guide write is a map write (AW ID 0) first presented while ``o_coarse`` is
high, and it is open from that cycle until its response. Responses of one ID
come in order, so while guide writes are open the next map response is taken
to be theirs. A guide read is an AR of ID 4 or 5 in a 384-level job, stalled
or not. Three properties are proved:

* no guide read while a guide write is open,
* no guide read before ``o_done`` of cnk_wdma has been seen in the coarse pass
  of the job,
* no guide read while ``o_coarse`` is high.

As in eight-path jobs, the switch waits for both the done and the idle flag of
cnk_wdma, so the planted fault of the order (Faults planted in copies) changes
both.

Path buffer banks
~~~~~~~~~~~~~~~~~

Each upper path of cnk_sgm reads group bank g at phase g and writes back
seven cycles later, and the row-minimum RAM is read with group 0 and written
13 cycles later, so no RAM is read and written in one cycle whatever the
window starts are. ``cnk_sgm_banks_formal`` holds the whole of cnk_sgm and
asserts this on the request signals of the nine group banks and three
row-minimum RAMs. The slot phase is free at each job start and then counts
0, 1, 2, and a valid group must carry the phase of its cycle. Everything else
on ``i_dsi`` is free in every cycle, including the window start, the lane,
the row and the column, and slots can be empty or cut short. The descriptor
is free, because cnk_sgm takes its fields only at the start. A job starts only
while none runs, as cnk_safe ensures.

The start never selects a bank, so the proof shows that no start pattern can
bring a read and a write together. The helpers state that every group in the
control pipeline carries the phase it came in on.

Path-cost bound
~~~~~~~~~~~~~~~

``a_cost_bound`` of cnk_sgm_path states that a path cost never exceeds
255 + P2. The harnesses hold cnk_sgm_path and cnk_sgm_min unchanged at 64
disparities per group, copy the glue of cnk_sgm (the control pipeline at the
stage offsets of cnk_sgm_pkg, the left-path store, the choice of the lane
minimum), and take the job, slot order and group track from
``cnk_sgm_slots_formal``. Costs, ``P1`` and P2 are free 8-bit inputs, ``GROUPS``
is free from 1 to 3 at each start, and the bound is asserted at one freely
picked disparity. In ``upper`` the predecessor words, the neighbour from the
next group and the row minimum are free, and a free uncorrectable-read flag
turns the check off for the rest of the job, as ``i_bound_check`` does. Task
``absent`` also leaves free which of the neighbour's word, its level 64G - 1
and its level 64G + 64 take part, and the word that phase 0 takes level 64G - 1
from, so it covers every pair of window starts and every way a term can be
left out. Every start is 0 in ``upper``.

The closed loop of the left path gets no induction answer within 10 minutes
from bitwuzla, yices, boolector or abc pdr, so ``cnk_sgm_left_formal`` splits
it at the minimum input of cnk_sgm_path. The link says that for a valid group
off column 0 the minimum at ``i_min`` is at or below the predecessor costs
L(k-1), L(k) and L(k+1) used at the picked disparity k (511 outside the pixel).
Task ``min`` holds cnk_sgm_min and the left-path store with free path costs and
asserts the link, and ``loop`` holds cnk_sgm_path and the store with a free
lane minimum, assumes the link and asserts ``a_cost_bound``. The split is
sound, because ``min`` assumes nothing about the path output or the minimum
and ``loop`` assumes only the link that ``min`` proves.

Tasks ``min_fine`` and ``loop_fine`` (``FREE_PRESENT`` set) cover the left
path in the fine pass. Every job has three groups. The link gains the two
levels that wrap around the slot: level 64G - 1 of the phase-0 group, from
the last cost of the previous pixel's phase-2 word, and level 64G + 64 of the
phase-2 group, from the first cost of the phase-0 word that group 0 of the
slot read. ``loop_fine`` leaves free which of the word and the two boundary
levels take part, as ``absent`` does for an upper path. The phase-0 word above
the last group is overwritten by group 0 of the same pixel one cycle before
that group reaches the minimum stage, so ``min_fine`` checks it against the
lane minimum one stage earlier (``h_wrap_link``).

============================================ ================================================
assumption                                   reason
============================================ ================================================
reset in the first cycle                     the unit is reset before use
a job starts only while none runs and not in cnk_safe starts jobs only from idle, and the
a clear cycle, with ``GROUPS`` 1 to 3        descriptor check rejects other ``GROUPS``
a lane never takes two slots in a row        cnk_dsi gives even slots to lane A, odd to B
``min``, ``loop``: a pixel off column 0      a lane works through a row in column order
follows a pixel of its lane in the same job
``min_fine``, ``loop_fine``: ``GROUPS`` is 3 the fine pass always has three groups
``loop``: the link holds on all three sides  ``min`` proves it
``loop_fine``: the same with the wrapped     ``min_fine`` proves it
levels
``upper``: until an uncorrectable read, the  the path buffer returns what this path wrote for
row minimum with group 0 is at or below      one column of the row above, and an
every predecessor cost and neighbour         uncorrectable read reports the job corrupt
============================================ ================================================

The ``upper`` assumption has no harness of its own. Its part about cnk_sgm_min
is what ``h_lane_min`` of ``min`` proves, but that the path buffer returns the
word and the minimum of the same column is covered by no proof.

Concurrent forms
~~~~~~~~~~~~~~~~

Every property is also written as concurrent SVA in a bind module under
``dv/tb/sva``, so every test that reaches the unit checks it.

======================== ================ ==================================================
bind module              bound into       checks
======================== ================ ==================================================
``cnk_fifo_sva``         every cnk_fifo   count against a model, each entry leaves in turn
``cnk_skid_sva``         every cnk_skid   the same
``cnk_rdma_sva``         cnk_rdma         idle, outstanding limit, walk order, every beat
``cnk_wdma_sva``         cnk_wdma         idle only with every burst answered
``cnk_top_sva``          cnk_top          job and status counts, tags, no late AR or AW, no
                                          record read in the reverse pass
``cnk_record_sva``       cnk_top          ``a_record_read_after_writes``,
                                          ``a_record_write_in_reverse``,
                                          ``a_guide_read_after_writes``,
                                          ``a_guide_read_after_done``,
                                          ``a_no_guide_read_in_coarse``
none                     cnk_sgm_pbuf     ``a_bank_rule`` and ``a_min_rule`` on every path
                                          buffer
``cnk_post_sva``         cnk_post         bank ownership
``cnk_post_lr_sva``      cnk_post_lr      the left-right wait
none                     cnk_sgm_path     ``a_cost_bound`` on every disparity
``cnk_sgm_sva``          cnk_sgm          ``a_min_link`` for every group off column 0
======================== ================ ==================================================

``a_min_link`` checks that the left path's ``i_min`` is at or below the smallest
predecessor cost that the group reads. A minimum that is too low, or from the
wrong pixel but low enough, is left to the scoreboard and to ``a_cost_bound``.
The forms of ``cnk_record_sva`` have run without firing in ``top8_range64``,
``top8_mixed_queue``, ``top8_lat850``, ``top8_lat_random``,
``top8_reset_reverse``, ``top8_reset_forward``, ``err8_bus``,
``err8_bus_lat850``, ``err8_abort``, ``err8_abort_lat850`` and
``err8_watchdog``, and not yet with the other lists. The three guide forms
have run without firing in the 17 tests of top.tests and the 7 of err.tests
whose names contain 384, and not yet with the other lists. The other forms
run with every list of ``make test`` and do not fire.

What the proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

* That winners reach the left-right check at all, which depends on the credits
  between cnk_post, cnk_sel and cnk_dsi, is not proved.
* The stop proof takes watchdog and abort events at the sequencer, not at the
  APB port.
* The record order proof does not show that the forward pass reads the records
  of its own reverse pass. That rests on the record signature and the top
  tests.
* No harness covers a reset of one unit alone, because the units in a harness
  share one reset.
* A fault in the glue of cnk_sgm that the bound harnesses copy (a stage offset,
  the lane that selects the minimum, the path buffer addresses) is left to
  simulation.
* Which neighbour terms take part in a 384-level job is decided in the glue of
  cnk_sgm from the window starts. ``sgm_bound_fine`` and ``sgm_left_loop_fine``
  leave that choice free, and the choice itself is checked only in
  simulation, by the fine-pass cases of sgm.tests and by ``a_near_same``,
  ``a_near_lower``, ``a_near_upper`` and ``a_near_complete`` in cnk_sgm,
  which compare it with ``abs_group``.
* The guide order proof does not show that the fine pass reads the guide
  that its coarse pass wrote. That rests on the guide signature and the top
  tests. The bank proof covers the phase rule at the input of cnk_sgm, not
  that cnk_dsi keeps it, which ``a_phase_rule`` of cnk_sgm checks in
  simulation.
* Of the concurrent forms, only ``a_min_link``, ``a_record_read_after_writes``,
  ``a_guide_read_after_writes`` and ``a_p2_index_steady`` have been run
  against a planted fault.
* The P2 index has no proof. ``a_p2_index_steady`` in cnk_sgm requires every
  group after group 0 to use the same four indices as the group before it, on
  the register that the lookup reads, so it misses a fault in the lookup
  itself. sgm.tests and four top tests with a falling P2 table
  (``top_range128``, ``top_range192``, ``top_mesh_warp``,
  ``top_scene_all_r192``) pass with it.

Faults planted in copies
------------------------

To show that a check can fail, these faults were applied to copies of the tree
under the build folder, outside the make targets. They are deliberate test bugs,
none of them in the product or behind a switch of it.

===================== ============================================================================
check                 fault in the copy, and result
===================== ============================================================================
burst monitor, gaps   tb_top drops ``WVALID`` and ``WREADY`` for one cycle in 61.
                      ``top_outstanding`` and ``top_lat_random`` fail
burst monitor, peaks  no fault. The product before eight-path mode fails ``top_outstanding``
                      with ``+min_outstanding_writes=9``, ``+min_outstanding_reads=17`` or a
                      read latency of 0
``tb_ram_tiles``      a one-bit write mask in ``cnk_ram_2p_tiles`` fails at the 24 x 171 RAM,
                      a read row held at 0 in ``cnk_ram_tiles`` at the 96 x 65 RAM
mutant miters         bmc counterexamples at step 5 for row 25 (``ok_r[result_slot] <= 1'b1``),
                      2 for row 27 (``word_r <= '1`` at start), 8 for row 39 (``numer +
                      1'b1``), 5 for row 45 (``i_numer + 1'b1``), 4 for row 54 (``array_pick_r
                      | 3'b001``), 7 for row 49 with gate widths a multiple of 4, and for row
                      10 ``err_addr_r <= '1`` fails at cycle 3, in a run made before the
                      register equalities moved out of the first-cycle test
netlist comparison    rows 34, 38 and 42, ``MACRO_ADDR_W'(i_addr + 1'b1)`` as the tiling address
                      makes 42 modules differ
formal harnesses      the idle flag of cnk_rdma, the status push of cnk_safe, a late stop, the
                      presence test of the left-right check, the beat word of cnk_rdma, the
                      release and written tests of the row banks. None of those proofs passes
``upper``, ``loop``   mutant row 47. Induction fails on ``a_cost_bound``, and bmc finds it false
                      at step 8 of 12 (``upper``) and 14 of 17 (``loop``)
``min``               cnk_sgm_min takes the pixel minimum from the last group. Induction fails
                      on ``h_tree``, and bmc without helpers finds ``a_min_link`` false at step 13
``cnk_record_formal`` cnk_safe leaves the switch once the read DMA alone is idle. Induction
                      fails on ``h_clear_idle``, and no run from reset was made
``cnk_record_formal`` cnk_rdma enables its record streams in the reverse pass. bmc without
                      helpers finds ``a_no_record_read_in_reverse`` false at step 5
``cnk_record_sva``    cnk_safe leaves the switch with the read DMA alone idle, and cnk_wdma
                      raises done in the coarse pass without waiting for its responses.
                      ``top384_lat850`` stops at ``a_clear_only_when_idle``, and with a high
                      error limit ``a_guide_read_after_writes`` fires as the fine pass reads
                      the guide with 6 of its 8 bursts unanswered
``cnk_record_sva``    cnk_wdma counts a record burst as answered at launch, and cnk_safe
                      leaves the switch with the read DMA alone idle. ``top8_lat850`` stops at
                      ``a_clear_only_when_idle``, and with a high error limit
                      ``a_record_read_after_writes`` fires three cycles after the forward
                      start. ``a_record_write_in_reverse`` has not been run against a fault
``sgm_banks``         the write-back bank taken one stage early. bmc without helpers finds
                      ``a_bank_rule`` false at step 9. A read bank that moves to 1 when a
                      phase-2 group has start 1 is found false at step 9 as well
``guide_order``       cnk_rdma enables its guide streams in the coarse pass. bmc without
                      helpers finds ``a_guide_read_after_done`` and
                      ``a_no_guide_read_in_coarse`` false at step 5
``guide_order``       cnk_safe leaves the switch once the read DMA alone is idle, and
                      cnk_wdma raises done without waiting for its responses. The base case
                      fails on ``h_clear_idle`` at step 6
``loop_fine``         cnk_sgm_path takes level 64G - 1 of the phase-0 group from the previous
                      group instead of ``i_wrap_last``. Induction fails on ``h_best``, and bmc
                      finds it false at step 13. Task ``loop`` still passes
``a_min_link``        the lane minimum from ``group_min_r``. ``sgm_g3_96x9`` fires at row 0,
                      column 1, group 0 (255 above a cost of 94). The minimum from the other
                      lane does not fire, and the scoreboard fails
``a_p2_index_steady`` a later group takes its index a cycle late. ``sgm_g3_full`` fires, and
                      without the assertion the copy fails later on ``o_sgm.sum``
GLS benches           a wrong expected map byte or CRC fails ``tb_gls``, undriven top outputs are
                      reported as Z, and with reset never asserted ``o_irq`` of cnk_csr is unknown.
                      In the 32x2 384-level job on the RTL, one guide word, map word,
                      histogram bin or status word changed in a copy of the expected values
                      fails ``tb_gls`` on that word
===================== ============================================================================

Coverage
--------

``make coverage`` builds a second Verilator binary in ``build/cov`` with
``--coverage-line`` and ``--coverage-user``, runs the ``make test`` list on it
with the same seeds and plusargs, merges the per-test ``coverage.dat`` files
with ``verilator_coverage --write``, and ``dv/coverage/report.py`` checks the
targets and fails when its own sums of the per-test files differ from the
merged file. ``dv/coverage/coverage.vlt`` leaves the testbench out. Verilator
instruments statements and branches, not continuous assignments or
declarations, so the lines counted are a small part of the about 17,900 lines
of RTL.

The targets are 90% of the lines and 90% of the branches of the RTL, after the
exclusions, and every cover point. The README (Measured results) gives the
figures of the current tree. In the last split by unit, an earlier run of 377
tests before eight-path mode, the 2 missed lines were in cnk_cost and the 12
missed branches in rtl/common (5), cnk_cost (4), cnk_sel (2) and cnk_safe (1).

In CI ``.ci/run`` sets ``TEST_COVERAGE=1``, so ``make test`` runs the list
once, on the coverage binary, with the same checks, seeds and known failures,
and ``make coverage`` reports on that run. The plain binary of ``make test``
and ``make perf`` is therefore not built in CI. It differs from the coverage
binary by the counters, the cover point modules and the start-up code at
``-O0``. Without the variable ``make test`` uses the plain binary in
``build/sim`` and ``make coverage`` runs the list itself. A run of the list
deletes ``build/cov/tests/stamp.json`` as it starts and writes it when the
whole list has run, with the SHA-256 of the binary, the lists, every test's
``coverage.dat`` and every file the expected values come from, hashed before
the first test. The report fails, naming the file, when the stamp is missing, a
hashed file has changed, the tests differ from the lists or the run had an
unexpected failure::

   coverage: FAIL reference model file dv/model/cnk_model.py changed after the test run, so the expected values may differ from the ones the tests checked

A change of ``cnk_pkg.sv``, which two generators read, is seen only once the
binary is rebuilt.

The report parses every record ``C '<fields>' <count>`` of Verilator 5.052 and
stops at a line it cannot parse or a type it does not know. A ``line`` point
covers a basic block, whose lines are hit when every point over them is hit. A
``line`` point on an arm of an if or case and a ``branch`` point on an operand
of ``?:`` count as branches, and a ``user`` point, summed over instances, as a
cover point. Note that an ``if`` without an ``else`` has no point for its
untaken side. A generate loop adds every iteration into one point, so a cover
point counted per value (a range, a threshold, an ECC source) sits in a small
module with that value as a parameter.

Exclusions
~~~~~~~~~~

Every exclusion is a row of ``dv/coverage/exclusions.tsv`` with a file pattern
and a line range, a regular expression or the ``ifndef SYNTHESIS`` blocks, its
kind and its reason. The report prints what each row removes and fails on a row
that removes nothing. The counts are from the same earlier run.

=================================== =========== ========= ==========================================
file or point                       where       lines,    reason
                                                branches
=================================== =========== ========= ==========================================
``rtl/*``                           ifndef      71, 87    assertion and cover code with its helper
                                    SYNTHESIS             registers, which synthesis never sees
``rtl/common/cnk_crc32_step.sv``    33-51       14, 8     build_advance runs only at elaboration
``rtl/common/cnk_crc32_step.sv``    56-78       15, 16    build_rewind_table, the same
``rtl/common/cnk_secded_enc.sv``    15-25       8, 0      build_row_masks, the same
``rtl/common/cnk_secded_dec.sv``    20-28       7, 0      build_columns, the same
``rtl/common/cnk_ram_tiles.sv``     48-61       7, 28     tiles_of and best_shape, the same
``rtl/common/cnk_ram_2p_tiles.sv``  33-46       7, 6      tiles_of and best_shape, the same
``refine.c_den_zero``               point                 unreachable, because with both neighbours
                                                          of k* valid the tie rule makes
                                                          S(k* - 1) > S(k*) and S(k* + 1) >= S(k*),
                                                          so den is at least 1
``ecc.g_source[4]``, both points    points                source 4 belongs to cnk_sel, which holds
                                                          no RAM and ties its ECC events to zero
=================================== =========== ========= ==========================================

No test covers the sub-pixel rule for den = 0, which cannot occur.

Cover points
~~~~~~~~~~~~

The test plan's cover points are cover properties in ``dv/coverage/cnk_cover.sv``,
bound into the units for the coverage build only, except the wait of both lanes
at a row end at the end of the assertions of cnk_post, which no port shows, and
``c_third_row_waits`` at the end of cnk_wdma. Counts are added over every
instance, and ``make coverage`` fails when a point that is not excluded has a
count of zero. Besides the points below, there are points for k* at 63, 64, 127
and 128, sub-pixel offsets -8, 0 and +8, a median that changes its centre, a
bad descriptor, a push refused by a full queue, a refused eight-path
descriptor, priming at each range and a full record buffer per lane.

=================================== ====================================================================
point                               reached by, and notes
=================================== ====================================================================
output codes, 15 points             valid with a nonzero field and codes 8 to 11, at each range
den = 0, both neighbours valid      excluded
uniqueness reject and pass          the pass with a second cost
left-right failure per threshold    ``LR_THRESH`` 0 to 3
events by job phase, 12 points      four causes in each phase, read and write by ``err_phase_``
ECC flips by source                 single and double for every source but 4 at the top, source 1 by
                                    ``err_ecc_rect_r``, and the lane RAMs of source 5 in the post bench
                                    (``post_lane_ecc_double_bits``)
reset in traffic, then access       ``top_reset_mid``
both lanes wait at a row end        ``c_lr_wait_row_end_both_lanes``, 24 times by
                                    ``top_feat_lr_stall_row_end``, which must hit it
a new row waits on held rows        ``wdma_row_pileup_s1`` and ``wdma_row_pileup_s2``
eight-path events, 12 points        four causes in the reverse pass, at the switch and in the forward
                                    pass, at the switch by ``err8_switch`` and ``err8_switch_read``
switch waits for reads              ``err8_switch_read``
``REC_MISMATCH`` in a status        the ``top8_damage_`` tests
pixel held for its record, per lane lane B at the top by ``err8_watchdog_lat850`` only
fine-pass window start, 4 points    starts 0 to 3 at the input of cnk_sgm, 1 to 3 in 9 to 11 tests,
                                    ``top384_windows`` among them
no common group, per path           left, up-left, up and up-right, each in 8 or 9 tests,
                                    ``top384_windows`` and three ``top384_damage_`` tests among them
default start                       ``top384_textureless``, ``top384_mesh_outside`` and 13 other tests
switch waits for guide writes       every 384-level test
guide buffer full, per lane         18 and 19 tests, ``top384_windows`` among them
pixel held for its guide, per lane  ``top384_guide_wait`` only
384-level events, 12 points         four causes in the coarse pass, at the switch and in the fine pass,
                                    at the switch by ``err384_switch`` and ``err384_switch_read``
clean end of a 384-level job        every 384-level test but ``err384_switch_read``
=================================== ====================================================================

The job phase of an event is taken when the sequencer sees it. A job is
read-only until its first AW is presented, in the read and write phase while a
read burst is also outstanding or presented, and in its last write burst from
the AW of the burst that ends the histogram until the cycle after its response,
so an event between two source row reads counts as write only. A lane waits at
its row end when its left-right check holds a pixel of the row's last R
columns, whose winner comes only as the row ends, and holding the last pixel
alone is never seen. No test or cover point counts idle slots at row starts.

The eight-path points take the pass from the sequencer of cnk_safe, and the
switch is the wait for both DMA units after the last record response with the
clear cycle after it. An error at the switch always comes from a read that no
pixel needed. The points for a full record buffer and a pixel held for its
record are written against the ports of cnk_rev and the AR channel, because the
storage that the plan named is gone. A buffer is full when the lane's record
reads have used every burst granted by ``o_rec_allowed`` while bursts are left,
which is normal in a wide forward pass, and a pixel is held when every issue
condition of cnk_dsi holds but the record credit.

The 384-level points count the fine pass by ``COARSE_FINE`` of the core
descriptor, and the events by pass from the sequencer of cnk_safe, as the
eight-path points do, with the eight-path ones now limited to eight-path
jobs. A window start is counted once per pixel, with group 0 of its slot. Two
neighbours share no group when their starts are three apart (0 and 3),
compared where the recurrence of cnk_sgm takes the neighbour's start, and a
path that starts at the pixel has no neighbour. The default start is counted
when the rule order of ``cnk_post_guide`` finds no valid tap, a pixel is held
for its guide when every issue condition of the scheduler but the guide holds,
and a guide buffer is full when it holds 32 beats. A clean end is a status
push of a 384-level job with cause ``OK`` and ``CORRUPT`` clear.

The sequencer never waits at the switch for guide writes, because cnk_wdma
reports the coarse pass done only once every guide burst has its response.
So the point for that wait sits in cnk_wdma and counts the cycles of the
coarse pass in which every guide burst has gone out and a response is still
owed, which is what holds the switch back. For the same reason an error at
the switch always comes from a read. The error response of the last guide
burst reaches the sequencer a cycle before the done, so ``err384_bus``
counts it in the coarse pass. The register bench runs the pass sequence of
the mode on a stand-in datapath, so ``report.py`` counts the 384-level
event points in the runs of ``tb_top`` only.

The guide of a lane normally arrives long before its first pixel, because
the pixel needs mesh and image reads first and a burst of the guide covers
256 pixels of the lane. ``top384_guide_wait`` therefore runs the jobs of
``top384_min_size`` with a read latency drawn from 0 to 850 cycles per burst,
with memory seed 642. Of the seeds 601 to 642 tried on the engine, lane A
waited in eight and lane B in four, and both only in 642.
``err384_switch_read`` maps output row y to source row y / 4 in two 32x128
jobs, with 850 cycles of read latency and 10 of write latency. cnk_rect still
allows 64 rows past its window base, whose last step comes near the end of the
coarse pass, so some reads of unused rows are still out after the last guide
response. The failing rows, 48 (SLVERR) and 60 (DECERR), were picked by
trying rows on the engine. Rows 44 to 52 of the first job and 57 to 62 of the
second gave the event at the switch, and rows 55 and 63 already gave it in the
fine pass. As with the
eight-path switch tests, a change of the coarse pass timing can move these
hits, and ``make coverage`` then fails on the point.

The register bench reaches every switch event only with a stand-in datapath,
so two tests hit the engine's switch points. ``err8_switch`` runs copies of a
32x4 eight-path job with watchdog limits from eight cycles before the end of
its reverse pass to two after it, and aborted after a wait from their start
that is 16 to 1 cycles shorter than that reverse pass, each sweep twice. ``err8_switch_read`` maps output row y to source row
61 + 2y in a 16x80 job, so rows 0 to 60 are read last and return after the last
record response at 850 cycles of latency, with SLVERR, then DECERR. The hits
depend on the timing of the reverse pass, and a change that moves them off the
switch makes ``make coverage`` fail.

Synthesis timing
----------------

``make timing-<unit>`` synthesizes one unit on ASAP7 with its RAMs as black
boxes and times it in OpenSTA at the slow corner against the 2353 ps clock.
It passes when every report is written, OpenSTA logs no error and the worst
setup slack is 0 or more. ``make synth`` applies the same rule to the linked
netlists of the whole engine, which is the only timing of the paths between
units, and it also fails when a unit is missing from the top netlist or a
report lacks its figures. A slack figure that does not parse fails, and so
does a slack that prints as -0.0. Hold is not part of either rule, because
neither netlist has a clock tree.

Gate-level simulation
---------------------

``make gls`` simulates the netlists that ``make synth`` leaves in
``build/synth`` (or ``SYNTH_DIR``), ``top/cnk_top.v`` with the twelve resized
unit netlists ``<unit>/cnk_<unit>_repaired.v``, in Icarus with the Verilog
models of five ASAP7 RVT libraries (AO, OA, SIMPLE, INVBUF and SEQ, whose only
flop here is ``DFFHQx4``), ``empty.v`` and the macro models of
``dv/tb/macros``. The cell flops are UDPs that start at X, and Icarus ignores
the specify blocks, so the simulation has zero delay. No routed netlist has
been simulated. The run fails when a netlist, a model or a tool is missing,
when a cell type has no model, or when a step exceeds its ``ulimit -v`` cap
(``GLS_MEM_KB``, 19,000,000 KB, for the build of the whole netlist,
``GLS_RUN_MEM_KB``, 9,500,000 KB, for each run on it and for cnk_dsi alone,
``GLS_SMALL_MEM_KB``, 3,500,000 KB, for the rest). A step whose cap exceeds
``MemAvailable`` in ``/proc/meminfo`` is not started and counts as failed. The
memory is read only as a step starts, so a layout that grows during the step
can still run the machine out of memory. The build of the whole netlist needs
17.4 GB and each run on it 6.9 GB, so the build cannot share the 24 GB build
machine with a layout in detailed route.

Icarus links a cell output that drives one bit of a vector wire as a part
select, and folding these selects takes time in the square of the wire's
width. With the 384-column windows of cnk_dsi (internal wires of 23,808 bits)
the build of the whole netlist was still elaborating after an hour. Before the
build ``dv/gls/split_wires.py`` therefore copies each unit netlist with every
internal wire of 256 bits or more declared as one escaped scalar per bit
(``\name[5]``), with the same connections, and the copies are what Icarus
reads. Ports keep their vectors, and a wire used other than bit by bit stays
whole. cnk_dsi alone then builds in 48 s.

``dv/gls/tb_gls.sv`` has its own APB requester and AXI memory (in-order
answers, 20 cycles of latency, 80% random ready), because the top-level
testbench uses internal nets and DPI-C. The same bench and vectors first run on
the RTL in Verilator, so that a failure on the netlist cannot come from the
bench or the generator. It checks two things:

* Reset from X. ``i_rst_n`` is held low for one rising edge, the least a
  synchronous reset can need, since the specification gives no minimum. Up to
  64 cycles after the release the control ports (``o_apb_pready``,
  ``o_apb_pslverr``, ``o_irq``, the AXI valids and readies) must be 0 or 1, and
  at the end of reset ``o_apb_pready``, every AXI valid and ready and ``o_irq``
  must be low. An X or Z port is reported with its first cycle and duration.
* Three jobs. ``dv/tests/gen_top.py --case gls`` makes the smallest job the
  specification allows (16x1 pixels, 64 levels from 0), ``--case gls_eight``
  the smallest eight-path job that spans a row pair (16x2, 64 levels, both
  passes through its scratch region) and ``--case gls_coarse`` the smallest
  384-level job (32x2, DMIN 0). Its coarse pass writes one guide row of 16
  guide pixels to the scratch region and its fine pass reads it back. The
  bench compares the status word with its mismatch bits, the error address,
  the CRCs and every map, guide and histogram word with the model's. Expected
  rows lie in the expected image at the stride of their region. The records
  of the eight-path job are not compared word for word, only through the
  record mismatch bit of the status word.

The RTL step of ``make gls`` gave these cycle counts on the RTL of this tree,
and the netlist of this tree matched them. They run from the start of the
simulation, so they include the reset cycle and the 64 cycles of the X check.

============================ ================== ==================================
job                          cycles on the RTL  cycles on the netlist of this tree
============================ ================== ==================================
16x1, 64 levels              502                502
16x2, 64 levels, eight-path  968                968
32x2, 384 levels             994                994
============================ ================== ==================================

Every pixel of a 32-wide job gets window start 0, because a coarse row of 16
pixels has no valid level above 30. The netlist run of the 384-level job
therefore takes the guide through both passes but never moves a window, which
only the RTL tests do.

``make gls`` also resets every unit netlist from X alone, with a bench that
``dv/gls/unit_bench.py`` writes from its ports. Every other input is X during
reset and 0 after it, and the control outputs that ``dv/gls/run.sh`` names for
the unit (a valid inside a bundle is the top bit of its packed struct) must be
known in each of the 64 cycles after reset. Other unknown outputs are noted,
such as the unreset descriptor at the head of the cnk_csr queue. This check
assumes that the other units' outputs are known after reset, which only the
whole-netlist run shows, and it does not reach control that depends on RAM
data. The README (Measured results) gives the results of the ``make gls`` run
on the netlists of this tree. The control outputs of cnk_sel, cnk_sgm and
cnk_dsi are the valid bits of their bundles, which ``run.sh`` names as the top
bit of each lane's struct (``o_rwin/2``), taken from the port width.

Icarus is used because Verilator 5.052 simulates the flop model with a race.
Three ``DFFHQx4`` in a chain, instantiated last to first, all take the new input
on the first edge, while the 77 combinational cell types agree with Icarus for
every input. The race is the likely cause of a cnk_csr netlist that never
raises ``o_head_valid`` in Verilator, whose build of the whole netlist would
also need about 30 GB.

CI run
------

``.ci/run`` runs ``make lint test elab mutants coverage formal`` in a clean
clone with an empty HOME. It installs ``make``, ``g++``, ``git``, ``ccache``
and ``python3`` with apt when they are missing, and NumPy and pytest into
``build/venv``, because Debian's system Python refuses pip installs. Verilator,
``verilator_coverage``, slang, Yosys, sby and bitwuzla are expected in the
machine image, and the run stops when one is missing. ``.ci/run`` does not
install them. The README gives the wall times of the command. The all-core
run had the machine to itself.
The 2-core run was pinned while ``make gls``, ``make timing``, ``make perf``,
``make accuracy``, three layouts and several floorplans used the other six
cores. Its steps, from the file times of that run, took these times:

============================================= =================
step, 2 cores                                 wall time
============================================= =================
``make lint`` and ``make test-layout``        about 75 s
coverage binary build                         about 420 s
the test list on the coverage binary          about 1570 s
``make elab``                                 about 210 s
``make mutants``                              1460 s
coverage report                               48 s
``make formal``                               151 s
============================================= =================
