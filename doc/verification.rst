Verification
============

The engine is checked against one transaction-level reference model written
in Python from the specification. The model takes a descriptor, the two source
images and the two meshes and returns the map, the histogram, the three CRCs
and the status word. Its intermediate arrays (rectified images, cost volume,
path costs and sums) are the expected values of the unit benches. The model and
the tests were written from doc/interface.rst and the top's ports, without
reading the RTL bodies. Where the model and the RTL disagree, the specification
decides which one is fixed.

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
``dv/model/scenes.py`` with parameters in ``dv/tests/cases``. Other test
inputs are made at test time from fixed seeds by ``dv/model/cnk_inputs.py``.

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
   * - ``cnk_apb_host``
     - APB4 master that runs the C test sequences through DPI-C; the C side
       runs in its own thread and hands each register access to the
       simulator, so the sequences use the driver in sw/ unchanged
   * - ``cnk_ram_1p``
     - RAM model with random power-up contents and a ``flip_bit`` task for
       error injection
   * - ``dv/run_tests.py``
     - runs the test lists in dv/tests, each line a name, a generator
       command and the plusargs, and prints ``tests: N passed, N failed``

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
       descriptor check, abort, watchdog, drain time-out, reset in mid-traffic
   * - rdma.tests, wdma.tests
     - tb_rdma, tb_wdma
     - burst shapes, credits, ordering, outstanding counts, every byte at its
       address, error addresses, stop and drain, histogram, reset
   * - rect.tests
     - tb_rect
     - mesh positions, bounds and rectified pixels bit-exact for identity,
       shifted, rotated, zooming, barrel and outside meshes, sampling rate
   * - dsi.tests
     - tb_dsi
     - cost volume and invalid mask bit-exact, priming at the left edge,
       slot schedule, credits
   * - sgm.tests
     - tb_sgm
     - path sums bit-exact with random empty slots and full slots, all
       ranges, widths 16 to 1920, ECC correction in the path buffer
   * - sel.tests
     - tb_sel
     - winners, codes, uniqueness, confidence and sub-pixel offsets of every
       pixel, and every right-view winner with its order and deadline,
       bit-exact from crafted path sums that hit each corner on purpose
       (group boundaries, offsets of -8 and +8, ties, narrow rows)
   * - post.tests
     - tb_post
     - cnk_sel and cnk_post together: output pixels bit-exact with every
       feature combination, left-right thresholds 0 to 3, median at heights
       1 and 2 and width 16, code priority, ties, row order, credits, long
       output stalls and ECC errors in the row array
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
       wait against long AWREADY and WREADY stalls
   * - err.tests
     - tb_top
     - error responses, watchdog, abort, drain time-out, ECC injection and
       random event campaigns with and without random feature sets, each
       followed by a bit-exact job
   * - phase.tests
     - tb_top
     - SLVERR, DECERR, watchdog expiry and abort while reads and writes of a
       job taller than the line cache overlap, and errors and a watchdog
       expiry in the frame's last write burst, each followed by a bit-exact
       job
   * - perf.tests
     - tb_top
     - 1920x32 and 1920x64 strips at 192 levels with 200 cycles of latency
       and random backpressure, and 1920x32 with all five features at 64,
       128 and 192 levels; ``dv/tests/perf.py`` derives the frame rate
   * - accuracy.tests
     - tb_top
     - one 160x32 scene at 64 levels with every feature on, bit-exact, then
       the bad-pixel rate and the agreement with the float SGM of the
       engine's own map against the limits of ``make accuracy``

Every failing test that is not yet fixed is named in
``dv/tests/known_failures.txt`` and in the known-issues list of the README.

Mutants
-------

``make mutants`` checks that the tests can see a fault. The table
``dv/mutants/mutants.tsv`` holds 30 one-line faults, and each row names the
test that must fail when its fault is present. These are deliberate test bugs,
and they are only ever applied to a copy of the tree under the build folder.

``dv/mutants/draw.py`` made the table once. It lists the statement and
condition lines of the eleven units (blank lines, comments, declarations,
instance connections, assertions and code under ``ifndef SYNTHESIS`` are left
out). A line is a control line when it tests a condition or assigns a signal
whose name marks state, valid, ready, credit, count, select and the like, and
a data line otherwise. The script draws 15 of each with ``shuf`` from a seeded
random source. The seed is recorded in the table. Each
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

The test of a row is chosen by hand from the unit's bench after the draw.
Rows only leave the table when their fault does not build or their line is
gone, and new rows are added with ``draw.py --top-up --seed N --control C
--data D``, which draws from the lines not yet in the table and appends.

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
rows may carry a waiver with its reason. The ``outcome`` column of the table is
empty for a row that its test must kill, and ``waived`` or ``equivalent`` for
the others, each with its reason in the ``reason`` column.

A row marked ``equivalent`` is proved instead of simulated, in the way mcy
does it. ``dv/mutants/prove.py`` applies the fault to a renamed copy of the
module (``cnk_safe_mutant``) and, when the proof needs the module's user,
renames each module above it and points its instance at the copy. It then
writes a miter of the original and the mutated module on the same free inputs.
Both copies start from the same arbitrary state, reset is asserted in the
first cycle, and from the next cycle on every output is asserted equal, and so
is every register other than the mutated one, which is what lets induction
close. SymbiYosys runs the miter with the mode, engine and depth given for the
row in ``dv/mutants/equiv/proofs.tsv``. Only a PASS from sby counts. A
counterexample, an undecided proof, a crash or the time-out in that file fails
the row. eqy does not fit these faults, because it starts both designs from
any matched state rather than from reset.

.. list-table::
   :header-rows: 1

   * - row
     - miter top
     - proof
     - result
   * - 10
     - cnk_safe
     - full proof, 2-induction with bitwuzla
     - PASS in 55 s (``make mutants``)
   * - 27
     - cnk_rdma, all four streams mutated
     - bounded proof of depth 12 with bitwuzla
     - PASS in 136 s (``make mutants``)
   * - 25
     - cnk_csr_desc_queue in ``cnk_desc_head_gate``
     - bounded proof of depth 8 with bitwuzla
     - PASS in 23 s

For rows 25 and 27 the miter of the mutated module alone fails in the first
cycle after reset. The register drives an output directly (``o_head_ok`` and
``o_burst.word``), and that output is only meaningful while its valid is
asserted. The proof is therefore placed at the user of that output. For row
27 that is cnk_rdma, which reads a stream's burst only on a grant. For row 25
the only user is cnk_safe, whose one use of ``i_head_ok`` is its launch term,
and that term is qualified by ``i_head_valid``. The miter top
``dv/mutants/equiv/cnk_desc_head_gate.sv`` therefore holds the queue alone and
shows ``o_head_valid`` and ``o_head_ok`` only as their AND. Depth 8 covers the
reset, a push in the next cycle, the three stages of the descriptor check and
the first cycle in which that slot can be the valid head. A deeper run is slow
because both copies carry the multipliers of the descriptor check (step 9
alone takes minutes), and induction cannot close without an invariant that
ties ``ok_r`` to ``checked_r``. Wiring the queue to the whole of cnk_safe
instead did not reach cycle 7 in 5 minutes with bitwuzla, and abc pdr, yices,
abc bmc3 and boolector did no better on that larger miter.

The passing miters were also run once by hand with a fault that an output
can see, to show that they are not vacuous. With ``err_addr_r <= '1;`` in place
of the fault address (cnk_safe line 225) the bounded form of the row 10 miter
fails at cycle 3, and its induction step fails too. With ``word_r <= '1;`` in
the start branch (cnk_rdma_stream line 88) the row 27 miter fails at cycle 3.
With the same change to the clear in the launch branch (cnk_safe line 218)
the row 10 miter passes, because ``err_addr_r`` is not read until a fault
writes it. With ``ok_r[result_slot] <= 1'b1;`` in place of the check result
the row 25 miter fails.

The same miter was tried on cnk_mesh for row 19. It fails in the cycle after
reset on the helper assertions for ``node_top_r`` and ``node_bottom_r`` of
``u_scan``, not on an output. The cause was not looked into, so row 19 keeps
its waiver. Row 1 changes a load enable rather than a reset value, and its
waiver rests on the input contract of cnk_sgm, so it was not tried.

Rows 10, 25 and 27 each change the reset value of a register that is written
again before it is used (``err_addr_r`` in cnk_safe, ``ok_r`` in
cnk_csr_desc_queue, ``word_r`` in cnk_rdma_stream). Row 12 was killed only
after the ``edge`` rectifier mesh and the ``rect_right_edge`` test were added
for it. The rewrite of cnk_post_fill moved the lines of rows 21, 26 and 30
down by 37 lines. Rows 21 and 30 share their old text with the reset branch,
which is nearer to the recorded numbers, so their line numbers were moved by
hand to the start and row-end branches they were drawn from. No row lies in
cnk_sel, because the table was drawn before cnk_sel was rebuilt.

The last run of ``make mutants`` took 176 s on 8 cores in a clean clone.
It killed 25 rows, rows 10, 25 and 27 are equivalent by proof, and rows 1 and
19 carry the two waivers.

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
sums differ from the merged file.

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

The figures below are from ``make coverage`` on the 339 tests of the lists,
after the exclusions of the next section, with ``top_feat_lr_stall_row_end``
run again after the row-end cover point changed (README, Known issues). The target is 90% of the lines and
90% of the branches of the whole RTL. The top unit holds only instances and
continuous assignments, which Verilator does not instrument, so it has no
points.

.. list-table::
   :header-rows: 1

   * - unit
     - lines hit
     - share
     - branches hit
     - share
   * - common
     - 23 of 23
     - 100.0%
     - 470 of 475
     - 98.9%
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
     - 85 of 85
     - 100.0%
     - 83 of 83
     - 100.0%
   * - rect
     - 194 of 194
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
     - 177 of 178
     - 99.4%
   * - wdma
     - 108 of 108
     - 100.0%
     - 102 of 102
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
     - 1433 of 1435
     - 99.9%
     - 1513 of 1526
     - 99.1%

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
     - 61
     - 83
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
   * - cover point ``refine.c_den_zero``
     - whole point
     - 0
     - 0
     - unreachable: with both neighbours of k* valid, the lowest-disparity tie
       rule makes S(k* - 1) > S(k*) and S(k* + 1) >= S(k*), so den is at
       least 1

Cover points
~~~~~~~~~~~~

The test plan's cover points are cover properties. All but one are in
``dv/coverage/cnk_cover.sv``, which binds small modules into cnk_top, cnk_post,
cnk_sel_refine, cnk_post_lr, cnk_post_median, cnk_csr_desc_queue and cnk_safe
for the coverage build only. The wait of both lanes at a row end cannot be
seen from any port, so that one is written at the end of the assertion
section of cnk_post. Counts are added over every instance, so a point bound
into cnk_post counts the post bench and the top-level bench together. The row
end wait must be hit by ``top_feat_lr_stall_row_end`` itself, and the report
counts it in that test's own data. A lane counts as waiting at its row end
when its left-right check holds a pixel of the row's last R columns, whose
winner only comes as the row ends, and that winner has not arrived. Holding
the row's last pixel alone was never seen in any test, because cnk_sel
drains a finished row's winners before that pixel reaches the check.
``make coverage`` fails when any point has a count of zero.

The job phase of an event is taken at the cycle in which the sequencer sees
it. A job is in its read-only phase until its first AW is presented. It is in
the read and write phase once an AW has been presented while a read burst is
outstanding or presented, and in its last write burst from the AW of the
burst that ends at the end of the histogram until the cycle after that
burst's response (a write error reaches the sequencer one cycle after its B
handshake). A bad descriptor is refused as it is taken, before any phase, so
it has one point.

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
     - hit for sources 0, 2, 3 and 5, not hit for source 1 (right rectifier)
       and source 4 (selection), which the top-level testbench has no flip
       target for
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
   * - a new row waits for one of two busy assemblers (written with the write
       DMA)
     - ``c_third_row_waits`` in cnk_wdma
     - not hit in any test

