Design review
=============

The plan was reviewed before any RTL was written by engineers who had no part
in it, working concrete cases through it step by step. Every finding that held
is listed here with the fix that went into the plan and the test or run that
covers it. The status column says whether that test exists and passes in this
repository today, and the known-issues list of the README repeats every open
row.

Findings on the plan
--------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covering test, status
   * - 1
     - Lane A leaves the slot after pixel x - 1 empty, so pixel x issues 12
       cycles later and reads the up-left minimum of column x - 1 that its
       own row already overwrote. The up-right path races the same way when
       the written-back column advances before the minimum is written.
     - critical
     - The lane keeps the up-left path costs and minimum of the column it
       read in a register, and the written-back column advances only when
       both the costs and the minimum are in their RAMs.
     - cnk_sgm bench with random empty slots in both lanes, bit-exact
       against the model (``sgm_g2_48x7_random``, ``sgm_g3_96x9`` and the
       other ``sgm_`` tests); passes
   * - 2
     - With three post rows and raster output, row r + 2 needs a row that
       is freed only after row r's last pixels pass the left-right check,
       and those wait for winners that appear only as row r + 2 advances.
     - critical
     - Four post rows, per-column credits, two winner windows per lane and
       per-row output.
     - Left-right check on at 1920 wide and 192 levels from minimum
       disparity 0, with AWREADY and WREADY held low for long random
       stretches (``top_feat_lr_stall``) and for 14,000 cycles as both
       lanes reach a row end (``top_feat_lr_stall_row_end``), and all five
       features at 1920 wide (``top_feat_all_1920``), each bit-exact.
       ``top_perf_feat_1920x32`` checks that the wait costs no slots.
   * - 3
     - The windows keep the previous row's columns, so the first two pixels
       of every row use stale data.
     - critical
     - The first feature entry of a row carries the clamped columns that
       prime both windows.
     - cnk_dsi bench with strong left-edge texture, DMIN 0 to 3, bit-exact
       on every column (``dsi_edge_dmin0`` to ``dsi_edge_dmin3``)
   * - 4
     - Start-up at one sample per cycle, raster-order output, a histogram
       counting at half a pixel per cycle and fills stalling the sampler
       overrun the spare cycles of a 1920x32 strip.
     - critical
     - Two samples per cycle, per-row output, a histogram that counts one
       pixel per cycle (in flops at first, now in a two-port RAM, row 19), a
       burst of beats buffered per camera, an itemised budget.
     - ``top_perf_1920x32`` and ``top_perf_1920x64`` with
       ``dv/tests/perf.py`` (``make perf``); the measured lines are in the
       README
   * - 5
     - One write and three median reads of single pixels per output pixel
       need four to six accesses per slot from a single-port RAM.
     - critical
     - Four-pixel words and the left-right wait in flops. As built, the four
       row banks are address ranges of one single-port array of two (39,32)
       granules on two macros, with writes ahead of the emitters' reads.
       Four-pixel words leave about one access in four cycles per row
       stream, so one port suffices. The left-right wait has since moved
       onto two-port RAMs, one for each queue and ring of a lane.
     - ``top_perf_feat_1920x32`` (all features, median on, 3.123 cycles per
       pixel) and the other performance runs above
   * - 6
     - The horizontal loop has four cycles, not six, so a six-stage loop
       halves the rate.
     - major
     - The plan states the four-cycle budget.
     - ``sgm_g1_full`` to ``sgm_g3_full`` (one pixel per lane every 6
       cycles, bit-exact) and ``make timing-sgm`` (worst setup slack of the
       unit +529.3 ps before placement with the window starts of 384-level
       mode, so no stage of the loop fails); pass
   * - 7
     - A zooming mesh frees cache rows late, so a read issued 650 cycles
       before the last write response returns in the next job on the same
       ID.
     - critical
     - Done also waits for every issued read, and reads not issued by then
       are dropped.
     - ``top_zoom_stale``: a zooming mesh job, then a job at 850 cycles of
       read latency, bit-exact; passes
   * - 8
     - The engine alone is reset with reads and writes outstanding, and the
       old responses are taken as the new job's.
     - critical
     - The specification requires a reset together with the AXI fabric and
       memory, or only while idle.
     - ``top_reset_mid`` (reset with the memory model in mid-frame, an APB
       access in the first cycle after reset, then a bit-exact job) and
       ``err_stop_reset`` (stop, abort, wait for idle, reset the engine
       alone); both pass
   * - 9
     - Abort withdraws a raised AWVALID whose W beats were accepted, and the
       orphan beats pair with the next job's first AW.
     - critical
     - Only new bursts stop, a raised valid stays up, and every burst with a
       presented address or data beat is completed.
     - ``err_abort_aw_hold`` (abort with AWREADY held low after W beats
       were accepted, next job bit-exact) and the cnk_wdma stop tests;
       pass
   * - 10
     - A drain time-out with four queued jobs halts the engine, and reset
       clears the queue, so four jobs never get a status.
     - major
     - Queued descriptors get a not-started status while halted.
     - ``csr_drain_timeout`` and ``err_drain_timeout``: five statuses for a
       stuck job with four queued; pass
   * - 11
     - An abort written during the last write burst hits the finished job,
       nothing, or the next job, depending on one cycle.
     - major
     - The abort names the job's tag and the status says whether it was
       applied.
     - ``csr_abort`` and ``err_abort_race`` (aborts at -5 to +2 and +5
       cycles from the status push of the job's completion); pass
   * - 12
     - Six simulator builds compile the 64-wide datapath twice and a full
       frame is 7.4 million cycles.
     - major
     - One Verilator build for all benches, full frame derived from strips.
     - One build in ``make test``. The wall time of the whole CI command is
       in the README (Measured results)

Second review of the plan
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covering test, status
   * - 13
     - Software aborts the running job and resets as soon as its status
       appears, but the next queued job has already started and issued
       reads, which then return into the job after reset.
     - critical
     - ``CTRL.STOP`` keeps the next descriptor in the queue and
       ``STATUS.IDLE`` is set only with no AXI transaction outstanding. The
       specification gives the sequence stop, abort, wait for idle, reset.
     - ``csr_stop`` and ``err_stop_reset``; pass
   * - 14
     - One node column of an identity mesh points far outside the image, so
       the lowest source row of every output row is 80 rows too low and
       nearly the whole map is flagged, although the model agrees.
     - major
     - Row bounds are taken over the positions that lie inside the image
       only, computed a row ahead.
     - ``rect_far_column`` (bit-exact with the model) and the model's
       far-column self-check; pass
   * - 15
     - One error log for a queue of jobs lets a failing address be reported
       with the wrong job.
     - major
     - Each status entry carries its own cause and first failing address.
       The error log keeps the first entry since it was cleared, with its
       tag.
     - ``csr_irq_errlog`` and ``err_campaign_1`` to ``err_campaign_4``;
       pass
   * - 16
     - The abort rule named the cycle of completion, but the job's status is
       pushed a few cycles after its last write response. An abort written
       in between was applied by the design and could be read either way by
       a test.
     - minor
     - A job counts as running until its status push, and an abort written
       up to that cycle applies and wins.
     - ``err_abort_race`` (aborts at -5 to +2 and +5 cycles from the status
       push of the job's completion); passes

Findings from test runs
-----------------------

This row comes from a test run, not from a review of the plan. A test found
the fault in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covering test, status
   * - 17
     - A watchdog ends a three-group job while a lane B group is between the
       penalty and minimum stages of cnk_sgm. The clear empties the control
       pipeline but not the valid bits inside the path stages, so the group
       is finished with the left-path minimum of lane A and its cost wraps
       past 255 + P2. The cost is never stored or sent on, because every
       consumer is enabled by the cleared control, so no map is wrong, but
       the bound assertion stops the simulation.
     - minor
     - The clear also empties the three path stages, as it does every other
       pipeline of the unit, and an assertion checks that they are empty in
       the cycle after it.
     - ``err_campaign_feat_1`` and ``err_watchdog_sweep`` (twelve watchdog
       limits one cycle apart, with a job after every third checked against
       the model); pass

Review of the storage changes
-----------------------------

The mesh node rows and the histogram bins moved from flops into SECDED RAMs.
These rows come from working the new schedules through the cases in which
accesses meet on one RAM port.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covering test, status
   * - 18
     - The node rows share one single-port RAM between the beat writes of
       cnk_rdma, which cannot be held back, and the node pair reads of the
       scan and send walkers. With a read granted whenever it is asked for, a
       beat that arrives in the same cycle is lost, and with reads served one
       node at a time per pixel the send walker cannot keep two positions per
       cycle at 1920 wide.
     - critical
     - Beat writes always win the port. A walker reads one top and bottom
       pair per 32-pixel span as two consecutive reads, keeps up to four
       spans in flight and counts its pairs against its span queue, so the
       arbiter never waits on a walker. The rectifier rate is measured at
       1920 wide.
     - ``rect_rate_1920`` (1.937 and 1.895 samples per cycle, and the test
       fails below 1.8), ``top_perf_1920x32`` and
       ``top_perf_feat_1920x32``, ``err_ecc_mesh_l`` and ``err_ecc_mesh_r``;
       pass
   * - 19
     - The histogram counts by a read-modify-write of a RAM word with a read
       that returns two cycles later. Bins 17, 18 and 17 on three consecutive
       cycles share word 4, so the second and third pixels read the word
       before the first pixel's write lands and one count is lost. A pixel
       that reads the word being written in the same cycle gets an undefined
       value from the macro. A job start that sweeps 256 bins delays the next
       job.
     - critical
     - A two-port RAM, with a bypass from the three stages between read and
       write that takes the nearest matching word, and no read of a word in
       flight. A job start clears 64 used flags in flops, and a word whose
       flag is clear counts as zero. The first write of a word in a job
       writes all four bins.
     - ``wdma_same_bin_s1`` and ``wdma_same_bin_s2``, ``wdma_hist_flip_s1``
       and ``wdma_hist_flip_s2``, ``err_ecc_hist``, ``err_ecc_hist_late``
       and ``err_ecc_hist_feat``, the perf tests; pass in the unit runs

Review of the layout width and the sign-off checks
--------------------------------------------------

These rows come from building every unit at the layout width of 512, from the
first clock tree of the path buffer block and from the release checks.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covering test, status
   * - 20
     - At 512 a mesh node row of 17 nodes takes five RAM words, and the node
       address ``{slot, word}`` needed a power-of-two word count, so
       cnk_mesh_nodes stopped the build. The ``mesh`` block could only be
       laid out at 1920, unlike every other block.
     - minor
     - Each slot is padded to a power-of-two number of words. The RAM stays
       64 x 156 at 1920 and is 32 x 156 at 512.
     - ``make lint`` and ``make elab`` at 512, ``make test-layout``, and at
       1920 ``rect_rate_1920`` and the ``err_ecc_mesh_`` tests; pass.
       ``make pnr BLOCK=mesh`` at 512 routes with no violation and passes
       hold at the fast corner by 12.2 ps with its 20 ps hold repair margin
       (README, Layout)
   * - 21
     - The line cache of cnk_rect placed its half rows 60 words apart at
       every width. At 512 a half row is 16 words, and the 9-bit bank
       address wraps, so a cached row overwrites others and the sampler
       reads wrong pixels. Only the layout build uses 512, so the routed
       ``rect`` block was of a netlist that computes wrong pixels.
     - major
     - The half-row base is computed from the bank depth, as a power of two
       less another (64 - 4 at 1920, 16 at 512), with an elaboration check
       for other widths. The logic at 1920 is unchanged.
     - ``make test-layout`` (``tb_rect`` at 512 on the rect cases up to 512
       wide, 49 now, part of ``make test``; 12 of the first 22 failed before
       the fix); pass. The routed ``rect`` layout in the README is of the
       RTL with the fix.
   * - 22
     - ``make lint`` and ``make elab`` checked only 1920, so the mesh build
       failure and the column-to-address truncations in cnk_sgm and
       cnk_post_fill at 512 went unseen until the layout flow.
     - minor
     - Both lint tools and the elaboration check run at 1920 and at 512, and
       the column conversions are sized explicitly.
     - ``make lint``, ``make elab``; clean at both widths
   * - 23
     - An abort or a watchdog expiry clears cnk_sgm while a group is one
       cycle from its path buffer write. If the clear does not cancel the
       registered bank write enable, the ended job's word lands after the
       clear. A next job that read that column before writing it would start
       its upper paths from the ended job's costs.
     - major
     - The clear resets the bank write enables with the control pipeline,
       and ``a_clear_drops_write`` checks that no write is pending in the
       cycle after a clear. The schedule also keeps every read on data of the
       same job, so the map alone cannot show the stale word.
     - ``err_abort_mid_row`` and ``err_watchdog_mid_row`` (twelve clears that
       each meet a write request, each followed by a 64-wide and a 256-wide
       job); pass. Mutant row 31 is killed by the assertion.
   * - 24
     - The bound that a path cost never exceeds 255 + P2 had a simulation
       assertion only. A fault in the recurrence that breaks it for costs, P2
       values or slot orders that no test drives would let a 9-bit cost wrap.
     - minor
     - A SymbiYosys k-induction proof of ``a_cost_bound`` over cnk_sgm_path
       and cnk_sgm_min with free costs, P1 and P2 in the lagged-pair slot
       order (Verification, Formal proofs).
     - ``make formal``; see the proof table for which paths are proved.
       Mutant row 47 (the subtraction of the minimum turned into an
       addition) is killed by ``sgm_g3_96x9``.
   * - 25
     - CI built two Verilator binaries and ran the whole test list twice.
       On two cores that came to an estimated 95 minutes or more, close to
       the 120 minutes CI allows, and the coverage build compiled its
       start-up code at ``-O1`` although it asked for ``-O0``.
     - major
     - In CI the list runs once, on the coverage binary, and the coverage
       report reads that run behind a stamp of the binary, the lists and
       every test's data. The coverage build's ``-O1`` moved to the fast and
       global code.
     - ``.ci/run`` pinned to two cores in a clean clone; see the README for
       the figure
   * - 26
     - The block SDC counted port delays from the ideal clock edge with one
       fixed tree figure. The tree of ``sgm_pbuf`` is about 700 ps at the
       slow corner and about half that at the fast one, so the hold repair
       after clock tree synthesis found 3,669 failing endpoints (-478 ps) and
       stopped at its buffer limit. The tree of ``mesh`` is 110 ps at the fast
       corner, and an output failed the 200 ps output hold figure by 26 ps.
     - major
     - Input and output delays are counted from the clock pin of one of the
       block's own flops, so the neighbour's launch and capture follow the
       block's tree at each corner.
     - ``make pnr BLOCK=mesh`` and ``make pnr BLOCK=sgm_pbuf``; open, see the
       README (Known issues)

Review of the eight-path plan
-----------------------------

The section of the plan that adds eight-path mode was reviewed in the same
way before its RTL was written, by a reviewer who had no part in it. The
budget figures (6.21 cycles per pixel planned, about 6.30 with the measured
four-path overhead per pass, the 12-bit sum, the bursts in flight and the
read drain) were recomputed and hold. Each finding below was fixed in the
plan and in the specification.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covering test, status
   * - 27
     - A CRC is affine over XOR, so an XOR of record CRCs does not change
       when two record beats of a burst trade places, when a burst is read
       back on the other lane's rows, or when the same bit flips in two
       records. The map is then wrong and the status says OK.
     - critical
     - The CRC of each record is taken over the record and its coordinates
       and added into a 64-bit sum, once when the record is written and once
       when it is used.
     - ``top8_damage_swap_beats``, ``top8_damage_move_burst``,
       ``top8_damage_flip_one`` and ``top8_damage_flip_two`` (the memory
       model damages the scratch region between the passes, and each job
       must end with ``CORRUPT`` and ``REC_MISMATCH``); pass
   * - 28
     - A reverse sum rebuilt relative to its own minimum changes comparisons
       across pixels and against a ratio. Sf 300 + Sb 300 against Sf 280 + Sb
       460 (minimum 450) picks the wrong right-view winner, and 300 + 300
       against 310 + 320 passes a uniqueness ratio of 17/16 that the full sum
       fails.
     - critical
     - The record keeps Sb(kb) in 11 bits, and the expansion adds it back and
       saturates at 2047.
     - Model tests of the record against the exact reverse sum; the
       eight-path top tests with uniqueness and the left-right check on
       (``top8_feat_unique``, ``top8_feat_lr``, ``top8_feat_all``), bit-exact;
       pass
   * - 29
     - A 16-beat record burst arrives back to back, because cnk_rdma cannot
       hold a beat back, in the cycle in which the decoder must read a
       pixel's record, and nothing may stall after issue. A beat is lost or
       the pixel reaches cnk_sel without its reverse sum.
     - critical
     - A one-burst fill queue per lane in front of the record RAM, reads
       take the port first, and a pixel's record moves into a register queue
       before the scheduler may issue the pixel.
     - cnk_rev bench with record bursts timed onto every record read cycle
       of both lanes (``rev_beats_*``, ``rev_beats_b2b_reads_g1``);
       ``top8_r_timing`` (random R timing at the top); pass. The record RAM
       is now a two-port RAM, so beats are written straight in and the fill
       queue is gone (row 35).
   * - 30
     - With the sum one bit wider, a four-path pixel with no second cost
       would get a margin of 4095, so at ``CONF_SHIFT`` 9 its code would move
       from 3 to 7.
     - minor
     - The margin without a second cost stays 2047 in four-path jobs and is
       4095 in eight-path jobs.
     - The four-path confidence tests stay bit-exact; ``top8_feat_conf`` and
       the ``sel_eight_`` cases at ``CONF_SHIFT`` 9 and 10; pass
   * - 31
     - The window flags of the two passes differ for ordinary meshes, not
       only for spans above 64 rows. With lo(10) = 100 and lo(11) = 95 the
       forward pass flags row 11 and the reverse pass does not.
     - minor
     - The specification states both window rules, and the model follows
       them.
     - ``top8_mesh_stepback`` and the reverse-pass and window cases of the
       rect bench; pass
   * - 32
     - An eight-path frame at 1920x1280 takes about 35 ms, so the mode runs
       at about 28 frame pairs per second, below the 30 of the requirements.
     - major
     - Eight-path mode is a quality mode at half the rate. The 30 frame
       pairs per second are met in four-path mode, and eight-path mode
       reaches 30 at 1920x1080. The README states the full-frame rate of
       eight-path mode as below 30.
     - ``top_perf_8path_1920x32`` in ``make perf`` (at most 6.4 cycles per
       output pixel) and the derived frame rates; 6.257, 27.6 frame pairs
       per second at 1920x1280 and 32.8 at 1920x1080
   * - 33
     - The fix of row 27 still misses a burst of 16 equal records that
       trades places with the burst at the same columns of the next row. The
       CRCs of one record at 16 aligned columns form a coset of a
       4-dimensional subspace, and a plain sum over a coset depends only on
       the bits that the subspace leaves constant, which the step from row y
       to row y + 1 does not touch. Such bursts are common in flat regions
       and at the left edge, so the wrong map goes out with status OK. The
       case was found by the top-level damage tests, where every uniform
       burst that was moved went unseen, and confirmed on 300 random record
       pairs.
     - critical
     - The signature adds the 64-bit square of each record's CRC instead of
       the CRC itself. On the same 300 pairs no move is missed.
     - Model test of the signature on moved bursts of equal records;
       ``top8_damage_move_burst``, whose generator moves a burst of equal
       records where the job has one; pass

Review of the eight-path RTL
----------------------------

These rows come from a read of the eight-path RTL after it ran bit-exact at
the top level (cnk_rev with its encoder, decoder and signature blocks, the
pass sequencer of cnk_safe, the reverse scan and priming of cnk_dsi, the
record path of cnk_wdma, the mutant and test lists).

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covering test, status
   * - 34
     - cnk_wdma kept two 16-record slots per lane in 8,192 flops, while its
       map burst assemblers and the record RAMs of cnk_rev sat idle through
       the whole reverse pass.
     - major
     - Complete record bursts stay in the record RAMs of cnk_rev. cnk_wdma
       launches a burst when cnk_rev offers it and streams the beats from
       cnk_rev's head queue, with no record storage of its own. The fill in
       any order within a burst and the two-burst bound per lane are
       assertions of cnk_rev's record buffer. ``make timing-wdma`` goes from
       109,930 cells with 20,097 flops to 63,004 cells with 11,075 flops.
     - ``wdma_rec_*`` (among them ``rec_both_lanes``, ``rec_w_backpressure``,
       ``rec_abort`` and ``rec_clear``), ``top8_*``, ``err8_*``; pass
   * - 35
     - cnk_rev held its records in flops: an output queue of 16 records, a
       one-burst fill queue and an eight-deep register queue per lane, 52,311
       of its 123,390 cells in ``make timing-rev`` (22,516 flops), beside two
       256 x 128 record RAMs idle in the reverse pass. ``make timing-rev``
       gave no count per submodule to show it.
     - major
     - Each lane's records pass through a two-port SECDED record RAM in both
       passes. cnk_rdma beats are written straight in, encoder records fill a
       ring of 16 bursts, and a four-record head queue feeds the decoder in
       the forward pass and streams complete bursts to cnk_wdma in the
       reverse pass. ``make timing-rev`` prints the cells of each submodule.
       The encoder's raw-sum store stays in flops, because the block stage
       reads a lane's 2,112 bits whole in one cycle.
     - the 22 tests of ``rev.tests`` (among them ``rev_ring_full_g2``,
       ``rev_bursts_full_rate_g1``, ``rev_clear_mid_burst_g2`` and
       ``rev_beats_b2b_reads_g1``), ``top8_*``, ``err8_*``,
       ``top_perf_8path_1920x32`` and ``top_perf_1920x32`` (rates in the
       README); ``make timing-rev`` 78,512 cells; pass
   * - 36
     - The minimum of 24 read and 24 write bursts outstanding was reached
       only in the cnk_rdma and cnk_wdma benches. The top-level tests printed
       the peaks and checked nothing, so a top level that never keeps 24 in
       flight would pass.
     - minor
     - ``top8_outstanding_850`` fails when either peak of an eight-path
       1920x32 job at 850 cycles of latency stays below 24, and every
       top-level test prints the peaks of each ID.
     - ``top8_outstanding_850``; reads 24, writes 19, a known failure,
       because the record rate of the reverse pass fits only about 18
       bursts into 850 cycles (Verification, AXI burst rules)

Review of the 384-level plan
----------------------------

The section of the plan that adds 384-level mode was reviewed in the same way
before its RTL was written, by a reviewer who had no part in it. The budget
figures (4.02 cycles per pixel on the 1920x32 strip against 4.2, about 46
frame pairs per second at 1920x1280 against 36, the coarse-pass reads within
the 24 bursts in flight, the four-cycle left-path loop, and the decimator and
window storage) were recomputed and hold. No fault was shown in the mapping of
groups to phases, the bank schedule, the row-above check, the post credits,
the pass switch or the drain. Each finding below was fixed in the plan and in
the specification. The top-level tests named here run on the engine as built
and pass bit-exact against the model.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covering test, status
   * - 37
     - Both lanes read guide row j, for rows 2j and 2j + 1, so with one read
       sum every guide beat is counted twice and a clean job ends
       ``CORRUPT``. Signing the reads of one lane only misses a damaged beat
       that only the other lane receives.
     - critical
     - One guide read sum per lane, each compared with the write sum.
     - ``csr_wide_random_1`` to ``_3`` (a damaged beat on lane A or lane B
       against the bench's own sums), and the model self-checks; pass.
       ``top384_damage_lane_b`` (``CORRUPT`` with ``GUIDE_MISMATCH``) and
       the clean ``top384_`` jobs (``OK``); pass
   * - 38
     - Row r - 1 has window start 0 at column x and row r has start 1, so
       phase 0 of pixel x carries group 3 and its up path needs the cost of
       level 191 above, which sits in bank 2 and is read at phase 2 of the
       same slot. The plan gave only the up-right path the extra latency.
     - major
     - The up and up-right paths both wait for the wrapped boundary word,
       and the write-back latency stays at 1 mod 3.
     - cnk_sgm bench with window starts that differ by 1, 2 and 3 from the
       row above and the left neighbour (``sgm_fine_steps_48x7``,
       ``sgm_fine_steps_full``, ``sgm_fine_random_64x8`` and the other
       ``sgm_fine_`` tests), bit-exact against the model; ``top384_windows``
       and ``top384_windows_feat``; pass
   * - 39
     - With range 192 the old rule DMIN + R <= 256 caps DMIN at 64, while the
       new section allows 128, so DMIN 66 to 128 is refused or accepted
       depending on the rule applied.
     - minor
     - In 384-level jobs DMIN must be even and at most 128, in place of the
       old rule.
     - ``csr_wide_check`` (DMIN 126, 127, 128 and 130 among 78 descriptors);
       pass. ``err384_bad_desc`` and ``top384_dmin`` (a job at DMIN 128);
       pass
   * - 40
     - The fine-pass tail was budgeted as a four-path tail, but its
       left-right wait reaches 384 columns, about 400 cycles more.
     - minor
     - A fine-pass budget of 190,000 cycles and 4.02 cycles per pixel in
       all.
     - ``make perf`` with ``top_perf_384_1920x32`` and
       ``top_perf_384_1920x64``, which print the budget lines: 4.052
       cycles per pixel on 1920x32 against 4.2, fine-pass tail 284 cycles,
       46.0 frame pairs per second derived; pass
   * - 41
     - Found at bring-up, not in the review: the watchdog of a 384-level job
       expires in the cycle in which the fine pass starts. The specification
       gave no order between the two, and the testbench took the start as
       coming after the event.
     - minor
     - Same-cycle rules of the interface specification: the order is free,
       the pass may start, and the event ends the job with its drain and one
       status. The same holds for the forward pass of eight-path jobs.
     - ``err384_switch`` (watchdog and abort sweeps across the switch, one
       expiry in the start cycle) and ``err8_switch``; pass
