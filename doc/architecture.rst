Chinook-SGM architecture
========================

The engine is a streaming pipeline with one job inside it at a time. Two DMA
units sit at the ends, the registers and the job sequencer sit beside it, and
everything between them moves pixels in raster order under valid/ready or
credit flow control. The whole block runs on one 425 MHz clock.

::

   APB4 --> cnk_csr <----> cnk_safe (sequencer, CRCs, ECC counters, watchdog)
                               | desc, start, clear, stop_issue, rev
                               v
   AXI AR/R    cnk_rdma --> cnk_mesh L --> cnk_rect L --+
               6 streams    cnk_mesh R --> cnk_rect R --+--> cnk_cost --> cnk_dsi
                  |                                                          |
                  +--- records (forward pass) ---> cnk_rev <--- cnk_sgm <----+
                                                    |   |
   AXI AW/W/B  cnk_wdma <-- cnk_post <-- cnk_sel <--+   |
                  ^                                     |
                  +------- records (reverse pass) ------+

Rates and the lagged-pair schedule
----------------------------------

The core evaluates 64 disparities per cycle, so a pixel occupies a slot of
three cycles, one per group of 64 disparities, at every range. At 64 and 128
levels the unused group cycles stay empty. A 1920x1280 frame needs 7.37
million slot cycles, 17.3 ms or 57 frames per second before overheads.

The left path needs the minimum over all disparities of pixel x before it can
start pixel x + 1, and three cycles are too few for that loop. Rows are
therefore processed in lagged pairs. Lane A takes the even rows and the even
slots of the scheduler in cnk_dsi, lane B the odd rows and odd slots. Each
lane sees its next pixel six cycles after the previous one, and the loop from
the group-2 path costs of pixel x to the group-0 recurrence of pixel x + 1 has
four cycles. Slots always start on phase 0 of a free-running modulo-3 counter,
and group g always uses phase g.

The upper paths need the row above. Row r may issue pixel x only after row r -
1 has written back pixel x + 1, or all of its pixels, and cnk_sgm exports each
lane's written-back progress for this check. At the start of a frame lane B
waits for the fifth rectified row (its census window reaches row 4), about 160
pixels behind lane A. A lane that finishes row r starts row r + 2 at once. A
lane that cannot issue leaves its slot empty, and an empty slot never changes
a result. A 1920x32 job at 192 levels with 200 cycles of memory latency is
budgeted below. The measured rates are in the README (Measured results).

====================================================== ============================
step                                                   cycles, about
====================================================== ============================
descriptor, mesh rows and first source rows            450
rectified rows 0 to 3 up to column 4, lane A starts    3,350
rectified row 4, lane B starts                         4,300
16 rows of 1920 pixels per lane at 6 cycles            \+ 184,320
tail: median, map and histogram writes and responses   \+ 600
total                                                  189,200, or 3.08 per pixel
====================================================== ============================

Units
-----

============= ============================================================================================ ==========================================
unit          work                                                                                         storage
============= ============================================================================================ ==========================================
cnk_csr       APB4 registers, descriptor queue with check, status queue, interrupt, error log              flops
cnk_safe      job sequencer with the two passes of eight-path jobs, drain, watchdog, ECC counters, the     flops
              three CRC-32 signatures
cnk_rdma      four 2D read streams and two record streams, credits from each consumer, 24 bursts           burst trackers
              outstanding
cnk_mesh, two node rows, vertical then horizontal interpolation, source-row bounds of each output row      four node rows, SECDED
cnk_rect, two 64-row line cache filled from read beats, window base, bilinear sampler at up to two samples 4 banks of 32 x 1920 bytes
              per cycle
cnk_cost      rectified-row buffers of both images, census, SAD columns and P2 pixels per lane             at least 10 rows per image
cnk_dsi       slot scheduler, left window and right shift window per lane, 64 cost leaves                  window flops
cnk_sgm       four aggregation paths, path buffer, row minimum, path sums                                  path buffer and row minimum, SECDED
cnk_rev       record encoder of the reverse pass, record buffers, decoder and 12-bit sum of the forward    two two-port record RAMs of 256 x 128 bits,
              pass, record signatures                                                                      SECDED, a four-record head queue per lane
cnk_sel       argmin, then sub-pixel, uniqueness and right-view winners                                    cost vectors, winner windows
cnk_post      per-lane buffers and credits, left-right check, median, codes, packing                       4 disparity rows, SECDED, and per lane an
                                                                                                           input queue, a pending queue and a winner
                                                                                                           ring on two-port SECDED RAMs
cnk_wdma      map bursts per row, record bursts per lane, histogram counted by read-modify-write, 24       burst buffers, histogram RAM, SECDED
              bursts outstanding
============= ============================================================================================ ==========================================

Unit interfaces
---------------

The types are in ``cnk_pkg``. Every datapath unit gets the active descriptor
(``i_desc``), a one-cycle ``i_start`` and a one-cycle ``i_clear``. ``i_desc``
is stable from ``i_start`` until ``i_clear``. ``i_clear`` returns the unit to
idle in the next cycle, and the next ``i_start`` can follow one cycle later.

================================== ==================================== ==============================================================================================
from, to                           signals                              rules
================================== ==================================== ==============================================================================================
cnk_rdma to cnk_rect and cnk_mesh  ``cnk_beat_t`` (row, word, 128 data  A consumer accepts every beat, so there is no ready. It allows rows by raising ``rows_allowed``,
                                   bits), ``rows_allowed``              the number of rows from row 0 that it has room for, which never falls during a job and is 0
                                                                        after clear. cnk_rdma issues a burst only for a row below ``rows_allowed``. Beats of one
                                                                        stream arrive in order.
cnk_mesh to cnk_rect               ``cnk_bounds_t`` and ``cnk_pos_t``,  For each output row one bounds transfer and W / 2 position transfers (pixels 2k and 2k + 1),
                                   valid/ready each                     the last one flagged. The bounds of a row are sent before its positions, and may be sent
                                                                        while the previous row's positions are still flowing.
cnk_rect to cnk_cost               ``cnk_rpix_t``, valid/ready          One or two pixels per transfer in raster order. A pair is always an even pixel and the odd
                                                                        one after it.
cnk_cost to cnk_dsi                ``cnk_feat_t`` per lane, valid/ready Lane A gets the even rows and lane B the odd rows, each row in column order. The first entry
                                                                        of a row carries the four left columns -2 to 1 and the four right columns -DMIN-2 to -DMIN+1
                                                                        (clamped) that prime the windows. An entry for column x carries the left SAD column x + 2
                                                                        and the right SAD column x - DMIN + 2 (clamped), the censuses and flags of left column x
                                                                        and right column x - DMIN, and the five P2 pixels.
cnk_dsi to cnk_sgm                 ``cnk_dsi_out_t`` every cycle        For each issued pixel ``GROUPS`` consecutive cycles with group 0 upwards, starting on phase
                                                                        0. No backpressure. Every group carries the same four P2 indices, those of its pixel. The
                                                                        left flag of the pixel travels with it, so cnk_sel can tell ``OUTSIDE`` from ``NO_MATCH``.
cnk_sgm to cnk_dsi                 ``cnk_wb_t`` per lane                Row and number of columns of that row whose path costs and minimum are both written back.
cnk_sgm to cnk_rev to cnk_sel      ``cnk_sgm_out_t``, then              Same group sequence as the input of cnk_sgm, fixed latency (three cycles in cnk_rev).
                                   ``cnk_tsum_out_t`` (12-bit sums)
cnk_sel to cnk_post                ``cnk_disp_t`` and ``cnk_rwin_t``    One transfer per pixel, fixed latency, no backpressure.
cnk_post to cnk_dsi                one credit pulse per lane            cnk_dsi starts each job with ``POST_CREDITS`` per lane and issues a pixel only while its
                                                                        lane holds a credit. cnk_post returns the credit when the pixel's buffer place is free.
cnk_post to cnk_wdma               ``cnk_opix_t``, valid/ready          Each row in column order, at most two rows interleaved.
cnk_rdma, cnk_wdma to cnk_safe     ``o_idle``, ``o_err``, ``o_done``    ``o_idle`` is set when no transaction is outstanding or waiting for its handshake. ``o_err``
                                                                        reports each error beat with its address. ``o_done`` (cnk_wdma) stays set from the last
                                                                        response of the map and histogram until clear.
records of eight-path jobs         beats and a burst allowance per lane See Records in cnk_rev.
                                   from cnk_rdma, complete bursts per
                                   lane to cnk_wdma, an issue credit
                                   per lane to cnk_dsi
================================== ==================================== ==============================================================================================

cnk_sel drains a finished row's right-view winners to cnk_post between the
lane's own pixels. That only works because a lane's pixels are at least two
cycles apart, which the slot schedule of cnk_dsi guarantees and assertions
check, but nothing in cnk_sel enforces.

Job sequencing
--------------

cnk_safe takes a descriptor from cnk_csr when the engine is idle, the status
queue has room and ``CTRL.STOP`` is clear. A descriptor that fails its check
gets a status at once, and any other is started with ``o_start``. When
cnk_wdma reports done, cnk_safe raises ``o_stop_issue`` so that cnk_rdma drops
the reads it has not issued. It then waits until cnk_rdma is idle, pushes the
status and pulses ``o_clear``. An error, the watchdog or a software abort take
the same drain earlier. With ``i_stop_issue`` both DMA units start no new
burst, a raised valid stays up until its handshake, and cnk_wdma completes
every burst whose address or any data beat was presented.

A drain that reaches the drain limit halts the engine without a clear. The
datapath then keeps the descriptor and the pass flags (``o_rev``,
``o_coarse``) of the job that timed out until the reset, because a response
can still arrive. A late beat or write response is taken by the units as in
that pass, so it moves no unit into another pass, and every RAM word it leads
a unit to read was written by the same job.

Rectification window
--------------------

cnk_mesh runs two walkers over the node rows it holds. The scan walker
computes the source-row bounds of output rows ahead of the send walker, which
produces the positions, so cnk_rect knows the window base of a row before it
samples it. Both interpolate vertically per node pair as they go, and no
interpolated row is stored. The walkers never depend on node values, so a node
with a double-bit error cannot stall the unit.

cnk_rect moves its base to base(y) and frees every cached row below it. Its
credit base follows once no read of an older row is waiting to issue, and
``rows_allowed`` is the credit base plus 64, capped at H, so a refill never
overwrites a row in use. Before sampling row y it waits until every source row
up to min(hi(y), base(y) + 63, H - 1) is cached. Samples that need a row
outside the window are flagged, never stalled.

The four node rows of a cnk_mesh share one single-port RAM, with a read beat
of four nodes to a word and the slot (node row mod 4) in the upper two address
bits. A slot spans a power-of-two number of words, 16 at 1920 (61 nodes) and
eight at 512 (17 nodes in five words). A beat is written in the cycle it
arrives, because cnk_rdma cannot hold a beat back. An arbiter serves writes
first, then the bottom read of an open node pair, then a new pair, with round
robin between the walkers. The port gives a pair every two cycles and the
walkers need one per eight cycles together. Each walker counts its pairs in
flight against its four-entry span queue, so the arbiter never waits for a
walker, and the 64 cycles of queued spans cover the 16 cycles of a node row
arriving back to back.

Memories
--------

Every RAM except the histogram, the record buffers and the lane queues and
winner rings of cnk_post is single-port, sits behind ``cnk_ram_1p`` and is
wrapped in SECDED by ``cnk_ecc_ram`` (two-cycle read). The others need a read
and a write in every cycle and sit behind ``cnk_ram_2p`` and
``cnk_ecc_ram_2p`` with the same latency. A word is cut into the granules
that the interface specification lists (Register map), sized so that a code
word fills a macro column. A path buffer bank word of 576 bits, for example,
is 18 (39,32) granules on 18 fakeram7_2048x39 side by side.

Arrays above 4,096 bits are placed on ASAP7 fakeram macros (fakeregfile for
two ports), and smaller ones are flops. With ``CNK_RAM_MACROS`` defined, as in
``make synth``, the wrappers hand each array to ``cnk_ram_tiles`` or
``cnk_ram_2p_tiles``, which picks the macro with the smallest footprint
(counting a 2 um halo), tiles the array with it and selects the read row by
the registered upper address bits in the same cycle. The macros have no write
mask, and no RAM user writes part of a word, because every write goes through
the encoder of the whole word. The table gives every array above 4,096 bits at
full size, with the share of the macro bits that hold a code bit. The macro
count of the whole engine is in the README (Measured results).

========================================== ============ ================ =================== ================ ====
array                                      words x bits ECC word         macro               count            use
========================================== ============ ================ =================== ================ ====
rect line cache, 4 banks per camera        1920 x 156   four (39,32)     fakeram7_2048x39    4 per bank, 32   94%
rect decimator row, one per camera         960 x 15     one (15,10)      fakeram7_64x21      15 per row, 30   71%
cost line buffers, 10 row slots per image  240 x 80     one (80,72)      fakeram7_256x32     3 per slot, 60   78%
sgm path buffer, 3 banks per upper path    1920 x 702   eighteen (39,32) fakeram7_2048x39    18 per bank, 162 94%
sgm row minimum, one per upper path        1920 x 16    one (16,11)      fakeram7_2048x39    1 per path, 3    41%
post disparity rows, 4 pixels a word       1920 x 78    two (39,32)      fakeram7_2048x39    2                94%
mesh node rows, 4 nodes a word             64 x 156     four (39,32)     fakeram7_64x28      6 per camera, 12 93%
rev record RAM, two ports, one per lane    256 x 156    four (39,32)     fakeregfile_128x64  6 per lane, 12   81%
wdma histogram, 4 bins a word, two ports   64 x 156     four (39,32)     fakeregfile_64x64   3                81%
post input queue, two ports, one per lane  512 x 22     one (22,16)      fakeregfile_128x64  4 per lane, 8    34%
post pending queue, two ports, per lane    512 x 15     one (15,10)      fakeregfile_128x64  4 per lane, 8    23%
post winner ring, two ports, one per lane  512 x 14     one (14,9)       fakeregfile_128x64  4 per lane, 8    22%
========================================== ============ ================ =================== ================ ====

The fakeregfile liberty files give no polarity and the platform's Verilog
model does not compile, so we connect the enables as active high and tie the
write mask high. The tiling bench (Verification, Macro models and the tiling
bench) simulates the connection, but only against the polarity we assumed.

The path buffer holds one row per upper path. Each cycle reads one group bank
and writes back a result read L cycles earlier, with L mod 3 = 1, so the read
and the write always use different banks. The row minimum is the one poor fit.
The up-right path reads it at column x + 1 and the other two at column x, so
the paths cannot share a word, and no narrower macro is 1920 deep. Tiling it
from 30 macros of 64 words would gain less than their halos cost.

Each lane of cnk_post keeps three arrays of 512 words on two-port RAMs: the
input queue of its pixels, the pending queue of the left-right check (check
bit and 9-bit dint) and the ring of right-view winners. Each is written at
most once and read at most once per cycle. They fill a quarter to a third of
their macros, because no two-port macro is narrower than 46 bits. Even so the
24 fakeregfile_128x64 (6,605 um2) and the 3,746 um2 of cells left in
cnk_post replace 26,876 um2 of cells with the 35,840 bits in flops (``make
timing-post``). Two queue entries to a word would halve the queues' macros, at
the cost of a write register that gathers the pair and a head that holds a
half-read word.

The two queues (``cnk_post_queue``) hide the read latency with a head queue
of four flops. A push goes into the head queue directly while the RAM holds
nothing and no read is in flight, so a short queue shows its head in the
cycle after the push, as a queue of flops does. Otherwise the push goes into
the RAM, and a read is issued whenever the RAM holds an entry and the head
queue has room for it and the reads in flight, so a queue popped in every
cycle keeps an entry at its head. An entry that becomes the head while still
in the RAM shows at most three cycles later (the ``post_lr_wait`` proof). The
ring is read in the cycle of a decision, at the winner's column, and the
verdict follows two cycles later instead of one. The slot read is never the
one written in the same cycle, because the newest winner is at most 383
columns past the one read (Guide pixels and the left-right wait), plus the few
that arrive while a head comes out of the RAM. Reads in
flight at a clear are dropped with their ECC flags. The events of the six
arrays go to ``ECC_POST`` with those of the row array, one per read, as
``ECC_EVT_W`` allows eight in a cycle. An uncorrectable pending entry has a
made-up check bit and disparity, which could hold its pixel for a winner that
comes only with pixels past the lane's credits, so the lane then passes its
pixels unchecked until the next job, whose map the error has already marked
corrupt. The left-right rate is unchanged: ``top_perf_feat_1920x32`` takes
191,880 cycles against 191,881 with the arrays in flops.

The disparity row array of cnk_post is single-port and writes win over the
emitters' reads. Two emitters at full rate together with both lanes' row-end
writes can briefly want more than the port gives. The rate of
``top_perf_feat_1920x32`` (``make test``) shows no loss.

An uncorrectable read in cnk_sgm turns the path-cost bound assertion
``a_cost_bound`` off for the rest of the job (``i_bound_check`` of
cnk_sgm_path), because the corrupted minimum makes the recurrence meaningless.
Such a job reports ``CORRUPT``.

The histogram of cnk_wdma keeps four 32-bit bins to a word of a 64-word RAM
and counts one pixel per cycle in four stages (take, array read, decode with
the increment, write). A pixel whose word is still in one of the three later
stages takes the nearest of them instead of reading, so the RAM is never asked
for a word that it writes in the same cycle, which the macros leave undefined.
For example, bins 17, 18 and 17 in consecutive cycles all use word 4, and the
third pixel starts from the word of the second. A job start clears 64 used
flags. A word whose flag is clear counts as zero without a read, and its first
write in a job writes all four bins, so the RAM is never swept. After the map,
the words are read in beat order into a four-entry queue that gives one beat
per cycle, and an unused word gives a zero beat without a read. Reads in
flight at a clear are dropped without an ECC count, so they cannot mark the
next job corrupt.

Storage arrays
--------------

The table lists every array of release 1.1 above 1,024 bits that is kept in
flops, per copy, largest first. It was taken from ``cnk_top`` at the full
width of 1920, elaborated by Yosys with ``read_slang --ignore-assertions
--keep-hierarchy``, ``hierarchy``, ``proc``, ``opt_clean`` and
``memory_collect``. The RTL of each candidate was read to tell arrays from
pipeline registers, which are left out, and the RAMs behind the SECDED
wrappers are in Memories. The three arrays of each cnk_post lane have since
grown to 512 places for 384-level jobs and moved onto the two-port RAM
wrapper, and the table gives them with their placement of this tree.

============ ============================================================= ============= ======
unit, copies array                                                         depth x width bits
============ ============================================================= ============= ======
cnk_dsi, 2   right census window (62-bit word, flag bit), one per lane     192 x 63      12,096
cnk_dsi, 2   right SAD column window, one per lane                         196 x 40      7,840
cnk_sel, 1   group delay line (sums, invalid bits, control)                6 x 859       5,154
cnk_rev, 1   raw-sum store of the encoder (2 lanes x 3 groups)             6 x 704       4,224
cnk_wdma, 2  burst buffer, two halves of 16 beats                          32 x 128      4,096
cnk_sel, 2   right-view winner window (found bit, 12-bit sum, 8-bit level) 192 x 21      4,032
cnk_sgm, 1   left-path predecessors (2 lanes x 3 groups)                   6 x 576       3,456
cnk_sgm, 1   up-left column store (2 lanes x 3 groups)                     6 x 576       3,456
cnk_rect, 2  line cache fill queue                                         24 x 142      3,408
cnk_csr, 1   descriptor queue                                              4 x 652       2,608
cnk_cost, 2  feature queue, one per lane                                   4 x 591       2,364
cnk_sel, 2   winner drain window (found bit, level)                        192 x 9       1,728
============ ============================================================= ============= ======

============ ============================================================= ============= ====== ====================
unit, copies array on the two-port RAM wrapper (``cnk_ecc_ram_2p``)        depth x width bits   macros
============ ============================================================= ============= ====== ====================
cnk_post, 2  input queue, one per lane                                     512 x 16      8,192  4 fakeregfile_128x64
cnk_post, 2  left-right pending queue (check bit, dint), one per lane      512 x 10      5,120  4 fakeregfile_128x64
cnk_post, 2  left-right winner ring (dint), one per lane                   512 x 9       4,608  4 fakeregfile_128x64
============ ============================================================= ============= ====== ====================

Four arrays above the 4,096-bit limit stay in flops. The two DSI windows
shift by one column per pixel and are read at 64 places in every cycle, which
no RAM port allows. The group delay line of cnk_sel only delays the sums of a
group by six cycles to meet the argmin result, and would take 19
fakeregfile_32x46 for 5,154 bits. The raw-sum store of cnk_rev_encode keeps
both lanes in one array. It stays in flops because a lane's 2,112 bits are
read whole in one cycle, when the block stage cuts out the two bins around the
winner, and these bins can lie in two different groups. The burst buffers of
cnk_wdma, exactly at the limit, could not go on a macro anyway, because a
pixel writes 16 bits of a beat and the macros have no write mask. The
right-view winner windows of cnk_sel need flops too, because every group
updates 64 entries along the diagonal in one cycle. The per-lane arrays of
cnk_post do not: the input queue and the left-right pending queue take one
push and one pop in a cycle, at their two ends, and the winner ring one write
at the column of the arriving winner and one read at the column that the head
pixel needs, so each is one write and one read per cycle on a two-port RAM
(Memories). The verdict queue beside them, 512 x 1 bits a lane, stays in
flops.

Eight-path mode
---------------

An eight-path job runs the frame twice through the same units. The reverse
pass scans the frame bottom to top and right to left, so the unchanged
recurrences of cnk_sgm give the right, down-right, down and down-left paths,
and it writes one 128-bit record per pixel to the scratch region. The forward
pass is a four-path job whose sums pick up each pixel's expanded reverse sum
on the way to cnk_sel, so cnk_sel, cnk_post and the map side of cnk_wdma work
as in four-path mode. Storing the reverse sums themselves would take 264 bytes
per pixel, about 37 GB/s each way, against the 6.8 GB/s of the AXI port per
direction. A record of one beat per pixel needs 5.3 bytes per cycle each way,
about a third of the port.

cnk_safe starts the reverse pass with ``o_rev`` high, and every unit latches
the pass at its ``i_start``. When cnk_wdma reports every record burst
answered, cnk_safe stops cnk_rdma and waits until both DMA units are idle. One
clear cycle returns the datapath to idle, ``o_rev`` falls, and the forward
pass starts. The watchdog, ``S_CYCLES``, the ECC counters and the record sums
of cnk_rev are not cleared between the passes, and an event in either pass or
during the switch takes the drain of Job sequencing. The rules seen at the
ports are in the interface specification (Passes).

From the output of cnk_rect onward every unit works in scan coordinates (x',
y') = (W - 1 - x, H - 1 - y). Census, SAD, clamping and the P2 pixels are
symmetric, so only the right image needs new handling.

======== ===================================================================================================================
unit     reverse pass
======== ===================================================================================================================
cnk_rdma Image and mesh rows from the last one down, each burst ascending, beats tagged with the real row. The start
         address of the last row is built one bit per cycle after the start (at most 12 cycles), so no multiplier is
         needed. Row credits keep counting rows in fetch order.
cnk_mesh Output rows from H - 1 down, node columns fetched from the right and each span walked from its right end. The
         16-pixel tail span becomes the first span of a row. One more walker stage, taken in both passes, keeps the span
         offset off the critical path.
cnk_rect Row bounds are mirrored as they enter the window queue, so base, row admission and credits run unchanged on
         mirrored rows. Cache slots, banks and the blend work on real rows and real weights, so every unflagged sample
         equals its forward value.
cnk_cost The right features run DMIN + R - 1 columns ahead of the left ones, and every row starts with R + 3 priming
         entries (a priming bit in the feature entry) that fill the right window with clamped columns.
cnk_dsi  The right windows shift the other way, so the group multiplexers and cost leaves are unchanged. Priming entries
         pass through a one-entry stage per lane outside the lane's group slots. Disparities past the scan's right edge
         are invalid.
cnk_sgm  Unchanged.
======== ===================================================================================================================

The priming costs about R cycles of a lane per row, 1.7% at 192 levels. A
1920x32 eight-path job at 192 levels is budgeted as follows. Its limit and
frame rates are in the interface specification (Performance in eight-path
mode), and the 30 frame pairs per second of the block are met in four-path
mode.

====================================================== ============================
step                                                   cycles, about
====================================================== ============================
reverse pass start-up, as the forward one              4,300
16 rows of 1920 pixels per lane at 6 cycles            \+ 184,320
window priming, 16 rows per lane                       \+ 3,200
last record bursts and their responses, clear          \+ 450
forward pass, as a four-path job                       \+ 189,200
total                                                  381,500, or 6.21 per pixel
====================================================== ============================

Records in cnk_rev
~~~~~~~~~~~~~~~~~~

cnk_rev sits between cnk_sgm and cnk_sel with a fixed latency of three cycles
in every mode and pass. The four-path sum is at most 2044 and the expanded
reverse sum at most 2047, so cnk_sel works on 12-bit sums in every mode
(argmin, second cost, uniqueness product, right-view windows and sub-pixel
divider). In four-path jobs cnk_rev only widens the sums.

In the reverse pass a three-stage argmin tree per group finds the group's
winner and its eight bin minimums, a running winner per lane folds the groups
together, and the raw sums wait in a per-lane store of 2,112 bits in flops,
because it is read whole in one cycle. Four more stages mask kb - 2 to kb + 2,
form the fine deltas and bin codes and pack the record. The encoder takes one
pixel every three cycles with the lanes alternating. The decoder of the
forward pass expands the lane's head record for each group, saturates at 2047
and adds it to the sum. Two signature blocks (``cnk_beat_sig``, a shared leaf
in rtl/common) square the CRC-32 of each record with its coordinates in two
stages (three 16-bit products, then their shifted sum) and add the square into
a 64-bit sum, one for the records written and one for the records used.

Each lane has its own record buffer (``cnk_rev_buf``) for both passes, a
two-port SECDED RAM of 256 records with a head queue of four in front of its
read port. A double-bit error in a record word marks the job ``CORRUPT``, and
the record goes on with its data bits as read, into the decoder or to the
scratch region.

In the forward pass, beats from cnk_rdma (read ID 4 for even rows, 5 for odd
rows) are written into the RAM at beat rate, because the write port has no
other user. The read port prefetches records into the head queue, and an
assertion checks that the head is valid when the pixel's first group arrives.
The decoder pops it from a flop in the cycle after the last group, so no path
runs from the path sums to the record buffer, and an assertion checks that the
lane's next pixel comes later than that. cnk_rdma may issue 16 bursts of a
lane plus one for every burst whose last record has been read out of the RAM.
A record earns a credit for cnk_dsi three cycles after it is written, once a
read of it could have reached the head, and at most 16 credits are given and
not yet used.

In the reverse pass the RAM is a ring of 16 bursts of 16 records, and the
encoder writes each record at {burst slot, column mod 16}. A lane has at most
two incomplete bursts, and a fill mask checks that each record of a burst is
written exactly once, in any order. A complete burst is read in column order
through the head queue and offered to cnk_wdma once the queue holds its first
four beats. One credit goes back to cnk_dsi for every record written, and
credits are held back while 16 x (slots in use) + (credits not yet returned)
reaches 240. That keeps one burst of the ring for the records still to come,
so about 14 complete bursts can wait. The encoder hands over a lane's records
in scan order, so bursts complete in the order they were opened, which an
assertion checks.

=================================== =================================== ===================================================
cnk_rev port                        cnk_wdma port                       meaning
=================================== =================================== ===================================================
``o_burst_valid``                   ``i_burst_valid``                   the lane's oldest complete burst not yet taken
``o_burst_row``, ``o_burst_col``    ``i_burst_row``, ``i_burst_col``    its image row and first column (a multiple of 16)
``i_burst_take``                    ``o_burst_take``                    one-cycle pulse in the cycle cnk_wdma launches the AW
``o_beat_valid``, ``o_beat``        ``i_beat_valid``, ``i_beat``        next beat of the taken burst, in ascending column
                                                                        order
``i_beat_pop``                      ``o_beat_pop``                      at most one pop per cycle, only for a taken burst
                                                                        with beats left
=================================== =================================== ===================================================

A burst is offered only when no earlier taken burst of the lane has beats
left. The offer then stays up with a stable row and column until it is taken
or cleared. From the cycle after a take until the 16th pop, ``o_beat_valid``
is high in every cycle. Outside the reverse pass every output is low, and a
clear drops the offer and the head queue. Each rule is a concurrent assertion
on the side that relies on it.

cnk_wdma holds no record data. An offer stage per lane (``cnk_wdma_rec``)
forms the scratch address, base + row x stride + 16 x column, in a multiply
and an add stage, so an offer can be launched three cycles after it is raised.
The lanes take turns, and the lane that did not launch last goes first. At the
launch cnk_wdma pulses ``o_burst_take``, loads the AW register with write ID 1
and hands the burst to the W sender, which pops one beat for every W beat it
loads without looking at ``i_beat_valid``. The take and the pop reach cnk_rev
in the same cycle as ``WREADY``. From there a record burst uses the response
queue, error report and drain of the map bursts, and the reverse pass ends
when the answered record bursts reach height x width / 16. During an abort
drain no new burst is taken, but a taken burst is sent to its last beat. The
write side keeps 24 bursts in flight, and cnk_rdma keeps 24 reads in flight
over its six streams with a round-robin arbiter.

384-level mode
--------------

A 384-level job runs the frame twice through the same units, as an
eight-path job does, but both passes scan forward. The coarse pass matches
the rectified images averaged over 2x2 blocks at 192 levels and writes a
guide map of W / 2 x H / 2 pixels to the scratch region. The fine pass
matches the full-size images, and each pixel searches the three of the six
64-level groups that its guide pixel places. The coarse pass is a quarter
of the work of the fine pass, so a 1920x1280 frame takes about 9.2 M cycles
against 7.4 M for a four-path frame. The rules seen at the ports are in the
interface specification (384-level mode).

cnk_safe starts the coarse pass with ``o_coarse`` high. When cnk_wdma reports
every guide burst answered, cnk_safe stops cnk_rdma, waits until both DMA
units are idle, clears the datapath for one cycle, lowers ``o_coarse`` and
starts the fine pass. This is the pass switch of eight-path mode with
``o_coarse`` in place of ``o_rev``.

Guide traffic and signature
~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the fine pass the two scratch streams of cnk_rdma, which carry records in
eight-path jobs, read the guide. Both lanes walk guide rows 0 to H / 2 - 1 at
``D_SCRATCH_BASE`` + j x ``D_SCRATCH_STRIDE``, each row of W / 16 beats in
16-beat bursts and a last burst of (W / 16) mod 16 beats when that is not
zero. A 1920-wide row, for example, is seven 16-beat bursts and one of 8.
cnk_rdma selects the guide walk from ``COARSE_FINE`` in ``o_desc``, issues
burst n of a lane only when ``i_guide_allowed`` of that lane exceeds n, and
tags each beat with the guide row and its beat index in the row, as it tags
image beats. The record credit ``i_rec_allowed`` is not used in these jobs.
No guide stream starts in the coarse pass, so the first guide read comes after
the clear that follows the last guide write response.

cnk_safe keeps the guide signature in ``cnk_safe_guide``. In the coarse pass
it gathers the output pixels of each guide row into 8-pixel beats, with one
gather per row parity because cnk_post can emit two rows at once, and adds
every beat into the write sum. In the fine pass each lane's beats from
``o_rec_beat`` go into that lane's read sum. The three sums use
``cnk_beat_sig``, the same signature block as the records of cnk_rev, with the
beat index times 8 as the x coordinate. Taps are registered once before the
CRC, and the mismatch flag is valid eight cycles after the last beat. That is
always long before the status push, because every guide row is read before
the last map row of the fine pass is written, and ``a_guide_sums_settled``
checks it. The rectified-image and map CRCs skip the coarse pass, as they
skip the reverse pass.

The descriptor check of cnk_csr gets the 384-level rules in its first stage,
and the guide region replaces the record region in the wrap and overlap
stages, with H / 2 - 1 rows of stride and W row bytes. So the check keeps its
three stages and its timing. ``FEATURES_BUILT`` in cnk_pkg has the mode, so
the feature rule accepts a 384-level descriptor and ``FEATURES`` reads
0x0000007F.

Pass descriptor
~~~~~~~~~~~~~~~

cnk_safe gives two descriptors. ``o_desc`` is the job's descriptor in both
passes and goes to cnk_rdma, both cnk_mesh and both cnk_rect, which read and
rectify the full-size images in both passes. ``o_core_desc`` goes to cnk_cost,
cnk_dsi, cnk_sgm, cnk_rev, cnk_sel, cnk_post and cnk_wdma. It equals
``o_desc`` except in the coarse pass, where it describes the coarse job: width
W / 2, height H / 2, minimum disparity DMIN / 2, three groups, ``SUBPIX_EN``,
``MEDIAN_EN``, ``EIGHT_PATH`` and ``COARSE_FINE`` clear, and the map base and
stride replaced by the scratch base and stride. From cnk_cost to cnk_sel the
coarse pass is therefore an ordinary 192-level job, and cnk_wdma writes the
guide rows through its map path. In the fine pass ``COARSE_FINE`` is set in
``o_core_desc``, which is how those units know that window starts apply.
Both descriptors are registers that change only at a job or pass start.

Window starts in the core
~~~~~~~~~~~~~~~~~~~~~~~~~

A pixel of the fine pass still takes one slot of three cycles, and absolute
group G issues at phase G mod 3, so a window of start s issues groups s, s +
1 and s + 2 in phase order. The ``group`` field of ``cnk_dsi_out_t``,
``cnk_sgm_out_t`` and ``cnk_tsum_out_t`` stays the phase, and the new
``start`` field carries s. ``abs_group(start, group)`` in ``cnk_pkg`` gives G.
In every other mode and pass ``start`` is 0, and the order is the old one.

Every cycle still reads path-buffer bank g at phase g and writes back with L
mod 3 = 1, so the banking of Memories holds with any window starts. The
recurrence of group G takes the neighbour's word of the same phase and uses
it only when the neighbour's group at that phase is G. The boundary levels 64G
- 1 and 64G + 64 come from the neighbour's other two phases, which wrap
between phases 0 and 2. The left path has the previous pixel complete by
then. The up and up-right paths read their neighbour's column in their own
slot, so their recurrence waits for the phase-2 word, and the write-back
latency stays at 1 mod 3. The row minimum RAM keeps each column's window start
beside its minimum.

In cnk_sgm the slot's three words of an upper path sit on the RAM outputs
together only at offset 4 after group 0 issues, so the recurrence of every
path now starts at offset 4 instead of 3, and a sum leaves eight cycles after
its group came in. The path costs are written back at offset 7 straight from
the path registers, which keeps L = 7, and the row minimum with its start at
offset 13, so ``o_wb`` moves two cycles later than in release 1.1. With group
0 the unit takes the neighbour's start and minimum of each path: the row
minimum word of column x (up) or x + 1 (up-right), the word its lane kept from
column x - 1 (up-left), or its lane's previous pixel (left). From these it
decides, for each group, whether the neighbour's word and each of its two
boundary levels are present. A level with no present term gets ``BEST_NONE``
(1023) as its best term, which the last stage never takes, so the level becomes
C + P2. A best term from a boundary level alone can reach 510 + P1, which is
why the best term is 10 bits wide. For example, with s = 1 above and s = 0
here, group 0 has no neighbour word, and only its level 63 has a term,
L(64) + P1 from the row above's group 1. Level 191 of group 2 takes L(192) + P1 from
the row above's group 3, whose word came at phase 0 and which the path kept
from group 0 of its own slot.

cnk_sel ranks levels by their absolute value a = 64G + k, so the tie rule, the
second cost, the sub-pixel neighbours and the right-view winners do not depend
on the group order. ``cnk_disp_t`` and ``cnk_rwin_t`` carry 9-bit integer
disparities, and ``disp16`` of ``cnk_disp_t`` is the map's disparity field,
in 1/8 pixel in the fine pass.

In cnk_sel the merge of a pixel's groups compares the sum and the level
together, so a later group wins a tie when its level is lower. With start 1,
for example, group 3 issues first, and a tie between levels 200 and 70 goes to
70 when group 1 arrives. The second pass masks and picks the winner's
neighbours by absolute level too, and a neighbour in a group outside the
window simply never matches. Each lane's right-view window has one entry per
absolute level, 384 in all, and group G updates entries 64G to 64G + 63 in
every mode. In the fine pass the top entry is level 383, so right column xr is
given two cycles after the last group of left column xr + DMIN + 383, and a
row end drains up to DMIN + 384 columns at one per cycle. Other jobs give a
column after left column xr + DMIN + R - 1 as before. The drain still ends
long before the lane's next row gives its first column, because that takes
DMIN + 383 pixels of six cycles.

Decimator in cnk_rect
~~~~~~~~~~~~~~~~~~~~~

In the coarse pass each cnk_rect puts ``cnk_rect_decim`` between its output
queue and ``o_pix``. The sampler runs exactly as in a four-path job on the
full-size descriptor, and the decimator only sees its output. Outside the
coarse pass the queue drives ``o_pix`` directly and the decimator is idle.

The decimator builds sample pairs (pixels 2X and 2X + 1 of a row) from the
transfers it gets. A transfer of two samples is a pair, and a lone sample is
held until the odd one after it arrives. On an even row the 9-bit pair sum and
the OR of the two flags are written to word X of a row RAM of W / 2 words. On
the odd row the pair reads word X, and two cycles later the word and the odd
pair give coarse pixel X. A pair makes exactly one RAM access, and at most one
pair completes per cycle, so the single port is never asked twice and the
sampler keeps its two samples per cycle. For example, with ``WIDTH`` 1920 row
2Y writes words 0 to 959 and row 2Y + 1 reads them back in the same order,
each word one row after it was written.

Coarse pixels leave in pairs X = 2k and 2k + 1, two to a transfer, through a
four-entry queue. Nothing after the RAM read can stall, so an odd-row pair
whose coarse pixel closes a transfer is taken only when the queue has a place
for it beyond the places already promised. Even rows never wait for ``o_pix``.
With ``o_pix`` always ready the queue stays nearly empty, and the decimator
adds no stall to the sampler. When cnk_cost holds ``o_pix`` back, the odd row
stops at the decimator and the sampler's own queue and credits take over.

The row RAM is a (15,10) SECDED word per coarse column, and its events go to
the unit's ECC source with those of the line cache. It is 960 x 15 at the
full width and shrinks with ``CNK_LAYOUT_MAX_WIDTH`` (256 x 15 at 512, which
is below the macro limit and becomes flops). A word with an uncorrectable
error is used as read. Assertions at the end of ``cnk_rect_decim`` check that
every word is written on an even row and read once on the odd row after it,
and never read before its write in the job.

Guide buffer and wide windows of cnk_dsi
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each lane of cnk_dsi (``cnk_dsi_guide``) keeps the guide beats of its own
rows. cnk_rdma delivers a lane's guide rows in ascending order, and the lane
uses every guide row for exactly one image row, so the beats arrive in the
order in which the lane issues its pixels. The buffer is therefore a queue of
32 beats whose head always covers the lane's next 16 pixels. We keep only bits
1:0 of each guide pixel, 16 bits a beat, because the other fields are for
software and cnk_safe takes the read sums from cnk_rdma's beats directly.

Bursts are granted on ``o_guide_allowed`` as a running count, the convention
of the record credits of cnk_rev. A burst is granted once its beats fit beside
the beats granted and not yet freed, so a beat always finds room and cnk_rdma
never holds one back. A guide row of W bytes is read in bursts of 16 beats and
a last one of (W mod 256) / 16 beats when that is not zero. At W = 1920, for
example, a row is seven bursts of 16 beats and one of 8. The head is freed
when the lane issues its sixteenth pixel, which W being a multiple of 32 makes
the same as the beat's last pixel. One burst covers 256 pixels of a lane, about
1,500 cycles at full rate, so the second burst hides up to that much read
latency once the first is freed.

In the fine pass the scheduler issues a pixel only while its lane's buffer is
not empty. The pixel's start s is taken from the head at guide pixel (x >> 1)
mod 8 and is registered with the issued entry. The group multiplexers choose
among six groups of the right windows, which hold 384 census words and flags
and 388 SAD columns in every mode. The absolute group of each phase is
registered a cycle ahead, and outside the fine pass it is the phase.

Guide pixels and the left-right wait
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the coarse pass the emitters of cnk_post fetch the rows above and below as
they do for the median, and each sends its 3x3 windows to a guide pipeline
(``cnk_post_guide``) in place of the median network. The guide pipeline has
the four stages of the median, so the reservation of the output queue does
not change. Stage 1 takes the lowest and highest coarse disparity of the
valid taps from their fields, which are 16 x dint in the coarse pass. Stage 2
forms the levels 2 (dint - ``dmin``), the middle start and the margin tests of
all four starts in parallel, and stage 3 applies the rule order and packs the
guide pixel. Row banks are released as with the median on. cnk_wdma writes
the guide rows through its map path, counts no histogram, starts no
histogram burst and raises ``o_done`` once every guide burst has its
response.

In the fine pass a left pixel x with dint = DMIN + a waits for right winner
x - dint, which cnk_sel releases after left column x - a + 383. A pixel can
therefore hold its credit for 383 later columns of its lane, plus the pipeline
from the issue to cnk_post and the word packing. ``POST_CREDITS`` is 512, and
the input queue, the pending queue and the verdict queue of each lane are 512
deep. The winner ring has 512 entries of 9 bits, because the newest winner is
at most 383 columns ahead of the one that the head pixel reads. The input
queue, the pending queue and the ring sit on two-port SECDED RAMs (Memories),
and the verdict queue of 512 bits stays in flops. Four-path and eight-path
jobs use the same structures with the same results, and only see more
credits.

For example, at DMIN 0 pixel 500 with dint 3 needs winner 497, which is final
after left column 880. Lane A then holds the credits of pixels 500 to 880 and
of those still between cnk_dsi and cnk_post, about 400 in all.

New unit interfaces
~~~~~~~~~~~~~~~~~~~

================================== ================================================ ==============================================================================
from, to                           signals                                          rules
================================== ================================================ ==============================================================================
cnk_safe to every unit             ``o_coarse``, ``o_core_desc``                    Stable from ``o_start`` to ``o_clear``, as ``o_rev`` and ``o_desc`` are.
cnk_rect to cnk_cost               ``cnk_rpix_t``                                   In the coarse pass the coarse pixels of W / 2 x H / 2 in raster order.
cnk_rdma to cnk_dsi                ``o_rec_beat`` per lane, ``i_guide_allowed``     In the fine pass lane A's guide beats (ID 4) and lane B's (ID 5), ``row`` the
                                                                                    guide row j and ``word`` the beat index n in that row. cnk_dsi grants bursts
                                                                                    as a count of bursts allowed, as cnk_rev does for records. cnk_top passes
                                                                                    the beats of IDs 4 and 5 to cnk_rev only in eight-path jobs and to cnk_dsi
                                                                                    only in the fine pass, so neither unit sees the other's beats.
cnk_rdma to cnk_safe               ``o_rec_beat`` per lane                          The same beats, signed into the per-lane read sums.
cnk_safe to cnk_rdma               ``o_coarse``                                     No guide stream starts while it is high.
cnk_post to cnk_wdma, cnk_safe     ``cnk_opix_t``                                   In the coarse pass guide pixels, row j and column X, each row in column order.
cnk_wdma                           ``i_coarse``                                     No histogram in the coarse pass. Done when every guide burst is answered.
================================== ================================================ ==============================================================================

Storage of 384-level mode
~~~~~~~~~~~~~~~~~~~~~~~~~

=========================================== =================================== ===================================
array                                       organisation                        placement
=========================================== =================================== ===================================
decimator row, per camera                   W / 2 pair sums with flag           SECDED RAM, (15,10) words
guide buffer, per lane in cnk_dsi           32 beats of 8 window starts         flops, 512 bits
cnk_dsi right windows, per lane             388 columns                         flops, read at 64 places
cnk_sel right-view winner windows, per lane 384 x 22 bits, drain 384 x 10       flops, updated along the diagonal
cnk_post left-right wait, per lane          three 512-place queues, 512 winners two-port SECDED RAMs, but the
                                                                                verdict queue (512 bits) in flops
row minimum, per upper path                 minimum and window start            (16,11) SECDED words
=========================================== =================================== ===================================

Synthesis and layout
--------------------

``make synth`` synthesizes every unit alone with Yosys onto the ASAP7 RVT
cells of the slow corner, with the RAMs tiled onto macros, and then
``cnk_top`` around them. ABC sees a net into the macros as one lightly loaded
output and leaves small gates driving up to 54 macro pins, so the platform
resizer (``repair_design``) resizes and buffers each unit netlist before
timing and changes no logic. OpenSTA times the linked hierarchy at 2353 ps
against ``syn/cnk_top.sdc``, with the macros at their one typical corner. The
SDC gives every port a maximum delay of 700 ps and a minimum of 50 ps on the
inputs and 0 ps on the outputs. The reset is not timed before placement, and
hold is left to the clock tree. The Yosys mapping can use ASAP7 cells that the
platform excludes, because only the resizer applies its ``set_dont_use``
list. ``make timing-<unit>`` synthesizes one unit alone onto the same cells,
with each RAM a black box whose read data arrives 500 ps after the clock, and
times it at 2353 ps with 500 ps of input and output delay on every port
(``syn/unit.sdc``). The figures of both are in the README (Measured results),
their pass rules and the netlist of ``make gls`` in Verification (Synthesis
timing, Gate-level simulation).

In the release 1.0 run the worst hold slack before the clock tree was -9 ps,
from an input port straight into a ``cnk_rdma`` flop. The worst setup path
inside the units (+204 ps) ended on the chip enable of path buffer macros in
``cnk_sgm``, because the three upper paths write the same bank in the same
cycle and synthesis merges their enable registers into one flop with 64 loads.

Layout flow
~~~~~~~~~~~

``make pnr BLOCK=<name>`` lays out one block with the OpenROAD flow scripts on
ASAP7, from synthesis to detailed route. Every block uses one ORFS
configuration (``syn/pnr/config.mk``) and one SDC (``syn/pnr/block.sdc``), and
``syn/pnr/blocks.mk`` gives each block its top module, file lists, macros,
utilization and floorplan options. Setup and hold are both checked at the
slow corner (SS, 0.63 V, 100 C) and at the fast corner (FF, 0.77 V, 25 C).
``syn/pnr/check.py`` fails the run on a missing report or figure, an unrouted
net, a router violation and negative setup or hold slack at either corner.

A whole-engine layout is out of reach at more than a million cells, because
the detailed router's memory grows with the core area, and the cores of
``rect`` and ``sgm_pbuf`` already took it past the 24 GB of the build machine
(Layout results). The blocks are laid out at an image width of 512, set only
in the layout flow through ``CNK_LAYOUT_MAX_WIDTH``, while ``MAX_WIDTH`` in
``cnk_pkg`` stays 1920 in every other build. At 512 every width-derived depth
is a power of two and tiles onto 256-word macros. The line cache of
``cnk_rect`` becomes 40 fakeram7_256x32, and the path buffer of one upper path
18 fakeram7_256x256 with two fakeram7_256x32 for its row minimum, where at 640
or 320 it would need 165 fakeram7_128x64. ``make lint`` and ``make elab``
check the whole engine at 1920 and at 512, but only ``cnk_mesh`` and
``cnk_rect`` are simulated at 512 (``make test-layout``).

``syn/pnr/macro_place.tcl`` places the macros, because the flow's own macro
placer gave no result on the 40 macros of ``rect`` in 15 minutes. By default
they stand in rows along the bottom and top edges of the core, 6 um apart. A
fakeram7_256x256 has 525 signal pins on its left edge, more than the vertical
tracks of M3, M5 and M7 in a 6 um gap (about 385), so blocks with that macro
use the ``columns`` style, in which the macros stand in facing column pairs 4
um apart with the left column mirrored, so that every pin leaves on its own
horizontal track. Their clock tree is built without sink clustering and around
the macros (``<block>_CTS_ARGS``), because the flow's default tree for the 20
macro clock pins of ``sgm_pbuf`` did not finish and wider clusters put a
buffer where it could not be legalized.

Port delays
~~~~~~~~~~~

================================================ ================================================================
port                                             delay, ps
================================================ ================================================================
between two units, or two blocks of one unit     1151.5, the cycle after the 50 ps uncertainty split evenly
AXI4 and APB4, towards the SoC                   700, as in ``make synth``
reset of ``csr``                                 700, as the APB4 inputs that it gates
local, facing a register in the body of the unit 400 for the body, which covers the clock-to-output, a small mux
                                                 or compare and a wire across the unit
every input, hold                                50, the neighbour's fastest clock-to-output
every output, hold                               0
================================================ ================================================================

A port is local when its other end is a register in the body of its unit,
behind at most a small mux, compare or add. For example, the claim and row of
a ``cnk_post_fill`` lane go to the bank trackers and are local, while its word
writes to ``cnk_post_rows`` are not. The emitters' valid and ready keep the
even split, because the lane arbiter turns one emitter's valid into the
other's ready, and so do the read path of the path buffer into the recurrence
and the request from ``cnk_dsi``.

A port between two units is local in the same way when the register at its
other end sits in the neighbouring unit, directly or behind a few gates. The
write progress that a ``cnk_cost_linebuf`` hands its lane comes straight from
its written-row and word registers, and the status entry of ``cnk_safe`` goes
into the status queue and error log registers of ``cnk_csr`` behind at most a
compare of the cause. The block SDC names these ports for ``cost_lane``,
``cost_linebuf``, ``post_fill``, ``safe``, ``csr`` and ``wdma``, each with the
registers that justify it. The neighbour's own layout keeps the even split on
its end of such a port, so nothing yet checks that its register and gates fit
in the 400 ps. A port whose other end is real logic keeps the even split, for
example the row limit of ``cost_linebuf``, which cnk_cost computes with a
two-lane add, compare and minimum, and the abort tag of ``safe``, which is the
APB write data.

Port delays are counted from the clock pin of one of the block's flops
(``-reference_pin``), because every unit sits on one balanced clock tree in
the engine and a fixed figure cannot follow trees of about 700 ps in
``sgm_pbuf`` at the slow corner and 110 ps in ``mesh`` at the fast one. The
reset is synchronous and timed like any other input, because the first repair
that can touch it runs after placement has buffered its tree. It enters at the
engine port and reaches every unit without a flop. ``csr`` sits beside that
port and gates the APB4 access with it into the write strobe and the abort
request, so its reset gets the 700 ps of those APB4 inputs. Every other unit
is across the engine from the port and keeps the even split. The clock
uncertainty is 50 ps for setup and 20 ps for hold. A hold check compares two
edges of the same clock cycle, so cycle jitter does not enter it, and its
margin only covers the spread of the tree that the timer does not see.

Inputs into a macro data pin limit fast-corner hold, because the macro clock
arrives later than that of the reference flop (by 16 ps in ``mesh`` and 51 ps
in ``sgm_bank``) and the fakeram liberty asks for 50 ps of hold. With no
margin the flow's hold repair left ``mesh`` 5.4 ps and ``sgm_bank`` 4.2 ps
short after routing, and ``wdma`` 27.9 ps. The hold repair of ``rect``,
``mesh``, ``sgm_bank``, ``post_fill``, ``rev_buf`` and ``wdma``, which have
macros, therefore aims at 20 ps (``<block>_HOLD_MARGIN``), and so does that of
the other three blocks of cnk_rev (``rev_encode``, ``rev_decode`` and
``beat_sig``), which have none. The router still takes part of that margin.

A combinational path from an input port straight to an output port is charged
both budgets and has no time of its own. Such a path was the worst one in five
floorplans, in four of them from a descriptor field. cnk_safe loads the
descriptor in the edge that raises ``i_start`` and keeps it until the next
start, which only comes after the clear that ends the job. The field therefore
changes only into a start cycle or an idle one, and in those cycles every
output it reaches is held low by a run flag that the clear or the reset left
low. The block SDC gives these paths two cycles (``set_multicycle_path -setup
2``, hold at the launch edge) in the blocks and ports of the table. Each of
these modules instantiates the checker ``cnk_held_job_check`` with its fields
and outputs. Its ``a_desc_stable`` checks that the fields hold still from the
cycle after ``i_start`` to the clear, and its ``a_idle_outside_job`` that the
outputs stay low outside a job and in its start cycle. The read slots and the
bank are not gated, but they are only used with their request.

============ ============================= ================================= =================
block        two-cycle fields              into                              before, ps
============ ============================= ================================= =================
cost_lane    ``i_height``                  ``o_left_read``, ``o_right_read`` -847.8
cost_linebuf ``i_height``                  ``o_pix_ready``                   -367.5
post_emit    ``i_height``, ``i_coarse``,   ``o_read``, ``o_read_bank``       -747.5
             ``i_median_en``
post_fill    ``i_height``                  ``o_credit``, ``o_claim``         -387.6
============ ============================= ================================= =================

The slacks are the worst setup slack at the slow corner after floorplan
(``make pnr-floorplan BLOCK=<name>``) without the exception, and the slack
table of Layout results gives them with it. Before the exception the worst
path of ``cost_lane``, ``post_emit`` and ``post_fill`` was the ``i_height``
path, and that of ``cost_linebuf`` the one it still has, from ``i_row_limit``
to ``o_pix_ready``. The row limit is no descriptor field and grows during the
job, so that path keeps a single cycle. The other paths that cross these
blocks without a register are real single-cycle paths as well. ``make synth``
times them from flop to flop, and they have not been changed in the RTL.

Blocks
~~~~~~

Every unit is laid out on its own, which is the specification's way of laying
out a design past 40,000 cells. A unit whose detailed router would need more
than the 24 GB of the build machine is cut at a submodule boundary or laid out
at a reduced size. The router's memory grows with the core area (Layout
results). ``csr``, ``rect``, ``wdma`` and ``sel_rwin`` are kept whole,
although the flow's synthesis gives each of them more than 40,000 cells. A
block with two copies is laid out once, with the parameters of lane A or of
the left image.

One upper path of ``cnk_sgm`` came to 61,514 cells at 512, so ``cnk_sgm`` is
cut into the path buffer (``cnk_sgm_pbuf``, block ``sgm_pbuf``) and the
recurrence (``cnk_sgm_path``, block ``sgm_path``), and the path buffer is laid
out one group bank at a time (block ``sgm_bank``, ``cnk_ecc_ram`` with the
parameters of one bank, six fakeram7_256x256 in one column pair). ``cnk_cost``
(89,574 cells and 60 macros at 512), ``cnk_sel`` (87,084 cells) and
``cnk_post`` (122,833 cells and 8 macros) are cut at their own submodules,
sized by ``make pnr-floorplan`` of the whole unit. Since its queues and rings
moved onto two-port RAMs, ``cnk_post`` comes to 36,792 cells and 32 macros
(8 fakeram7_128x64, 24 fakeregfile_128x64) and would fit one run, but the
blocks are kept. cnk_rev is cut into its encoder (``rev_encode``), the record
buffer of one lane (``rev_buf``), its decoder (``rev_decode``) and one of its
two signature blocks (``beat_sig``, the shared leaf ``cnk_beat_sig``). What
each unit holds in its own body is in no block: the row limits, line-buffer
phase and ECC sum of ``cnk_cost``, the group delay line, merge and winner taps
of ``cnk_sel``, the bank trackers, lane arbiter, output skid and ECC register
of ``cnk_post``, the glue of ``cnk_sgm`` with its row-minimum RAM and event
counts, the glue of ``cnk_rev``, and everything of ``cnk_dsi`` but its leaves
and windows.

``cnk_dsi`` is laid out as its 64 cost leaves (``dsi_pe``) and its lane window
at a reduced size of 64 levels (``CNK_LAYOUT_WINDOW_LEVELS``), one group of
the six that a 384-level search holds. At all 384 levels a window is several
times the size that one run can route. The window at 64 levels has 8,329 port
bits, which do not fit the pin positions of its core at 55%, so it uses 40%
with its pins one track apart. Its body (group selection, leaf input
registers, guide buffer and side pipeline) is in no block. At 512 the node RAM
of ``mesh`` (32 x 156 bits) takes six fakeram7_64x28 half used, because no
fakeram has fewer than 64 words, and the row RAM of the ``rect`` decimator
(256 words of 15 bits) stays below the 4,096 bits past which an array is put
on a macro, so it is built from flops. The decimator is also laid out alone
(``rect_decim``).

Layout results
~~~~~~~~~~~~~~

The figures of the routed blocks are in the README (Layout). Of the blocks
whose RTL changed for the 384-level mode, all but ``sel_rwin`` and ``wdma``
are routed with this tree. ``mesh``, ``sgm_bank``, ``rev_encode`` and
``rev_buf`` were routed with the release 1.1 RTL, which has not changed for
them since. Several blocks needed more than one run:

============ ================================================================
block        runs before the routed one
============ ================================================================
rect         at 40% utilization (core 55,343 um2) the detailed router passed
             22.5 GB at 70% of its first iteration, on 8 threads and alone on
             the machine, and was ended at 24.3 GB after global route had left
             +139.4 ps of setup. At 50% the detailed placement after clock
             tree synthesis found no site for a dummy load inverter
             (CKINVDCx20) that the tree of the macro clock pins had put among
             the top macro row, so the tree is now built without dummy loads
dsi_window   at 55% its 8,329 port bits did not fit the 4,260 pin positions
             of the core. At 40% with the pins one track apart the detailed
             router was ended by the machine running out of memory beside
             other layouts, and it was restarted from the global route of the
             same run
safe         with the even split on its sequencer ports the run was stopped
             in detailed route, at -658.9 ps of setup after global route
post_fill    with the even split the run failed setup by 179.2 ps at the slow
             corner, on ``i_write_grant`` to ``o_credit``
============ ================================================================

The whole path buffer (``sgm_pbuf``) reached the detailed router on the
``columns`` floorplan (four columns, a core 1.6 times as high as wide, 40%
utilization) with setup and hold met after global route, but the router grew
to 24.3 GB and the build machine ran out of memory. The router's memory grows
with the core rather than with the macros or its thread count, so the path
buffer is laid out as three copies of ``sgm_bank``. ``sel_rwin`` and ``wdma``
have cores of 18,021 um2 and 17,833 um2 at 55%, and at the 1.1 GB per 1,000
um2 of the routed blocks of standard cells each needs about 20 GB and the
machine alone. Their first runs up to global route, with the even split on
their descriptor inputs, left -15.6 ps of setup from ``i_width`` in
``sel_rwin`` and +4.5 ps from ``i_desc`` in ``wdma``. With the 400 ps of a
register port on those inputs (Port delays) global route left +348.4 ps and
+48.7 ps. ``wdma`` was then routed with 0 violations and setup met, but failed
fast-corner hold by 27.9 ps from a histogram write register into a fakeregfile
data pin, and it now has the 20 ps hold margin. ``sel_rwin`` has not been
routed.

The table gives the cells and macros of the flow's synthesis and the core
area at the block's utilization, both as ``make pnr-floorplan
BLOCK=<name>`` reports them, the ``sgm_pbuf`` row with the macros in rows and
a square core. The ``sgm_pbuf``, ``sgm_bank``, ``post_rows`` and ``dsi_pe``
rows are of release 1.0, because the RTL of those blocks had not changed
since. The window starts of 384-level mode have since changed the row
minimum of ``cnk_sgm_pbuf`` (16 bits a word instead of 14), and the
``sgm_pbuf`` floorplan has not been rerun. The ``sel_argmin`` row is of the
release 1.1 RTL.

============ =========================== ====== ====== ====================================== ============== ============================
block        top module                  copies cells  macros                                 core, um2      state
============ =========================== ====== ====== ====================================== ============== ============================
rect         cnk_rect                    2      62,377 40 fakeram7_256x32                     44,273 at 50%  routed
rect_decim   cnk_rect_decim              2      22,627 none                                   5,529 at 55%   routed
dsi_window   cnk_dsi_window at 64 levels 2      39,715 none                                   13,630 at 40%  routed
post_fill    cnk_post_fill               2      6,984  12 fakeregfile_128x64                  10,722 at 40%  routed
safe         cnk_safe                    1      31,102 none                                   8,002 at 55%   routed
sgm_pbuf     cnk_sgm_pbuf                3      28,000 18 fakeram7_256x256, 2 fakeram7_256x32 136,347 at 40% detailed route out of memory
sgm_bank     cnk_ecc_ram, one group bank 9      10,735 6 fakeram7_256x256                     36,280 at 50%  routed
sgm_path     cnk_sgm_path                4      28,824 none                                   7,256 at 55%   routed
wdma         cnk_wdma                    1      68,044 3 fakeregfile_64x64                    17,833 at 55%  fails fast-corner hold
cost_linebuf cnk_cost_linebuf            2      18,196 30 fakeram7_64x28                      11,863 at 40%  routed
cost_lane    cnk_cost_lane               2      28,297 none                                   7,151 at 55%   routed
sel_argmin   cnk_sel_argmin              1      5,680  none                                   1,202 at 55%   floorplan
sel_second   cnk_sel_second              1      9,234  none                                   1,897 at 55%   routed
sel_refine   cnk_sel_refine              1      2,849  none                                   751 at 55%     routed
sel_rwin     cnk_sel_rwin                2      71,915 none                                   18,021 at 55%  global route only
post_emit    cnk_post_emit               2      10,610 none                                   2,506 at 55%   routed
post_rows    cnk_post_rows               1      1,975  8 fakeram7_128x64                      7,819 at 40%   floorplan
dsi_pe       cnk_cost_pe                 64     4,643  none                                   1,053 at 55%   floorplan
csr          cnk_csr                     1      42,231 none                                   10,099 at 55%  routed
rdma         cnk_rdma                    1      33,409 none                                   8,011 at 55%   routed
============ =========================== ====== ====== ====================================== ============== ============================

With the 400 ps budget on ports that face a register of the neighbouring
unit (Port delays), every floorplan that failed setup on a single-cycle path
across the block with the even split now meets it. The first slack is that
of the even split, the second that of the current SDC, both at the slow
corner after floorplan (``make pnr-floorplan BLOCK=<name>``).

============ ============== ============== ==============================================
block        even split, ps this tree, ps  worst path now
============ ============== ============== ==============================================
csr          -272.2         +72.9          ``i_rst_n`` to ``o_abort_req``
cost_lane    -473.2         +123.8         ``i_height`` to a row register of a fetch
wdma         -210.4         +214.1         ``i_rst_n`` to ``o_awvalid``
post_emit    +148.7         +148.7         flop to ``o_read``
safe         -473.7         +269.3         ``i_abort_tag`` to ``o_stat_entry``
cost_linebuf -367.5         +353.6         ``i_row_limit`` to ``o_pix_ready``
post_fill    -199.2         +465.1         ``i_width`` to a row register
dsi_window                  +681.2         at 64 levels
sel_rwin                    +825.6         ``i_rst_n`` to a winner register
============ ============== ============== ==============================================

The fakeram macros have one liberty view, so the layout times them with their
typical figures at both corners. The platform's fast-corner library of simple
cells is a later release than its slow-corner one, and OpenSTA warns that some
of its half adder, XOR and XNOR arcs have no slow-corner match (STA-1111).
Those arcs may go untimed at the fast corner, which has not been examined.

Source tree
-----------

Each unit is a folder of rtl/ with its file list, rtl/common holds the shared
leaves and rtl/cnk_top.f lists the whole design. A unit's list together with
rtl/common/common.f is enough to elaborate that unit, and the synthesis, unit
timing and layout scripts read a unit that way. Under dv/ are the testbench
with its unit benches, memory model, APB host and macro models (dv/tb), the
reference model, floating-point SGM and scene generator (dv/model), the test
lists, generators and reports with the scene parameters in dv/tests/cases
(dv/tests), and the proofs, mutants, coverage and gate-level runs in
dv/formal, dv/mutants, dv/coverage and dv/gls. syn/ holds the elaboration
check, the unit timing flow and the whole-engine synthesis with its SDC, and
syn/pnr the layout flow. The register header and driver are in sw/.
