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

Everything runs in one Verilator build. The root module ``cnk_tb`` holds the
top-level testbench and every unit bench, and a bench runs only when its
``+bench=`` plusarg selects it, so CI compiles the 64-wide datapath once.
Every run starts from random initial state (``+verilator+rand+reset+2``, RAM
models filled with random words) with the concurrent assertions enabled.

Reference model
---------------

``dv/model/cnk_model.py`` is vectorised with NumPy, so a 1920x32 job at 192
levels takes a few seconds. ``dv/model/test_model.py`` compares it with a
separate scalar implementation written with plain loops (rectification, cost
volume, every path, selection with every feature on, right-view winners, every
stage of whole eight-path jobs), with the CRC-32 check value, with known shifts
and constant disparities, and with both sides of every descriptor limit. One
case of that self-check is an expected failure (Accuracy). Test inputs are made
at test time from fixed seeds by ``dv/model/cnk_inputs.py``, and scenes by
``dv/model/scenes.py`` from the parameters in ``dv/tests/cases``.

Testbench components
--------------------

================================== =============================================
component                          role
================================== =============================================
``cnk_axi_mem``                    AXI4 memory with latency of 0 to 850 cycles,
                                   random backpressure on every channel from a
                                   fixed seed, SLVERR and DECERR by address
                                   range, W beats before their AW, damage of the
                                   scratch region between the passes, and
                                   protocol checks (stable valid and payload,
                                   burst length, 4 KB and 256-byte crossings,
                                   WLAST)
``cnk_axi_burst_monitor``          gap-free W bursts and peak outstanding bursts,
                                   on the engine's side of the channel holds
                                   (AXI burst rules)
``cnk_apb_host``                   APB4 requester that runs the C test sequences
                                   through DPI-C, so they use the driver in sw/
                                   unchanged
``cnk_ram_1p``, ``cnk_ram_2p``     RAM models with random power-up contents and
                                   a ``flip_bit`` task for error injection
``dv/tb/macros``                   models of the ASAP7 macros, read only by the
                                   tiling bench (Macro models and the tiling
                                   bench)
``dv/run_tests.py``                runs the lists of dv/tests, each line a name,
                                   a generator command and the plusargs, and
                                   prints ``tests: N passed, N failed``
================================== =============================================

The top-level testbench is not a pure port-level bench. It observes five
internal nets of cnk_top (start, descriptor, queue pop, status push and status
entry), and the ECC tests flip bits through fixed instance paths of the RAM
models, so a change of hierarchy needs the bench changed with it.

Test lists
----------

Each unit list runs the bench of its name (``tb_csr`` for csr.tests), and the
last six lists run ``tb_top``. Every top-level test compares the map,
histogram, CRCs and status with the model.

======================= ========================================================
list                    what it checks
======================= ========================================================
common.tests            SECDED at 64, 72 and 128 bits, ECC RAM latency and events,
                        FIFO, skid buffer and CRC-32 against bit-serial references
csr.tests               register map, both queues, interrupt, error log, stop and
                        idle, descriptor check with the scratch rules, abort,
                        watchdog, drain time-out, reset in mid-traffic, events in
                        either pass and at the switch of a two-pass job
rdma.tests, wdma.tests  burst shapes, credits, ordering, 24 bursts outstanding at
                        850 cycles of latency, every byte at its address, error
                        addresses, stop and drain, the histogram with a corrected
                        error in its RAM, reset, reverse row order, record streams
                        with random credits, record bursts from both lanes, errors
                        on record beats
rect.tests              positions, bounds and pixels for identity, shifted,
                        rotated, zooming, barrel and outside meshes, sampling rate,
                        ECC errors in the line cache and node RAM, clears and reset
                        in mid-job, 64 clears that meet node pairs in flight, every
                        case again in the reverse pass (``_rev``), window cases
dsi.tests               cost volume and invalid mask, left-edge priming, slot
                        schedule, credits, the reverse pass at every range and at
                        DMIN 0 to 3 and its limit, record credits, both passes
sgm.tests               path sums with random empty slots and full slots, all
                        ranges, widths 16 to 1920, ECC correction in the path buffer
sel.tests               winners, codes, uniqueness, confidence, sub-pixel offsets
                        and right-view winners with order and deadline, from
                        crafted sums (group boundaries, offsets of -8 and +8, ties,
                        narrow rows), 12-bit sums above 2047, the margin of 4095
post.tests              cnk_sel with cnk_post: every feature combination,
                        ``LR_THRESH`` 0 to 3, median at heights 1 and 2 and width
                        16, code priority, ties, row order, credits, long output
                        stalls, ECC errors in the row array
ram_tiles.tests         macro tilings on the macro models
rev.tests               records of corner and random sums at each range, expanded
                        sums and signature sums against the model's record
                        functions, bursts started on every phase of the record RAM
                        reads, bit flips in a record RAM, four-path pass-through,
                        and against a model of cnk_wdma's side of the burst
                        interface with random takes and pops: a full ring that
                        holds the credits back, takes and pops at full rate, a
                        clear with a taken burst half sent, record beats back to
                        back while the decoder reads
safe.tests              ECC counters of every source, up to 63 events of one source
                        in a cycle, saturation, clears that meet new events
top.tests               ranges, minimum disparities, sizes, meshes, latency and
                        backpressure, queued jobs, a zooming mesh followed by a job
                        at 850 cycles, reset in mid-frame, each feature alone and
                        all five at each range, left-right waits against long
                        AWREADY and WREADY stalls, outstanding bursts, the scene
                        tests and the eight-path jobs (``top8_``)
err.tests               error responses, watchdog, abort, drain time-out, ECC
                        injection and random event campaigns, each followed by a
                        bit-exact job, watchdog limits one cycle apart, refused
                        descriptors queued behind a running job, events at 850
                        cycles, the eight-path events (``err8_``)
phase.tests             SLVERR, DECERR, watchdog and abort while reads and writes
                        overlap and in the last write burst, also with a job queued
perf.tests              1920x32 and 1920x64 strips at 192 levels, 1920x32 with all
                        features at each range, an eight-path 1920x32 strip, all at
                        200 cycles of latency with random backpressure
accuracy.tests          one 160x32 scene in four-path and eight-path mode (Accuracy)
spec.tests              register and same-cycle rules at the top
======================= ========================================================

``dv/tests/perf.py`` derives the frame rates from the perf strips. The post
bench draws its gaps, stalls and error positions from its own xorshift
generator, seeded by ``+seed``, because every RAM model fills itself from
``$urandom`` at power-up and a RAM added to any bench would shift a shared
stream. With ``+min_burst`` the first output stall of a job is held until both
lanes run out of credits or pixels, so a long drain is placed rather than left
to chance. With the median on, the post benches accept one to three ECC events
per injected error, because the number of reads of a row word depends on where
the row meets the others.

``make test-layout`` builds ``tb_rect`` alone at the layout width of 512 and
runs ``dv/tests/layout.list``, the 49 cases of rect.tests that are at most 512
wide, and ``make test`` runs it first. The line cache address of cnk_rect
depends on the bank depth, and an error there at 512 is invisible to lint and
to the elaboration check.

A failing test that is not yet fixed is named in
``dv/tests/known_failures.txt`` and in the known issues of the README, and it
does not fail the run. No test is listed today.

Eight-path tests
----------------

The eight-path tests compare the map, histogram, status, CRCs and every record
in the scratch region with the model. On every eight-path job the top bench
also checks the traffic of the two passes. In the reverse pass image and mesh
rows come in decreasing order and no record is read. Each record burst is
written once, whole, on ID 1, and no record read is issued before the last
record write response. The memory model can damage the scratch region after a
given number of record write responses, and it fails the test if a record read
arrives first.

====================== =========================================================
requirement            tests
====================== =========================================================
ranges and sizes       ``top8_range64``, ``top8_range128``, ``top8_range192``,
                       ``top8_dmin_limit``, ``top8_width16``, ``top8_width48``,
                       ``top8_width1920``, ``top8_height1``, ``top8_height2``,
                       ``top8_height_odd``
features               ``top8_feat_none``, ``top8_feat_subpix``,
                       ``top8_feat_unique``, ``top8_feat_lr``,
                       ``top8_feat_median``, ``top8_feat_conf``,
                       ``top8_feat_all``
mixed queue            ``top8_mixed_queue`` (four-path and eight-path jobs queued
                       four deep), ``top8_scratch_ignored`` (a four-path job
                       whose scratch fields break every rule)
latency and R timing   ``top8_lat850``, ``top8_lat_random``,
                       ``top8_lat0_backpressure``, ``top8_r_timing`` (record
                       bursts back to back at random times), and ``rev_beats_*``
meshes                 ``top8_mesh_outside``, ``top8_mesh_stepback`` (the
                       generator stops unless the passes flag different pixels)
record damage          ``top8_damage_swap_beats``, ``top8_damage_move_burst``,
                       ``top8_damage_flip_one``, ``top8_damage_flip_two``, each
                       ending with ``CORRUPT`` and ``REC_MISMATCH``
events                 ``err8_bus`` and ``err8_bus_lat850`` (SLVERR and DECERR
                       on an image read, a record write, the last record burst,
                       a record read and a map write, with a refused eight-path
                       descriptor between them), ``err8_watchdog``,
                       ``err8_watchdog_lat850``, ``err8_abort`` and
                       ``err8_abort_lat850``, with events in each pass and
                       while the last record responses are held, and
                       ``err8_switch`` (watchdog and abort sweeps across the
                       switch) and ``err8_switch_read`` (SLVERR and DECERR on
                       reads still out when the last record is answered), one
                       status each, the next job bit-exact and started within
                       4,000 cycles
record RAM ECC         ``err8_ecc_rec_a``, ``err8_ecc_rec_b`` (single and double
                       flips in the record RAM of each lane, on a word written
                       in the reverse pass), ``rev_ecc_single`` and
                       ``rev_ecc_double`` (flips on a record the decoder reads)
descriptor checks      ``top8_bad_desc`` (one descriptor per scratch rule) and
                       the 61 eight-path cases of ``csr_desc_check``
reset in each pass     ``top8_reset_reverse``, ``top8_reset_forward`` (with the
                       memory model, then an APB access in the first cycle)
rate                   ``top_perf_8path_1920x32``, at most 6.4 cycles per pixel
bursts outstanding     ``top8_outstanding_850`` (24 read and 24 write bursts at
                       850 cycles of latency, a known failure on writes, AXI
                       burst rules)
accuracy               ``top_accuracy_ci_eight``
====================== =========================================================

The damage generator asks the model whether each damage it picks changes the
record signature, and stops if one does not. A plain sum of record CRCs cannot
see a burst of equal records moved to the next row, so the signature adds the
squares of the CRCs (Design review).

Specification coverage
----------------------

The table maps the rules of the interface specification to the tests that
check them. A test is listed only where it compares the behaviour with the
model or with a value that the specification gives. "Every top test" means the
port monitor of tb_top, which checks the bus rules, the job and status counts
and the stop after an event, together with the burst monitor. The benches of
csr.tests and safe.tests run cnk_csr and cnk_safe against a stand-in datapath.

============================================ ===================================
rule                                         tests and notes
============================================ ===================================
PREADY in every access phase, no wait state  every top test, csr_reset
PSLVERR only on a full push or empty pop     csr_regmap (no register access
                                             gets PSLVERR), csr_queue,
                                             spec_regs, spec_meet
unmapped addresses read 0, ignore writes     csr_regmap, twelve addresses among
                                             them 0xFFC and gaps of every block
writes to read-only registers ignored        csr_regmap, every read-only
                                             register and ECC_CORR_2
PSTRB on register fields                     csr_regmap, seven registers and a
                                             W1C write without strobes. A
                                             write-only register written with no
                                             strobe is not checked
PPROT and PADDR bits 1:0 ignored             spec_regs, with PPROT 7 throughout
AXI burst shape and attribute fields         every top test, rdma and wdma tests
IDs, order per ID, stable valid and payload  every top test, with WSTRB all ones
                                             and RREADY and BREADY high
24 read and 24 write bursts outstanding      rdma and wdma tests,
                                             top8_outstanding_850 (a known
                                             failure on writes). top_outstanding
                                             and top_outstanding_lat_random
                                             require eight (AXI burst rules)
AWVALID and WVALID for complete bursts       every top test, gap-free W burst
                                             only (AXI burst rules)
outputs in reset, first access after it      every top test, top_reset_mid,
                                             top_reset_idle, csr_reset
reset values of every register               spec_regs (after a job, a corrected
                                             ECC error, a refused descriptor and
                                             set enables), csr_reset,
                                             top_reset_mid
engine reset alone by the safe sequence      top_reset_idle, err_stop_reset,
                                             spec_regs
ID, VERSION and FEATURES                     csr_regmap, every top test
RW fields and masks                          csr_regmap (all ones, a pattern,
                                             zero)
P2 byte order in D_P2_n                      every bit-exact top test, with
                                             random descending tables
STATUS fields                                csr_stop, csr_queue, csr_queue_jobs,
                                             csr_drain_timeout, top_reset_idle,
                                             err_stop_reset. IDLE is checked
                                             against the outstanding
                                             transactions whenever tb_top polls
IRQ_STATUS write-one-to-clear                csr_regmap, spec_regs
write-only registers read 0, write acts      csr_regmap, spec_regs (ABORT,
                                             ERR_CLEAR, ECC_CLEAR, D_PUSH and
                                             S_POP, pushes and pops of data 0)
D_PUSH keeps the staging registers           spec_regs, a second push that
                                             rewrites only the tag and bases
status registers show the queue head         every top test, csr_queue,
                                             spec_regs (all six read 0 when
                                             empty)
S_CYCLES                                     every top test, from queue pop to
                                             status push with one cycle of
                                             tolerance, because the
                                             specification does not say whether
                                             the pop cycle counts
error log, first entry kept                  csr_irq_errlog, csr_queue, every err
                                             and phase test
ECC counters, granules, saturation           safe_ecc_burst_1, safe_ecc_burst_2,
                                             safe_ecc_saturate, err_ecc_*. At
                                             the top a count between the flips
                                             and the reads of the flipped words
                                             is accepted
ECC_CLEAR                                    safe tests, err_ecc_*,
                                             csr_irq_errlog
interrupt bits                               csr_queue, csr_irq_errlog,
                                             err_drain_timeout, every err test,
                                             spec_regs, spec_meet
o_irq is the OR of enabled set bits          csr_irq_errlog, spec_regs, every
                                             top test at its end, and
                                             spec_irq_fatal, which enables FATAL
                                             alone, holds o_irq low through
                                             DONE, ECC, ERROR and OVERFLOW and
                                             high from two cycles after the
                                             drain time-out status until FATAL
                                             is cleared
descriptor limits, both sides                csr_desc_check, top_bad_desc,
                                             top8_bad_desc, err_campaign_feat_*,
                                             verdicts from the model. The
                                             feature enables cannot fail in this
                                             build, which implements all five
refused descriptor: no transfer, zero CRCs   top_bad_desc, csr_queue
overlapping regions, one status              spec_overlap (map over the job's
                                             own left image, histogram inside
                                             the map)
memory layout                                every bit-exact top test, strides
                                             with random gaps and fill
rows read once in order, histogram last      every top test
datapath, map format, histogram, CRCs        unit tests, every bit-exact top test
codes 8 to 11, order, zero field             sel and post tests, top_feat_*,
                                             top_scene_*, a cover point per code
                                             and range
the five features                            sel and post tests, top_feat_*,
                                             top_scene_* (Feature tests on
                                             scenes)
when a descriptor is taken                   csr_queue, csr_queue_jobs,
                                             csr_stop, csr_drain_timeout
one status per job, nothing outstanding      every top test, cnk_status_formal
SLVERR and DECERR, first failing address     err_rd_*, err_wr_*, err_phase_bus,
                                             err_campaign_*
WATCHDOG and its event cycle                 err_watchdog, err_watchdog_sweep
                                             (limits from a reference job's
                                             S_CYCLES), err_phase_watchdog,
                                             csr_watchdog
ABORT, DRAIN_TIMEOUT, NOT_STARTED            err_abort, err_abort_aw_hold,
                                             err_drain_timeout, csr_abort,
                                             csr_drain_timeout
kill in mid-row, then narrower and wider     err_abort_mid_row,
                                             err_watchdog_mid_row, six events
                                             each with no memory latency
first event sets the cause, ABORTED later    csr_irq_errlog, csr_watchdog,
                                             csr_abort, err_abort
CORRUPT on a double error, job goes on       err_ecc_*, csr_irq_errlog
abort of another tag or while idle ignored   err_abort, csr_abort,
                                             spec_abort_idle (both queues empty,
                                             a status waiting, tags behind STOP,
                                             every interrupt enabled, o_irq held
                                             low)
the drain after an event                     every err and phase test,
                                             cnk_stop_formal. No new burst after
                                             3 cycles, every burst completed,
                                             status within 4,000 cycles at 850
                                             cycles of latency
next queued job within 4,000 cycles          every err and phase test (Restart
                                             after an event)
drain time-out, halt, NOT_STARTED            err_drain_timeout, csr_drain_timeout
same cycle: queue and log accesses           spec_meet, for D_PUSH into a full
                                             queue and a take, S_POP of an empty
                                             queue and a status push, an
                                             IRQ_STATUS clear and a new DONE or
                                             ERROR event, ERR_CLEAR and a new
                                             error entry
same cycle: ECC_CLEAR and a new event        safe_ecc_burst_1, safe_ecc_burst_2
same cycle: ABORT and the completion         err_abort_race (-2 to +3, +5 and +8
                                             cycles from the last response),
                                             csr_abort
same cycle: ABORT and a take of its tag      csr_abort, spec_abort_take (Abort
                                             around the take)
same cycle: CTRL.STOP while a job runs       csr_stop
3.2 cycles per pixel, 1920x32, 192 levels    top_perf_1920x32,
                                             top_perf_feat_1920x32
============================================ ===================================

``spec_meet`` places each access on the cycle of a queue pop or a status push
and takes the expected outcome from their order on the nets of cnk_top. For the
status rules it holds failing descriptors behind ``CTRL.STOP``, releases STOP
and makes the access 0 to 15 cycles later, one trial per delay. A released
descriptor can be taken in the next cycle, which no APB access can meet, so for
a push into a full queue the entries wait behind a running job and ``D_PUSH`` is
written every other cycle until one is taken. Each rule fails when no trial
meets its event.

Abort around the take
~~~~~~~~~~~~~~~~~~~~~

``spec_abort_take`` writes ``ABORT`` with the tag of a job queued behind a
running one, from two cycles before to three cycles after that job is taken.
The take is the queue pop on the nets of cnk_top, which no port shows. The
running job's write responses are held and released so that its status push
and the take after it land on known cycles. The first of ten trials finds the
distance from the last response to the take, and the others aim at offsets -2
to +3. The specification gives the take cycle as the cycle in which the job
starts, so an abort in the cycle of the start net, one cycle after the pop,
counts as written while the job runs.

Up to and including the take the abort must be ignored, and the job must end OK
with the model's CRCs and map. After it the job must end with cause ``ABORT``
and ``ABORTED`` set, within the drain limit, with nothing outstanding and no AR
or AW after the event bound. The job before must end OK in every trial, and the
test fails unless offsets -1, 0 and +1 are each reached. In ``make test`` the
take comes two cycles after the previous status push, and each of those three
offsets is reached twice.

AXI burst rules
~~~~~~~~~~~~~~~

The specification raises ``awvalid`` and ``wvalid`` only for a burst whose data
is complete in the engine, and the ports show only part of that. Once a beat
has been taken nothing can hold the next one back, so ``cnk_axi_burst_monitor``
fails the test when ``WVALID`` is low in any cycle from the first beat's
handshake to the ``WLAST`` handshake, whatever ``WREADY`` does. Before the first
handshake the rule that a raised valid stays high applies.

The specification gives no bound from an AW to its first W beat, so that time
is printed and not checked. The engine presents the beat 1 to 3 cycles after its
AW in top.tests, err.tests, phase.tests and spec.tests. The monitor also counts
bursts whose first beat is taken before their AW. No test shows the engine
doing this, so only the wdma bench, which feeds W beats ahead of their AW on
purpose, covers that path of the memory model.

A read burst is outstanding from its AR handshake to its last R handshake, and
a write burst from its AW handshake to its B handshake. The monitor prints both
peaks at the end of every top test, and ``+min_outstanding_reads=N`` or
``+min_outstanding_writes=N`` fails the test when a peak stays below N. Every
top test also prints, per side, the peak and the mix of IDs in its first cycle,
the peak of each ID alone, the cycles in which AxVALID waited for AxREADY and,
for reads, the peak while a record read was outstanding. Two tests require
eight of each, the requirements' figure:

=============================== ============= =========================================
test                            job           memory
=============================== ============= =========================================
``top_outstanding``             16x128, 64    850 cycles, 85% ready
``top_outstanding_lat_random``  16x96, 64     400 to 850 cycles, 70% ready
=============================== ============= =========================================

The map is 16 pixels wide because a wide map writes too slowly. At three cycles
per pixel a 1920-pixel row gives one 16-beat burst about every 384 cycles, so
no more than three fit into 850 cycles of latency, while a 16-pixel row gives a
two-beat burst about every 130 cycles. Reads need no special shape, because the
line caches ask for up to 64 rows of each image as a job starts.

``top8_outstanding_850`` requires the specification's 24 bursts each way. It
runs the 1920x32 eight-path job of ``top_perf_8path_1920x32`` at 192 levels,
from the same generator seed, with 850 cycles of latency on reads and writes
and every ready at 100%, bit-exact like every top-level test. With this memory
every AR and AW is taken in the cycle it is presented, so a peak below 24
comes from the engine. The ports cannot show whether a burst was missing
because its consumer had no room or because its data did not exist yet, and
the peaks of each ID help to tell.

====== ======================================== ======================================= ======
side   peak                                     peak of each ID                         waits
====== ======================================== ======================================= ======
read   24, also with record reads outstanding   14, 13, 4, 4, 12 and 13 on IDs 0 to 5   0
write  19                                       7 on ID 0, 19 on ID 1                   0
====== ======================================== ======================================= ======

The test fails on the write side and is a known issue. The reverse pass makes
a 16-beat record burst about every 48 cycles, and each burst stays
outstanding for its beats and the 850 cycles of latency, so about 18 are in
flight. No credit limit is reached. On a copy of the memory model with a
higher latency limit, outside the make targets, the same job reached exactly
24 write bursts with 1,200 and with 1,500 cycles of write latency, bit-exact,
and never more. The read check fails when the same vectors ask for 25. At 850
cycles the job takes 6.45 cycles per output pixel (``top8_outstanding_850`` in
``make test``). The 6.4 limit of the specification applies under the
conditions of Performance, so it is not checked there.

Restart after an event
~~~~~~~~~~~~~~~~~~~~~~

With ``+err_checks`` tb_top measures the time from every event that has a job
queued behind it to the start of that job, and fails when it passes
``EVENT_TO_NEXT_START_LIMIT`` (4,000 cycles). The count starts at the event
cycle of the specification, or for a refused descriptor at its take, and ends at
the next start net, one cycle after the queue pop. A refused descriptor never
starts, so when the next descriptor is refused we count to its pop. Note that
the status check counts a watchdog expiry from the start net, so its
event-to-status figure for the watchdog is one cycle short.

An event is measured only when the specification lets the engine take the next
descriptor at once, that is with a descriptor queued, STOP clear, room in the
status queue and the engine not halted, all followed from the APB writes at the
port. Other events are logged as not measured with their reason. A test also
fails when the bound passes with no start, or when a measured event still waits
at its end. Each event prints a line such as this one::

   NEXT_START tag=16 cause=1 next=17 started event_to_take=120 event_to_start=121

Each test ends with a ``NEXT_START SUMMARY`` line of the count, the longest time
and the limit. The README gives the longest time over the ``err_`` and ``err8_``
tests of ``make test``. In the four-path ``err_`` tests, after an event with a
drain the pop came 2 cycles after the status push and the start 3 cycles after
it.

Macro models and the tiling bench
---------------------------------

In synthesis (``CNK_RAM_MACROS``) every RAM above 4,096 bits is tiled onto ASAP7
macros by ``cnk_ram_tiles`` or ``cnk_ram_2p_tiles``. The platform's Verilog
models do not serve, because the fakeregfile models compile in neither Icarus
nor Verilator and the fakeram7 models OR the write data into the stored word.
We keep our own in ``dv/tb/macros``, one module per macro of
``syn/fakeram7_bb.sv`` with the same name and pins, around the shared
``cnk_fakeram_model`` and ``cnk_fakeregfile_model``, which compile in Verilator
and in Icarus (``iverilog -g2012``). The liberty files give pin
directions, the rising clock edge and the read and write groups, but no
polarity and no value for a read during a write, so the models take these:

=========================== ===================================== ======================================
behaviour                   fakeram7 (single port)                fakeregfile (1R1W)
=========================== ===================================== ======================================
clock                       ``clk``, rising                       ``rclk`` and ``wclk``, rising
enables                     ``ce_in``, ``we_in``, active high     ``ren_in``, ``wen_in``, active high
write                       whole word                            bits whose ``wmask_in`` bit is set
read                        word on ``rd_out`` after the edge,    word on ``rdata_out`` after the edge,
                            held until the next enabled edge      held until the next read
output on a write           X                                     unchanged, a read of the written word
                                                                  returns the old word
initial contents            none (X in Icarus, random in          none
                            Verilator)
unknown enable or address   X on the output, and X in every word  as fakeram7, per port
                            when it could be a write
=========================== ===================================== ======================================

``CNK_RAM_MACROS`` switches every RAM of the engine at once, and the other
benches need the behavioural models and ``flip_bit``, so ``tb_ram_tiles``
instantiates the two tiling modules directly. Each RAM is written at every
address, then gets 4,000 cycles of random traffic (45% reads and 35% writes on
a single port, a read and a write at 50% each on two ports, never to the same
word in one cycle because ``cnk_ram_2p`` leaves that undefined). Every read is
compared in the next cycle with an array model, and the macro each tiling picks
is checked against a table worked out apart from the RTL with the same
footprint rule. All RAMs run at once, in about 8,100 cycles.

================================= =========== =================== =======
RAM                               depth x     macro               rows x
                                  width                           columns
================================= =========== =================== =======
cnk_sgm path buffer bank          1920 x 702  fakeram7_2048x39    1 x 18
the same at 512 (``sgm_bank``)    512 x 702   fakeram7_256x256    2 x 3
cnk_rect line cache bank          1920 x 156  fakeram7_2048x39    1 x 4
cnk_post disparity rows, granule  1920 x 39   fakeram7_2048x39    1 x 1
cnk_sgm row minimum               1920 x 14   fakeram7_2048x39    1 x 1
cnk_cost line buffer slot         240 x 80    fakeram7_256x32     1 x 3
cnk_mesh node rows                64 x 156    fakeram7_64x28      1 x 6
cnk_wdma histogram bins           64 x 156    fakeregfile_64x64   1 x 3
other shape                       4096 x 40   fakeram7_2048x39    2 x 2
other shape                       512 x 385   fakeram7_256x256    2 x 2
other shape                       160 x 103   fakeram7_128x64     2 x 2
other shape                       512 x 69    fakeram7_256x32     2 x 3
other shape                       300 x 65    fakeram7_256x34     2 x 2
other shape                       160 x 35    fakeram7_64x21      3 x 2
other shape                       96 x 65     fakeram7_64x25      2 x 3
other shape                       160 x 76    fakeram7_64x28      3 x 3
other two-port shape              160 x 65    fakeregfile_128x64  2 x 2
other two-port shape              24 x 171    fakeregfile_32x46   1 x 4
================================= =========== =================== =======

Widths include the SECDED check bits, as elaborated for ``cnk_top`` at 1920.
The footprint rule never picks fakeram7_64x256, because a tiling of
fakeram7_64x28 is smaller at every size, so the bench runs that model on its
own. The two smaller fakeregfile shapes can only get one row of macros. The
bench does not reach the macro branch of ``cnk_ram_1p`` and ``cnk_ram_2p``
themselves (the 4,096-bit threshold and their port connections), and it cannot
show X, because Verilator has two states. How far the models match the real
macros rests on the liberty files alone.

Feature tests on scenes
-----------------------

On random texture a feature can pass a test while it hardly acts, because
uniqueness rejects most pixels of some jobs and confidence sits at level 7. The
``top_scene_`` tests run each feature alone, and all five, on scenes from the
accuracy generator at each range, with floors on how many pixels each feature
acts on in the model's map for the test's own inputs. ``gen_top.py`` prints
every count with its floor and stops when a count is below it, so the test
fails before it is simulated. The RTL map is then compared bit for bit.

The scenes in ``dv/tests/cases/feature_scenes.json`` are 256x16 pixels with the
texture of the accuracy set, crossing two geometries with noise 2 and 8,
identity and warped meshes, and the three ranges (64 levels from ``DMIN`` 16,
128 from 4, 192 from 0). ``depth`` is a slanted background with a nearer
full-height box and a nearest box, and the right camera cannot see a strip left
of each box. ``flatbox`` is a slanted textured plane behind a textureless box,
whose minima are flat. The settings are the specification's recommended ones,
copied into ``SCENE_SETTINGS`` so that the floors stay with the values they
were measured at, and the changes and floors of each test are in
``SCENE_CASES``. Every floor is half of the model's count, so a change that
halves what a feature does fails the test.

======================== =======================================================
count                    pixels counted
======================== =======================================================
``unique_rejects``       pixels with code ``UNIQUE``
``unique_passes``        pixels with a match that the test kept (codes 0 to 7
                         and ``LR``)
``lr_fails``             pixels with code ``LR``
``lr_passes``            valid pixels with the check enabled
``median_changes``       valid pixels whose disparity the median changed
``fits``                 valid pixels with k* - 1 and k* + 1 both valid
``offset_each``          the smallest count over the 17 offsets among the fits
``level_each``           the smallest count over the eight confidence levels
======================== =======================================================

The generator recomputes the offsets from the model's sums with the formula of
the specification and stops unless they equal the model's. Offsets of -8 and +8
give the same fraction field, which is why the counts use the model's offsets
and not the map. It also prints ``fits_den_zero``, 0 in every job (Exclusions).

Below are the model's counts, with floors in parentheses. For fits the smallest
offset bin follows a slash. All 18 maps are bit-exact in ``make test``.

=========================== ======================= ============ ================================
test                        scene                   change       counts (floors)
=========================== ======================= ============ ================================
``top_scene_subpix_r64``    ``depth_n2_warp_64``    none         fits 3476 (1738) / 38 (19)
``top_scene_subpix_r128``   ``depth_n2_warp_128``   none         fits 3685 (1842) / 33 (16)
``top_scene_subpix_r192``   ``depth_n2_id_192``     none         fits 3943 (1971) / 63 (31)
``top_scene_unique_r64``    ``flatbox_n8_warp_64``  UNIQ_RATIO 3 rejects 948 (474), passes 2725 (1362)
``top_scene_unique_r128``   ``flatbox_n8_warp_128`` UNIQ_RATIO 2 rejects 983 (491), passes 2934 (1467)
``top_scene_unique_r192``   ``flatbox_n8_warp_192`` none         rejects 716 (358), passes 3301 (1650)
``top_scene_lr_r64``        ``depth_n8_warp_64``    none         fails 851 (425), passes 2822 (1411)
``top_scene_lr_r128``       ``depth_n8_id_128``     LR_THRESH 0  fails 1113 (556), passes 2919 (1459)
``top_scene_lr_r192``       ``depth_n8_warp_192``   LR_THRESH 2  fails 1763 (881), passes 2254 (1127)
``top_scene_median_r64``    ``depth_n8_warp_64``    none         changes 428 (214)
``top_scene_median_r128``   ``depth_n8_warp_128``   none         changes 492 (246)
``top_scene_median_r192``   ``depth_n8_warp_192``   none         changes 593 (296)
``top_scene_conf_r64``      ``flatbox_n2_warp_64``  CONF_SHIFT 4 smallest level 91 (45), levels 514
                                                                 373 209 150 120 91 98 2118
``top_scene_conf_r128``     ``flatbox_n2_id_128``   CONF_SHIFT 5 smallest level 179 (89), levels 1290
                                                                 247 184 179 201 229 242 1460
``top_scene_conf_r192``     ``flatbox_n2_warp_192`` CONF_SHIFT 3 smallest level 170 (85), levels 452
                                                                 399 348 299 254 184 170 1911
``top_scene_all_r64``       ``depth_n8_warp_64``    CONF_SHIFT 5 rejects 309 (154), passes 3364
                                                                 (1682), fails 635 (317), passes
                                                                 2729 (1364), changes 1190 (595),
                                                                 fits 2700 (1350) / 45 (22),
                                                                 smallest level 109 (54)
``top_scene_all_r128``      ``depth_n8_warp_128``   CONF_SHIFT 5 rejects 391 (195), passes 3526
                                                                 (1763), fails 1032 (516), passes
                                                                 2494 (1247), changes 1023 (511),
                                                                 fits 2470 (1235) / 31 (15),
                                                                 smallest level 73 (36)
``top_scene_all_r192``      ``depth_n8_warp_192``   CONF_SHIFT 5 rejects 546 (273), passes 3471
                                                                 (1735), fails 1304 (652), passes
                                                                 2167 (1083), changes 829 (414),
                                                                 fits 2142 (1071) / 13 (6),
                                                                 smallest level 84 (42)
=========================== ======================= ============ ================================

The all-feature tests use ``CONF_SHIFT`` 5 because at the recommended 2 nearly
every valid pixel of these scenes is at level 7, and uniqueness removes the
small margins that would give levels 0 and 1. About half of the uniqueness
rejects of ``top_scene_unique_r64`` lie in the textureless box, and half to two
thirds of the left-right fails lie on occluded pixels. At 192 levels the pixels
left of column 191 search a shortened range, so these jobs also cover the
left-edge invalid disparities with every feature on.

Older all-feature jobs
~~~~~~~~~~~~~~~~~~~~~~

The older all-feature jobs run on random texture and carry floors in
``EXISTING_FLOORS`` of the generator, by case and seed. A count gets a floor of
half its value when the model's count is at least 50 (at least 2 in every
offset or level bin), and a case with floors run at another seed stops the
generator. The counts below that rule have no floor, so these jobs do not show
those features acting:

=============================== ================================================
test                            without a floor
=============================== ================================================
``top_feat_all``                confidence levels 0 to 2 never occur
``top_feat_all_r128``           17 left-right fails (uniqueness rejects 1504 of
                                2095 pixels with a match), offset +7 once, only
                                confidence level 7
``top_feat_all_r192``           confidence levels 0 and 1 never occur
``top_feat_all_1920``           only confidence levels 6 and 7 occur
``top_feat_queue``              job 65 has only confidence levels 6 and 7, and
                                job 69 (16x4) has no count of 50
``top_feat_dmin_limit``         job 75 has 41 left-right fails, 19 median changes
                                and missing offsets, job 76 has 25 median
                                changes and offset +8 once, both only level 7,
                                and job 77 has 41 uniqueness rejects
``top_feat_mesh_outside``       job 62 never has offset -8 and has +8 once, job
                                63 (64x8) stays below 50 in rejects, fails and
                                median changes and misses offsets and levels
``top_feat_lr_stall``           only confidence level 7 occurs
``top_feat_lr_stall_row_end``   uniqueness at ratio 1 rejects 13,355 of 13,433
                                pixels with a match, leaving 7 left-right fails,
                                no median change, 57 fits and only level 7
``top_perf_feat_1920x32``       confidence levels 0 to 3 and 5 never occur
``top_perf_feat_1920x32_r128``  only confidence level 7 occurs
=============================== ================================================

``top_feat_all_r64``, ``top_feat_ties`` (job 57) and
``top_perf_feat_1920x32_r64`` have a floor on every count. The one-feature
tests ``top_feat_<feature>`` and ``top_feat_<feature>_r<levels>`` have no
floors, but each checks that its feature changes at least one pixel. Their
printed counts show uniqueness, the left-right check, the median and the fit
acting on 75 pixels or more, and every offset and level occurring, except in
``top_feat_conf_r192``, where levels 4 and 5 never occur and 3 and 6 once.

Accuracy
--------

``make accuracy`` runs the bit-exact model with all five features and the
recommended settings over 36 synthetic scenes of 640x120 pixels, and one more
outside the target set, in four-path and in eight-path mode. Each scene is a set
of textured planes with known disparity, rendered into both source images so
that rectification through each camera's mesh gives the intended pair, with
Gaussian noise added. The set crosses three geometries (one fronto-parallel
plane, one slanted plane, four planes at different depths with occlusion
edges), noise of 2 and 8 grey levels on a texture of about 16 grey levels
standard deviation, identity and warped meshes, and ranges of 64 levels from 8,
128 from 0 and 192 from 0. The extra scene is a textureless box in front of a
textured plane. The README (Accuracy) gives the results.

A pixel is bad when its disparity is more than one pixel from the truth. Only
non-occluded pixels count, that is pixels whose match is not hidden by a nearer
plane, not left of the right image and inside both source images. A
non-occluded pixel marked invalid counts as bad, so a map cannot pass by giving
up on hard pixels. The valid share and the bad share among valid pixels are
printed too. A scene that misses a limit is printed with MISS and stays in the
set, and the run fails only when a scene cannot be run or a figure cannot be
computed.

The floating-point SGM in ``dv/model/float_sgm.py`` is written from the
specification and shares no code with the model. It keeps the algorithm
(census and SAD, the paths with P1 and the P2 table, the lowest-disparity tie
rule, uniqueness, left-right check, median) and drops the fixed-point
arithmetic. Positions and samples are real, the cost blend has no floor and no
255 ceiling, path costs are unbounded, and the sub-pixel offset is the real
vertex of the parabola. Its agreement with the model
therefore measures what the fixed-point choices cost. It has no line-cache
window, which no accuracy scene needs.

``top_accuracy_ci`` and ``top_accuracy_ci_eight`` in ``make test`` run one scene
of ``dv/tests/cases/accuracy_ci.json`` (a background plane and a nearer
full-height box, warped meshes, noise 2) through the RTL at 160x32 and 64
levels, compare the map with the model, then read it back from the memory model
and check both figures against the same limits. The box spans the full height
because a horizontal depth edge weighs far more in 32 rows than in a frame.

In four-path mode ``planes_n8_warp_192`` misses the limit with 4.57% (limit 4%),
322 bad pixels too many. Three quarters of them lie within 5 pixels of a depth
edge, 45% in the row of a horizontal depth edge and the four below it, and 13%
in the top three rows, where the downward paths have no history. Two thirds are
rejected by uniqueness or the left-right check. The best of 32 settings of the
cost blend and the P2 table (census weights 1 to 15, shifts 1 to 5, flat tables
and tables falling from 24 to 96) also gave 4.57%, and a flat table of 56 gave
4.60%. The table cannot single out these edges, because the intensity step
across them is hardly larger than inside a plane (P2 index 0 for 65% of the
steps across a vertical depth edge against 75% overall). ``P1`` of 8 or 16 or ``LR_THRESH`` 2 gave 4.55% to 4.70%,
and uniqueness off gave 4.28%. Such settings are run with the ``--set`` option
of ``dv/tests/accuracy.py``.

The model's self-check gives 7.6% bad pixels on a slanted plane with a
textureless quarter. It is marked as an expected failure, because the 4% figure
of the requirements applies to textured scenes.

Mutants
-------

``make mutants`` checks that the tests can see a fault. ``dv/mutants/mutants.tsv``
holds 74 one-line faults, each with the test that must fail when it is present.
These are deliberate test bugs, only ever applied to a copy of the tree under
the build folder.

``dv/mutants/draw.py`` lists the statement and condition lines of the units,
without comments, declarations, instance connections, assertions and code under
``ifndef SYNTHESIS``. A line that tests a condition or assigns state, a valid,
ready, credit, count or select is a control line, and any other a data line.
The script draws from each class with ``shuf`` from a seeded source and gives
each line one fault, picked with the same seed from the operators that apply:

=========================== ===============================================
operator                    example
=========================== ===============================================
``invert_condition``        ``if (pix_fire)`` becomes ``if (!(pix_fire))``
``swap_eq_ne``              ``==`` and ``!=``
``swap_lt_le``              ``<`` and ``<=``, ``>`` and ``>=``
``swap_and_or``             ``&&`` and ``||``, ``&`` and ``|``
``swap_plus_minus``         ``+`` and ``-``
``drop_term``               ``a && b`` becomes ``a``
``constant_by_one``         ``1'b0`` becomes ``1'b1``, ``COL_W'(2)`` becomes ``COL_W'(3)``
``stick_bit``               an operand, or ``'0``, replaced by a constant
``swap_ternary``            ``c ? a : b`` becomes ``c ? b : a``
=========================== ===============================================

Each draw records its seed and scope in a comment line above its rows, and its
rows were committed before any was run. Later draws take only lines added or
changed since an earlier draw, so that new code gets its share.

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
======= ====== ========= =======================================================

Rows 60, 62 and 67 (cnk_wdma_rec) and row 63 (cnk_rev) left the table with the
record slots of cnk_wdma and the record queues of cnk_rev, because their lines
are gone. Rows 72 to 74 are killed by ``wdma_rec_basic_s1`` (an offer never
taken, a wrong W record beat, ``a_offer_captured``) and rows 75 to 78 by
``rev_corner_g1`` (a wrong beat, the cycle watchdog, ``a_two_open_bursts`` and
the port check of the forward pass).

Row 47 was not drawn. No draw reached the recurrence of cnk_sgm_path, so one
fault from the operator list (``swap_plus_minus`` on the subtraction of the
predecessor minimum) was added there, and a comment line in the table says so.
``sgm_g3_96x9`` kills it. The script does not pick the tests. Each row's test is
chosen after the draw and written into the table, for the fourth draw the
fastest test of the unit's bench that reaches the line. Rows leave the table
only when their fault does not build or their line is gone, and later draws
only add rows.

``dv/mutants/run.py`` finds each row's line by its old text within 60 lines of
the recorded number. When a line moves far and the same text sits nearer the
number, the number in the table must be updated, as it was for rows 13, 21 and
30. The runner builds every bench in the table once without a fault and runs
each named test, which must pass. Then for each row it copies the tree, replaces
the line, builds that row's bench alone (``--top-module tb_<bench>``) and runs
the test with ``dv/run_tests.py`` on the seeds of ``make test``.

A row is killed when its test fails with ``TEST FAILED``, an assertion or the
bench's cycle watchdog. A build error, a wall-clock time-out (four times the
unmutated run plus two minutes), a crash and a missing line are reported as
such and never count as kills. The ``outcome`` column is empty for a row that
its test must kill, and ``waived``, ``equivalent`` or ``survivor`` for the
others, each with its reason. At most two rows may be waived. ``make mutants``
fails when a row without an outcome survives, when an equivalence proof does
not pass, or when a row cannot be run. A
``survivor`` row is an open known issue in the README and does not fail the
run. The result of the whole table is in the README (Measured results).
``dv/mutants/results.tsv``, written by ``run.py``, holds an older run of rows 1
to 47.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A row marked ``equivalent`` is proved by ``dv/mutants/prove.py`` in the way of
mcy, without running mcy. It applies the fault to a renamed copy of the module
and, when the proof needs the module's user, renames the modules above it and
points their instances at the copy. The miter drives both copies from the same
free inputs and the same arbitrary state. Reset is asserted in the first cycle,
and from the next cycle every output is asserted equal. Every register other
than the mutated one is asserted equal in every cycle, outside the first-cycle
test, so that induction closes. Where the mutated register differs after reset,
an invariant file in ``dv/mutants/equiv`` relates the two copies. Its
expressions are asserted like the outputs, so sby proves them in the same run.
Registers that the fault changes without reaching an output are listed as
``unequal`` and covered by the invariants. Where a continuous assignment is
mutated, the table names the register it feeds. sby runs each miter with the
mode, engine, depth and limit of ``dv/mutants/equiv/proofs.tsv``, and only a
PASS counts.

eqy does not fit these faults, because it starts both designs from any matched
state rather than from reset. Rows 34 and 42 lie in the macro tiling, which only
synthesis reads. ``prove.py`` elaborates the whole engine with Yosys and
read_slang in the view of ``make synth`` (``SYNTHESIS`` and ``CNK_RAM_MACROS``
defined, fakeram black boxes, hierarchy kept) with and without the fault, and
compares the netlists module by module without source positions. Those rows
are equivalent when all 1030 modules are the same, which says nothing about
other sizes.

Every miter proof below is a 2-induction with bitwuzla. The times of rows 10,
25, 27, 39, 43 and 45 and of the netlist rows are from ``make mutants`` as
``results.tsv`` records them, and those of rows 49, 54 and 66 from ``run.py
--only`` runs.

======= ========================= ============ ==========================================
row     miter top                 result       why no output changes, and the invariants
======= ========================= ============ ==========================================
10      cnk_safe                  PASS, 10 s   the reset value of ``err_addr_r`` is
                                               never read, because it is read only with
                                               ``cause_set_r`` and both are written when
                                               a fault is taken
25      ``cnk_desc_head_gate``    PASS, 7 s    ``o_head_ok`` of cnk_csr_desc_queue matters
                                               only with ``o_head_valid``, the gate shows
                                               their AND, and ``ok_r`` of checked slots
                                               agrees
27      cnk_rdma                  PASS, 6 s    a stream's burst word is read only on a
                                               grant, and ``word_r`` of active streams
                                               agrees
39      cnk_sel_refine            PASS, 1 s    only a pixel that asks for a fit uses the
                                               numerator and divider stages
43      ``cnk_rwin_groups_gate``  PASS, 27 s   only found entries are used, with drains
                                               inside the window and the row
45      cnk_sel_divider           PASS, 1 s    undecided quotient bits never reach the
                                               result
49      ``cnk_wdma_rows_gate``    PASS, 140 s  see below
54      cnk_wdma_hist             PASS, 101 s  the decode stage holds no pixel at reset,
                                               and picks and forwarded words that a valid
                                               pixel uses agree
66      cnk_rdma                  PASS, 16 s   the start that activates a stream loads
                                               its placement and addresses
34, 42  cnk_top, ``make synth``   same 1030    synthesis-only tiling code
        view                      modules,
                                  20 s, 10 s
======= ========================= ============ ==========================================

For rows 25 and 27 a miter of the mutated module alone fails in the first cycle
after reset, because the register drives an output that matters only while its
valid is asserted, so the proof is placed at the user of that output. Without
their invariants the induction steps of rows 25, 27, 39 and 45 end as UNKNOWN.
Row 54 needs three more invariants on the original copy alone, which tie each
pick to the valid bit of the stage it points at.

Row 49 drops the take stage from ``o_busy`` of cnk_wdma_hist, which cnk_wdma
reads only in its test that the map is flushed. Widths are a multiple of 16, so
the job's last counted pixel ends its row on a beat, and while it is in the
take stage the row's last burst is still in a handover register of
cnk_wdma_row. The gate ``dv/mutants/equiv/cnk_wdma_rows_gate.sv`` feeds cnk_wdma
as cnk_csr and cnk_post do. It holds the descriptor between starts, with a width
that is a multiple of 16 and a height of at least one, sends each row in column
order while a free input picks between the two lowest unfinished rows
(Chinook-SGM architecture, the cnk_post to cnk_wdma interface), holds ``i_rev``
low and ties the record inputs to zero. The invariants tie the pixels in the
input skid to the gate's row cursors and ``rows_done_r``, place a pixel in the
take stage with its row's last burst or an undone row, and keep both pointers
of the 24-entry response queue (``u_response_addr``) below 24, because its
5-bit pointers can name no entry. The proof rests on the width rule of the
descriptor check. With gate widths a multiple of 4 the row's own fault gives a
counterexample (Faults planted in copies), but that check has not been repeated
since the record path and the pointer invariants were added. The miter of row
66 has not been run with a visible fault, and no such run of row 43 is
recorded.

Survivors
~~~~~~~~~

These rows survived the test first named for them.

===== ============== ==========================================================
row   unit           fault and outcome
===== ============== ==========================================================
1     cnk_sgm_path   the load enable ``i_valid`` stuck at 1. Waived, because
                     ``prev_last_r`` is used only by a valid group other than 0
                     and ``best_r`` only in the cycle after a valid group, by
                     the input contract of cnk_sgm. ``a_group_sequence`` checks
                     the half of that contract the waiver needs
19    cnk_mesh       the reset value of ``tail_pairs_minus1_r``. Waived,
                     because the register is written at every start and read
                     only into spans pushed after it. A reset miter fails on the
                     helper assertions for ``node_top_r`` and ``node_bottom_r``
                     of ``u_scan``, not on an output, for a cause not known
12    cnk_mesh       ``<=`` for ``<`` in the right-edge bound. Killed by
                     ``rect_right_edge`` with the ``edge`` mesh, written for it
31    cnk_sgm_pbuf   a clear no longer cancels a write of the same cycle.
                     Killed by ``err_abort_mid_row`` through
                     ``a_clear_drops_write`` only
38    cnk_ram_tiles  the 256x34 shape test negated. Killed by ``ram_tiles``,
                     whose 300 x 65 RAM uses that shape
43    cnk_sel_rwin   a level of 1 for an entry not found. Proved equivalent
48    cnk_mesh_nodes the node store grants the walker served last. Killed by
                     ``rect_random`` through ``a_round_robin`` only
50    cnk_mesh_walk  the count of pairs in flight kept across a clear. Killed by
                     the cycle watchdog of ``rect_clear_inflight``
71    cnk_dsi        each lane's priming flag set at reset. Survivor, a known
                     issue
===== ============== ==========================================================

Row 31 writes one stale word after a clear. No port shows it, because the next
job's first row never reads the buffer and every later row reads only columns
that the row before wrote. ``err_abort_mid_row`` and ``err_watchdog_mid_row``
each clear a 128 x 16 job at 192 levels in mid-row six times (an ``ABORT`` 1,700
to 4,000 cycles after the start, or a watchdog limit of half the reference
length plus 0 to 290 cycles), with every clear meeting a write request, and
then run a 64-wide and a 256-wide job. The kill rests on
``a_clear_drops_write`` (no bank write pending in the cycle after a clear). A
miter would need ghost bits for the words written since the last clear and the
cnk_dsi schedule as assumptions, which ``a_group_sequence`` and
``a_group_follows`` check in simulation, and none is tried.

Row 38 sends a RAM of the 256x34 shape to no macro, leaving its read data
undriven, and no RAM of the engine at 1920 uses that shape. The mesh node RAM
moves to that branch under the fault and still works, because a
fakeram7_256x34 holds every word and bit of a fakeram7_64x28.

Row 43 showed that read_slang takes ``drain_pointer_r[LEVEL_W-1:0]`` as a signed
index when the variable is of a signed type, so the reads of drain entries 128
to 191 were elaborated as undefined. Verilator reads a part-select as unsigned,
as the language defines it, so only synthesis was affected. cnk_sel_rwin now
reads the drain window through an unsigned net, and a search of the RTL found
no other part-select of a signed vector used as an index. The ``make synth``
figures in Chinook-SGM architecture (Synthesis and layout) include that change.

Row 48 still grants whenever a walker asks, and a walker asks only while one of
its four span places is free, so every position keeps its value and only its
cycle moves. Every case of rect.tests and five jobs at full fill and ready with
200 cycles of latency pass with and without the fault, with rates equal to
within 0.001 samples per cycle, and a reset miter cannot pass, because
``o_req_ready`` and the cycle of each pair change. The round robin is a rule of
the design, so ``a_round_robin`` of cnk_mesh_nodes states it: while another
walker asks, the walker granted last gets no grant. The assertion keeps the
last grant seen at ``o_req_ready`` in a register of its own, cleared by the
reset and the clear, so it does not read the arbiter's ``last_owner_r``. With
the row applied it fails in ``rect_random`` in the node store of the second
camera, so the row is killed, and as with row 31 the kill rests on that
assertion and not on a difference in the map. The product passes it on every
case of ``rect.tests``, ``make test-layout`` and the eight-path mesh tests.

Row 50 leaves a walker's count one too high after each clear that meets a pair
in flight, and a walker that has lost its four span places never asks again.
``rect_clear_inflight`` clears a 1920 x 16 job at 200 cycles of read latency 64
times, 300 to 6,000 cycles after each start, then runs the whole job. It fails
unless every walker meets pairs in flight at four clears or more, and the final
job must match the model, reach the 1.8 samples per cycle of ``rect_rate_1920``
and end within 100,000 cycles. On the product the scan and send walkers meet
pairs in flight at 11 and 8 clears, and the final job runs at 1.937 and 1.895
samples per cycle.

Row 71 makes each lane shift its priming entry into its right window during
reset and the cycle after. Both hold data that is not reset, so the unit is
left with a window the product could hold too, and ``dsi_rev_r64_dmin0_w16``
and 18 more dsi tests pass with it. A reset miter would need invariants over
every window column, and none is tried.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the harnesses in ``dv/formal``, three proofs
at a time unless ``FORMAL_JOBS`` says otherwise, and prints the mode, depth,
result and time of each. A harness instantiates the unit, drives its inputs
freely under the unit's input contract (``assume``) and holds the properties as
immediate assertions, because Yosys takes only those or a clocked
``assert property`` of one expression. Every proof runs smtbmc with bitwuzla in
``prove`` mode, a full proof by k-induction whose depth is the induction
length, and none is bounded. The run fails when a proof fails, is undecided,
passes its limit in ``dv/formal/proofs.tsv`` (``TIMEOUT``) or cannot run. Only a
counterexample of a proof listed there as a known failure leaves the run
passing, and none is listed.

sby starts each tool in a process group of its own, so ``dv/process_session.py``
starts it as the leader of a new session. On a time-out sby gets SIGTERM and
five seconds, then every process left in the session gets SIGKILL, and the run
reports an error if any outlives that. Mutant proofs and builds are ended the
same way. ``--sby-timeout <seconds>`` of both runners replaces every limit, so
the time-out path can be tried on one proof.

Most harnesses use the usual argument for queues. A count of what entered minus
what left is kept at the ports, and one entry, picked by a free input and
carrying a free value, is followed to its exit. It must leave exactly when every
entry ahead of it has left, with its own value, and because pick and value are
free this covers every entry. Assertions named ``h_`` are induction helpers,
proved along with the properties. Arrays that play no part in a property are
cut points (``cutpoint -blackbox``), whose outputs become free inputs, which
only widens the checked behaviour. Where a unit takes its sizes from the
package, the harness bounds the descriptor instead.

=================================== ===== ========= ===================================
harness                             depth result    property
=================================== ===== ========= ===================================
``cnk_fifo_formal``                 4     PASS, 1 s cnk_fifo loses, duplicates and
                                          each      reorders nothing, with 4 and with 3
                                                    entries
``cnk_skid_formal``                 3     PASS, 1 s the same for cnk_skid
``cnk_status_formal``               4     PASS, 7 s with cnk_csr and cnk_safe, every job
                                                    pushed through D_PUSH is queued,
                                                    running or has exactly one status
                                                    entry, the status queue keeps every
                                                    entry, and each status carries its
                                                    job's tag
``cnk_rdma_formal``                 4     PASS, 4 s cnk_rdma is idle only when every
                                                    issued read ID has its last beat,
                                                    with at most OUTSTANDING bursts open
``cnk_wdma_formal``                 4     PASS, 2 s cnk_wdma is idle only when every
                                                    burst has its last W beat and its
                                                    response
``cnk_stop_formal``                 8     PASS, 6 s with cnk_safe and both DMA units, no
                                                    new AR or AW more than 3 cycles
                                                    after an event of the running job,
                                                    except the one read burst queued
                                                    behind a stalled AR
``cnk_record_formal`` ``order``     8     PASS,     with cnk_safe and both DMA units, no
                                          10 s      record read (AR ID 4 or 5) while a
                                                    record write (AW ID 1) waits for its
                                                    handshake or response or while
                                                    ``o_rev`` is high, and record writes
                                                    first presented only while ``o_rev``
                                                    is high
``cnk_rdma_order_formal``           4     PASS,     each read stream's beats return in
                                          47 s      walk order, one per R beat of its ID
                                                    with its data, only for granted rows
``cnk_post_banks_formal``           3     PASS, 8 s only the row's lane writes a claimed
                                                    bank, in word order, emitters read
                                                    only words written since the claim,
                                                    and a bank is released only when no
                                                    emitter will read it again
``cnk_post_lr_formal``              4     PASS,     a lane's left-right wait ends in the
                                          61 s      cycle after the head pixel's winner
                                                    arrives, at once if no check
``cnk_sgm_bound_formal`` ``upper``  3     PASS,     a path cost never exceeds 255 + P2
                                          37 s      on an upper path with a free buffer
``cnk_sgm_left_formal`` ``min``     2     PASS,     the left-path link (Path-cost bound)
                                          51 s
``cnk_sgm_left_formal`` ``loop``    3     PASS,     the bound on the left path, given
                                          40 s      the link
=================================== ===== ========= ===================================

The times are from one run of ``make formal FORMAL_JOBS=2``, except that of the
record order proof, from ``dv/formal/run.py --only record``.

Parameters and input contracts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The DMA harnesses use OUTSTANDING of 8, the smallest the units accept, and a
read tracker depth of 2. The memory answers only IDs with an open burst, and
the write memory responds only after both the address and the last beat.
cnk_safe starts and clears the DMAs only when they are idle. The read order
harness adds a memory that answers each ID in order with the lengths of its AR
bursts and interleaves IDs freely, takes any size the descriptor check
accepts, and never lowers the consumers' row credits during a job.

The status harness drives the APB port freely. The descriptor check, ECC
counters and signatures are cut points, so every check result is arbitrary,
and the sequencer's idle, done and error inputs are free, so an eight-path job
can switch passes, or end, in any cycle. It also asserts that no status is
pushed between the passes, that the forward pass starts only after the reverse
pass was done with both DMA units idle, and that ``o_rev`` moves only at a start
or after a clear.

The stop harness counts as events the R handshake of an error beat, the B
handshake of an error response, and the cycles in which the sequencer sees a
watchdog expiry or a matching abort. cnk_csr raises the abort in the APB access
phase without a register, so that event is the access phase of the ABORT write.
The write DMA and stop harnesses cut out ``cnk_wdma_row`` and ``cnk_wdma_hist``,
and the stop harness also the ECC counters and signatures.

The bank harness takes 16 to 24 pixels in whole words and 1 to 12 rows, changes
the descriptor only between a clear and the next start, and cuts out the
left-right check, the median network and the row array RAMs. The left-right
harness takes 16 to 20 pixels and rows 0 to 7, pixels and winners in column
order as cnk_sel gives them, and a checked pixel's match inside the row.

Record order
~~~~~~~~~~~~

AXI does not order a read behind a write to the same address, so no record
read of an eight-path job may be issued before every record write of that job
has its response. ``cnk_record_formal`` checks this at the AXI ports. It holds
the sequencer of cnk_safe with both DMA units and feeds ``o_rev`` back as
cnk_top does, so both passes, the switch with its clear and every drain run as
in the engine. Its only assumptions are the reset in the first cycle and the
memory contract of the stop harness, widened to six read IDs and two write IDs.
Everything else (readies, responses, the descriptor and its check result, STOP,
the abort, credits, pixels and records) is free in every cycle, so an event can
end a job in either pass or at the switch, and a drain can run into the halt.
The descriptor is not bounded.

A record write is open from the first cycle of its AW until its response, and
the assertion is on ARVALID, so it also covers a read that is presented and
stalled. The helpers state that a queued record read belongs to an active
record stream, that such a stream exists only outside the reverse pass with no
record burst open, pending or held in cnk_wdma, and that when idle both DMA
units and every stream are idle.

Task ``reach`` is a cover run outside ``make formal``. It steers one eight-path
job of one 16-pixel row through both passes and reaches the record write at
step 21. The cover of a record read after a write response is still open,
undecided at step 44.

The switch waits for the record write responses twice, through the done flag
and the idle flag of cnk_wdma, so a fault that breaks the order needs two
changes (Faults planted in copies).

Path-cost bound
~~~~~~~~~~~~~~~

The bound is ``a_cost_bound`` of cnk_sgm_path: a path cost never exceeds
255 + P2. One harness proves it for an upper path and two more for the left
path. They hold cnk_sgm_path and cnk_sgm_min unchanged at 64 disparities per
group and up to three groups, and copy the glue of cnk_sgm (the control pipeline
at the stage offsets of cnk_sgm_pkg, the left-path store and the choice of the
lane minimum). The job, the slot order (group g of a pixel on phase g of a
three-cycle slot) and the group track come from ``cnk_sgm_slots_formal``.
Costs, ``P1`` and each group's P2 are free 8-bit inputs in every cycle,
``GROUPS`` is free from 1 to 3 at each start, and the bound is asserted at one
freely picked and held disparity. In ``upper`` the predecessor words, the
neighbour from the next group and the row minimum are free, and a free
uncorrectable-read flag turns the check off for the rest of the job, as
``i_bound_check`` of cnk_sgm does.

The left path reads its predecessors from the left-path store, written by the
lane's previous pixel, and its minimum from cnk_sgm_min over that same pixel.
An induction proof of this closed loop gets no answer within 10 minutes from
bitwuzla, yices, boolector or abc pdr, so ``cnk_sgm_left_formal`` splits it at
the minimum input of cnk_sgm_path into two tasks that meet at the link. For a
valid group off column 0, the minimum at ``i_min`` in the minimum stage must be
at or below the three predecessor costs L(k-1), L(k) and L(k+1) that the group
used at the picked disparity k. L(k-1) of disparity 0 comes from the group
before, L(k+1) of disparity 63 from the group after, and a neighbour outside
the pixel counts as 511. The harness records the three costs when they are read
and carries them to the minimum stage, so both tasks see the link on the same
signals in the same cycle.

Task ``min`` holds cnk_sgm_min and the store with 64 free path costs in every
cycle, assumes the job contract and asserts the link at one freely chosen store
position. Task ``loop`` holds cnk_sgm_path and the store with a free lane
minimum, assumes the job contract and the link, and asserts ``a_cost_bound``.
The split is sound, because ``min`` assumes nothing about the path output or
the minimum, so every engine trace is one of its traces and the link holds on
every side, and ``loop`` assumes exactly that link, so every engine trace is one
of its traces too. Neither task uses the other's assertion to prove its own
assumption.

.. list-table::
   :header-rows: 1

   * - assumption
     - reason
   * - reset in the first cycle
     - the unit is reset before use
   * - a job starts only while none runs and not in a clear cycle, with
       ``GROUPS`` from 1 to 3
     - cnk_safe starts jobs only from idle, and the descriptor check rejects
       other ``GROUPS``
   * - a lane never takes two slots in a row
     - cnk_dsi gives even slots to lane A and odd slots to lane B
   * - ``min``, ``loop``: a pixel off column 0 follows a pixel of its own lane
       in the same job
     - a lane works through a row in column order
   * - ``loop``: the link holds on all three sides
     - ``min`` proves it
   * - ``upper``: until an uncorrectable read, the row minimum that comes with
       group 0 is at or below every predecessor cost and neighbour
     - the path buffer returns what this path wrote for one column of the row
       above, and an uncorrectable read reports the job corrupt

The ``upper`` assumption has no harness of its own. Its part about cnk_sgm_min
is what ``h_lane_min`` of ``min`` proves, but that the path buffer returns the
word and the minimum of the same column is covered by no proof.

Concurrent forms
~~~~~~~~~~~~~~~~

Every property is also written as concurrent SVA in a bind module under
``dv/tb/sva``, compiled into the Verilator build, so every test that reaches
the unit checks it. The forms follow each entry in turn, or every entry at once
where that is cheap.

======================== ================ =====================================
bind module              bound into       checks
======================== ================ =====================================
``cnk_fifo_sva``         every cnk_fifo   count against a model, each entry
                                          leaves in its turn
``cnk_skid_sva``         every cnk_skid   the same
``cnk_rdma_sva``         cnk_rdma         idle, outstanding limit, walk order,
                                          data and credit of every beat
``cnk_wdma_sva``         cnk_wdma         idle only with every burst answered
``cnk_top_sva``          cnk_top          job and status counts, each job's
                                          tag, no late AR or AW, no record read
                                          in the reverse pass
``cnk_record_sva``       cnk_top          ``a_record_read_after_writes``,
                                          ``a_record_write_in_reverse``
``cnk_post_sva``         cnk_post         bank ownership
``cnk_post_lr_sva``      cnk_post_lr      the left-right wait
none                     cnk_sgm_path     ``a_cost_bound`` on every disparity
``cnk_sgm_sva``          cnk_sgm          ``a_min_link`` for every group off
                                          column 0
======================== ================ =====================================

``a_min_link`` watches every store position at once. For each valid group it
takes the smallest cost that the group reads from the store over all 64
disparities, with the last cost of the group before and the first of the group
after, and checks that the left path's ``i_min`` is at or below it. It sees
only a fault that raises the minimum above a predecessor cost. A minimum that
is too low, or from the wrong pixel but low enough, is left to the scoreboard
and to ``a_cost_bound``.

The forms of ``cnk_record_sva`` count record writes from the AW handshake to
the response and treat a waiting record AW as open. They have run without
firing in eleven eight-path tests (``top8_range64``, ``top8_mixed_queue``,
``top8_lat850``, ``top8_lat_random``, ``top8_reset_reverse``,
``top8_reset_forward``, ``err8_bus``, ``err8_bus_lat850``, ``err8_abort``,
``err8_abort_lat850``, ``err8_watchdog``) and not yet with the other lists. The
other forms run with every list of ``make test`` and do not fire.

What the proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

* That winners reach the left-right check at all, which depends on the credits
  between cnk_post, cnk_sel and cnk_dsi, is not proved. The left-right proof
  only shows that nothing but a missing winner holds the head back.
* The stop proof takes watchdog and abort events at the sequencer, not at the
  APB port.
* The record order proof shows when record reads may be issued, not that the
  forward pass reads the records of its own reverse pass. That rests on the
  record signature and the top tests.
* No harness covers a reset of one unit alone, because the units in a harness
  share one reset.
* The bound harnesses copy the glue of cnk_sgm, so a fault in that glue (a
  stage offset, the lane that selects the minimum, the path buffer addresses)
  is left to simulation.
* Of the concurrent forms, only ``a_min_link``, ``a_record_read_after_writes``
  and ``a_p2_index_steady`` have been run against a planted fault.

The P2 index of a pixel has no proof. ``a_p2_index_steady`` in cnk_sgm, beside
the group order assertions, requires every group after group 0 to read the P2
table with the same four indices as the group one cycle before it, which
``a_group_sequence`` makes the previous group of the same pixel. It checks the
stage register that the lookup reads, so it catches a changing index from
cnk_dsi and a fault in the index pipeline of cnk_sgm, but not a fault in the
lookup expression. The 16 tests of sgm.tests and four top tests whose P2 table
falls with the index (``top_range128``, ``top_range192``, ``top_mesh_warp``,
``top_scene_all_r192``) pass with it.

Faults planted in copies
------------------------

To show that a check can fail, the faults below were applied to copies of the
tree under the build folder, outside the make targets. These are deliberate
test bugs, and none of them is in the product or behind a switch of it. The
peak check was shown to fail on the product by asking for more than it does.

=========================== ====================================================
check                       fault in the copy, and result
=========================== ====================================================
burst monitor, gaps         tb_top drops ``WVALID`` and ``WREADY`` for one cycle
                            in 61 except on a waiting beat. ``top_outstanding``
                            and ``top_lat_random`` fail with ``AXI burst rule:
                            WVALID low inside a W burst``
burst monitor, peaks        the product before eight-path mode, on the
                            ``top_outstanding`` vectors with
                            ``+min_outstanding_writes=9``, with
                            ``+min_outstanding_reads=17``, and with a read
                            latency of 0. Each fails with ``peak of N
                            outstanding ... bursts, the test needs M``
``tb_ram_tiles``            a one-bit write mask in ``cnk_ram_2p_tiles`` fails
                            at the 24 x 171 RAM, a read row held at 0 in
                            ``cnk_ram_tiles`` at the 96 x 65 RAM
mutant miters               bmc counterexamples at step 5 for row 25
                            (``ok_r[result_slot] <= 1'b1``), 2 for row 27
                            (``word_r <= '1`` at start), 8 for row 39
                            (``numer + 1'b1``), 5 for row 45 (``i_numer +
                            1'b1``), 4 for row 54 (``array_pick_r | 3'b001``),
                            and 7 for row 49 with gate widths a multiple of 4.
                            In prove mode rows 25 and 27 end as UNKNOWN. For
                            row 10, ``err_addr_r <= '1`` in place of the fault
                            address fails at cycle 3, in a run made before the
                            register equalities moved out of the first-cycle
                            test
netlist rows 34, 38, 42     ``MACRO_ADDR_W'(i_addr + 1'b1)`` as the tiling
                            address makes 42 modules differ
formal harnesses            the idle flag of cnk_rdma, the status push of
                            cnk_safe, a late stop, the presence test of the
                            left-right check, the beat word of cnk_rdma, the
                            release and written tests of the row banks. None of
                            those proofs passes
``upper``, ``loop``         mutant row 47. Induction fails on ``a_cost_bound``,
                            and bmc finds it false at step 8 of 12 (``upper``)
                            and step 14 of 17 (``loop``)
``min``                     cnk_sgm_min takes the pixel minimum from the last
                            group. Induction fails on ``h_tree``, and bmc
                            without helpers finds ``a_min_link`` false at step
                            13
``cnk_record_formal``       cnk_safe leaves the switch once the read DMA alone
                            is idle. Induction fails on ``h_clear_idle``, and no
                            run from reset was made
``cnk_record_formal``       cnk_rdma enables its record streams in the reverse
                            pass. bmc of depth 12 without helpers finds
                            ``a_no_record_read_in_reverse`` false at step 5
``cnk_record_sva``          cnk_wdma counts a record burst as answered at
                            launch, and cnk_safe leaves the switch with the read
                            DMA alone idle. ``top8_lat850`` stops at
                            ``a_clear_only_when_idle``, and with a high error
                            limit ``a_record_read_after_writes`` fires three
                            cycles after the forward start.
                            ``a_record_write_in_reverse`` has not been run
                            against a fault
``a_min_link``              the lane minimum takes ``group_min_r`` instead of
                            ``pixel_min``. ``sgm_g3_96x9`` fires at row 0,
                            column 1, group 0 (255 above a cost of 94)
``a_min_link``              the left-path minimum from the other lane. No fire,
                            and the scoreboard fails at row 0, column 1
``a_p2_index_steady``       a later group takes its index from the port a cycle
                            late. ``sgm_g3_full`` fires on group 2 of row 0,
                            column 1. Without the assertion the copy fails later
                            on ``o_sgm.sum``, in bench cycle 270
``tb_gls``                  a wrong map byte or CRC in the expected values
                            fails, and a ``cnk_top`` with undriven outputs
                            reports all eight control ports as Z
GLS unit bench              with reset never asserted, ``o_irq`` of cnk_csr is
                            reported unknown
=========================== ====================================================

Coverage
--------

``make coverage`` measures how much of the RTL the ``make test`` list exercises.
It builds a second Verilator binary in ``build/cov`` with ``--coverage-line``
and ``--coverage-user``, runs every test on it with the seeds and plusargs of
``make test``, merges the per-test ``coverage.dat`` files with
``verilator_coverage --write``, and ``dv/coverage/report.py`` prints the tables
and checks the targets. ``dv/coverage/coverage.vlt`` turns line coverage off for
the testbench, so only rtl/ counts. The report also adds up the per-test files
itself and fails when its sums differ from the merged file. Verilator
instruments statements and branches, not continuous assignments or
declarations, so the 1,892 lines counted are a small part of the about 15,700
lines of RTL.

CI runs the list once. ``.ci/run`` sets ``TEST_COVERAGE=1``, so ``make test``
builds the coverage binary instead of the plain one and runs the list on it
with the same checks, seeds and known failures, and ``make coverage`` reports on
that run. The plain binary of ``make test``, ``make perf`` and ``make gls`` is
therefore not built in CI. It differs from the coverage binary by the counters,
the cover point modules and start-up code at ``-O0``. Without the variable,
``make test`` uses the plain binary in ``build/sim`` and ``make coverage`` runs
the list itself.

Each run of the list writes ``stamp.json`` into ``build/cov/tests`` when it
finishes, and deletes the old one before it starts. The stamp holds the SHA-256
of the binary, every test list, every test's ``coverage.dat`` and the files the
expected values come from (the ``.py`` files of ``dv/model``, the generators and
files named in the lists, the ``dv/tests`` modules they import and the scene
parameters), hashed before the first test runs. A partial list writes no stamp.
The report fails when the stamp is missing, a hashed file has changed, the tests
differ from the lists or the run had an unexpected failure, and it names the
file::

   coverage: FAIL reference model file dv/model/cnk_model.py changed after the test run, so the expected values may differ from the ones the tests checked

The stamp sees a change of ``cnk_pkg.sv``, which two generators read, only
through the binary, so only once the binary is rebuilt.

Verilator 5.052 writes one record per point, ``C '<fields>' <count>``, and the
report stops at any line it cannot parse or any type it does not know.

======================== ========================================= =====================================
type                     what Verilator writes                     how the report counts it
======================== ========================================= =====================================
``line``                 a point per basic block, its lines in     a line is hit when every point that
                         ``S``                                     spans it is hit
``line``, on an arm      a point per arm of an if or case, with    a branch, whose lines count as lines
                         comment ``if``, ``elsif``, ``else`` or
                         ``case``
``branch``               the two operands of a ``?:``              a branch
``user``                 a point per ``cover property``            a cover point, over every instance
``toggle``               not built                                 parsed and ignored
======================== ========================================= =====================================

Note that an ``if`` without an ``else`` has no point for its untaken side, so
the branch figure counts only the arms written out. Verilator adds every
iteration of a generate loop into one point, so a cover point counted per value
(a range, a threshold, an ECC source) sits in a small module with that value as
a parameter.

Results
~~~~~~~

The targets are 90% of the lines and 90% of the branches of the whole RTL, and
every cover point. These totals are from ``make coverage`` on the current tree,
after the exclusions:

=================== ========================= =====================
figure              result                    of which cnk_rev
=================== ========================= =====================
lines hit           1,890 of 1,892 (99.9%)    225 of 225
branches hit        2,121 of 2,136 (99.3%)    115 of 115
cover points hit    65 of 68, 3 excluded      none
=================== ========================= =====================

The split by unit is from an earlier ``make coverage`` run of 377 tests, before
eight-path mode. The top unit holds only instances and continuous assignments,
so it has no points.

========= ============== ======= ================ =======
unit      lines hit      share   branches hit     share
========= ============== ======= ================ =======
common    29 of 29       100.0%  549 of 554       99.1%
csr       155 of 155     100.0%  124 of 124       100.0%
rdma      60 of 60       100.0%  38 of 38         100.0%
mesh      127 of 127     100.0%  108 of 108       100.0%
rect      193 of 193     100.0%  102 of 102       100.0%
cost      191 of 193     99.0%   137 of 141       97.2%
dsi       125 of 125     100.0%  37 of 37         100.0%
sgm       134 of 134     100.0%  81 of 81         100.0%
sel       175 of 175     100.0%  87 of 89         97.8%
post      133 of 133     100.0%  178 of 178       100.0%
wdma      106 of 106     100.0%  123 of 123       100.0%
safe      50 of 50       100.0%  75 of 76         98.7%
total     1,478 of 1,480 99.9%   1,639 of 1,651   99.3%
========= ============== ======= ================ =======

Exclusions
~~~~~~~~~~

Every exclusion is a row of ``dv/coverage/exclusions.tsv`` with a file pattern
and a line range, a regular expression or the ``ifndef SYNTHESIS`` blocks, its
kind (line, branch, both or cover) and its reason. The report prints what each
row removes and fails on a row that removes nothing. The counts are from the
same earlier run as the split by unit.

=================================== =========== ======== =======================
file or point                       where       lines,   reason
                                                branches
=================================== =========== ======== =======================
``rtl/*``                           ifndef      71, 87   assertion and cover
                                    SYNTHESIS            code with its helper
                                                         registers, which
                                                         synthesis never sees
``rtl/common/cnk_crc32_step.sv``    33-51       14, 8    build_advance runs only
                                                         at elaboration
``rtl/common/cnk_crc32_step.sv``    56-78       15, 16   build_rewind_table runs
                                                         only at elaboration
``rtl/common/cnk_secded_enc.sv``    15-25       8, 0     build_row_masks runs
                                                         only at elaboration
``rtl/common/cnk_secded_dec.sv``    20-28       7, 0     build_columns runs only
                                                         at elaboration
``rtl/common/cnk_ram_tiles.sv``     48-61       7, 28    tiles_of and best_shape
                                                         run only at elaboration
``rtl/common/cnk_ram_2p_tiles.sv``  33-46       7, 6     tiles_of and best_shape
                                                         run only at elaboration
``refine.c_den_zero``               point                unreachable, see below
``ecc.g_source[4]``, both points    points               unreachable, because
                                                         source 4 belongs to
                                                         cnk_sel, which holds no
                                                         RAM and ties its ECC
                                                         events to zero
=================================== =========== ======== =======================

The functions excluded by line run only at elaboration, to make a constant
table. The case den = 0 cannot occur. With both neighbours of k* valid, the
lowest-disparity tie rule makes S(k* - 1) > S(k*) and S(k* + 1) >= S(k*), so
den is at least 1.

Cover points
~~~~~~~~~~~~

The test plan's cover points are cover properties. All but two are in
``dv/coverage/cnk_cover.sv``, which binds small modules into cnk_top, cnk_post,
cnk_sel_refine, cnk_post_lr, cnk_post_median, cnk_csr_desc_queue, cnk_safe,
cnk_dsi and cnk_dsi_sched for the coverage build only. The wait of both lanes at a row end cannot be seen
from any port, so that point is at the end of the assertions of cnk_post, and
``c_third_row_waits`` at the end of cnk_wdma. Counts are added over every
instance, so a point in cnk_post counts the post and top benches together. The
row-end wait is counted in the own data of ``top_feat_lr_stall_row_end``, which
must hit it. ``make coverage`` fails when a point that is not excluded has a
count of zero.

The job phase of an event is taken when the sequencer sees it. A job is
read-only until its first AW is presented, in the read and write phase once an
AW is presented while a read burst is outstanding or presented, and in its last
write burst from the AW of the burst that ends the histogram until the cycle
after its response (a write error reaches the sequencer a cycle after its B
handshake). An event between two source row reads therefore counts as write
only.

================================ ============================= ==========================
point                            written in                    state
================================ ============================= ==========================
output codes, 15 points          ``cnk_cover_range``, cnk_post all hit (valid with a
                                                               nonzero field, 8, 9, 10
                                                               and 11 at 64, 128 and 192
                                                               levels)
k* at 63, 64, 127 and 128        ``cnk_cover_refine``,         all hit
                                 cnk_sel_refine
sub-pixel offsets -8, 0, +8      ``cnk_cover_refine``          all hit
den = 0, both neighbours valid   ``cnk_cover_refine``          excluded
uniqueness reject and pass       ``cnk_cover_refine``          both hit, the pass with a
                                                               second cost
left-right failure per threshold ``cnk_cover_lr_thresh``,      all hit, ``LR_THRESH`` 0 to 3
                                 cnk_post_lr
median changes its centre        ``cnk_cover_median``,         hit
                                 cnk_post_median
events by job phase, 12 points   ``cnk_cover_top``, cnk_top    all hit (SLVERR, DECERR,
                                                               watchdog and abort in each
                                                               phase), the read and write
                                                               phase by ``err_phase_``
bad descriptor                   ``cnk_cover_top``             hit
ECC flips by source              ``cnk_cover_ecc_source``,     single and double hit for
                                 cnk_safe                      every source but 4, which
                                                               is excluded, in top-level
                                                               runs, source 1 by
                                                               ``err_ecc_rect_r``
push refused by a full queue     ``cnk_cover_queue``,          hit
                                 cnk_csr_desc_queue
reset in traffic, then access    ``cnk_cover_top``             hit by ``top_reset_mid``,
                                                               the access in the first
                                                               cycle after reset
both lanes wait at a row end     end of cnk_post               ``c_lr_wait_row_end_both_lanes``,
                                                               hit 24 times by
                                                               ``top_feat_lr_stall_row_end``
a new row waits on held rows     end of cnk_wdma               ``c_third_row_waits``, hit by
                                                               ``wdma_row_pileup_s1`` and
                                                               ``wdma_row_pileup_s2``
eight-path events, 12 points     ``cnk_cover_pass``, cnk_safe  all hit: SLVERR, DECERR,
                                                               watchdog and abort in the
                                                               reverse pass, at the
                                                               switch and in the forward
                                                               pass, at the switch by
                                                               ``err8_switch`` and
                                                               ``err8_switch_read``
switch waits for reads           ``cnk_cover_pass``            hit by ``err8_switch_read``
refused eight-path descriptor    ``cnk_cover_pass``            hit
``REC_MISMATCH`` in a status     ``cnk_cover_pass``            hit by the ``top8_damage_``
                                                               tests
priming at 64, 128, 192 levels   ``cnk_cover_priming_range``,  all hit
                                 cnk_dsi
record buffer full, per lane     ``cnk_cover_rec_room_lane``,  both hit
                                 cnk_top
pixel held for its record, per   ``cnk_cover_rec_credit_lane``  both hit, lane B at the
lane                             in cnk_dsi_sched              top by
                                                               ``err8_watchdog_lat850``
                                                               only
================================ ============================= ==========================

A lane waits at its row end when its left-right check holds a pixel of the
row's last R columns, whose winner comes only as the row ends, and that winner
has not arrived. Holding the last pixel alone is never seen, because cnk_sel
drains a finished row's winners before that pixel reaches the check. No test or
cover point counts idle slots at row starts.

The points of eight-path mode take the pass of an event from the sequencer of
cnk_safe. The reverse pass is its run state with the pass flag set, the
forward pass its run state of an eight-path job with the flag clear, and the
switch is the wait for both DMA units after the last record response together
with the clear cycle after it. An error response at the switch always comes
from a read that the reverse pass issued and no pixel needed, because the
write error of the last record response reaches the sequencer one cycle
before the reverse pass ends. An impossible descriptor is refused as it is
taken, before the reverse pass, so it has one point.

The plan's points for a full fill queue and for a pixel waiting for the
register queue name storage that is gone, since the records pass through a
two-port record RAM. They are written against what stays, and nothing is
bound inside cnk_rev. A lane's record buffer counts as full in the forward
pass when the record reads of that lane on AR have used every burst that
cnk_rev has granted (``o_rec_allowed`` is a running count, so it never falls
to zero), the lane still has bursts to read and issue is not stopped. With 16
bursts per lane this is the normal state of a wide forward pass. A pixel
counts as held back for its record when it is a forward-pass pixel of an
eight-path job in its lane's issue slot and every issue condition of cnk_dsi
holds except the record credit, which needs long read latency.

The register bench reaches every event at the switch with its stand-in
datapath, so the report counts the switch points of the engine in two tests of
their own. ``err8_switch`` runs a 32x4 eight-path job, then copies of it with
watchdog limits from eight cycles before the end of its reverse pass to two
after it, and copies aborted 924 to 937 cycles after their start. Copies end
their reverse pass up to about six cycles apart, so each sweep runs twice.
``err8_switch_read`` maps output row y to source row 61 + 2y in a 16x80 job, so
source rows 0 to 60 are needed by no pixel and are read last. At 850 cycles of
read latency their data comes back after the last record response, and a
failing beat in source row 0 gives SLVERR, then DECERR, while the sequencer
waits. These hits depend on the timing of the reverse pass, and a change that
moves them off the switch makes ``make coverage`` fail on that test.

Gate-level simulation
---------------------

``make gls`` simulates the netlists that ``make synth`` leaves in
``build/synth`` (``SYNTH_DIR`` points it elsewhere), ``top/cnk_top.v`` with the
eleven resized unit netlists ``<unit>/cnk_<unit>_repaired.v``. They use five
ASAP7 RVT libraries (AO, OA, SIMPLE, INVBUF and SEQ, whose only flop here is
``DFFHQx4``) and run in Icarus with the platform's Verilog models and
``empty.v``, and the macros with the models of ``dv/tb/macros``. The cell flops
are UDPs that start at X, and Icarus ignores the specify blocks, so the
simulation has zero delay. No routed netlist has been simulated.

The run fails when a netlist, a model or a tool is missing, when a cell type
has no model, or when a step exceeds its memory cap. Each simulator step runs
under ``ulimit -v`` with ``GLS_MEM_KB`` (15,500,000 KB in ``make gls``) for the
whole netlist and cnk_dsi, and ``GLS_SMALL_MEM_KB`` (3,500,000 KB) for the RTL
and the other units. A step whose cap exceeds the memory available is not
started and counts as failed, so ``make gls`` never pushes a layout run out of
memory. The whole netlist needs about 14 GB, so it cannot share the 24 GB build
machine with a layout in detailed route.

The bench ``dv/gls/tb_gls.sv`` has its own APB requester and AXI memory
(in-order answers, 20 cycles of latency, 80% random ready), because the
top-level testbench reads internal nets and uses DPI-C, which Icarus cannot
run. It checks two things:

* Reset from X. Every flop starts at X, and ``i_rst_n`` is held low for one
  rising edge, the least a synchronous reset can need, since the specification
  gives no minimum. At every falling edge from the one after it to 64 cycles
  after the release the control ports must be 0 or 1, and at the end of reset
  ``o_apb_pready``, every AXI valid and ready and ``o_irq`` must be low. A port
  that is X or Z is reported with its first cycle and how long it stayed so.
* One job. ``dv/tests/gen_top.py --case gls`` makes the smallest job the
  specification allows (16x1 pixels, 64 levels from 0) with the model's
  results. The bench pushes the descriptor, polls ``S_WORD``, and compares the
  status word, error address, three CRCs and every map and histogram word.

The control ports are ``o_apb_pready``, ``o_apb_pslverr``, ``o_irq``,
``o_axi_arvalid``, ``o_axi_rready``, ``o_axi_awvalid``, ``o_axi_wvalid`` and
``o_axi_bready``. The payload (``o_apb_prdata``, the AR and AW fields,
``o_axi_wdata``, ``o_axi_wstrb`` and ``o_axi_wlast``) is qualified by a valid
and not counted. The same bench and vectors first run on the RTL in Verilator,
so that a failure on the netlist cannot come from the bench or the generator.

``make gls`` also resets every unit netlist from X on its own, with a bench that
``dv/gls/unit_bench.py`` writes from the netlist's ports. Every input other than
clock and reset is X during reset and 0 after it, and the unit's control
outputs must be known in each of the 64 cycles after reset. Other outputs that
stay unknown are listed as notes (for example the unreset descriptor at the
head of the cnk_csr queue). A valid inside a bundle is the top bit of its
packed struct. This check assumes that the other units' outputs are known after
reset, which only the whole-netlist run shows, and it does not reach control
that depends on RAM data.

Icarus is used because Verilator 5.052 simulates the flop model with a race.
Three ``DFFHQx4`` in a chain, instantiated last to first, all take the new input
on the first edge in Verilator, where Icarus moves it one flop per edge. The 77
combinational cell types agree in both simulators for every input. The race is
the likely cause of a disagreement on the cnk_csr netlist, where Verilator never
raises ``o_head_valid`` after a push. A Verilator build of the whole netlist
would also need about 30 GB.

The results are from one ``make gls`` run of 1 h 17 min on the netlists of a
``make synth`` run of the release 1.0 RTL, before eight-path mode, and every
step passes. On the RTL the job passes in 484 cycles. The whole netlist
(1,139,338 cells and 274 macros) has every control port known from the end of
reset, and runs the job in 484 cycles with every result equal to the model. Its
Icarus build takes 25 min 58 s and 13.6 GB, and each run 5.3 GB. Every unit
netlist has its control outputs known after reset:

========== ================ ====================================================
unit       cells, macros    control outputs
========== ================ ====================================================
cnk_csr    31,528           ``o_pready``, ``o_pslverr``, ``o_irq``
cnk_rdma   12,705           ``o_arvalid``, ``o_rready``
cnk_wdma   56,708, 3        ``o_awvalid``, ``o_wvalid``, ``o_bready``
cnk_safe   7,777            ``o_busy``, ``o_clear``, ``o_halted``,
                            ``o_head_pop``, ``o_idle``, ``o_start``,
                            ``o_stat_push``, ``o_stop_issue``, ``o_ecc_event``
cnk_mesh   13,771, 6        ``o_bounds_valid``, ``o_pos_valid``
cnk_rect   35,471, 16       ``o_bounds_ready``, ``o_pix_valid``, ``o_pos_ready``
cnk_cost   86,943, 60       ``o_left_ready``, ``o_right_ready``, ``o_feat_valid``
cnk_dsi    419,253          the valid of ``o_dsi``, ``o_feat_ready``
cnk_sgm    233,046, 165     the valids of ``o_sgm`` and both lanes of ``o_wb``
cnk_sel    82,097           the valids of ``o_disp`` and both lanes of
                            ``o_rwin``
cnk_post   110,797, 2       ``o_opix_valid``, ``o_credit``
========== ================ ====================================================

cnk_csr, cnk_rdma and cnk_wdma drive every control port of cnk_top.

CI run
------

``.ci/run`` runs ``make lint test elab mutants coverage formal`` in a clean
clone with an empty HOME. It installs ``make``, ``g++``, ``git``, ``ccache`` and
``python3`` with apt when they are missing, and NumPy and pytest into a virtual
environment in ``build/venv``, first on the path, because Debian's system Python
refuses pip installs into itself. Verilator, ``verilator_coverage``, slang,
Yosys, sby and bitwuzla are expected in the machine image, and the run stops
when one is missing. Installing every tool from the script is a rule of the
project that these tools do not meet yet.

On 8 cores with nothing else running, the eight-path tree takes 1351 s
(mutants 443 s, formal 63 s) and the release 1.0 tree took 1249 s. The 2-core
run is of the release 1.0 tree,
pinned to two cores while a layout run and other builds used the other six, and
has not been repeated since eight-path mode.

============================================= =================
step, 2 cores, release 1.0 tree               wall time
============================================= =================
``make lint``                                 about 40 s
``make test-layout``                          40 s
coverage binary build                         526 s
the test list on the coverage binary          1658 s
``make elab``                                 167 s
``make mutants``                              1209 s
coverage report                               27 s
``make formal``                               109 s
total                                         3756 s (62.6 min)
============================================= =================
