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
   * - ``cnk_ram_1p``, ``cnk_ram_2p``
     - RAM models with random power-up contents and a ``flip_bit`` task for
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
       address, error addresses, stop and drain, histogram, a corrected
       error in the histogram RAM, reset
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

Not yet in place
----------------

Coverage collection and formal proofs are not set up.
