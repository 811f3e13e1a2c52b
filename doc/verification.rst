Verification
============

The engine is checked against one transaction-level reference model written in
Python from the specification. The model takes a descriptor, the two source
images and the two meshes and returns the map, the histogram, the three CRCs
and the status word. Its intermediate arrays (rectified images, cost volume,
path costs and sums) are the expected values of the unit benches. The model
and the tests were written from the Chinook-SGM interface specification and
the top's ports, without reading the RTL bodies. Where the model and the RTL
disagree, the specification decides which one is fixed.

Everything runs in one Verilator build. The root module ``cnk_tb`` holds the
top-level testbench and every unit bench, and a bench runs only when its
``+bench=`` plusarg selects it, so CI compiles the 64-wide datapath once.
Every run starts from random initial state (``+verilator+rand+reset+2``, RAM
models filled with random words) and has concurrent assertions enabled.

Reference model
---------------

``dv/model/cnk_model.py`` is vectorised with NumPy, so a 1920x32 job at 192
levels takes a few seconds. ``dv/model/test_model.py`` checks it against a
separate scalar implementation written with plain loops (rectification, cost
volume, every path, selection with every feature on, right-view winners and the
whole job), against the CRC-32 check value, against known shifts and constant
disparities, and against every descriptor limit on both sides. The
floating-point SGM in ``dv/model/float_sgm.py``, written from the
specification without the model's code, and the bad-pixel metric measure the
accuracy on the scene set of ``make accuracy``, whose scenes come from
``dv/model/scenes.py`` with parameters in ``dv/tests/cases``, like the scenes
of the feature tests below. Other test inputs are made at test time from fixed
seeds by ``dv/model/cnk_inputs.py``. The model's self-check holds one expected
failure, a slanted plane with a textureless quarter (Accuracy).

Testbench components
--------------------

.. list-table::
   :header-rows: 1

   * - component
     - role
   * - ``cnk_axi_mem``
     - AXI4 memory with programmable latency (0 to 850 cycles), random
       backpressure on every channel from a fixed seed, SLVERR and DECERR by
       address range, W beats before their AW, and protocol checks (stable
       valid and payload, burst length, 4 KB and 256-byte crossings, WLAST)
   * - ``cnk_axi_burst_monitor``
     - beside the memory model of tb_top, on the engine's side of the
       channel holds: W bursts without a gap, and the peak numbers of
       outstanding read and write bursts (AXI burst rules)
   * - ``cnk_apb_host``
     - APB4 master that runs the C test sequences through DPI-C; the C side
       runs in its own thread and hands each register access to the
       simulator, so the sequences use the driver in sw/ unchanged
   * - ``cnk_ram_1p``, ``cnk_ram_2p``
     - RAM models with random power-up contents and a ``flip_bit`` task for
       error injection
   * - ``dv/tb/macros``
     - models of the ASAP7 fakeram7 and fakeregfile macros, read only by the
       tiling bench (Macro models and the tiling bench)
   * - ``dv/run_tests.py``
     - runs the test lists in dv/tests, each line a name, a generator
       command and the plusargs, and prints ``tests: N passed, N failed``

The top-level testbench is not a pure port-level bench. It observes five
internal nets of cnk_top (start, descriptor, queue pop, status push and status
entry), and the ECC tests flip bits through fixed instance paths of the RAM
models, so a change of hierarchy needs the bench changed with it.

Test lists
----------

.. list-table::
   :header-rows: 1

   * - list
     - bench
     - what it checks
   * - common.tests
     - tb_common
     - SECDED at 64, 72 and 128 bits, ECC RAM latency and events, FIFO,
       skid buffer and CRC-32 against bit-serial references
   * - csr.tests
     - tb_csr
     - register map, both queues, interrupt, error log, stop and idle,
       descriptor check, abort, watchdog, drain time-out, reset in mid-traffic;
       the scratch rules around each limit, the new registers and status
       bits, and events in either pass and at the switch of a two-pass job
   * - rdma.tests, wdma.tests
     - tb_rdma, tb_wdma
     - burst shapes, credits, ordering, outstanding counts, every byte at its
       address, error addresses, stop and drain, histogram, a corrected
       error in the histogram RAM, reset; the reverse row order, both record
       read streams with random credits, record bursts from both lanes, 24
       bursts outstanding at 850 cycles of latency, errors on record beats
       and record bursts
   * - rect.tests
     - tb_rect
     - mesh positions, bounds and rectified pixels bit-exact for identity,
       shifted, rotated, zooming, barrel and outside meshes, sampling rate,
       ECC errors in the line cache and in the mesh node RAM (a double
       error there throws a node far outside the image), clears and a reset
       in mid-job, and 64 clears that meet node pairs in flight before a
       job that must keep its rate; every case again in the reverse pass
       (``_rev``) against the model's reverse rectification, and window
       cases (a lowest row that steps back, a span over 64 rows, outside,
       zoom and barrel meshes) through both passes
   * - dsi.tests
     - tb_dsi
     - cost volume and invalid mask bit-exact, priming at the left edge,
       slot schedule, credits; the reverse pass at every range and at DMIN
       0 to 3 and at its limit, with images that carry strong texture at
       both edges, priming counts per row, record credits and both passes in
       one job
   * - sgm.tests
     - tb_sgm
     - path sums bit-exact with random empty slots and full slots, all
       ranges, widths 16 to 1920, ECC correction in the path buffer
   * - sel.tests
     - tb_sel
     - winners, codes, uniqueness, confidence and sub-pixel offsets of every
       pixel, and every right-view winner with its order and deadline,
       bit-exact from crafted path sums that hit each corner on purpose
       (group boundaries, offsets of -8 and +8, ties, narrow rows); 12-bit
       sums above 2047 and the margin of 4095 in eight-path jobs
   * - post.tests
     - tb_post
     - cnk_sel and cnk_post together: output pixels bit-exact with every
       feature combination, left-right thresholds 0 to 3, median at heights
       1 and 2 and width 16, code priority, ties, row order, credits, long
       output stalls and ECC errors in the row array
   * - ram_tiles.tests
     - tb_ram_tiles
     - the macro tilings of the RAM wrappers on the macro models, at every
       RAM shape of the engine and at one shape per macro, against an array
       model
   * - rev.tests
     - tb_rev
     - records of corner and random sums at 64, 128 and 192 levels, expanded
       sums and both signature sums against the model's record functions,
       record bursts started on every phase of the record RAM reads, slow
       record output, a single and a double bit flip in a record RAM, the
       four-path pass-through
   * - safe.tests
     - tb_safe
     - ECC counters of every source against the register rules, with up to
       63 events of one source in a cycle, saturation and clears that meet
       new events
   * - top.tests
     - tb_top
     - whole jobs bit-exact on map, histogram, CRCs and status across
       ranges, minimum disparities, sizes, meshes, latency and backpressure,
       queued jobs, the zoom-then-latency case and reset in mid-frame; every
       feature alone and all five at 64, 128 and 192 levels, ties with
       uniqueness and the left-right check, minimum disparity plus range of
       256, outside meshes and queues of mixed feature sets; the left-right
       wait against long AWREADY and WREADY stalls; eight read and eight
       write bursts outstanding; every feature alone and all five on
       rendered scenes, each with floors on what the feature
       does (Feature tests on scenes); the eight-path jobs of Eight-path
       tests (``top8_``)
   * - err.tests
     - tb_top
     - error responses, watchdog, abort, drain time-out, ECC injection and
       random event campaigns with and without random feature sets, each
       followed by a bit-exact job; watchdog limits one cycle apart, so that
       the clear meets groups of both lanes in different stages of cnk_sgm;
       refused descriptors queued behind a running job; bus errors and
       aborts at 850 cycles of latency; the eight-path events of Eight-path
       tests (``err8_``)
   * - phase.tests
     - tb_top
     - SLVERR, DECERR, watchdog expiry and abort while reads and writes of a
       job taller than the line cache overlap, and errors and a watchdog
       expiry in the frame's last write burst, each followed by a bit-exact
       job; the same bus errors with the next job queued behind each
   * - perf.tests
     - tb_top
     - 1920x32 and 1920x64 strips at 192 levels with 200 cycles of latency
       and random backpressure, and 1920x32 with all five features at 64,
       128 and 192 levels, and an eight-path 1920x32 strip at 192 levels;
       ``dv/tests/perf.py`` derives the frame rates
   * - accuracy.tests
     - tb_top
     - one 160x32 scene at 64 levels with every feature on, bit-exact, then
       the bad-pixel rate and the agreement with the float SGM of the
       engine's own map against the limits of ``make accuracy``
   * - spec.tests
     - tb_top
     - register rules at the top (address bits 1:0, PPROT, write-only reads,
       pushes and pops with data 0, staging kept after a push, the empty
       status queue, o_irq per interrupt bit, every register after an engine
       reset), the same-cycle rules that meet a queue pop or a status push,
       overlapping regions, aborts while idle, aborts around the take of
       their job, and o_irq with FATAL alone enabled

The post bench draws its gaps, stalls and error positions from a xorshift
generator of its own, seeded by ``+seed``, because the power-up fill of every
RAM model in the binary takes from ``$urandom`` and a RAM added to any other
bench would shift that stream. With ``+min_burst`` the first output stall of a
job is held until both lanes have run out of credits or pixels, and ready then
stays high until that many pixels have left on consecutive cycles or the output
runs dry, so the long drain run is placed rather than left to chance. With the
median on, the post benches accept between one and three ECC events per
injected error, because every read counts and the number of reads of a row
word depends on where the row meets the others.

When the four post row banks merged into one array, the tests
``err_ecc_post0_feat`` to ``err_ecc_post3_feat``, which flipped bits in one
bank each and were then known failures because the features were not yet
built, were replaced by ``err_ecc_post_feat`` and ``err_ecc_post_feat_late``,
which flip the merged array.

Every list runs on the one build at the full width. ``make test-layout``
builds ``tb_rect`` alone at the layout width of 512 and runs
``dv/tests/layout.list``, the cases of ``rect.tests`` that are at most 512
pixels wide. ``make test`` runs it before the main lists, and its build took
49 to 61 s on two cores of a loaded machine. We added it because the line cache of
``cnk_rect`` once placed its half rows 60 words apart at every width. At 512
that wraps the 9-bit bank address, so rows overwrote each other, and neither
lint nor the elaboration check can see it.

Every failing test that is not yet fixed is named in
``dv/tests/known_failures.txt`` and in the known-issues list of the README.

Eight-path tests
----------------

The eight-path tests compare the map, the histogram, the status word with its
CRCs and every record in the scratch region with the reference model. The
model runs the reverse pass in image coordinates (reverse window, reverse
costs, the four reverse paths, records), and its self-check compares every
stage of whole eight-path jobs with a separate plain-loop implementation. The
top bench also checks the traffic rules of the two passes on every eight-path
job: in the reverse pass image and mesh rows come in decreasing order and no
record is read, record bursts are written once each on ID 1 and whole, and
no record read is issued before the last record write response. The memory
model damages the scratch region between the passes on request, after a
given number of record write responses, and fails the test if a record read
arrives first.

.. list-table::
   :header-rows: 1

   * - requirement
     - tests
   * - ranges, DMIN at its limit, widths 16, 48 and 1920, heights 1, 2 and odd
     - ``top8_range64``, ``top8_range128``, ``top8_range192``,
       ``top8_dmin_limit``, ``top8_width16``, ``top8_width48``,
       ``top8_width1920``, ``top8_height1``, ``top8_height2``,
       ``top8_height_odd``
   * - each feature alone, none and all five
     - ``top8_feat_none``, ``top8_feat_subpix``, ``top8_feat_unique``,
       ``top8_feat_lr``, ``top8_feat_median``, ``top8_feat_conf``,
       ``top8_feat_all``
   * - four-path and eight-path jobs mixed, queued four deep
     - ``top8_mixed_queue``, ``top8_scratch_ignored`` (a four-path job whose
       scratch fields break every rule)
   * - latency, backpressure and R timing
     - ``top8_lat850``, ``top8_lat_random``, ``top8_lat0_backpressure``,
       ``top8_r_timing`` (record bursts delivered back to back at random
       times); ``rev_beats_*`` in the cnk_rev bench start bursts on every
       phase of the record RAM reads
   * - meshes
     - ``top8_mesh_outside``, ``top8_mesh_stepback`` (the generator stops
       unless the two passes flag different pixels)
   * - record damage between the passes, each ending with ``CORRUPT`` and
       ``REC_MISMATCH``
     - ``top8_damage_swap_beats``, ``top8_damage_move_burst``,
       ``top8_damage_flip_one``, ``top8_damage_flip_two``
   * - events in the reverse pass, at the switch and in the forward pass,
       one status each, the next job bit-exact and started within 4,000
       cycles, also at 850 cycles of latency
     - ``err8_bus`` and ``err8_bus_lat850`` (SLVERR and DECERR on an image
       read, a record write, the last record burst of the reverse pass, a
       record read and a map write, with a refused eight-path descriptor
       between them), ``err8_watchdog`` and ``err8_watchdog_lat850``,
       ``err8_abort`` and ``err8_abort_lat850`` (aborts in the reverse pass,
       at the switch, during the last record burst and in the forward pass)
   * - record buffer ECC
     - ``err8_ecc_rec_a``, ``err8_ecc_rec_b`` (single and double flips in the
       record RAM of each lane through a probe bound into the RAM wrapper)
   * - descriptor checks
     - ``top8_bad_desc`` (one descriptor per scratch rule) and the 61
       eight-path cases of ``csr_desc_check``
   * - reset in mid-traffic in each pass, with the memory model reset, then
       an APB access in the first cycle after reset
     - ``top8_reset_reverse``, ``top8_reset_forward``
   * - rate
     - ``top_perf_8path_1920x32`` (at most 6.4 cycles per output pixel)
   * - accuracy of the engine's own map
     - ``top_accuracy_ci_eight``

The record-damage generator checks with the model that each damage it picks
changes the record signature. A plain sum of record CRCs could not see a
burst of equal records moved to the next row, which these tests found, and
the signature now adds the squares (Design review).

Specification coverage
----------------------

The table maps the rules of the interface specification to the tests that
check them. A test is listed only where it compares the behaviour with the
reference model or with a value that the specification gives, so that it
fails when the behaviour is wrong. Every top-level test has the port monitor
of tb_top, which checks the bus rules, the job and status counts and the
stop after an event on every job it sees, and the burst monitor (AXI burst
rules). These tests are called "every top
test" below. The unit benches of csr.tests and safe.tests run cnk_csr and
cnk_safe against a stand-in datapath, with expected values from the
specification. The table was made by reading the test lists, the generators
and the benches. The ``spec_`` tests were added for the rows that had no test.

.. list-table::
   :header-rows: 1

   * - item
     - tests
     - notes
   * - PREADY in every access phase, no wait state
     - every top test, csr_reset
     -
   * - PSLVERR only for a push into a full queue and a pop of an empty one
     - csr_regmap, csr_queue, spec_regs, spec_meet
     - csr_regmap checks that no register write or read gets PSLVERR
   * - unmapped addresses read zero and ignore writes
     - csr_regmap
     - twelve addresses, among them 0xFFC and gaps of every block
   * - writes to read-only registers are ignored
     - csr_regmap
     - every read-only register and ECC_CORR_2, not the other counters
   * - PSTRB on register fields
     - csr_regmap
     - seven registers and a W1C write without strobes. Writes to
       write-only registers with no strobe are made but not checked
   * - PPROT ignored
     - spec_regs
     - the testbench drives PPROT 7 on every access of the test
   * - PADDR bits 1:0 ignored
     - spec_regs
     -
   * - AXI burst shape, 256-byte boundary, lock, cache, prot and QoS fields
     - every top test, rdma and wdma tests
     -
   * - IDs per stream, order per ID, stable valid and payload, WSTRB, RREADY
       and BREADY high
     - every top test
     -
   * - at least eight read and eight write bursts outstanding
     - top_outstanding, top_outstanding_lat_random, rdma and wdma tests
       with a minimum outstanding count
     - every top test prints its peaks (AXI burst rules)
   * - AWVALID and WVALID only for a burst whose data is complete
     - every top test
     - only the gap-free W burst is checked. The specification gives no
       bound from an AW to its first W beat (AXI burst rules)
   * - outputs in reset, first access after reset
     - every top test (power-up), top_reset_mid, top_reset_idle, csr_reset
     -
   * - reset returns every register to its reset value
     - spec_regs, csr_reset, top_reset_mid
     - spec_regs reads every register after an engine reset that follows a
       job, a corrected ECC error, a refused descriptor and set enables
   * - engine reset alone by the safe sequence
     - top_reset_idle, err_stop_reset, spec_regs
     -
   * - ID, VERSION and FEATURES
     - csr_regmap, every top test (FEATURES against the enables it uses)
     -
   * - RW fields and masks of CTRL, IRQ_ENABLE and the staging registers
     - csr_regmap
     - all ones, a pattern and zero
   * - P2 byte order in D_P2_n
     - every bit-exact top test
     - the tables are random and descending, so a wrong order changes the map
   * - STATUS fields
     - csr_stop, csr_queue, csr_queue_jobs, csr_drain_timeout,
       top_reset_idle, err_stop_reset
     - IDLE is also checked against the outstanding transactions whenever
       the top testbench polls it
   * - IRQ_STATUS write-one-to-clear
     - csr_regmap, spec_regs
     -
   * - write-only registers read as zero, and the write is the action
     - csr_regmap, spec_regs
     - spec_regs reads ABORT, ERR_CLEAR, ECC_CLEAR, D_PUSH and S_POP after
       writes, and pushes and pops with data 0
   * - D_PUSH copies the staging registers, which keep their values
     - spec_regs
     - a second push that rewrites only the tag and the output bases is
       bit-exact
   * - status registers show the queue head and read zero while it is empty
     - every top test (S_WORD, S_ERR_ADDR and CRCs of every job), csr_queue,
       spec_regs
     - spec_regs reads all six registers after popping a job
   * - S_CYCLES
     - every top test
     - compared with the cycles from the queue pop to the status push with
       one cycle of tolerance either way, because the specification does
       not say whether the pop cycle is counted
   * - error log (ERR_CAUSE, ERR_ADDR, ERR_CLEAR), first entry kept
     - csr_irq_errlog, csr_queue, every test of err.tests and phase.tests
     -
   * - ECC counters, granule and read rules, saturation, source 4 at zero
     - safe_ecc_burst_1, safe_ecc_burst_2, safe_ecc_saturate, err_ecc_*
     - the top-level check accepts a count between the flips and the reads
       of the flipped words
   * - ECC_CLEAR
     - safe tests, err_ecc_*, csr_irq_errlog
     -
   * - interrupt bits DONE, ERROR, FATAL, OVERFLOW and ECC
     - csr_queue, csr_irq_errlog, err_drain_timeout, err_ecc_*, every test
       of err.tests, spec_regs, spec_meet
     -
   * - o_irq is the OR of the enabled set bits
     - csr_irq_errlog, spec_regs, every top test at its end
     - ERROR and ECC in the unit bench, DONE, OVERFLOW and ERROR in
       spec_regs. spec_irq_fatal enables FATAL alone and holds o_irq low in
       every cycle through DONE, ECC, ERROR and OVERFLOW, then high from two
       cycles after the drain time-out status until FATAL is cleared
   * - descriptor limits, both sides of every rule
     - csr_desc_check, top_bad_desc, err_campaign_feat_*
     - verdicts from the model. The feature enables cannot fail in this
       build, because it implements all five
   * - a refused descriptor has no bus transfer and zero signatures
     - top_bad_desc, csr_queue
     -
   * - overlapping regions still end with one status
     - spec_overlap
     - the map over the job's own left image, the histogram inside the map
   * - memory layout of images, meshes, map and histogram
     - every bit-exact top test
     - strides with random gaps and random fill around every region
   * - rows read once in order, two map rows at most, histogram last
     - every top test
     -
   * - rectification, cost, paths and selection bit-exact
     - rect, dsi, sgm, sel and post tests, every bit-exact top test
     -
   * - codes 8 to 11, their order and the zero field of invalid pixels
     - sel and post tests, top_feat_* and top_scene_*
     - the code cover points are hit at every range
   * - sub-pixel, uniqueness, left-right check, confidence and median
     - sel and post tests, top_feat_*, top_scene_*
     - with floors on what each feature does
   * - map pixel format and histogram
     - every bit-exact top test
     -
   * - CRC signatures
     - every top test that ends a job with cause OK
     - zero signatures of refused descriptors in top_bad_desc
   * - when a descriptor is taken
     - csr_queue, csr_queue_jobs, csr_stop, csr_drain_timeout
     -
   * - one status per job, nothing outstanding at the start and end
     - every top test, cnk_status_formal
     -
   * - causes SLVERR and DECERR with the first failing address
     - err_rd_*, err_wr_*, err_phase_bus, err_campaign_*
     -
   * - cause WATCHDOG and its event cycle
     - err_watchdog, err_watchdog_sweep, err_phase_watchdog, csr_watchdog
     - the limits of the sweep are set from a reference job's S_CYCLES, and
       the outcome at each limit follows from the specification
   * - causes ABORT, DRAIN_TIMEOUT and NOT_STARTED
     - err_abort, err_abort_aw_hold, err_drain_timeout, csr_abort,
       csr_drain_timeout
     -
   * - a job killed in the middle of a row, then a narrower and a wider job
     - err_abort_mid_row, err_watchdog_mid_row
     - six abort cycles and six watchdog limits, no memory latency, so the
       status follows the event within a cycle
   * - the first event sets the cause, a later abort sets ABORTED
     - csr_irq_errlog, csr_watchdog, csr_abort, err_abort
     -
   * - CORRUPT on a double-bit error, the job goes on
     - err_ecc_*, csr_irq_errlog
     -
   * - an abort with another tag, or while idle, is ignored
     - err_abort, csr_abort, spec_abort_idle
     - spec_abort_idle writes aborts with both queues empty, with a finished
       job's status waiting and with the aborted tags queued behind STOP.
       Every interrupt is enabled and o_irq is held low in every cycle
   * - the drain: no new burst after 3 cycles, every burst completed,
       status within 4,000 cycles at 850 cycles of latency
     - every test of err.tests and phase.tests, cnk_stop_formal
     -
   * - the next queued job starts within 4,000 cycles of an event
     - every test of err.tests and phase.tests
     - the requirements' figure, measured only where a job is queued
       behind the event (Restart after an event)
   * - drain time-out, halt and NOT_STARTED whatever STOP says
     - err_drain_timeout, csr_drain_timeout
     -
   * - same cycle: D_PUSH into a full queue and a descriptor taken
     - spec_meet
     -
   * - same cycle: S_POP of an empty queue and a status push
     - spec_meet
     -
   * - same cycle: IRQ_STATUS clear and a new event on the bit
     - spec_meet
     - DONE and ERROR
   * - same cycle: ERR_CLEAR and a new error entry
     - spec_meet
     -
   * - same cycle: ECC_CLEAR and a new event
     - safe_ecc_burst_1, safe_ecc_burst_2
     -
   * - same cycle: ABORT and the completion
     - err_abort_race, csr_abort
     -
   * - same cycle: ABORT and a descriptor taken with the same tag
     - csr_abort, spec_abort_take
     - spec_abort_take also checks the cycle before and the cycles after
       the take (Abort around the take)
   * - same cycle: CTRL.STOP while a job runs
     - csr_stop
     -
   * - at most 3.2 cycles per pixel for 1920x32 at 192 levels
     - top_perf_1920x32, top_perf_feat_1920x32
     -

The ``spec_meet`` test places each access on the cycle of a queue pop or a
status push, and the expected outcome follows from the order of the access and
the pops and pushes seen on the nets of cnk_top. For the status rules it holds
descriptors that fail the check behind ``CTRL.STOP``, releases STOP and makes
the access 0 to 15 cycles later, one trial per delay. A released descriptor
can be taken in the next cycle, which no APB access can meet, so for a push
into a full queue the four entries wait behind a running job and ``D_PUSH`` is
written every other cycle until one is taken. Six jobs give six trials. Each
rule fails when no trial meets its event.

Abort around the take
~~~~~~~~~~~~~~~~~~~~~

``spec_abort_take`` writes ``ABORT`` with the tag of a job that is queued
behind a running one, from two cycles before to three cycles after the cycle
in which that job is taken. The take is the queue pop seen on the nets of
cnk_top. As in ``err_abort_race``, the running job's write responses are held
and released so that its status push, and the take that follows it, land on
known cycles. The first of ten trials finds the distance from the last
response to the take, and the others aim the abort at the offsets -2 to +3.
The expected outcome follows from the offset reached, by the specification.
Up to and including the take cycle no job with that tag runs, so the abort is
ignored, and the job must end OK without ``ABORTED`` and with the model's
CRCs and map. From the next cycle on the job runs, so it must end with cause
``ABORT``, ``ABORTED`` set, its status within the drain limit, nothing
outstanding at the push and no AR or AW after the event bound. The job
before it must end OK in every trial, and the test fails unless the offsets
-1, 0 and +1 are each reached at least once. In the run of the current RTL
the take came two cycles after the previous status push, and each of the
three offsets was reached twice. The abort applied at +1, +2, +3 and in the
first trial, and was ignored at -2, -1 and 0.

The specification gives the take cycle as the cycle in which the job starts,
so the testbench counts an abort in the cycle of the start net, one cycle
after the pop, as written while the job runs.

``spec_abort_take``, ``spec_abort_idle`` and ``spec_irq_fatal`` pass in the
CI run of the release tree, with the rest of ``make test``.

AXI burst rules
~~~~~~~~~~~~~~~

The specification says that ``awvalid`` and ``wvalid`` are raised only for a
burst whose data is complete in the engine. That is a statement about the
engine's state, and the ports show only part of it. Once a beat of a burst
has been taken, the rest of the burst is in the engine and nothing can hold
the next beat back. ``cnk_axi_burst_monitor`` therefore fails a top-level test
when ``WVALID`` is low in any cycle from the handshake of a burst's first beat
to the handshake of its ``WLAST`` beat, whatever ``WREADY`` does. Until that
first handshake the beat is held up by the rule that a raised valid stays
high, which tb_top checks. The monitor watches the engine's side of the
channel holds of tb_top, so a held AW still counts as presented.

The wording gives no bound on the time from an AW to the first beat of its
data, so that time is measured and printed but not checked. We tried the
stricter rule that ``WVALID`` is high in every cycle after the AW of a burst
is presented, and the engine breaks it in every burst of
``top_outstanding``, where it raises the first beat one cycle after its AW.
Over top.tests, err.tests, phase.tests and spec.tests the longest wait
printed was 3 cycles. If a bound is wanted, the specification has to state
it. The monitor also counts the bursts whose first beat was taken before their
AW was presented. The engine did not do that in any test run,
so only the wdma bench, which feeds the memory model W beats ahead of their
AW on purpose, covers that path of the model.

A read burst is outstanding from its AR handshake to the handshake of its last
R beat, and a write burst from its AW handshake to its B handshake. The monitor
prints both peaks at the end of every top-level test, and with
``+min_outstanding_reads=N`` or ``+min_outstanding_writes=N`` the test fails
when a peak stays below N. Two tests set both to the specification's eight:

.. list-table::
   :header-rows: 1

   * - test
     - job
     - memory
   * - ``top_outstanding``
     - 16x128, 64 levels
     - 850 cycles on reads and writes, 85% ready
   * - ``top_outstanding_lat_random``
     - 16x96, 64 levels
     - 400 to 850 cycles on reads and writes, 70% ready

The map is 16 pixels wide because writes come too slowly from a wide map. The
engine takes three cycles per pixel, so a 1920-pixel row gives one 16-beat
burst about every 384 cycles, and no more than three fit into the 850 cycles
of latency that the memory model allows. A 16-pixel row is one burst of two
beats, written about every 130 cycles, and the four histogram bursts follow
the last map burst closely. Reads need no special shape, because the line
caches ask for up to 64 rows of each image as a job starts.

The job of ``top_outstanding`` was also run at other write latencies, with
850 cycles of read latency and every ready at 100%, outside the make targets:

.. list-table::
   :header-rows: 1

   * - write latency (cycles)
     - peak outstanding writes
   * - 0
     - 2
   * - 20
     - 3
   * - 100
     - 6
   * - 200, 300, 500 or 850
     - 8

The read peak was 16 at every read latency from 20 cycles up, and 1 at
latency 0. Neither peak goes past 16 reads or 8 writes however long the
latency, so these look like the engine's own limits. We ran the 123 tests of
top.tests, err.tests, phase.tests and spec.tests with ``dv/run_tests.py``, as
``make test`` runs them, and 120 reached 16 reads (not ``top_bad_desc``, which
has no traffic, ``top_height1`` with 6 and ``top_height2`` with 9). Their
write peaks ranged from 2 to 8. The 13 tests that reached 8 all draw write
latencies up to at least 200 cycles.

Both checks were made to fail on purpose, outside the make targets, with
deliberate test bugs. A copy of tb_top under the build folder dropped
``WVALID`` towards the memory and ``WREADY`` towards the engine for one cycle
in every 61, except on a beat that was already waiting, so that the memory
model's own checks stayed quiet. ``top_outstanding`` then failed with ``AXI
burst rule: WVALID low inside a W burst after 1 of its beats were taken``, and
``top_lat_random`` with the same message after 7 beats. The product build run
on the vectors of ``top_outstanding`` with ``+min_outstanding_writes=9``
failed with ``peak of 8 outstanding write bursts, the test needs 9``, with
``+min_outstanding_reads=17`` in the same way for 16 reads, and with a read
latency of 0 and a write latency of 100 cycles with ``peak of 5 outstanding
read bursts, the test needs 8``.

Restart after an event
~~~~~~~~~~~~~~~~~~~~~~

The requirements ask that after an event the engine starts the next queued
job within 4,000 cycles. With ``+err_checks`` tb_top measures this for every
event that has a job queued behind it, and fails the test when the start comes
later than ``EVENT_TO_NEXT_START_LIMIT`` (4,000). The count starts at the
event cycle given in the specification, and for a descriptor that fails the
check in the cycle in which that descriptor is taken. It ends at the next
start seen on the start net of cnk_top, which comes one cycle after the queue
pop. A refused descriptor never starts, so when the next descriptor is refused
we count to its pop instead. Note that the status check counts a watchdog
expiry from the start net, so its event-to-status figure for the watchdog is
one cycle short.

We measure an event only when the specification lets the engine take the next
descriptor at once. The testbench follows the descriptor queue, the status
queue and ``CTRL.STOP`` from the APB writes at the port. At the status push of
the event it needs a descriptor in the queue, STOP clear, room in the status
queue and an engine that is not halted. Any other event is logged as not
measured, with the reason, and is not counted. If STOP is set while a measured
event still waits, the event is dropped the same way. A test also fails as
soon as the bound passes with no start, and when a measured event is still
waiting at its end.

Each measured event prints a line such as ``NEXT_START tag=16 cause=1 next=17
started event_to_take=120 event_to_start=121``, and each test ends with one
line ``NEXT_START SUMMARY measured=2 max=121 limit=4000`` followed by the
counts of events that were not measured. The older tests queue a job behind
most of their events, but none behind a refused descriptor or a phase bus
error, and run bus errors at the specification's 850 cycles of latency only
in the campaigns. We added ``err_bad_desc_queue``, which queues two refused
descriptors and a clean job behind a running job, ``err_phase_bus_queued``,
which pushes each job of ``err_phase_bus`` before the status of the one ahead
of it is awaited, and ``err_rd_left_lat850``, ``err_wr_map_lat850`` and
``err_abort_lat850``, which run the existing bus error and abort cases at 850
cycles.

A run of the 47 ``err_`` tests of err.tests and phase.tests measured 91 events
in 28 tests. The other 19 tests either have no event (the ECC tests) or none
with a job queued behind it. Of the 22 events that were not measured, 20 had
no descriptor queued, one left the engine halted (``err_drain_timeout``) and
one had STOP set (``err_stop_reset``).

.. list-table::
   :header-rows: 1

   * - event
     - events measured
     - longest, event to next start (cycles)
     - test
   * - SLVERR
     - 18
     - 866
     - err_rd_left_lat850
   * - DECERR
     - 21
     - 862
     - err_rd_left_lat850
   * - watchdog expiry
     - 21
     - 275
     - err_phase_watchdog
   * - refused descriptor
     - 2
     - 2
     - err_bad_desc_queue
   * - software abort
     - 29
     - 874
     - err_abort_lat850

These figures come from the ``err_`` tests of ``make test``. In every measured
event that had a drain, the queue pop came 2 cycles after the status push and
the start 3 cycles after it.

Macro models and the tiling bench
---------------------------------

In synthesis (``CNK_RAM_MACROS``) every RAM above 4,096 bits is tiled onto
ASAP7 macros, by ``cnk_ram_tiles`` for the single-port wrapper and by
``cnk_ram_2p_tiles`` for the two-port one. The Verilog models that come with
the ASAP7 platform of the OpenROAD flow do not serve (the fakeregfile models
compile in neither Icarus nor Verilator, and the fakeram7 models OR the write
data into the stored word), so we keep our own in ``dv/tb/macros``, one
module per macro of ``syn/fakeram7_bb.sv`` with the same name and pins,
listed in ``dv/tb/macros/macros.f``. Each is a thin wrapper around one of two
shared models, ``cnk_fakeram_model`` and ``cnk_fakeregfile_model``, which
take the depth and width as parameters. They compile in Verilator and in Icarus
(``iverilog -g2012``). The liberty files give the pin directions, the rising
clock edge that every pin is timed against and the memory read and write
groups, but no polarity and no value for a read during a write. The models
take the following:

.. list-table::
   :header-rows: 1

   * - behaviour
     - fakeram7 (single port)
     - fakeregfile (one read, one write port)
   * - clock
     - ``clk``, rising edge
     - ``rclk`` for the read port, ``wclk`` for the write port, rising edge
   * - enables
     - ``ce_in`` and ``we_in``, active high
     - ``ren_in`` and ``wen_in``, active high
   * - write
     - whole word, no mask
     - only the bits whose ``wmask_in`` bit is set
   * - read
     - the word at ``addr_in`` is on ``rd_out`` after the edge and held until
       the next enabled edge
     - the word at ``raddr_in`` is on ``rdata_out`` after the edge and held
       until the next read
   * - output on a write
     - unknown (X)
     - not changed, and a read of the word being written returns the old word
   * - initial contents
     - none, so X in Icarus and the random initial state in Verilator
     - as fakeram7
   * - unknown enable or address
     - X on the output, and X in every word when it could be a write
     - as fakeram7, per port

The wrappers cannot be built with the macro view in the simulation binary,
because ``CNK_RAM_MACROS`` would switch every RAM of the engine at once and
the other benches need the behavioural models and their ``flip_bit`` task.
``tb_ram_tiles`` therefore instantiates the two tiling modules directly, and
``dv/tb/tb.f`` adds them and the macro models to the one build. Each RAM is
first written at every address. Then 4,000 cycles of random traffic follow,
45% reads and 35% writes on a single-port RAM, and a read and a write at 50%
each on a two-port RAM, never to the same word in one cycle because
``cnk_ram_2p`` leaves that undefined. Every read is compared in the next cycle
against an array model in the bench. The bench also checks which macro each
tiling picked, against a table worked out apart from the RTL with the same
footprint rule. All RAMs run at once, and the test takes about 8,100 cycles.

.. list-table::
   :header-rows: 1

   * - RAM
     - depth x width
     - macro
     - rows x columns
   * - cnk_sgm path buffer bank
     - 1920 x 702
     - fakeram7_2048x39
     - 1 x 18
   * - the same at the layout width (block ``sgm_bank``)
     - 512 x 702
     - fakeram7_256x256
     - 2 x 3
   * - cnk_rect line cache bank
     - 1920 x 156
     - fakeram7_2048x39
     - 1 x 4
   * - cnk_post disparity rows, per granule
     - 1920 x 39
     - fakeram7_2048x39
     - 1 x 1
   * - cnk_sgm row minimum
     - 1920 x 14
     - fakeram7_2048x39
     - 1 x 1
   * - cnk_cost line buffer slot
     - 240 x 80
     - fakeram7_256x32
     - 1 x 3
   * - cnk_mesh node rows
     - 64 x 156
     - fakeram7_64x28
     - 1 x 6
   * - cnk_wdma histogram bins (two-port)
     - 64 x 156
     - fakeregfile_64x64
     - 1 x 3
   * - one per remaining shape
     - 4096 x 40, 512 x 385, 160 x 103, 512 x 69, 300 x 65, 160 x 35,
       96 x 65, 160 x 76
     - fakeram7_2048x39, 256x256, 128x64, 256x32, 256x34, 64x21, 64x25,
       64x28
     - 2 x 2, 2 x 2, 2 x 2, 2 x 3, 2 x 2, 3 x 2, 2 x 3, 3 x 3
   * - one per remaining shape (two-port)
     - 160 x 65, 24 x 171
     - fakeregfile_128x64, fakeregfile_32x46
     - 2 x 2, 1 x 4

The engine's widths include the SECDED check bits, as elaborated for
``cnk_top`` at the full width of 1920 pixels. The footprint rule never picks
fakeram7_64x256, because a tiling of fakeram7_64x28 is smaller at every size,
so the bench runs that model on its own against the same kind of array model.
The two smaller fakeregfile shapes can only ever get one row of macros.

Two faults were applied to copies of the tilings, outside the make targets, to
see that the bench fails on them, and it did: a write mask of a single bit in
``cnk_ram_2p_tiles`` (failed at the 24 x 171 RAM) and a read row register held
at row 0 in ``cnk_ram_tiles`` (failed at the 96 x 65 RAM). The bench does not
reach the macro branch of ``cnk_ram_1p`` and ``cnk_ram_2p`` themselves (the
4,096-bit threshold and their port connections), and it cannot show X, because
Verilator has two states. How far the models match the real macros rests on
the liberty files alone.

Feature tests on scenes
-----------------------

The older feature tests of top.tests run on random texture under shifted
meshes. There the features can pass a test while they hardly act, because
uniqueness rejects most pixels of some jobs and confidence sits at level 7.
The ``top_scene_`` tests run every feature alone, and all five together, on
scenes from the generator of ``make accuracy`` at 64, 128 and 192 levels. Each
job carries floors on how many pixels its features acted on, counted in the
model's map for the test's own inputs. ``gen_top.py`` prints every count with
its floor and stops with an error when a count is below its floor, so the test
fails before it is simulated. The map of the RTL is then compared with the
model bit for bit, as in every top-level test.

The scenes are in ``dv/tests/cases/feature_scenes.json``. All are 256x16
pixels with the texture of the accuracy set. Two geometries are crossed with
noise 2 and 8, identity and warped meshes, and the three ranges (64 levels from
``DMIN`` 16, 128 from 4 and 192 from 0). The geometries are:

* ``depth``, a slanted background with a nearer full-height box and a nearest
  box. The right camera cannot see a strip left of each box.
* ``flatbox``, a slanted textured plane behind a textureless box, whose
  minima are flat.

The settings are the recommended settings of the specification, copied into
``SCENE_SETTINGS`` of the generator so that the floors stay with the values
they were measured at. The changes of each test, the floors and the reason for
each are in ``SCENE_CASES`` beside it. Every floor is half of the model's count
for that job, so a change of scene, model or setting that halves what a
feature does fails the test.

.. list-table::
   :header-rows: 1

   * - count
     - pixels counted
   * - ``unique_rejects``, ``unique_passes``
     - code ``UNIQUE``, and pixels with a match that the test kept (codes 0 to 7
       and ``LR``)
   * - ``lr_fails``, ``lr_passes``
     - code ``LR``, and valid pixels with the check enabled
   * - ``median_changes``
     - valid pixels whose map disparity differs from the checked disparity
       before the median
   * - ``fits``
     - valid pixels with k* - 1 and k* + 1 both valid
   * - ``offset_each``
     - the smallest count over the 17 offsets from -8 to +8 among the fits
   * - ``level_each``
     - the smallest count over the eight confidence levels of valid pixels

The offsets are recomputed from the model's sums with the formula of the
specification and must equal the model's own, or the generator stops. An offset
of -8 and one of +8 both give a fraction field of 8, which is why the counts use
the model's offsets rather than the map. The case den = 0 of the specification
cannot occur. The winner is the lowest k with the smallest sum, so c0 is above
c1 and c2 is at least c1, and den is at least 1. The generator prints the
number of fits with den = 0 (``fits_den_zero``), and it is 0 in every job of
``make test``.

The counts below are those of the model for each test's job, with the floor in
parentheses. For ``fits`` the smallest offset bin follows after a slash, and
for the confidence tests the count is the smallest level. All 18 maps are
bit-exact with the model (``make test``).

.. list-table::
   :header-rows: 1

   * - test
     - scene
     - change from the recommended settings
     - counts (floors)
   * - ``top_scene_subpix_r64``
     - ``depth_n2_warp_64``
     - none
     - fits 3476 (1738) / 38 (19)
   * - ``top_scene_subpix_r128``
     - ``depth_n2_warp_128``
     - none
     - fits 3685 (1842) / 33 (16)
   * - ``top_scene_subpix_r192``
     - ``depth_n2_id_192``
     - none
     - fits 3943 (1971) / 63 (31)
   * - ``top_scene_unique_r64``
     - ``flatbox_n8_warp_64``
     - ``UNIQ_RATIO`` 3
     - rejects 948 (474), passes 2725 (1362)
   * - ``top_scene_unique_r128``
     - ``flatbox_n8_warp_128``
     - ``UNIQ_RATIO`` 2
     - rejects 983 (491), passes 2934 (1467)
   * - ``top_scene_unique_r192``
     - ``flatbox_n8_warp_192``
     - none
     - rejects 716 (358), passes 3301 (1650)
   * - ``top_scene_lr_r64``
     - ``depth_n8_warp_64``
     - none
     - fails 851 (425), passes 2822 (1411)
   * - ``top_scene_lr_r128``
     - ``depth_n8_id_128``
     - ``LR_THRESH`` 0
     - fails 1113 (556), passes 2919 (1459)
   * - ``top_scene_lr_r192``
     - ``depth_n8_warp_192``
     - ``LR_THRESH`` 2
     - fails 1763 (881), passes 2254 (1127)
   * - ``top_scene_median_r64``
     - ``depth_n8_warp_64``
     - none
     - changes 428 (214)
   * - ``top_scene_median_r128``
     - ``depth_n8_warp_128``
     - none
     - changes 492 (246)
   * - ``top_scene_median_r192``
     - ``depth_n8_warp_192``
     - none
     - changes 593 (296)
   * - ``top_scene_conf_r64``
     - ``flatbox_n2_warp_64``
     - ``CONF_SHIFT`` 4
     - smallest level 91 (45), levels 514 373 209 150 120 91 98 2118
   * - ``top_scene_conf_r128``
     - ``flatbox_n2_id_128``
     - ``CONF_SHIFT`` 5
     - smallest level 179 (89), levels 1290 247 184 179 201 229 242 1460
   * - ``top_scene_conf_r192``
     - ``flatbox_n2_warp_192``
     - ``CONF_SHIFT`` 3
     - smallest level 170 (85), levels 452 399 348 299 254 184 170 1911
   * - ``top_scene_all_r64``
     - ``depth_n8_warp_64``
     - ``CONF_SHIFT`` 5
     - rejects 309 (154), passes 3364 (1682), fails 635 (317), passes 2729
       (1364), changes 1190 (595), fits 2700 (1350) / 45 (22), smallest
       level 109 (54)
   * - ``top_scene_all_r128``
     - ``depth_n8_warp_128``
     - ``CONF_SHIFT`` 5
     - rejects 391 (195), passes 3526 (1763), fails 1032 (516), passes 2494
       (1247), changes 1023 (511), fits 2470 (1235) / 31 (15), smallest
       level 73 (36)
   * - ``top_scene_all_r192``
     - ``depth_n8_warp_192``
     - ``CONF_SHIFT`` 5
     - rejects 546 (273), passes 3471 (1735), fails 1304 (652), passes 2167
       (1083), changes 829 (414), fits 2142 (1071) / 13 (6), smallest
       level 84 (42)

The all-feature tests use ``CONF_SHIFT`` 5 because at the recommended 2
nearly every valid pixel of these scenes is at level 7, and uniqueness removes
the small margins that would give levels 0 and 1. About half of the uniqueness
rejects of ``top_scene_unique_r64`` lie in the textureless box, and about half
to two thirds of the left-right fails lie on pixels that the scene generator
marks as occluded. With 192 levels on 256 columns the pixels left of column
191 search a shortened range, so the jobs at 192 levels also cover the
left-edge invalid disparities with every feature on.

The 18 tests took 110 s of CPU time (user and system, generation included)
when they were run alone from the lists of ``make test`` with three processes
on a busy machine, 62 s of it in the simulator. A whole ``make test`` took
1,926 s of CPU time on the same machine, so they add about 6%.

Older all-feature jobs
~~~~~~~~~~~~~~~~~~~~~~

The older all-feature jobs keep their inputs and settings and now carry floors
too, in ``EXISTING_FLOORS`` of the generator, by case and seed. A count gets a
floor of half its value when the model's count is at least 50 (at least 2 in
every offset or level bin). A case with floors run at another seed stops the
generator, so a changed seed cannot drop them silently. The counts that stay
below that rule have no floor and are listed here, because these jobs do not
show those features acting:

.. list-table::
   :header-rows: 1

   * - test
     - without a floor
   * - ``top_feat_all``
     - confidence levels 0 to 2 never occur
   * - ``top_feat_all_r128``
     - 17 left-right fails (1504 of 2095 pixels with a match are rejected by
       uniqueness), offset +7 once, only confidence level 7
   * - ``top_feat_all_r192``
     - confidence levels 0 and 1 never occur
   * - ``top_feat_all_1920``, ``top_feat_queue`` (job 65)
     - only confidence levels 6 and 7 occur
   * - ``top_feat_queue`` (job 69)
     - 16x4 pixels, no count reaches 50
   * - ``top_feat_dmin_limit``
     - job 75 has 41 left-right fails, 19 median changes and missing offsets,
       job 76 has 25 median changes and offset +8 once, both only confidence
       level 7, and job 77 has 41 uniqueness rejects
   * - ``top_feat_mesh_outside``
     - job 62 never has offset -8 and has +8 once, job 63 (64x8) stays below
       50 in rejects, fails and median changes and misses offsets and levels
   * - ``top_feat_lr_stall``
     - only confidence level 7 occurs
   * - ``top_feat_lr_stall_row_end``
     - uniqueness at ratio 1 rejects 13,355 of the 13,433 pixels with a
       match, so there are 7 left-right fails, no median change, 57 fits and
       only confidence level 7
   * - ``top_perf_feat_1920x32``
     - confidence levels 0 to 3 and 5 never occur
   * - ``top_perf_feat_1920x32_r128``
     - only confidence level 7 occurs

``top_feat_all_r64``, ``top_feat_ties`` (job 57) and
``top_perf_feat_1920x32_r64`` have a floor on every count. The one-feature
tests ``top_feat_<feature>`` and ``top_feat_<feature>_r<levels>`` have no
floors. Each still checks that its feature changes at least one pixel of its
job, and their counts, which the generator prints for every job with a
feature, show uniqueness, the left-right check, the median and the sub-pixel
fit acting on 75 pixels or more, and every offset and every confidence level
occurring, except in ``top_feat_conf_r192``, where confidence levels 4 and 5
never occur and levels 3 and 6 occur once.

Accuracy
--------

``make accuracy`` runs the bit-exact model with all five features on and the
recommended settings of the specification over 36 synthetic scenes of 640x120
pixels, and over one more scene outside the target set. Each scene is a set
of textured planes with a known disparity, rendered into both source images
so that rectification through each camera's mesh gives the intended pair,
with Gaussian noise added to the source images. The set crosses three
geometries (one fronto-parallel plane, one slanted plane, and four planes at
different depths with occlusion edges), two noise levels (2 and 8 grey levels
on a texture of about 16 grey levels standard deviation), identity and warped
meshes for both cameras, and ranges of 64 levels from 8, 128 from 0 and 192
from 0. The scene outside the target set has a textureless box in front of a
textured plane. The generator is ``dv/model/scenes.py``, and its parameters
are in ``dv/tests/cases``. The README (Accuracy) gives the results. The run
with 37 scenes in two processes took 339 s on 8 cores shared with a layout
run and other builds.

A pixel is bad when its disparity is more than one pixel from the truth. We
measure on non-occluded pixels only, that is pixels whose match is not hidden
by a nearer plane, not left of the right image and inside both source images.
A non-occluded pixel that the engine marks invalid (no match, uniqueness or
left-right check) counts as bad. Rejecting a pixel then never improves the
figure, so a map cannot pass by giving up on hard pixels. The share of valid
pixels and the bad share among valid pixels are printed next to it. A scene
that misses a limit is printed with MISS and stays in the set. The run fails
only when a scene cannot be run or a figure cannot be computed.

The floating-point SGM in ``dv/model/float_sgm.py`` is written from the
specification and shares no code with the model. It keeps the algorithm
(census and SAD, four paths with P1 and the P2 table, the lowest-disparity
tie rule, uniqueness, left-right check, median) and drops the fixed-point
arithmetic. Mesh positions and samples are real, the cost blend has no floor
and no 255 ceiling, path costs are real and unbounded, and the sub-pixel
offset is the real vertex of the parabola. Its agreement with the model
therefore measures what the fixed-point choices cost, not how good the
algorithm is. The float SGM has no line-cache window, so a mesh that moves
the window would make it differ from the engine by more than rounding. No
accuracy scene does this.

``top_accuracy_ci`` in ``make test`` runs one scene of
``dv/tests/cases/accuracy_ci.json`` (a background plane and a nearer
full-height box, warped meshes, noise 2) through the RTL at 160x32 and 64
levels, compares the map with the model bit for bit, then reads the map back
from the testbench's memory model and checks both figures against the same
limits. The engine's map is bit-exact with the model's and gives 2.49% bad
pixels and 100.00% agreement. The box spans the full height because a
horizontal depth edge in a 32-row image weighs far more than in a full frame.

``planes_n8_warp_192`` misses the bad-pixel limit with 4.57% (limit 4%) at the
recommended settings, 322 bad pixels too many. Three quarters of its bad
pixels lie within 5 pixels of a depth edge, 45% in the row of a horizontal
depth edge and the four rows below it, and 13% in the top three rows, where
the downward paths have no history. Two thirds of them are pixels rejected
by the uniqueness test or the left-right check. We searched the cost blend
and the P2 table together over 32 settings of the model (census weights 1 to
15, shifts 1 to 5, flat tables and tables falling with the intensity step
from 24 to 96), and the best gave 4.57% with ``WC`` 3, ``WS`` 1, ``SHIFT`` 3
and the recommended table. Tables that start lower or higher or fall more
steeply were worse, and a flat table of 56 gave 4.60%. The table cannot
single out the depth edges of these scenes, because the intensity step
across them is hardly larger than inside a plane (P2 index 0 for 65% of the
steps across a vertical depth edge against 75% overall). ``P1`` of 8 or 16
or a left-right threshold of 2 gave 4.55% to 4.70%, and switching the
uniqueness test off gave 4.28%. The other settings were run with the
``--set`` option of ``dv/tests/accuracy.py``, the script behind ``make
accuracy``, which itself keeps the recommended settings.

The self-check of the model includes a slanted plane with a textureless
quarter, on which the model gives 7.6% bad pixels. It is marked there as an
expected failure, because the 4% figure of the requirements applies to
textured scenes.

Mutants
-------

``make mutants`` checks that the tests can see a fault. The table
``dv/mutants/mutants.tsv`` holds 71 one-line faults, and each row names the
test that must fail when its fault is present. These are deliberate test bugs,
and they are only ever applied to a copy of the tree under the build folder.

``dv/mutants/draw.py`` lists the statement and condition lines of the units
(blank lines, comments, declarations, instance connections, assertions and
code under ``ifndef SYNTHESIS`` are left out). A line is a control line when it
tests a condition or assigns a signal whose name marks state, valid, ready,
credit, count, select and the like, and a data line otherwise. The script
draws from each class with ``shuf`` from a seeded random source, and each
drawn line gets one fault, picked with the same seed from the operators that
apply to it:

.. list-table::
   :header-rows: 1

   * - operator
     - example
   * - ``invert_condition``
     - ``if (pix_fire)`` becomes ``if (!(pix_fire))``
   * - ``swap_eq_ne``, ``swap_lt_le``
     - ``==`` and ``!=``, ``<`` and ``<=``, ``>`` and ``>=``
   * - ``swap_and_or``, ``swap_plus_minus``
     - ``&&`` and ``||``, ``&`` and ``|``, ``+`` and ``-``
   * - ``drop_term``
     - ``a && b`` becomes ``a``
   * - ``constant_by_one``
     - ``1'b0`` becomes ``1'b1``, ``COL_W'(2)`` becomes ``COL_W'(3)``
   * - ``stick_bit``
     - an operand of a logic operator, or ``'0``, replaced by a constant
   * - ``swap_ternary``
     - ``c ? a : b`` becomes ``c ? b : a``

The table was drawn four times, and each draw records its seed and scope in
a comment line above its rows:

.. list-table::
   :header-rows: 1

   * - rows
     - seed
     - drawn from
     - control, data
   * - 1 to 30
     - 4711
     - every line of the eleven units
     - 15, 15
   * - 31 to 46
     - 2609
     - lines added or changed after the first draw, in the eleven units and
       ``rtl/common``, without ``rtl/mesh`` and ``rtl/wdma/cnk_wdma_hist.sv``
     - 8, 8
   * - 48 to 55
     - 1221
     - lines of ``rtl/mesh`` and ``rtl/wdma/cnk_wdma_hist.sv`` added or changed
       after the first draw
     - 4, 4
   * - 56 to 71
     - 5309
     - lines of the twelve units, cnk_rev among them, added or changed by the
       eight-path work
     - 8, 8

The second draw covers what was built after the first one: the rebuilt
cnk_sel with its uniqueness, sub-pixel and right-winner modules, the post
features (left-right check, median, shared row array) and the RAM granule and
macro tiling code in ``rtl/common``. It was made with ``draw.py --top-up
--seed 2609 --control 8 --data 8 --units <the eleven units> common --since
<commit of the first draw> --exclude rtl/mesh/ --exclude
rtl/wdma/cnk_wdma_hist.sv``. The mesh unit and the histogram writer were left
out because they were being rewritten at the time.

The third draw covers them with the rule of the second one, so it takes the
lines of ``rtl/mesh`` and ``cnk_wdma_hist.sv`` that were added or changed after
the first draw. Its pool held 60 control and 31 data lines, 46 of them in
cnk_wdma_hist, 34 in cnk_mesh_nodes and 11 in cnk_mesh_walk. The other
statement lines of the mesh have not changed since the first draw, whose pool
held them. It was made with ``draw.py --top-up --seed 1221 --control 4 --data
4 --units mesh wdma --since <commit of the first draw> --exclude
rtl/wdma/cnk_wdma.sv --exclude rtl/wdma/cnk_wdma_pkg.sv --exclude
rtl/wdma/cnk_wdma_row.sv``.

The fourth draw covers the eight-path mode. cnk_rev joined the units of
``draw.py`` for it, and the draw took the lines of the twelve units that were
added or changed after the last commit before the eight-path work. Its pool
held 242 control and 146 data lines. ``rtl/common`` changed only in
declarations, which hold no candidate line, so it was not named. The draw was
made with ``draw.py --top-up --seed 5309 --control 8 --data 8 --units <the
twelve units> --since <last commit before the eight-path work>``. The rows of
each draw were committed before any of them was run.

Row 47 was not drawn. No draw reached the recurrence of cnk_sgm_path, so we
added one fault there outside the draws, with an operator from the list
(``swap_plus_minus`` on the subtraction of the predecessor minimum), and a
comment line in the table says so. ``sgm_g3_96x9`` kills it, because the sums
no longer match the model.

The script does not pick the tests. Each row's test was chosen from the unit's
bench after the draw and written into the table. Rows only leave the table
when their fault does not build or their line is gone, and later draws only
add rows.

``dv/mutants/run.py`` finds each row's line by its old text within 60 lines
of the recorded number, so edits above it do not matter. It builds every bench
that the table uses once without a fault and runs each named test there, which
must pass. Then, for every row, it copies the tree, replaces the line, builds
only that row's bench as the Verilator top (``--top-module tb_<bench>``) and
runs the test with ``dv/run_tests.py``, so the seeds are those of ``make
test``. Mutant builds compile the start-up code without optimisation and go
through ccache, so the C++ files that a fault does not touch are not compiled
again.

A row is killed when its test fails with ``TEST FAILED``, an assertion or the
bench's cycle watchdog. It survived when the test passed. A build error, a
wall-clock time-out (four times the unmutated run plus two minutes), a crash
and a line that is gone are reported as such and are not kills. ``make
mutants`` prints the table with the outcome of each row and fails when a row
survived without a waiver in its table row, or when a row could not be run. A
survivor gets a new or stronger test, or an equivalence proof, and at most two
rows may carry a waiver with its reason. A survivor that has neither yet is
marked ``survivor``. It is an open known issue, listed in the README, and it
does not fail the run, in the same way as a test in
``dv/tests/known_failures.txt``. When a proof runs past its time limit, sby is
ended, but the Yosys process that it started can keep running. The ``outcome``
column of the table is empty for a row that its test must kill, and
``waived``, ``equivalent`` or ``survivor`` for the others, each with its
reason in the ``reason`` column.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A row marked ``equivalent`` is proved instead of simulated, in the way mcy
does it. ``dv/mutants/prove.py`` applies the fault to a renamed copy of the
module (``cnk_safe_mutant``) and, when the proof needs the module's user,
renames each module above it and points its instance at the copy. It then
writes a miter of the original and the mutated module on the same free inputs.
Both copies start from the same arbitrary state, reset is asserted in the
first cycle, and from the next cycle on every output is asserted equal.
Every register other than the mutated one is asserted equal in every cycle,
which holds trivially in the first cycle and is what lets induction close. We
state these equalities outside the first-cycle test on purpose, because the
solver can then substitute one copy's registers for the other's. Inside it,
the multipliers of the descriptor check had to be solved twice and the
induction step of row 25 did not finish in 5 minutes.

The requirements ask for survivors to be proved equivalent with eqy or mcy.
``prove.py`` follows the method of mcy (a miter of the original and the
mutated module, proved by sby) without running mcy itself, and rows 34 and 42
are shown by netlist comparison, so neither tool is used.

Where the mutated register differs between the copies after reset, the row
names an invariant file in ``dv/mutants/equiv``. Its expressions relate the two
copies (for row 25, a slot whose check result is back holds the same
``ok_r`` in both). They are asserted from the cycle after reset like the
outputs, so sby proves them in the same run, and they are what the induction
step assumes. Registers that the fault changes without reaching an output are
listed as ``unequal`` and left out of the equalities, and the invariants cover
them instead. SymbiYosys runs the miter with the mode, engine and depth given
for the row in ``dv/mutants/equiv/proofs.tsv``. Only a PASS from sby counts. A
counterexample, an undecided proof, a crash or the time-out in that file fails
the row. eqy does not fit these faults, because it starts both designs from any
matched state rather than from reset.

A proof that runs past its time limit is reported as ``undecided`` and fails
the run like any other row that was neither killed nor proved. sby starts each
of its tools (Yosys, yosys-smtbmc and the solver) in a process group of its
own, so ending the process group of sby would leave them running. We start sby
as the leader of a new session instead (``dv/process_session.py``). On a
time-out it gets SIGTERM and five seconds to stop its tools, and then every
process still in the session is sent SIGKILL, because all descendants stay in
the session. The run reports an error when any of them outlives that. The
Yosys runs that build the miter and the mutant builds, whose compiler
processes Verilator starts, are ended in the same way. ``dv/mutants/run.py
--sby-timeout <seconds>`` replaces the time limit of every sby run, so the
time-out path can be tried on one row (for example ``--only 43 --sby-timeout
5``).

Three rows of the second draw lie in code that only synthesis reads (the
macro tiling under ``CNK_RAM_MACROS``). Row 38 is now killed by the tiling
bench (Survivors). For rows 34 and 42 ``prove.py`` elaborates the
whole engine with Yosys and read_slang in the view of ``make synth``
(``SYNTHESIS`` and ``CNK_RAM_MACROS`` defined, the fakeram black boxes, the
hierarchy kept), once without and once with the fault, and compares the
netlists module by module with source positions left out. The row is
equivalent when all 1030 modules are the same, so the engine that would be
taped out does not change. That says nothing about other sizes. A RAM that
picked the 256x34 shape, for example, would get no macro at all under row 38.

.. list-table::
   :header-rows: 1

   * - row
     - miter top
     - proof
     - result
   * - 10
     - cnk_safe
     - full proof, 2-induction with bitwuzla
     - PASS in 10 s
   * - 25
     - cnk_csr_desc_queue in ``cnk_desc_head_gate``
     - full proof, 2-induction with bitwuzla, invariant on ``ok_r`` of
       checked slots
     - PASS in 7 s
   * - 27
     - cnk_rdma, all four streams mutated
     - full proof, 2-induction with bitwuzla, invariant on ``word_r`` of
       active streams
     - PASS in 6 s
   * - 39
     - cnk_sel_refine
     - full proof, 2-induction with bitwuzla, invariants on ``numer_r`` and
       the divider stages whose pixel asks for a fit
     - PASS in 1 s
   * - 45
     - cnk_sel_divider
     - full proof, 2-induction with bitwuzla, invariants on the decided
       quotient bits of each stage
     - PASS in 1 s
   * - 54
     - cnk_wdma_hist
     - full proof, 2-induction with bitwuzla, invariants on the picks and
       forwarded words that a valid pixel uses
     - PASS in 101 s
   * - 49
     - cnk_wdma in ``cnk_wdma_rows_gate``
     - full proof, 2-induction with bitwuzla, invariants on the pixels in the
       input skid, the finished rows, the take stage and the response queue
       pointers
     - PASS in 140 s
   * - 62
     - cnk_wdma_rec
     - full proof, 2-induction with bitwuzla, invariant on the address flags
       of slots never opened since reset
     - PASS in 13 s
   * - 66
     - cnk_rdma, all four streams mutated
     - full proof, 2-induction with bitwuzla, invariant on the placement and
       addresses of active streams
     - PASS in 16 s
   * - 67
     - cnk_wdma_rec
     - full proof, 2-induction with bitwuzla, invariant on ``open_slot_r``
     - PASS in 26 s
   * - 34, 42
     - cnk_top, ``make synth`` view
     - same elaborated netlist
     - same 1030 modules, 20 s and 10 s

The times are those of the last ``make mutants`` run, as
``dv/mutants/results.tsv`` records them, except those of rows 49, 54, 62, 66
and 67, which come from runs of those rows alone (Survivors). The first
elaboration row
also elaborates the engine without the fault, which the other one reuses.

Row 54 sets the picks of the histogram's decode stage to all ones at reset and
clear. The decode stage holds no pixel then, so the fault only changes the
next ``write_data_r``, which is not written to the RAM, and that word moves
down ``held_data_r`` without being picked. A pick is set only for a word that a
valid pixel ahead in the pipeline wrote. The invariants in
``row54_invariants.txt`` say that a valid decode stage has the same picks in
both copies, that ``write_data_r`` agrees while ``write_valid_r`` is set and
that each held word agrees while a valid pixel picks it. Three more, on the
original copy alone, tie each pick to the valid bit of the stage it points
at. Without these three the induction step fails on the invariant for
``write_data_r`` (sby reports UNKNOWN), because it can then start from a pick
that points at an empty stage.

For rows 25 and 27 the miter of the mutated module alone fails in the first
cycle after reset. The register drives an output directly (``o_head_ok`` and
``o_burst.word``), and that output is only meaningful while its valid is
asserted. The proof is therefore placed at the user of that output. For row
27 that is cnk_rdma, which reads a stream's burst only on a grant. For row 25
the only user is cnk_safe, whose one use of ``i_head_ok`` is its launch term,
and that term is qualified by ``i_head_valid``. The miter top
``dv/mutants/equiv/cnk_desc_head_gate.sv`` therefore holds the queue alone and
shows ``o_head_valid`` and ``o_head_ok`` only as their AND. Earlier runs
proved rows 25 and 27 only to depth 8 and 12 with bmc. With the invariants
both close by 2-induction, and without them the induction step of each of
rows 25, 27, 39 and 45 fails (sby reports UNKNOWN).

The miters were also run in bmc, outside the make targets, with a fault that
an output can see, to show that they are not vacuous, and each gave a
counterexample:

.. list-table::
   :header-rows: 1

   * - row
     - fault put in place of the row's
     - counterexample
   * - 25
     - ``ok_r[result_slot] <= 1'b1;`` as the check result
     - step 5, on the launch term
   * - 27
     - ``word_r <= '1;`` in the start branch of cnk_rdma_stream
     - step 2 on the invariant, step 3 on the tracker's burst register
       without the invariants
   * - 39
     - ``numer + 1'b1`` as the registered numerator
     - step 8, on ``o_disp``
   * - 45
     - ``i_numer + 1'b1`` as the divider's first remainder
     - step 5, on ``o_quotient``
   * - 34, 38, 42
     - ``MACRO_ADDR_W'(i_addr + 1'b1)`` as the tiling address
     - 42 modules differ
   * - 54
     - ``array_pick_r | 3'b001`` as the decode stage's picks
     - step 4 on the invariant, step 6 on the bin RAM without the invariants
   * - 49
     - the row's own fault, with the gate's widths a multiple of 4 instead of
       16
     - step 7 on the take-stage invariant, step 8 on ``hist_phase_r`` with
       only its own invariant

In prove mode the faults of rows 25 and 27 end as UNKNOWN, not PASS. For row
10, ``err_addr_r <= '1;`` in place of the fault address (cnk_safe line 225)
made the bounded form of its miter fail at cycle 3 and its induction step fail
too, while the same change to the clear in the launch branch (line 218)
passed, because ``err_addr_r`` is not read until a fault writes it. These row
10 checks were run before the register equalities moved out of the
first-cycle test.

Survivors
~~~~~~~~~

Row 31 (cnk_sgm_pbuf) stops a clear from cancelling a path buffer write
requested in the same cycle, so one stale word is written after the clear. It
survived ``sgm_two_jobs`` and has no proof. Nothing at the ports shows it,
because the next job's first row never reads the buffer and every later row
reads only columns that the row before it wrote in the same job. It is now
killed by ``err_abort_mid_row`` through the assertion ``a_clear_drops_write``
of cnk_sgm_pbuf, which states the unit's clear rule: in the cycle after a
clear no bank write is pending. The kill therefore rests on that assertion
and not on a difference in the map.

``err_abort_mid_row`` and ``err_watchdog_mid_row`` were written for this row
from the interface specification. Each kills a 128 x 16 job at 192 levels six
times, by an ``ABORT`` write about 1,700 to 4,000 cycles after the job starts
or by a watchdog limit of half the reference length plus 0 to 290 cycles.
Memory answers at once, so the status is pushed within a cycle of the event
and the datapath is cleared in the middle of a row. Behind every killed job
run a 64-wide and a 256-wide job, whose range steps through one, two and three
groups so that each job uses the banks differently from the one before. Their
maps, histograms and CRCs are compared with the model, and the killed job's
status, interrupt and error log with the specification. A probe copy of the
tree (not part of the tests) showed that all twelve clears meet a write
request, in every bank and at columns 5 to 127. Before the assertion existed,
both tests passed on the product and on the copy with row 31 applied
(``run.py --only 31``), which supports the argument above.

We also tried to prove the row equivalent, with a miter of cnk_sgm holding
both buffer versions at a width of 64 (``CNK_LAYOUT_MAX_WIDTH``, which in
cnk_sgm only sets the depth and address width of the banks and the row-minimum
RAM), in bmc mode and without invariants. Yosys had not finished preparing the
model after 13 minutes and 2.4 GB. A copy without the comparisons of whole RAMs
was built in 54 s, and bitwuzla had not finished the first cycle after reset
after 5 minutes. A k-induction of that miter would need ghost bits for the
words written since the last clear and the cnk_dsi schedule as assumptions,
far beyond the time-outs of the other proofs. In simulation cnk_sgm checks the
group order of that schedule in both directions. ``a_group_sequence`` checks
that a group other than 0 comes in the cycle right after the previous group of
its pixel, and ``a_group_follows`` checks that a group other than the pixel's
last is followed in the next cycle by the next group of the same lane, row and
column.

Row 38 (cnk_ram_tiles) turns the test for the 256x34 macro shape into its
negation. It was proved equivalent by comparing the elaborated netlists while
no RAM of the engine used a shape that comes later in the chain of shape
tests. The mesh node RAM then moved to fakeram7_64x28, and the fault sends it
to the 256x34 branch, so four modules of the netlist differ. That RAM still
works, because a fakeram7_256x34 holds every word and bit of a fakeram7_64x28
and the port widths only pad and truncate. A RAM that picks the 256x34 shape,
on the other hand, gets no macro at all, and its read data is undriven. The row was
marked ``survivor`` while no simulation read cnk_ram_tiles. Its test is now
``ram_tiles``, whose 300 x 65 RAM uses that shape, and the row's outcome
column is empty like that of every row its test must kill.

Row 43 (cnk_sel_rwin) shifts a level of 1 instead of 0 into the window entry
that moves in, whose found flag is clear. The miter top
``dv/mutants/equiv/cnk_rwin_groups_gate.sv`` holds the descriptor between
starts and passes at least one group, as cnk_sel does. Its invariants say that
found entries and drained found entries hold the same level in both copies
and that a running drain stays inside the window and the row. The first
attempt failed its base case at step 3 on ``o_rwin``, because read_slang took
``drain_pointer_r[LEVEL_W-1:0]`` as a signed index (the variable is of a
signed type) and elaborated the reads of drain entries 128 to 191 as
undefined. Verilator reads a part-select as unsigned, as the language defines
it, so simulation was not affected, but synthesis was. cnk_sel_rwin now reads
the drain window through an unsigned net, and row 43 is proved equivalent by
2-induction (27 s in the last ``make mutants`` run). A search of the RTL for
other part-selects used as an index found only unsigned vectors. The
``make synth`` figures in Chinook-SGM architecture (Synthesis and layout)
come from a run with that change.

Rows 1 and 19 carry the two waivers. Row 1 changes a load enable rather than
a reset value, and its waiver rests on the input contract of cnk_sgm, so no
proof was tried. The waiver needs only the backward half of that contract,
because ``prev_last_r`` is used only by a valid group other than 0 and
``best_r`` only in the cycle after a valid group. That half is checked by
``a_group_sequence``. Row 1 still survives ``sgm_g3_96x9`` with
``a_group_follows`` in place (``run.py --only 1``), as expected, because the
fault leaves the cost stream unchanged.

For row 19 the same miter was tried on cnk_mesh. It fails in the cycle after
reset on the helper assertions for ``node_top_r`` and ``node_bottom_r`` of
``u_scan``, not on an output. The cause was not looked into, so row 19 keeps
its waiver.

Row 12 was killed only after the ``edge`` rectifier mesh and the
``rect_right_edge`` test were added for it. The rewrite of cnk_post_fill moved
the lines of rows 21, 26 and 30 down by 37 lines. Rows 21 and 30 share their
old text with the reset branch, which is nearer to the recorded numbers, so
their recorded line numbers were edited in the table to point at the start
and row-end branches they were drawn from.

The rows of the third draw got their tests from the lists after the draw.
The mesh rows start from ``rect_random`` and the histogram rows from
``wdma_latency_range_s1``, the defaults of ``default_tests.txt``. Row 50,
which drops the clear of a walker's count of pairs in flight, names
``rect_clear``, rows 52 and 55, which set the ECC event counts of the node
store, name ``rect_mesh_ecc_single`` and ``rect_mesh_ecc_double``, and row 54,
a reset value, names ``wdma_reset_s1``. When a row survived, further tests
from the lists were tried on it through a scratch copy of the table, and the
table keeps the first test.

Rows 48, 49 and 50 survived every test that was tried on them after the
draw. Row 50 is now killed by a test written for it and row 49 is proved
equivalent. Row 48 is still marked ``survivor``, so it is an open known issue
and does not fail the run.

Row 50 (cnk_mesh_walk) keeps the walker's count of node pairs in flight
across a clear. The node store drops every pair that is in flight at a clear,
so each such clear leaves the count one too high until the next reset. A
walker that has lost four span places this way never asks for a pair again,
and its job hangs. A probe copy of the tree (not part of the tests) had
printed the count of every walker at every clear of the older tests. It was
zero at every clear of ``rect_clear`` and ``rect_clear_early``, and one at
only 2 of the 76 walker clears of ``err_abort_mid_row``.

``rect_clear_inflight`` was written for this row. It starts a 1920 x 16 job
with the near-identity mesh and a read latency of 200 cycles, clears it 64
times at offsets of 300 to 6,000 cycles after each start (drawn from the
seed), and then runs the whole job. The bench counts, for each walker, the
node pairs granted at the ports of cnk_mesh_nodes and not yet answered. A
clear meets a pair in flight when that count is above zero at the end of the
clear cycle, and the test fails unless every walker of both cameras has met
pairs in flight at four clears or more, so that each walker would stop under
the fault on its own. The final job is checked against the model like every
rect test, must reach the 1.8 samples per cycle that ``rect_rate_1920``
requires, and must end within 100,000 cycles of its start (about five times
its length), or the cycle watchdog ends the test. On the product the scan
walkers met pairs in flight at 11 clears and the send walkers at 8, and the
final job ran at 1.937 and 1.895 samples per cycle. With row 50 applied
(``run.py --only 50``) the final job delivered no pixel and the watchdog
ended the test. The row's test is now ``rect_clear_inflight``, and its
outcome column is empty like that of every row its test must kill.

Row 49 (cnk_wdma_hist) drops the take stage from ``o_busy``. cnk_wdma reads
that output only in its test that the map is flushed. The job's last counted
pixel is in the take stage in the cycle after it is accepted. Because widths
are a multiple of 16, that pixel ends its row on a beat, so the row's last
burst is in a handover register of cnk_wdma_row in the same cycle and the map
is not flushed yet. One cycle later the array stage keeps ``o_busy`` set. A
miter of cnk_wdma_hist alone fails at ``o_busy``, so the proof is placed at
cnk_wdma, inside ``dv/mutants/equiv/cnk_wdma_rows_gate.sv``. The gate feeds
cnk_wdma as cnk_csr and cnk_post do. It holds the descriptor from one start
to the next, with a width that is a multiple of 16 and a height of at least
one, and sends each row in column order, while a free input picks between the
two lowest unfinished rows, so at most two neighbouring rows are interleaved
(Chinook-SGM architecture, the cnk_post to cnk_wdma interface). A start is
taken before the first job or once every pixel has left the input skid. The
AXI inputs, the clear, the stop and the pixel data are free.

The invariants of ``row49_invariants.txt`` tie the pixels in the input skid
to the gate's two row cursors and to the count of finished rows
(``rows_done_r``), and say that a pixel in the take stage either has its
row's last burst in a handover register or leaves a row of the job undone.
Two more keep the read and write pointers of the response queue
(``u_response_addr``) below its 24 entries. The queue grew from 8 to 24
entries with the eight-path work, so its 5-bit pointers can now hold values
that name no entry. The induction step may start from such a pointer, and
the read at the head then gives each copy its own free value.
The mutated line is a continuous assignment, so the table names the register
it feeds, ``hist_phase_r``, as unequal, and an invariant asserts that register
equal in both copies. The proof passes by 2-induction with bitwuzla. A first
version of the gate that sent one row at a time also passed, and the
two-row gate first failed its induction step on the order of two pixels of
one row in the skid, until the invariants said where each row's cursor stands
relative to the pixels in the skid.

The miter was also run in bmc to depth 12 on a copy of the tree whose gate
allows widths that are a multiple of 4, so that a row can end inside a beat.
The row's own fault then gives a counterexample at step 7 on the take-stage
invariant, and at step 8 on ``hist_phase_r`` when that equality is the only
invariant. The proof therefore rests on the width rule of the descriptor
check, as the argument does. A bmc run of the fault ``assign o_busy = 1'b0;``
with the real gate was stopped at step 11 without a result, because a row of
16 pixels cannot pass the skid and the histogram pipeline in fewer steps. In
prove mode that fault ends as UNKNOWN, with the induction step failing on the
equality of ``hist_phase_r``.

Row 48 (cnk_mesh_nodes) gives the node store's grant to the walker that was
served last when both ask. The arbiter still grants whenever a walker asks,
and a walker asks only while one of its four span places is free, so a run
of grants to one walker ends after a few pairs and the other walker is
served next. Every position keeps its value and only its cycle moves. We ran
every case of ``rect.tests`` and five more jobs at full fill and ready with a
read latency of 200 (near-identity meshes of 16 x 400, 32 x 300, 64 x 128
and 1920 x 16, and a rotated mesh of 48 x 200) on the product and on a copy
with the fault. Every run passed on both, and every rate agreed to within
0.001 samples per cycle. That includes the 16-wide job, where each walker
needs two pairs (four port cycles) per row of eight cycles, so the two
walkers keep the node port nearly busy. Beat writes take the port before any
read in both versions, so the write rate does not change the order. No
figure of the specification or the bench separates the two, so we have no
test that fails on the mutant alone. A reset miter cannot pass either,
because ``o_req_ready`` and the cycle of each pair change.

Rows 48 to 55 were run alone with ``run.py --only 48,49,50,51,52,53,54,55
--jobs 1 --build-jobs 2``, pinned to four cores of a loaded eight-core
machine. Rows 51, 52, 53 and 55 were killed, row 54 was proved equivalent in
101 s, and rows 48, 49 and 50 survived as known issues. The run took 359 s.
Of that, 106 s built the rect and wdma benches and 3 s ran ``rect_random``
unmutated, which a whole ``make mutants`` run does anyway. The rows add about
250 s (seven mutant builds and tests of 17 to 23 s each, the proof, and four
new unmutated test runs of 2 to 3 s). That figure was not measured on a
two-core machine. The whole table has not been run since these rows were
added.

After the new test and the proof, rows 48, 49 and 50 were run again alone
with ``run.py --only 48,49,50 --jobs 1 --build-jobs 2``, pinned to four cores
of the loaded machine. Row 50 was killed by the cycle watchdog of
``rect_clear_inflight`` (build 10 s, test 3 s), row 49 was proved equivalent in
90 s, and row 48 survived ``rect_random`` as a known issue (build 13 s, test
1 s). The run took 174 s, of which 52 s built the rect bench and 7 s ran
``rect_random`` and ``rect_clear_inflight`` unmutated. Against the run of rows
48 to 55 above, the rows now add about 70 s more, for the proof of row 49
in place of a short test and for the unmutated run of ``rect_clear_inflight``.
The whole table has still not been run in one ``make mutants`` since rows 48
to 55 were added.

The rows of the fourth draw got the fastest test of their unit's bench that
reaches the line, a reverse-pass case where only the reverse pass runs the
line, and no row needed a top-level test. They were run alone with ``run.py
--only 56,...,71 --jobs 3 --build-jobs 2`` on a loaded machine. Eleven were
killed, and rows 62, 63, 66, 67 and 71 survived.

Row 63 (cnk_rev) no longer clears the record buffer's pointers, fill level
and granted room at reset, only at the next start. cnk_rdma holds its copy of
the room at zero until its stream runs, so the stale room is never used, and
the start reloads the pointers. The fault leaves control state without a
reset, though, and the random initial state of the benches shows it.
``rev_corner_g1`` drew a fill level that fits the RAM and passed, while 15 of
the 17 other rev tests failed ``a_granted_room`` in the cycle after reset. The
row now names ``rev_corner_g2``, of the same size, and its kill rests on that
assertion and on the test's simulator seed, not on a difference at the ports.

Rows 62 and 67 (cnk_wdma_rec) and 66 (cnk_rdma_stream) are proved equivalent
by the reset miters in the table above. Row 62 sets the address flag of both
record slots at reset. The flag is read only through ``o_pending``, ANDed with
``pending_r``, and the take that opens a slot clears it, so a flag left from
the reset is gone before the slot can be pending. Row 67 changes the default
of the slot index, which stays in place only when no slot is free or open,
and then no record is taken. The line is a continuous assignment, so the
proof table names ``open_slot_r``, the register that the index feeds, and its
invariant says that this register agrees. Row 66 sets the placement count of
every row stream at reset, so an idle stream shifts its address registers for
a few cycles. The start that makes the stream active loads all four
registers, and cnk_rdma reads only an active stream, as for row 27. These
three miters were not run with a visible fault to show that they are not
vacuous.

Row 71 (cnk_dsi) sets each lane's priming flag at reset. While reset is
asserted and in the cycle after it, each lane then shifts its priming entry
into its right window. The windows and the priming entry are data that is not
reset, so after that cycle the unit holds a window that the product could also
hold after a reset, and the flag is clear. A test that passes from any
initial window content cannot see the fault. ``dsi_rev_r64_dmin0_w16`` and 18
more tests of the dsi bench (reverse, eight-path, reset, clear and two-job
cases) passed with it. A reset miter of cnk_dsi would need invariants over
every window column, and no proof was tried, so the row is marked
``survivor`` and listed as a known issue in the README.

The whole table was run again after the fourth draw. Two older rows failed
there. Row 13 (cnk_safe) survived ``csr_abort``, and the proof of row 49 ended
as UNKNOWN. The pass sequencer had moved the line of row 13 by 35 lines, and
``run.py`` finds a row's old text nearest to its line number, so it mutated
the reset value of ``aborted_r`` instead of its clear at the job start. The
table now gives the new line, and ``csr_abort`` kills the row again. The miter top
of row 49 had no connection for the record ports that cnk_wdma got for the
eight-path mode, so the two copies read undriven record inputs and the
induction step failed on the record input skid. The gate writes a map, so it
now holds ``i_rev`` low and ties the record inputs to zero. The induction step
then failed on ``rec_answered_r``. Its counterexample starts with the read
pointer of the response queue at 31, past the queue's 24 entries, so the
record flag at the head differed between the copies and one of them counted a
record response. The record slots played no part. With the two pointer
invariants described above, row 49 was run alone with ``run.py --only 49
--jobs 1 --build-jobs 2`` on a loaded eight-core machine and sby reported PASS
in 140 s. Without them the same run ends as UNKNOWN in 141 s. The check that
the miter is not vacuous (the gate's widths a multiple of 4) has not been
repeated since the record path was added.

The last ``make mutants`` run of the whole table, then rows 1 to 47, in the
clean-clone CI run pinned to two cores (one row at a time, next to a layout
run), took 1209 s. It killed 37 rows and proved 8 equivalent (rows 10, 25,
27, 39, 43 and 45 by miter, rows 34 and 42 by elaboration). Rows 1 and 19
survived with their waivers. Row 31 is killed by ``err_abort_mid_row``
through ``a_clear_drops_write``, row 38 by ``ram_tiles`` and row 47 by
``sgm_g3_96x9``. ``dv/mutants/results.tsv`` holds the outcome table of that
run, written by ``run.py``, and so has no line for rows 48 to 55.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the harnesses in ``dv/formal``, three
proofs at a time unless ``FORMAL_JOBS`` says otherwise, and prints one line
per proof with its mode, depth, result and time. Each harness
instantiates the unit, drives its inputs freely under the unit's input
contract (written as ``assume``) and holds the properties as immediate
assertions, because Yosys takes only those or a clocked ``assert property``
of one expression. All harnesses use the smtbmc engine with bitwuzla. A proof
in ``prove`` mode is a full proof by k-induction, and its depth is the
induction length. A proof in ``bmc`` mode is bounded: it only shows that no
counterexample exists within that many cycles from reset. No proof is bounded
today. The run fails when a proof fails, is undecided, does not finish inside
its time limit in ``dv/formal/proofs.tsv`` or cannot run. A proof past its
limit is shown as ``TIMEOUT``, and its sby session is ended as for the mutant
proofs (Mutants, Equivalence proofs). ``dv/formal/run.py --sby-timeout
<seconds>`` replaces the limit of every proof. Only a
counterexample of a proof that ``proofs.tsv`` lists as a known failure, with
its reason, leaves the run passing, and no proof is listed so today.

Most harnesses follow the usual argument for queues. A counter of what
entered minus what left is kept at the ports, and one entry, picked by a free
input at any push and carrying a free data value, is followed to its exit. It
must leave exactly when every entry ahead of it has left, and with its own
value. Because the pick and the value are free, this covers every entry. The
assertions whose names begin with ``h_`` are induction helpers. They tie the
harness counters to the unit's registers (read through hierarchical names) and
are proved along with the properties, so they add nothing to what is assumed.

Where a unit holds arrays that play no part in a property, the sby script
turns the module that holds them into a cut point (``cutpoint -blackbox``),
so its outputs become free inputs. This only widens the behaviour that is
checked. Where a unit takes its sizes from the package, the harness bounds the
descriptor instead.

.. list-table::
   :header-rows: 1

   * - property
     - harness
     - mode
     - depth
     - state
     - time
   * - cnk_fifo loses, duplicates and reorders nothing, with 4 and with 3
       entries
     - ``cnk_fifo_formal``
     - prove
     - 4
     - PASS
     - 1 s each
   * - cnk_skid loses, duplicates and reorders nothing
     - ``cnk_skid_formal``
     - prove
     - 3
     - PASS
     - 1 s
   * - every job pushed through D_PUSH is queued, running or has exactly one
       status entry, the status queue keeps every entry, and each job's
       status carries its tag
     - ``cnk_status_formal``: cnk_csr and cnk_safe
     - prove
     - 4
     - PASS
     - 7 s
   * - cnk_rdma is idle only when every issued read ID has its last beat, and
       at most OUTSTANDING bursts are open
     - ``cnk_rdma_formal``
     - prove
     - 4
     - PASS
     - 4 s
   * - cnk_wdma is idle only when every launched burst has its last W beat and
       its response
     - ``cnk_wdma_formal``
     - prove
     - 4
     - PASS
     - 2 s
   * - no new AR or AW is presented more than 3 cycles after an event of the
       running job, except the one read burst queued behind a stalled AR
     - ``cnk_stop_formal``: cnk_safe, cnk_rdma and cnk_wdma
     - prove
     - 8
     - PASS
     - 6 s
   * - no record read (AR with ID 4 or 5) is presented while a record
       write (AW with ID 1) waits for its handshake or its response, or while
       ``o_rev`` is high, and a record write is first presented only while
       ``o_rev`` is high
     - ``cnk_record_formal`` (task ``order``): cnk_safe, cnk_rdma and
       cnk_wdma
     - prove
     - 8
     - PASS
     - 10 s
   * - each read stream's beats return in the order of its walk, one per R
       beat of its ID with that beat's data, and only for granted rows
     - ``cnk_rdma_order_formal``
     - prove
     - 4
     - PASS
     - 47 s
   * - between claim and release only the row's lane writes a row bank, in
       word order, emitters read only words written in that period, and a
       bank is released only when no emitter will read its row again
     - ``cnk_post_banks_formal``: cnk_post
     - prove
     - 3
     - PASS
     - 8 s
   * - the left-right wait of a lane ends in the cycle after the head pixel's
       winner has arrived, and at once for a pixel that needs no check
     - ``cnk_post_lr_formal``: cnk_post_lr
     - prove
     - 4
     - PASS
     - 61 s
   * - a path cost never exceeds 255 + P2, on an upper path fed by a free
       path buffer, at every disparity of a group of 64
     - ``cnk_sgm_bound_formal`` (task ``upper``): cnk_sgm_path
     - prove
     - 3
     - PASS
     - 37 s
   * - the left-path link: the lane minimum that a group off column 0
       applies is at or below each predecessor cost it used at the picked
       disparity
     - ``cnk_sgm_left_formal`` (task ``min``): cnk_sgm_min
     - prove
     - 2
     - PASS
     - 51 s
   * - a path cost never exceeds 255 + P2 on the left path, given the link
     - ``cnk_sgm_left_formal`` (task ``loop``): cnk_sgm_path
     - prove
     - 3
     - PASS
     - 40 s

The times are from one run of ``make formal FORMAL_JOBS=2`` with two proofs
at once, which took 145 s of wall time on six cores shared with other jobs.
The time of the record order proof is from a run of ``dv/formal/run.py
--only record`` on its own, on eight cores shared with other jobs.

Parameters and input contracts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The DMA harnesses use OUTSTANDING of 8 (the smallest the units accept) and a
read tracker depth of 2. The memory answers only IDs with an open burst, and
the write memory responds only after both the address and the last data beat.
cnk_safe starts and clears the DMAs only when they are idle. The read order
harness adds a memory model that answers each ID in order with the lengths of
its AR bursts and may interleave IDs freely. It takes any size that the
descriptor check accepts, and the consumers' row credits never fall during a
job. Its helpers state that the bursts of a stream that are issued and not
yet retired are the tracker entries in order, that each follows the previous
one in the stream's walk, and that the oldest one, advanced by its beat count,
is the position of the next beat to leave.

The status harness drives the APB port freely. The descriptor check, the ECC
counters and the signatures are cut points, so the check result of every slot
is arbitrary. The idle, done and error inputs of the sequencer are free too,
so an eight-path job can switch passes, or end, in any cycle. Its
conservation count therefore also covers jobs with two passes, and it
further asserts that no status is pushed between the passes, that the forward
pass starts only after the reverse pass was done with both DMA units idle,
and that ``o_rev`` moves only at a start or after a clear. The stop harness counts these event cycles: the R handshake of
an error beat, the B handshake of an error response, and the cycles in which
the sequencer sees a watchdog expiry or a matching abort. cnk_csr raises the
abort in the APB access phase without a register, so the last of these is the
access phase of the ABORT write. After the event the harness stays armed until
the sequencer clears the datapath. The write DMA and stop harnesses turn the
row assemblers (``cnk_wdma_row``) and the histogram (``cnk_wdma_hist``) into
cut points, and the stop harness also the ECC counters and the signatures.

The post harnesses bound the job. The bank harness takes widths of 16 to 24
pixels in whole words and 1 to 12 rows, and the descriptor changes only
between a clear and the next start, as cnk_safe loads it. The left-right
check, the median network and the row array RAMs are cut points there. The
left-right harness takes a width of 16 to 20 pixels and rows 0 to 7, pixels
and winners in column order as cnk_sel gives them, and a checked pixel's match
inside the row.

Record order
~~~~~~~~~~~~

AXI does not order a read behind a write to the same address, so the engine
issues no record read of an eight-path job before every record write of that
job has its response. ``cnk_record_formal`` checks this at the AXI ports. It
holds the sequencer of cnk_safe with both DMA units and feeds ``o_rev`` back
to them as cnk_top does, so the reverse pass, the switch with its clear, the
forward pass and every drain run as in the engine. Its only assumptions are
the reset in the first cycle and the memory contract of the stop harness,
widened to the six read IDs and the two write IDs: an R beat comes only for a
read ID with an open burst, and a B response only for a write ID with an open
address and after at least one unanswered last W beat. Every READY, RLAST,
RRESP, BRESP, the descriptor and its check result, STOP, the abort request and
its tag, the row and record credits, the output pixels and the records are
free in every cycle. Read and write errors, watchdog expiries (the limit comes
from the free descriptor), bad descriptors and aborts can therefore end a job
in either pass or at the switch, and a drain can run out into the halt. The
descriptor is not bounded, because the proof takes seconds at any size.
cnk_wdma keeps its record assembly, and the cut points are those of the stop
harness.

A record write counts as open from the first cycle of its AW until its
response, and the assertion is on ARVALID, not on the AR handshake, so it
also covers a record read that is presented and stalled. The helpers state
that a queued record read belongs to an active record stream of cnk_rdma,
that an active record stream exists only outside the reverse pass with no
record burst open, pending or held in the record inputs of cnk_wdma, that no
record burst is open outside the reverse pass except after a halt, and that
in the idle state both DMA units and every stream are idle. The read and
write counts are those of the stop harness.

Task ``reach`` of the same file is a cover run that shows that the
assertions are not vacuous. It adds assumptions that steer one eight-path job
of one 16-pixel row through both passes (no events, every READY high, the
records of lane A in column order) and looks for an AW handshake with ID 1
and for an AR handshake with ID 4 after a record write response. It skips
the first 20 steps and is not part of ``make formal``. In one run it reached
the record write at step 21 after about a minute. The record read after a
response was still undecided at step 44 after several minutes of solver time
on a loaded machine, and the run was stopped there, so that cover is open.

Two deliberate test bugs were applied to copies of the RTL outside the make
targets. A copy of cnk_safe that leaves the switch once the read DMA alone is
idle makes the induction step fail on ``h_clear_idle``. No bounded run from
reset was made with this copy. Its order fault needs a record burst beyond
those that the descriptor asks for, because cnk_wdma reports the reverse pass
done only after the responses of all of those, and such a trace is long.
cnk_rev never sends such a burst, so in the engine the switch waits for the
write responses twice, once through the done flag of cnk_wdma and once
through its idle flag. A copy of cnk_rdma that also
enables its record streams in the reverse pass makes a bounded run of depth
12 from reset, with the helpers removed, find ``a_no_record_read_in_reverse``
false at step 5.

The concurrent forms are ``a_record_read_after_writes`` and
``a_record_write_in_reverse`` of ``cnk_record_sva``, bound into cnk_top, and
``a_no_record_read_in_reverse`` of ``cnk_top_sva``, which was already there.
They count record writes from the AW handshake to the response and treat a
waiting record AW as open. They did not fire in eleven eight-path tests
(``top8_range64``, ``top8_mixed_queue``, ``top8_lat850``,
``top8_lat_random``, ``top8_reset_reverse``, ``top8_reset_forward``,
``err8_bus``, ``err8_bus_lat850``, ``err8_abort``, ``err8_abort_lat850`` and
``err8_watchdog``). They have not been run with the other test lists.

Because of the double wait at the switch, a fault that breaks the order in
the engine needs two changes. The simulation copy is a deliberate test bug
in two lines: cnk_wdma counts a record burst as answered when it is launched,
and cnk_safe leaves the switch once the read DMA alone is idle. Built from
that copy, ``top8_lat850`` (850 cycles of memory latency) stops at the first
failing assertion, which is ``a_clear_only_when_idle`` of cnk_wdma at the
clear between the passes. Run again with ``+verilator+error+limit+100000``,
it then shows three assertions of cnk_safe on the forward start one cycle
later, and ``a_record_read_after_writes`` three cycles after the start and
20 more times, among others. The test itself fails because the reverse pass
of job 188 ended with 175 of its 192 record bursts answered.
``a_record_write_in_reverse`` has not been run against a fault.

Path-cost bound
~~~~~~~~~~~~~~~

The bound is ``a_cost_bound`` of cnk_sgm_path: a path cost never exceeds
255 + P2. One harness proves it for an upper path, and two more prove it for
the left path by splitting its loop at the minimum input of cnk_sgm_path. They
hold cnk_sgm_path and cnk_sgm_min unchanged, at the full width of 64
disparities per group and up to three groups, and copy the glue of cnk_sgm
between them: the control pipeline at the stage offsets of cnk_sgm_pkg, the
left-path store and the choice of the lane minimum. Their slot generator gives
group g of a pixel on phase g of a three-cycle slot. Costs, ``P1`` and the P2
of each group are free 8-bit inputs in every cycle, which is their whole legal
range, and ``GROUPS`` is free from 1 to 3 at each start. The bound is asserted
at one disparity, picked freely and held, which covers every disparity. The
same assertion over all 64 disparities at once also passed on the upper path,
at depth 6 after 428 s of solver time, which is too long for CI.

Both harnesses take the job, the slot order and the track of groups beside
the path pipeline from ``cnk_sgm_slots_formal``, which also holds the job
contract as assumptions and the shape of the track as assertions.

In ``cnk_sgm_bound_formal`` the predecessor words, the neighbour from the next
group and the row minimum are free inputs, and a free uncorrectable-read flag
turns the check off for the rest of the job as the ``i_bound_check`` input of
cnk_sgm does.

The left path reads its predecessors back from the left-path store, where the
lane's previous pixel wrote them, and takes its minimum from cnk_sgm_min over
that same pixel. A direct proof of this closed loop did not finish: bitwuzla
gave no answer to the induction step within 10 minutes at depth 4 or within
7 minutes at depth 7, and yices, boolector and abc pdr gave none either. We
therefore prove it compositionally in ``cnk_sgm_left_formal``, whose two tasks
meet at one property, the link. For a valid group whose pixel is not at
column 0, the minimum at the ``i_min`` input of cnk_sgm_path in the minimum
stage must be at or below each of the three predecessor costs that the group
used at the picked disparity k. These are L(k-1), L(k) and L(k+1) of the
previous pixel, where L(k-1) of disparity 0 comes from the group before and
L(k+1) of disparity 63 from the group after, and a neighbour outside the pixel
counts as 511. The harness records the three costs in the cycle the group
reads its predecessors and carries them along to the minimum stage, so both
tasks evaluate the link on the same signals in the same cycle.

.. list-table::
   :header-rows: 1

   * - task
     - holds
     - assumes
     - asserts
   * - ``min``
     - cnk_sgm_min and the store, with the output of cnk_sgm_path replaced
       by 64 free costs in every cycle
     - the job contract below
     - the link, at every side whose predecessor cost comes from one store
       position (group and disparity) chosen freely and held
   * - ``loop``
     - cnk_sgm_path and the store, with the lane minimum replaced by a free
       value in every cycle
     - the job contract below and the link on all three sides
     - ``a_cost_bound`` at the picked disparity

The split is sound for this reason. ``min`` assumes nothing about the path
output or the minimum, so every trace of the engine's left path is one of its
traces, and the link holds on it. The watched position is free, so the link
holds at every position and therefore on all three sides. The assumption of
``loop`` is exactly that link, on the same ``i_min`` input and recorded costs
and in the same cycle, so every trace of the engine is also a trace of
``loop``, and the bound holds on it. Neither task uses the other's assertion
to prove its own assumption, so the argument is not circular. With the
helpers following five disparities around the pick, or all 64 at once,
instead of one watched position, the induction step of ``min`` gave no answer
within 3 minutes even at depth 1.

Every assumption of the three harnesses is listed here.

.. list-table::
   :header-rows: 1

   * - assumption
     - reason
   * - reset is asserted in the first cycle
     - the unit is reset before use
   * - a job starts only while no job runs and not in a clear cycle, and
       with ``GROUPS`` from 1 to 3
     - cnk_safe starts a job only from its idle state, which follows reset or
       the clear that ends the previous job, and the descriptor check rejects
       any other ``GROUPS``
   * - a lane never takes two slots in a row
     - cnk_dsi gives even slots to lane A and odd slots to lane B, which is a
       stricter rule
   * - ``min`` and ``loop``: a pixel whose path does not start there follows
       a pixel of its own lane in the same job
     - a lane works through a row in column order, and column 0 starts the
       left path
   * - ``loop``: the link holds on all three sides
     - ``min`` proves it on the same signals and in the same cycle, as
       explained above
   * - ``upper``: until an uncorrectable read is reported in the job, the row
       minimum that comes with group 0 is at or below every predecessor cost
       and neighbour of the pixel
     - the path buffer returns what this path wrote for one column of the
       row above: the costs of a pixel and the minimum that cnk_sgm_min took
       over the same costs. SECDED corrects a single error, and an
       uncorrectable read ends the check, because the job is then reported
       corrupt

The ``upper`` assumption is not proved by a harness of its own. Its part
about cnk_sgm_min is the property that ``h_lane_min`` of ``min`` proves (the
lane minimum is at or below the costs of the pixel that wrote it), but that
the path buffer returns the word and the minimum of the same column is
covered by no proof.

The assertions whose names begin with ``h_`` are induction helpers. In
``upper`` and ``loop`` they tie the harness pipeline to the valid bits of
cnk_sgm_path, keep the groups of a pixel in order and bound the best term of
each stage from below, by the carried row minimum or by the recorded
predecessor costs. In ``min`` they keep a lane's pixels six cycles apart, mark
the store words whose pixel has written the lane minimum, tie the recorded
costs and the tree stages of cnk_sgm_min to the watched store word, and state
that the lane minimum is at or below the watched cost of every marked word.

Concurrent forms
~~~~~~~~~~~~~~~~

Every property is also written as concurrent SVA in a bind module under
``dv/tb/sva``, compiled into the Verilator build, so every test that reaches
the unit checks it. The simulation forms follow each entry in turn instead of
a freely picked one, or every entry at once where that is cheap. They are
bound as follows.

.. list-table::
   :header-rows: 1

   * - bind module
     - bound into
     - checks
   * - ``cnk_fifo_sva``, ``cnk_skid_sva``
     - every cnk_fifo and cnk_skid
     - count against a model, each followed entry leaves in its turn
   * - ``cnk_rdma_sva``
     - cnk_rdma
     - idle only with no open read ID, outstanding limit, walk order, data
       and credit of every beat
   * - ``cnk_wdma_sva``
     - cnk_wdma
     - idle only with every burst finished and answered
   * - ``cnk_top_sva``
     - cnk_top
     - job and status counts, each followed job's tag, no late AR or AW, no
       record read in the reverse pass
   * - ``cnk_record_sva``
     - cnk_top
     - no record read while a record write waits for its handshake or its
       response, record writes start only in the reverse pass
   * - ``cnk_post_sva``, ``cnk_post_lr_sva``
     - cnk_post, cnk_post_lr
     - bank ownership, the left-right wait
   * - none, ``a_cost_bound`` is in cnk_sgm_path
     - every cnk_sgm_path
     - path-cost bound on every disparity of every valid group
   * - ``cnk_sgm_sva``
     - cnk_sgm
     - the left-path link ``a_min_link`` for every group off column 0

The link form in ``cnk_sgm_sva`` watches every store position at once,
because this costs only one minimum per group. For each valid group at the
predecessor stage it takes the smallest cost that the group reads from the
left-path store over all 64 disparities, together with the last cost of the
group before and the first cost of the group after where those exist. That
value is carried to the minimum stage, and the minimum at the ``i_min`` input
of the left path's cnk_sgm_path must be at or below it unless the pixel is at
column 0. This is the link of task ``min`` at every pick and every side. The
predecessor costs and the minimum are the signals of cnk_sgm, not of a copy of
its glue, but the form only sees a glue fault that raises the minimum above a
predecessor cost.

The link form is part of the Verilator build, and it did not fire in the CI
run of the release tree, which runs every list of ``make test``. Two
deliberate test bugs
were applied to copies of the RTL under the build folder, each built with
tb_sgm as the top and run on one test:

.. list-table::
   :header-rows: 1

   * - copy
     - change
     - test
     - result
   * - cnk_sgm_min
     - the lane minimum takes ``group_min_r`` (the last group alone) instead
       of ``pixel_min``
     - ``sgm_g3_96x9``
     - ``a_min_link`` fired at row 0, column 1, group 0 with a minimum of 255
       above a predecessor cost of 94
   * - cnk_sgm
     - the left-path minimum is taken from the other lane
     - ``sgm_g3_96x9``
     - ``a_min_link`` did not fire, and the scoreboard failed at row 0,
       column 1

The second row shows that the link only bounds the minimum from above. A
minimum that is too low, or that belongs to the wrong pixel but happens to be
low enough, is left to the scoreboard and to ``a_cost_bound``.

What the proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

That winners reach the left-right check at all, which depends on the credits
between cnk_post, cnk_sel and cnk_dsi, is not proved. The left-right proof
only shows that nothing but a missing winner holds the head back. The stop
proof takes the watchdog and abort events at the sequencer, not at the APB
port. The record order proof shows when record reads may be issued, not that
the forward pass reads records that its own reverse pass wrote. That is left
to the record signature and the top tests. None of the harnesses covers a
reset of one unit alone in mid-traffic, because all units in a harness share
one reset. The concurrent forms other than the left-path link and
``cnk_record_sva`` were run with every test list of ``dv/tests`` and none of
them fired, but they have not been run against a planted fault. The proofs
were run against a few faults applied to a copy of the RTL outside the make
targets (the idle flag of cnk_rdma, the status push of cnk_safe, a late stop,
the presence test of the left-right check, the beat word of cnk_rdma, the
release test and the written test of the row banks), and none of those proofs
passed with its fault. The ``upper`` proof was run against mutant row 47 (the
subtraction of the minimum turned into an addition) on a copy of the RTL. Its
induction step failed on ``a_cost_bound``, and a bounded run of depth 12 from
reset found the assertion false at step 8. The same mutant makes the induction
step of ``loop`` fail on ``a_cost_bound``, and a bounded run of ``loop`` of
depth 17 from reset, with the link assumed, finds the assertion false at
step 14. A copy of cnk_sgm_min that takes the pixel minimum from the last group
alone makes the induction step of ``min`` fail on ``h_tree``, and a bounded
run of depth 18 from reset with the helpers removed finds ``a_min_link`` false
at step 13. The bound harnesses copy the glue of cnk_sgm instead of
instantiating it, so a fault in that glue (a stage offset, the lane that
selects the minimum, the path buffer addresses) is left to simulation.

The P2 index of a pixel has no proof either. It is checked in simulation by
``a_p2_index_steady`` in cnk_sgm, which sits with the group order assertions
and has no bind module. Every group of a pixel after group 0 must read the P2
table with the same four indices as the group one cycle before it, which
``a_group_sequence`` makes the previous group of the same pixel. The check
looks at the stage register that the table lookup reads, so it catches a
changing index from cnk_dsi as well as a fault in the index pipeline of
cnk_sgm. A fault in the lookup expression itself is not seen. The 16 tests of
``sgm.tests`` and four top tests whose P2 table falls with the index
(``top_range128``, ``top_range192``, ``top_mesh_warp`` and
``top_scene_all_r192``) pass with the assertion in place.

Unlike the concurrent forms above, this assertion was run against a planted
fault. The fault is a deliberate test bug, applied to a copy of the RTL under
the build folder and outside the make targets. In the copy, a later group of
a pixel takes its index from the input port again one cycle late, so the
pixel's last group gets whatever the port carries in the next slot (an idle
slot or the other lane's next pixel). The copy adds one line after the index
pipeline::

   if (ctrl_r[1].group != '0) p2_index_r[2] <= i_dsi.p2_index;

tb_sgm was built from the copy and run on ``sgm_g3_full``, whose pixels come
back to back. The assertion fired at simulation time 45 (the bench clock has
a period of 2), on group 2 of row 0, column 1 (index ``0000`` after
``0004``). A second copy with the same fault and without the assertion failed
the same test later, in bench cycle 270, on its comparison of ``o_sgm.sum``
with the model.

Coverage
--------

``make coverage`` measures how much of the RTL the ``make test`` list
exercises. It builds a second Verilator binary in ``build/cov`` with
``--coverage-line`` and ``--coverage-user`` and runs every test of the lists
on it, with the seeds and plusargs of ``make test``. ``dv/run_tests.py
--coverage`` has each test write its own ``coverage.dat`` into its folder
(``+verilator+coverage+file+``), ``verilator_coverage --write`` merges them,
and ``dv/coverage/report.py`` reads the merged file, prints the tables below
and checks the targets. The configuration file ``dv/coverage/coverage.vlt``
turns line coverage off for the testbench, so only files under rtl/ are
counted. The report also adds up the per-test files itself and fails when its
sums differ from the merged file. Verilator instruments statements and
branches only, not continuous assignments or declarations, so the 1,480
lines counted are a small part of the about 12,900 lines of the RTL files.

CI runs the test list only once. ``.ci/run`` sets ``TEST_COVERAGE=1``, which
makes ``make test`` build the coverage binary instead of the plain one and run
the list on it with ``--coverage``. Pass and fail come from the same checks,
seeds and known-failure list as before, and ``make coverage`` then reports on
the data that run left. Without the variable, ``make test`` uses the plain
binary in ``build/sim`` and ``make coverage`` runs the list itself. The
plain binary of ``make test``, ``make perf`` and ``make gls`` is therefore
not built or run in CI. The two binaries differ by the coverage counters, the
cover point modules of ``dv/coverage`` and the start-up code at ``-O0``.

Because the report can be handed data of an older run, each run of the list
writes ``stamp.json`` into ``build/cov/tests`` when it finishes. The stamp
holds the SHA-256 of the binary, of every test list and of every test's
``coverage.dat``, the names of the tests run and any unexpected failure. It
also holds the SHA-256 of the files that the expected values come from:
every ``.py`` file under ``dv/model``, and for the generators the scripts and
files named on the generator and check commands of the lists, the modules of
``dv/tests`` that those scripts import, and the scene parameters in
``dv/tests/cases``. These are hashed before the first test runs. The run
deletes the old stamp before its first test and writes no stamp for a partial
list (``--only``). The report fails when the stamp is missing, when the binary
or a list has changed, when the tests differ from those of the lists, when a
data file differs from the one recorded, when a model or generator file has
changed, appeared or gone since the run started, or when the run had an
unexpected failure. Each fault names the file, for example::

   coverage: FAIL reference model file dv/model/cnk_model.py changed after the test run, so the expected values may differ from the ones the tests checked

A stamp written before these digests existed has none, and the report rejects
it, so the list has to be run again.

Verilator 5.052 writes one record per coverage point, ``C '<fields>' <count>``,
where the fields are name and value pairs such as the file (``f``), the line
(``l``), the lines the point stands for (``S``), the type (``t``), the page
(``v_line/<module>``) and a comment (``o``). The report parses every record
itself and stops at any line it cannot parse or any type it does not know.

.. list-table::
   :header-rows: 1

   * - type
     - what Verilator writes
     - how the report counts it
   * - ``line``
     - one point per basic block, with the source lines it spans in ``S``
     - a source line is hit when every line point that spans it is hit
   * - ``line`` with comment ``if``, ``elsif``, ``else`` or ``case``
     - one point per arm of an if or case statement
     - a branch, and its lines count as lines too
   * - ``branch``
     - the two operands of a ``?:`` (comments ``cond_then`` and ``cond_else``)
     - a branch
   * - ``user``
     - one point per ``cover property``, with the hierarchy in ``h``
     - a cover point, counts added over every instance
   * - ``toggle``
     - not built (no ``--coverage-toggle``)
     - parsed and ignored

Note that an ``if`` without an ``else`` has no point for the untaken side, so
the branch figure counts only the arms that are written out. Verilator also
adds the counts of every iteration of a generate loop into one point, so a
cover point that must be counted per value (a range, a threshold, an ECC
source) sits in a small module with that value as a parameter, which gives
each value its own point.

Results
~~~~~~~

The figures below are from the coverage report on the 377 simulation tests
of the lists, after the exclusions of the next section, run in a clean clone
pinned to two cores of the shared machine as part of the CI run. The target is 90% of the lines and 90% of the branches of the
whole RTL. The top unit holds only instances and continuous assignments,
which Verilator does not instrument, so it has no points.

.. list-table::
   :header-rows: 1

   * - unit
     - lines hit
     - share
     - branches hit
     - share
   * - common
     - 29 of 29
     - 100.0%
     - 549 of 554
     - 99.1%
   * - csr
     - 155 of 155
     - 100.0%
     - 124 of 124
     - 100.0%
   * - rdma
     - 60 of 60
     - 100.0%
     - 38 of 38
     - 100.0%
   * - mesh
     - 127 of 127
     - 100.0%
     - 108 of 108
     - 100.0%
   * - rect
     - 193 of 193
     - 100.0%
     - 102 of 102
     - 100.0%
   * - cost
     - 191 of 193
     - 99.0%
     - 137 of 141
     - 97.2%
   * - dsi
     - 125 of 125
     - 100.0%
     - 37 of 37
     - 100.0%
   * - sgm
     - 134 of 134
     - 100.0%
     - 81 of 81
     - 100.0%
   * - sel
     - 175 of 175
     - 100.0%
     - 87 of 89
     - 97.8%
   * - post
     - 133 of 133
     - 100.0%
     - 178 of 178
     - 100.0%
   * - wdma
     - 106 of 106
     - 100.0%
     - 123 of 123
     - 100.0%
   * - safe
     - 50 of 50
     - 100.0%
     - 75 of 76
     - 98.7%
   * - top
     - 0 of 0
     - 100.0%
     - 0 of 0
     - 100.0%
   * - total
     - 1,478 of 1,480
     - 99.9%
     - 1,639 of 1,651
     - 99.3%

Exclusions
~~~~~~~~~~

Every exclusion is a row of ``dv/coverage/exclusions.tsv``: a file pattern, a
line range, a regular expression or the ``ifndef SYNTHESIS`` blocks, the kind
(line, branch or both) and the reason. A row of kind cover names a cover
point instead. The report prints how many lines, branches or cover points
each row removes and fails on a row that removes nothing.

.. list-table::
   :header-rows: 1

   * - file
     - where
     - lines removed
     - branches removed
     - reason
   * - ``rtl/*``
     - block:ifndef SYNTHESIS
     - 71
     - 87
     - assertion and cover code with its helper registers, which synthesis never sees
   * - ``rtl/common/cnk_crc32_step.sv``
     - 33-51
     - 14
     - 8
     - build_advance runs only at elaboration, to make the ADVANCE_ROWS constant
   * - ``rtl/common/cnk_crc32_step.sv``
     - 56-78
     - 15
     - 16
     - build_rewind_table runs only at elaboration, to make the rewind constant table
   * - ``rtl/common/cnk_secded_enc.sv``
     - 15-25
     - 8
     - 0
     - build_row_masks runs only at elaboration, to make the ROW_MASKS constant
   * - ``rtl/common/cnk_secded_dec.sv``
     - 20-28
     - 7
     - 0
     - build_columns runs only at elaboration, to make the column constant table
   * - ``rtl/common/cnk_ram_tiles.sv``
     - 48-61
     - 7
     - 28
     - tiles_of and best_shape run only at elaboration, to pick the SHAPE constant
   * - ``rtl/common/cnk_ram_2p_tiles.sv``
     - 33-46
     - 7
     - 6
     - tiles_of and best_shape run only at elaboration, to pick the SHAPE constant
   * - cover point ``refine.c_den_zero``
     - whole point
     - 0
     - 0
     - unreachable: with both neighbours of k* valid, the lowest-disparity tie
       rule makes S(k* - 1) > S(k*) and S(k* + 1) >= S(k*), so den is at
       least 1
   * - cover points ``ecc.g_source[4].u_source.c_single`` and ``c_double``
     - whole points
     - 0
     - 0
     - unreachable: source 4 belongs to cnk_sel, which holds no RAM and ties
       its ECC events to zero

Cover points
~~~~~~~~~~~~

The test plan's cover points are cover properties. All but two are in
``dv/coverage/cnk_cover.sv``, which binds small modules into cnk_top, cnk_post,
cnk_sel_refine, cnk_post_lr, cnk_post_median, cnk_csr_desc_queue and cnk_safe
for the coverage build only. The wait of both lanes at a row end cannot be
seen from any port, so that one is written at the end of the assertion
section of cnk_post, and ``c_third_row_waits`` is written at the end of
cnk_wdma. Counts are added over every instance, so a point bound
into cnk_post counts the post bench and the top-level bench together. The row
end wait must be hit by ``top_feat_lr_stall_row_end`` itself, and the report
counts it in that test's own data. A lane counts as waiting at its row end
when its left-right check holds a pixel of the row's last R columns, whose
winner only comes as the row ends, and that winner has not arrived. Holding
the row's last pixel alone was never seen in any test, because cnk_sel
drains a finished row's winners before that pixel reaches the check.
``make coverage`` fails when any point has a count of zero. No test or cover
point counts idle slots at row starts.

The job phase of an event is taken at the cycle in which the sequencer sees
it. A job is in its read-only phase until its first AW is presented. It is in
the read and write phase once an AW has been presented while a read burst is
outstanding or presented, and in its last write burst from the AW of the
burst that ends at the end of the histogram until the cycle after that
burst's response (a write error reaches the sequencer one cycle after its B
handshake). A bad descriptor is refused as it is taken, before any phase, so
it has one point. Because the read and write phase needs a read burst
outstanding or presented in the event's cycle, an event in a job that is
between two source row reads counts as write only.

.. list-table::
   :header-rows: 1

   * - point
     - where it is written
     - state
   * - every output code (valid with a nonzero field, 8, 9, 10, 11) at 64, 128 and 192 levels, 15 points
     - ``cnk_cover_range`` in cnk_post
     - all hit
   * - k* at 63, 64, 127 and 128
     - ``cnk_cover_refine`` in cnk_sel_refine
     - all hit
   * - sub-pixel offsets of -8, 0 and +8
     - ``cnk_cover_refine``
     - all hit
   * - den = 0 with both neighbours valid
     - ``cnk_cover_refine``
     - excluded as unreachable (exclusions.tsv)
   * - uniqueness reject, and pass with a second cost
     - ``cnk_cover_refine``
     - both hit
   * - left-right failure at ``LR_THRESH`` 0, 1, 2 and 3
     - ``cnk_cover_lr_thresh`` in cnk_post_lr
     - all hit
   * - median that changes its centre
     - ``cnk_cover_median`` in cnk_post_median
     - hit
   * - SLVERR, DECERR, watchdog and abort in the read-only phase, the read and
       write phase and the last write burst, 12 points
     - ``cnk_cover_top`` in cnk_top
     - all hit, the read and write phase by the ``err_phase_`` tests of
       phase.tests
   * - bad descriptor
     - ``cnk_cover_top``
     - hit
   * - single and double flip of every ECC source, a loop over
       ``ECC_SOURCES``, counted in top-level runs only
     - ``cnk_cover_ecc_source`` in cnk_safe
     - hit for every source but 4, source 1 by ``err_ecc_rect_r``; the two
       points of source 4 are excluded as unreachable, because cnk_sel holds
       no RAM
   * - descriptor push refused by a full queue
     - ``cnk_cover_queue`` in cnk_csr_desc_queue
     - hit
   * - reset with traffic, then an access in the first cycle after it
     - ``cnk_cover_top``
     - hit (``top_reset_mid``)
   * - both lanes wait at a row end for a winner of the left-right check, in
       ``top_feat_lr_stall_row_end``
     - ``c_lr_wait_row_end_both_lanes`` at the end of cnk_post
     - hit 24 times in that test
   * - a new row waits while the assemblers hold finished rows (written with
       the write DMA)
     - ``c_third_row_waits`` in cnk_wdma
     - hit by ``wdma_row_pileup_s1`` and ``wdma_row_pileup_s2``. The point
       first asked for a third row while two rows were still arriving, which
       cnk_post never sends


Gate-level simulation
---------------------

``make gls`` simulates the netlists that ``make synth`` leaves in
``build/synth`` (``SYNTH_DIR`` points it at another synthesis folder). The
linked design is ``top/cnk_top.v`` with the eleven resized unit netlists
``<unit>/cnk_<unit>_repaired.v``, 1,140,134 standard cells and 274 macros once
cnk_rect and cnk_mesh are counted twice. The netlists use cells of five ASAP7
RVT libraries (AO, OA, SIMPLE, INVBUF and SEQ, whose only flop in these
netlists is ``DFFHQx4``), and they are simulated with the platform's Verilog
models of those libraries and its ``empty.v``. The macros use the models in
``dv/tb/macros``. The cell models build their flops from UDPs that start at X,
and Icarus ignores their specify blocks, so the simulation has zero delay. The
run fails when a netlist, a model or a tool is missing, when a cell type of the
netlists has no model, or when a step exceeds its memory cap. Every simulator
step runs under ``ulimit -v``, with a cap of ``GLS_MEM_KB`` (15,500,000 KB by
default) for the whole netlist and ``GLS_SMALL_MEM_KB`` (3,500,000 KB) for the
RTL and single units. A step whose cap is larger than the memory the machine
has available is not started and counts as failed, so that ``make gls`` never
pushes a layout run on the same machine out of memory.

The bench ``dv/gls/tb_gls.sv`` has an APB requester and an AXI memory of its
own (in-order answers, 20 cycles of latency, 80% random ready), because the
top-level testbench reads internal nets of the RTL and runs its sequences
through DPI-C, which Icarus cannot run. It makes two checks:

* Reset from X. Every flop starts at X. ``i_rst_n`` is held low for one rising
  edge, the least that a synchronous reset can need, since the specification
  gives no minimum length. At the falling edge after it and at every falling
  edge of the 64 cycles after the release, the control ports must be 0 or 1.
  At the end of reset, ``o_apb_pready``, every AXI valid and ready and
  ``o_irq`` must also be low, as the specification requires. Any port that is X or Z is
  reported by name with the first cycle and the number of cycles it was
  unknown.
* One job. ``dv/tests/gen_top.py --case gls`` makes the smallest job the
  specification allows (16x1 pixels, 64 levels from 0) with the reference
  model's map, histogram and status, and writes the register accesses into
  ``jobs.apb``. The bench pushes the descriptor, polls ``S_WORD``, compares
  the status word, error address and the three CRCs, and then compares every
  map and histogram word with the model.

No routed netlist has been simulated, only the netlists of ``make synth``.

Before the netlist runs, the same bench and vectors run on the RTL in a
Verilator build, so that a failure on the netlist cannot come from the bench
or the generator. The job passes there in 484 cycles.

The control ports are the handshakes and the status outputs of the interface
specification.

.. list-table::
   :header-rows: 1

   * - counted as control
     - not counted, payload qualified by a valid
   * - ``o_apb_pready``, ``o_apb_pslverr``, ``o_irq``
     - ``o_apb_prdata``
   * - ``o_axi_arvalid``, ``o_axi_rready``
     - the AR ID, address, length and attribute fields
   * - ``o_axi_awvalid``, ``o_axi_wvalid``, ``o_axi_bready``
     - the AW fields, ``o_axi_wdata``, ``o_axi_wstrb``, ``o_axi_wlast``

Icarus 13 needs about 12 KB of build memory per cell, so the whole netlist
takes about 13.6 GB to build and 5.3 GB to run. ``make gls`` passes on the
24 GB build machine as long as no layout is in detailed route at the same
time. After about five minutes of loading, the whole netlist runs at about one
cycle per second, which is why the job is the smallest that the specification
allows. Under the earlier default cap of 7,000,000 KB the whole-netlist build
stopped with ``std::bad_alloc``. We ran it with the layout of ``sgm_pbuf``
still before its router, whose steps hold under 2.5 GB, and again with the
fourth ``sgm_pbuf`` run before its router.

Verilator 5.052 accepts the cell UDPs and ignores the specify blocks, but it
cannot stand in for Icarus on these netlists, for two reasons found in runs
outside the make targets:

* It simulates the flop model with a race. Three ``DFFHQx4`` in a chain,
  instantiated last to first, all take the new input on the first clock edge
  in Verilator, where Icarus moves it one flop per edge. Instantiated first to
  last, the chain works in both. The 77 combinational cell types of the
  netlists give the same outputs in both simulators for every input value.
  The race is the likely cause of a disagreement on the cnk_csr netlist:
  after a descriptor push Icarus raises ``o_head_valid`` two cycles later and
  Verilator never does, and in the RTL engine with this netlist in place of
  the RTL cnk_csr the job stays in the queue (``STATUS`` stays 0x12).
* Verilating the cnk_csr netlist alone, outside the make targets, took 72 s
  and 0.89 GB before any C++ was compiled, which scales to about 30 GB for the
  whole engine, so no Verilator build of the whole netlist was attempted.

``make gls`` also resets every unit netlist from X on its own in Icarus, with
the macro models. ``dv/gls/unit_bench.py`` writes a bench for each from the
ports of its netlist. Every input other than the clock and the reset is X
while reset is asserted and 0 after it, and the unit's control outputs must be
known in each of the 64 cycles after reset. Other outputs that stay unknown
are listed as notes, for example the descriptor at the head of the cnk_csr
queue, whose storage is not reset. A valid inside a bundle is the top bit of
its packed struct. This check assumes that the other units' outputs are known
after reset, which only the whole-netlist run can show, and it does not reach
control that depends on data from a RAM.

.. list-table::
   :header-rows: 1

   * - unit
     - outputs checked as control
   * - cnk_csr
     - ``o_pready``, ``o_pslverr``, ``o_irq``
   * - cnk_rdma
     - ``o_arvalid``, ``o_rready``
   * - cnk_wdma
     - ``o_awvalid``, ``o_wvalid``, ``o_bready``
   * - cnk_safe
     - ``o_busy``, ``o_clear``, ``o_halted``, ``o_head_pop``, ``o_idle``,
       ``o_start``, ``o_stat_push``, ``o_stop_issue``, ``o_ecc_event``
   * - cnk_mesh
     - ``o_bounds_valid``, ``o_pos_valid``
   * - cnk_rect
     - ``o_bounds_ready``, ``o_pix_valid``, ``o_pos_ready``
   * - cnk_cost
     - ``o_left_ready``, ``o_right_ready``, ``o_feat_valid``
   * - cnk_dsi
     - the valid of ``o_dsi``, ``o_feat_ready``
   * - cnk_sgm
     - the valids of ``o_sgm`` and of both lanes of ``o_wb``
   * - cnk_sel
     - the valids of ``o_disp`` and of both lanes of ``o_rwin``
   * - cnk_post
     - ``o_opix_valid``, ``o_credit``

The first three drive every control port of cnk_top between them. cnk_dsi
(419,253 cells) runs under the whole-netlist cap, the others under the small
one.

The figures below come from one run of ``make gls`` (with the cap now its
default) on the netlists of a ``make synth`` run of the current RTL, less an
assertion of cnk_sgm added since inside ``ifndef SYNTHESIS``. A layout run
and other builds shared the machine. The whole run took 1 h 17 min.

.. list-table::
   :header-rows: 1

   * - step of ``make gls``
     - result
     - build, wall time and peak memory
     - run, wall time and peak memory
   * - the job on the RTL in Verilator
     - passes in 484 cycles
     - 2 min 34 s, 1.7 GB
     - under 1 s
   * - the whole netlist in Icarus (1,139,338 cells, 274 macros), reset from X
     - every control port known from the end of reset
     - 25 min 58 s, 13.6 GB
     - 4 min 21 s, 5.3 GB
   * - the whole netlist in Icarus, the 16x1 job
     - passes in 484 cycles, map, histogram, status and CRCs equal to the model
     - the same build
     - 11 min 24 s, 5.3 GB
   * - cnk_csr alone (31,528 cells)
     - control outputs known
     - 7 s, 384 MB
     - 5 s, 145 MB
   * - cnk_rdma alone (12,705 cells)
     - control outputs known
     - 2 s, 171 MB
     - 3 s, 64 MB
   * - cnk_wdma alone (56,708 cells, 3 macros)
     - control outputs known
     - 54 s, 678 MB
     - 11 s, 258 MB
   * - cnk_safe alone (7,777 cells)
     - control outputs known
     - 1 s, 110 MB
     - 1 s, 40 MB
   * - cnk_mesh alone (13,771 cells, 6 macros)
     - control outputs known
     - 3 s, 184 MB
     - 3 s, 68 MB
   * - cnk_rect alone (35,471 cells, 16 macros)
     - control outputs known
     - 7 s, 441 MB
     - 6 s, 168 MB
   * - cnk_cost alone (86,943 cells, 60 macros)
     - control outputs known
     - 22 s, 1.1 GB
     - 15 s, 402 MB
   * - cnk_post alone (110,797 cells, 2 macros)
     - control outputs known
     - 20 s, 1.3 GB
     - 21 s, 503 MB
   * - cnk_sel alone (82,097 cells)
     - control outputs known
     - 1 min 26 s, 1.0 GB
     - 18 s, 377 MB
   * - cnk_sgm alone (233,046 cells, 165 macros)
     - control outputs known
     - 2 min 44 s, 2.9 GB
     - 52 s, 1.1 GB
   * - cnk_dsi alone (419,253 cells)
     - control outputs known
     - 21 min 27 s, 5.0 GB
     - 2 min 46 s, 1.9 GB

Both benches can fail. On the RTL, a changed map byte or CRC in the expected
values makes ``tb_gls`` fail, and in Icarus, against a ``cnk_top`` whose
outputs are undriven, it reports all eight control ports as Z. The unit bench
reports ``o_irq`` of cnk_csr as unknown when reset is never asserted. These
three runs were made outside the make targets.

CI run
------

``.ci/run`` runs ``make lint test elab mutants coverage formal`` in a clean
clone with an empty HOME. It installs ``make``, ``g++``, ``git``, ``ccache``
and ``python3`` with apt when they are missing, and NumPy and pytest into a
virtual environment in ``build/venv``, because Debian's system Python refuses
pip installs into itself. The venv goes first on the path, so the test lists
start their generators with it. Verilator, ``verilator_coverage``, slang,
Yosys, sby and bitwuzla are expected in the machine image, and the run
stops when one of them is missing. Installing everything CI uses from the script is a rule of the project that
these tools do not meet yet.

The README (Measured results) gives the wall time on 8 and on 2 cores. The
8-core figure, 1351 s (mutants 443 s, formal 63 s), is of the tree with
eight-path mode, with nothing else running on the machine. The release 1.0
tree took 1249 s the same way. The 2-core run is of an earlier tree of
release 1.0 and has not been repeated since eight-path mode. It was pinned to two cores while a layout
run and other builds used the other six cores, on a tree before 8b97e83 (the C
flags of the simulation builds) and 43fe5c2 (the formal harnesses), and it has
not been repeated since. Its steps took:

.. list-table::
   :header-rows: 1

   * - step
     - wall time
   * - ``make lint``
     - about 40 s
   * - ``make test-layout`` (the layout-width bench)
     - 40 s
   * - coverage binary build
     - 526 s
   * - the test list on the coverage binary
     - 1658 s
   * - ``make elab``
     - 167 s
   * - ``make mutants``
     - 1209 s
   * - coverage report
     - 27 s
   * - ``make formal``
     - 109 s
   * - total
     - 3756 s (62.6 min)
