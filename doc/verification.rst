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
floating-point SGM in ``dv/model/float_sgm.py`` and the bad-pixel metric check
the accuracy on synthetic slanted planes. Test inputs are made at test time
from fixed seeds by ``dv/model/cnk_inputs.py``.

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
   * - post.tests
     - tb_post
     - selection and output pixels bit-exact, ties, row order and credits
   * - top.tests
     - tb_top
     - whole jobs bit-exact on map, histogram, CRCs and status across
       ranges, minimum disparities, sizes, meshes, latency and backpressure,
       queued jobs, the zoom-then-latency case and reset in mid-frame
   * - err.tests
     - tb_top
     - error responses, watchdog, abort, drain time-out, ECC injection and
       random event campaigns, each followed by a bit-exact job
   * - perf.tests
     - tb_top
     - 1920x32 and 1920x64 strips at 192 levels with 200 cycles of latency
       and random backpressure; ``dv/tests/perf.py`` derives the frame rate

Every failing test that is not yet fixed is named in
``dv/tests/known_failures.txt`` and in the known-issues list of the README.

Not yet in place
----------------

Coverage collection, formal proofs and the mutation table are not set up.
Accuracy against the floating-point SGM is checked on the model only, because
the sub-pixel, uniqueness, left-right, median and confidence stages are not
built in the RTL.
