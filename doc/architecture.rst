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
four cycles. Slots always start on phase 0 of a free-running modulo-3
counter, and group g always uses phase g.

The upper paths need the row above. Row r may issue pixel x only after row
r - 1 has written back pixel x + 1, or all of its pixels, and cnk_sgm exports
each lane's written-back progress for this check. At the start of a frame
lane B waits for the fifth rectified row (its census window reaches row 4),
about 160 pixels behind lane A. A lane that finishes row r starts row r + 2 at
once. A lane that cannot issue leaves its slot empty, and an empty slot never
changes a result. A 1920x32 job at 192 levels with 200 cycles of memory
latency is budgeted as follows.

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

============== ======================================================================== ============================================
unit           work                                                                     storage
============== ======================================================================== ============================================
cnk_csr        APB4 registers, descriptor queue with check, status queue, interrupt,    flops
               error log
cnk_safe       job sequencer with the two passes of eight-path jobs, drain, watchdog,   flops
               ECC counters, the three CRC-32 signatures
cnk_rdma       four 2D read streams and two record streams, credits from each consumer, burst trackers
               24 bursts outstanding
cnk_mesh, two  node rows, vertical then horizontal interpolation, source-row bounds of  four node rows, SECDED
               each output row
cnk_rect, two  64-row line cache filled from read beats, window base, bilinear sampler  4 banks of 32 x 1920 bytes
               at up to two samples per cycle
cnk_cost       rectified-row buffers of both images, census, SAD columns and P2 pixels  at least 10 rows per image
               per lane
cnk_dsi        slot scheduler, left window and right shift window per lane, 64 cost     window flops
               leaves
cnk_sgm        four aggregation paths, path buffer, row minimum, path sums              path buffer and row minimum, SECDED
cnk_rev        record encoder of the reverse pass, record buffers, decoder and 12-bit   two two-port record RAMs of 256 x 128 bits,
               sum of the forward pass, record signatures                               SECDED, a four-record head queue per lane
cnk_sel        argmin, then sub-pixel, uniqueness and right-view winners                cost vectors, winner windows
cnk_post       per-lane buffers and credits, left-right check, median, codes, packing   4 disparity rows, SECDED
cnk_wdma       map bursts per row, record bursts per lane, histogram counted by         burst buffers, histogram RAM, SECDED
               read-modify-write, 24 bursts outstanding
============== ======================================================================== ============================================

Unit interfaces
---------------

The types are in ``cnk_pkg``. Every datapath unit gets the active descriptor
(``i_desc``), a one-cycle ``i_start`` and a one-cycle ``i_clear``. ``i_desc``
is stable from ``i_start`` until ``i_clear``. ``i_clear`` returns the unit to
idle in the next cycle, and the next ``i_start`` can follow one cycle later.

================================== ==================================== ============================================================================
from, to                           signals                              rules
================================== ==================================== ============================================================================
cnk_rdma to cnk_rect and cnk_mesh  ``cnk_beat_t`` (row, word, 128 data  A consumer accepts every beat, so there is no ready. It allows rows by
                                   bits), ``rows_allowed``              raising ``rows_allowed``, the number of rows from row 0 that it has room
                                                                        for, which never falls during a job and is 0 after clear. cnk_rdma issues a
                                                                        burst only for a row below ``rows_allowed``. Beats of one stream arrive in
                                                                        order.
cnk_mesh to cnk_rect               ``cnk_bounds_t`` and ``cnk_pos_t``,  For each output row one bounds transfer and W / 2 position transfers (pixels
                                   valid/ready each                     2k and 2k + 1), the last one flagged. The bounds of a row are sent before
                                                                        its positions, and may be sent while the previous row's positions are still
                                                                        flowing.
cnk_rect to cnk_cost               ``cnk_rpix_t``, valid/ready          One or two pixels per transfer in raster order. A pair is always an even
                                                                        pixel and the odd one after it.
cnk_cost to cnk_dsi                ``cnk_feat_t`` per lane, valid/ready Lane A gets the even rows and lane B the odd rows, each row in column order.
                                                                        The first entry of a row carries the four left columns -2 to 1 and the four
                                                                        right columns -DMIN-2 to -DMIN+1 (clamped) that prime the windows. An entry
                                                                        for column x carries the left SAD column x + 2 and the right SAD column
                                                                        x - DMIN + 2 (clamped), the censuses and flags of left column x and right
                                                                        column x - DMIN, and the five P2 pixels.
cnk_dsi to cnk_sgm                 ``cnk_dsi_out_t`` every cycle        For each issued pixel ``GROUPS`` consecutive cycles with group 0 upwards,
                                                                        starting on phase 0. No backpressure. Every group carries the same four P2
                                                                        indices, those of its pixel. The left flag of the pixel travels with it, so
                                                                        cnk_sel can tell ``OUTSIDE`` from ``NO_MATCH``.
cnk_sgm to cnk_dsi                 ``cnk_wb_t`` per lane                Row and number of columns of that row whose path costs and minimum are both
                                                                        written back.
cnk_sgm to cnk_rev to cnk_sel      ``cnk_sgm_out_t``, then              Same group sequence as the input of cnk_sgm, fixed latency (three cycles in
                                   ``cnk_tsum_out_t`` (12-bit sums),    cnk_rev).
                                   every cycle
cnk_sel to cnk_post                ``cnk_disp_t`` and ``cnk_rwin_t``    One transfer per pixel, fixed latency, no backpressure.
cnk_post to cnk_dsi                one credit pulse per lane            cnk_dsi starts each job with ``POST_CREDITS`` per lane and issues a pixel
                                                                        only while its lane holds a credit. cnk_post returns the credit when the
                                                                        pixel's buffer place is free again.
cnk_post to cnk_wdma               ``cnk_opix_t``, valid/ready          Each row in column order, at most two rows interleaved.
cnk_rdma, cnk_wdma to cnk_safe     ``o_idle``, ``o_err``, ``o_done``    ``o_idle`` is set when no transaction is outstanding or waiting for its
                                                                        handshake. ``o_err`` reports each error beat with its address. ``o_done``
                                                                        (cnk_wdma) stays set from the last response of the map and histogram until
                                                                        clear.
records of eight-path jobs         ``cnk_beat_t`` and a burst allowance See Records in cnk_rev.
                                   per lane between cnk_rdma and
                                   cnk_rev, complete bursts per lane
                                   to cnk_wdma, an issue credit per
                                   lane to cnk_dsi
================================== ==================================== ============================================================================

cnk_sel drains a finished row's right-view winners to cnk_post between the
lane's own pixels. That only works because a lane's pixels are at least two
cycles apart, which the slot schedule of cnk_dsi guarantees and assertions
check, but nothing in cnk_sel enforces.

``i_stop_issue`` tells both DMA units to start no new burst. A raised valid
stays up until its handshake, and cnk_wdma completes every burst whose address
or any data beat was presented.

Job sequencing
--------------

cnk_safe takes a descriptor from cnk_csr when the engine is idle, the status
queue has room and ``CTRL.STOP`` is clear. A descriptor that fails its check
gets a status at once, and any other is started with ``o_start``. When
cnk_wdma reports done, cnk_safe raises ``o_stop_issue`` so that cnk_rdma drops
the reads it has not issued, waits until cnk_rdma is idle, pushes the status
and pulses ``o_clear``. An error, the watchdog or a software abort take the
same drain earlier.

Rectification window
--------------------

cnk_mesh runs two walkers over the node rows it holds. The scan walker
computes the source-row bounds of output rows ahead of the send walker, which
produces the positions, so cnk_rect knows the window base of a row before it
samples it. Both interpolate vertically per node pair as they go, and no
interpolated row is stored.

cnk_rect moves its base to base(y) and frees every cached row below it. Its
credit base follows once no read of an older row is waiting to issue, and
``rows_allowed`` is the credit base plus 64, capped at H, so a refill never
overwrites a row in use. Before sampling row y it waits until every source row
up to min(hi(y), base(y) + 63, H - 1) is cached. Samples that need a row
outside the window are flagged, never stalled.

Mesh node RAM
-------------

Each cnk_mesh holds four node rows in one single-port RAM behind
``cnk_ecc_ram``. A word is one read beat of four nodes in four (39,32)
granules, and the slot (node row mod 4) forms the upper two address bits. A
slot spans a power-of-two number of words, so the RAM is 64 x 156 bits at
1920 (61 nodes in 16 words per row) and 32 x 156 bits at the layout width of
512 (17 nodes in five of eight words). A beat is written in the cycle it
arrives, because cnk_rdma cannot hold a beat back.

A walker needs the top and bottom node of one column once per 32-pixel span,
every 16 cycles. An arbiter serves writes first, then the bottom read of an
open pair, then a new pair, with round robin between the walkers. The port
gives a pair every two cycles and the walkers need one per eight cycles
together. Each walker counts its pairs in flight against its four-entry span
queue, so the arbiter never waits for a walker, and the 64 cycles of queued
spans cover the 16 cycles of a node row arriving back to back.

A read counts errors in all four granules, also in the three nodes that the
walker does not use. A node with a double-bit error leaves the decoder with
its stored bits, so the positions around it can move anywhere, far outside
the image included. The walkers never depend on node values, so the unit
cannot stall. Every row still gives its bounds and W / 2 position pairs,
positions outside the image are flagged, the bounds only cover positions
inside the image, and the job ends with ``CORRUPT``.

Memories
--------

Every RAM but the histogram is single-port, sits behind ``cnk_ram_1p`` and is
wrapped in SECDED by ``cnk_ecc_ram`` (two-cycle read). The histogram needs a
read and a write in every cycle and sits behind ``cnk_ram_2p`` and
``cnk_ecc_ram_2p`` with the same granules and latency. Arrays above 4,096
bits are placed on ASAP7 fakeram macros (fakeregfile for two ports), and
smaller ones are flops.

``cnk_ecc_ram`` cuts a word into granules with a Hsiao code each, sized so
that a code word fills a macro column. For example, a path buffer bank word
of 64 costs of 9 bits (576 bits) is exactly 18 (39,32) granules on 18
fakeram7_2048x39 side by side. With ``CNK_RAM_MACROS`` defined, as in ``make synth``, the
wrappers hand each array to ``cnk_ram_tiles`` or ``cnk_ram_2p_tiles``. It
picks the macro with the smallest footprint, counting a 2 um halo, tiles the
array in rows and columns of it, and selects the read row after the macro
outputs by the registered upper address bits, in the same cycle. The macros
have no write mask, and no RAM user writes part of a word, because every
write goes through the encoder of the whole word.

The table lists every array above 4,096 bits at full size, with the share of
the macro bits that hold a code bit. In all the engine holds 286 macros
(``make synth``).

========================================== ============ ================ =================== ================ ====
array                                      words x bits ECC word         macro               count            use
========================================== ============ ================ =================== ================ ====
rect line cache, 4 banks per camera        1920 x 156   four (39,32)     fakeram7_2048x39    4 per bank, 32   94%
cost line buffers, 10 row slots per image  240 x 80     one (80,72)      fakeram7_256x32     3 per slot, 60   78%
sgm path buffer, 3 banks per upper path    1920 x 702   eighteen (39,32) fakeram7_2048x39    18 per bank, 162 94%
sgm row minimum, one per upper path        1920 x 14    one (14,9)       fakeram7_2048x39    1 per path, 3    34%
post disparity rows, 4 pixels a word       1920 x 78    two (39,32)      fakeram7_2048x39    2                94%
mesh node rows, 4 nodes a word             64 x 156     four (39,32)     fakeram7_64x28      6 per camera, 12 93%
rev record RAM, two ports, one per lane    256 x 156    four (39,32)     fakeregfile_128x64  6 per lane, 12   81%
wdma histogram, 4 bins a word, two ports   64 x 156     four (39,32)     fakeregfile_64x64   3                81%
========================================== ============ ================ =================== ================ ====

The fakeregfile pins are taken from their liberty files (separate read and
write clocks, enables and addresses, and a write mask that we tie high). The
liberty files give no polarity and the platform's Verilog model does not
compile, so we connect the enables as active high. The tiling bench
(Verification, Macro models and the tiling bench) simulates the connection,
but only against the polarity we assumed.

The path buffer holds one row per upper path. Each cycle reads one group bank
and writes back a result read L cycles earlier, with L mod 3 = 1, so the read
and the write always use different banks. The row minimum is the one poor
fit. The up-right path reads it at column x + 1 and the other two at column
x, so the paths cannot share a word, and no narrower macro is 1920 deep.
Tiling it from 30 macros of 64 words would gain less than their halos cost.

The disparity row array of cnk_post is single-port and writes win over the
emitters' reads. Two emitters at full rate together with both lanes' row-end
writes can briefly want more than the port gives. The rate of
``top_perf_feat_1920x32`` (``make test``) shows no loss.

An uncorrectable read in cnk_sgm turns the path-cost bound assertion
``a_cost_bound`` off for the rest of the job (``i_bound_check`` of
cnk_sgm_path), because the corrupted minimum makes the recurrence
meaningless. Such a job reports ``CORRUPT``.

Histogram
---------

cnk_wdma counts every valid output pixel into one of 256 bins of 32 bits,
four bins (one histogram beat) to a word of a 64-word RAM. A count is a
read-modify-write at one pixel per cycle, hence the read and the write port,
in four stages.

====== ================================================================================================
stage  work
====== ================================================================================================
take   The bin is registered. Its word is compared with the words in the next three stages, and the RAM
       read is issued only if none matches and the word's used flag is set.
array  The RAM reads the word.
decode The base word is the decoded word read, the newest matching word from the pipeline, or zero, and
       the pixel's bin gets one added.
write  The new word is written and its used flag is set.
====== ================================================================================================

A pixel writes its word three cycles after its read, so the three pixels
behind it would read a stale copy. A pixel whose word matches one of those
stages takes the nearest match (array, then decode, then write) instead of
reading, because the nearest holds every earlier count. For example, bins 17,
18 and 17 in consecutive cycles all use word 4, and the third pixel starts
from the word of the second, which already holds both earlier counts. A
matching pixel never reads, so the RAM is never asked for a word that it
writes in the same cycle, which the macros leave undefined.

A job start clears the 64 used flags (flops). A word whose flag is clear
counts as zero without a read, and its first write in a job writes all four
bins, so the RAM is never swept or reset. Once the map is flushed and the
count pipeline is empty, the words are read in beat order into a four-entry
queue. A read is issued only while the queue has room for it and the reads in
flight, so with two cycles of read latency the queue gives one beat per cycle.
The W sender waits when the queue is empty, which AXI allows between beats. An
unused word is not read and gives a zero beat.

Every read whose data is used reports its granule errors on source 8. A
single-bit error found by a count is corrected in the write-back and counted
once. A double-bit error leaves a wrong count, written back with a valid
code, and the job completes with ``CORRUPT``. Reads in flight at a clear are
dropped without a count, so they cannot mark the next job corrupt.

Storage arrays
--------------

The table lists every storage array above 1,024 bits, per copy, largest
first, against the 4,096-bit limit for macros. Pipeline registers, such as
the cost and path vectors of cnk_sgm and cnk_dsi, and the registered read
data of the RAM wrappers are left out. The list comes from the flops and
memories that Yosys elaborates for ``cnk_top`` of release 1.0, with the RTL
of each candidate read to tell arrays from pipeline registers. The arrays
that eight-path mode added to cnk_rev are in the memory table above, and its
head queues and raw-sum stores are below 4,096 bits.

============ ========================================================== ============= ========= ============
unit, copies array                                                      depth x width bits      storage
============ ========================================================== ============= ========= ============
cnk_sgm, 9   path buffer bank, 3 per upper path                         1920 x 702    1,347,840 RAM
cnk_rect, 8  line cache bank, 4 per camera                              1920 x 156    299,520   RAM
cnk_post, 1  disparity rows, 4 banks in one array                       1920 x 78     149,760   RAM
cnk_sgm, 3   row minimum                                                1920 x 14     26,880    RAM
cnk_cost, 20 line buffer slot, 10 per image                             240 x 80      19,200    RAM
cnk_dsi, 2   right census window, one per lane                          192 x 62      11,904    flops
cnk_wdma, 1  histogram bins                                             64 x 156      9,984     two-port RAM
cnk_mesh, 2  node rows, one per camera                                  4 x 61 x 32   7,808     RAM
cnk_dsi, 2   right SAD column window                                    196 x 40      7,840     flops
cnk_sel, 1   group delay line                                           6 x 795       4,770     flops
cnk_wdma, 2  burst buffer, two halves of 16 beats                       32 x 128      4,096     flops
cnk_post, 2  input queue, one per lane                                  256 x 16      4,096     flops
cnk_sel, 2   right-view winner window (found bit, 11-bit sum, 8-bit     192 x 20      3,840     flops
             level)
cnk_sgm, 1   left-path predecessors (2 lanes x 3 groups)                6 x 576       3,456     flops
cnk_sgm, 1   up-left column store (2 lanes x 3 groups)                  6 x 576       3,456     flops
cnk_rect, 2  line cache fill queue                                      24 x 142      3,408     flops
cnk_cost, 2  feature queue, one per lane                                4 x 590       2,360     flops
cnk_csr, 1   descriptor queue                                           4 x 587       2,348     flops
cnk_post, 2  left-right pending queue                                   256 x 9       2,304     flops
cnk_post, 2  left-right ring                                            256 x 8       2,048     flops
cnk_sel, 2   winner drain window (found bit, level)                     192 x 9       1,728     flops
============ ========================================================== ============= ========= ============

Three arrays above the limit stay in flops. The two DSI windows shift by one
column per pixel and are read at 64 places in every cycle, which no RAM port
allows. The group delay line of cnk_sel only delays the path sums and their
control by six cycles to meet the argmin result, and in a two-port RAM it
would take 18 fakeregfile_32x46 for 4,770 bits. The burst buffers of cnk_wdma,
exactly at the limit, could not go on a macro anyway, because a pixel writes
16 bits of a beat and the macros have no write mask. The right-view winner
windows of cnk_sel need flops too, because every group updates 64 of their
entries along the diagonal in one cycle.

The per-lane queues of cnk_post (input queue, left-right pending queue and
ring) together hold about 17 kbit of flops. The pending queue is 256 deep, of
which about 200 places are used at 192 levels.

Eight-path mode
---------------

An eight-path job runs the frame twice through the same units. The reverse
pass scans the frame bottom to top and right to left, so the unchanged
recurrences of cnk_sgm give the right, down-right, down and down-left paths.
It writes one 128-bit record per pixel to the scratch region and no map. The
forward pass is a four-path job whose sums pick up each pixel's expanded
reverse sum on the way to cnk_sel. We run the forward pass second so that
cnk_sel, cnk_post and the map side of cnk_wdma keep their order, and the
right-view winners, the left-right check, the median and the signatures work
as in four-path mode. Storing the reverse sums themselves would take 264
bytes per pixel, about 37 GB/s each way at the core's pixel rate, against the
6.8 GB/s that one 128-bit AXI port carries per direction. A record of one beat
per pixel needs 5.3 bytes per cycle each way, about a third of the port.

Passes
~~~~~~

cnk_safe starts the reverse pass with ``o_rev`` high, and every unit latches
the pass at its ``i_start``. When cnk_wdma reports every record burst
answered, cnk_safe stops cnk_rdma (reads not yet issued are dropped, as at the
end of a job) and waits until both DMA units are idle. One clear cycle returns
the datapath to idle, ``o_rev`` falls, and the forward pass starts. Because
the switch waits for every record write response, no record read can overtake
a write to the same address. The watchdog, ``S_CYCLES``, the ECC counters and
the record sums of cnk_rev are not cleared between the passes. An event in
either pass or during the switch takes the drain of Job sequencing.

The reverse scan in each unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

From the output of cnk_rect onward every unit works in scan coordinates
x' = W - 1 - x and y' = H - 1 - y and sees the rotated images as ordinary
ones. Census, SAD, clamping and the P2 pixels are symmetric, so only the
right image needs new handling. Priming costs about R cycles of a lane per
row, 1.7% at 192 levels.

======== ================================================================================================
unit     reverse pass
======== ================================================================================================
cnk_rdma Image and mesh rows from the last one down, each burst ascending, beats tagged with the real
         row. The start address of the last row is built one bit per cycle after the start (at most 12
         cycles), so no multiplier is needed. Row credits keep counting rows in fetch order.
cnk_mesh Output rows from H - 1 down, node columns fetched from the right and each span walked from its
         right end. The 16-pixel tail span becomes the first span of a row. One more walker stage, taken
         in both passes, keeps the span offset off the critical path.
cnk_rect Row bounds are mirrored as they enter the window queue, so base, row admission and credits run
         unchanged on mirrored rows. The sampler receives its window as a range of real rows, and cache
         slots, banks and the blend work on real rows and real weights. Every unflagged sample equals its
         forward value.
cnk_cost The right features run DMIN + R - 1 columns ahead of the left ones, and every row starts with
         R + 3 priming entries (a priming bit in the feature entry) that fill the right window with
         clamped columns.
cnk_dsi  The right windows shift the other way, so the group multiplexers and cost leaves are unchanged.
         Priming entries pass through a one-entry stage per lane outside the lane's group slots.
         Disparities past the scan's right edge are invalid.
cnk_sgm  Unchanged.
======== ================================================================================================

Records in cnk_rev
~~~~~~~~~~~~~~~~~~

cnk_rev sits between cnk_sgm and cnk_sel with a fixed latency of three cycles
in every mode and pass. In four-path jobs it only widens the sums to 12 bits.

In the reverse pass a three-stage argmin tree per group finds the group's
winner and its eight bin minimums, a running winner per lane folds the groups
together, and the raw sums wait in a per-lane store. Four more stages cut out
the two bins around kb, mask kb - 2 to kb + 2, form the fine deltas and the
nearest bin codes and pack the record in image coordinates. The encoder takes
one pixel every three cycles with the lanes alternating. In the forward pass
the decoder takes the lane's head record when the pixel's first group
arrives, expands it for the 64 disparities of each group, saturates at 2047,
adds it to the sum, and pops the record after the last group.

Two signature blocks take the CRC-32 of each record with its coordinates,
square it in two stages (three 16-bit products, then their shifted sum) and
add the square into a 64-bit sum of two 32-bit halves, one for the records
written and one for the records used. The squares make the sum see a burst
of equal records moved to another row.

Each lane keeps its records in a record buffer of its own (``cnk_rev_buf``).
It is a two-port SECDED RAM of 256 records of 128 bits (``cnk_ecc_ram_2p``,
four 32-bit granules) with a head queue of four records in front of its read
port. The same RAM serves both passes, so no record is held in flops on its
way through cnk_rev.

In the forward pass, beats from cnk_rdma (read ID 4 for even rows, 5 for odd
rows) are written straight into the RAM at beat rate, because the write port
has no other user, and a beat never has to be held back. The read port
prefetches records in order into the head queue. The decoder takes the head
record when the pixel's first group arrives and pops it after the last group,
and an assertion checks that the head is valid at that cycle. cnk_rdma may
issue 16 bursts of a lane plus one for every burst whose last record has been
read out of the RAM. A record earns a credit for cnk_dsi three cycles after it
is written, once a read of it could have reached the head, and at most 16
credits are given and not yet used.

In the reverse pass, the encoder writes each record at address {burst slot,
column mod 16}. The RAM is a ring of 16 bursts of 16 records, and a lane has
at most two incomplete bursts at a time. A fill mask per open burst checks
that every record of a burst is written exactly once, in any order. When all
16 records are in, the burst moves to the read side. Complete bursts are read
in column order through the head queue, and once the queue holds a burst's
first four beats the burst is offered to cnk_wdma. One credit goes back to
cnk_dsi for every record written. Credits are held back while 16 x (slots in
use) + (credits not yet returned) reaches 240, so the ring can always open
the bursts of the records still to come. The encoder hands over a lane's
records in scan order, so bursts complete in the order they were opened, and
an assertion checks it.

The raw-sum store of the encoder stays in flops. Each lane's store is 2,112
bits (three groups of 64 sums of 11 bits), below the 4,096 bits above which
the flow maps an array to macros, so a RAM wrapper would not move it. It is
also read whole in one cycle.

The burst interface between cnk_rev and cnk_wdma has these signals per lane.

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

A burst is offered only when its 16 records are in the RAM, no earlier taken
burst of the lane has beats left, and its first beats are already in the head
queue. The offer then stays up with a stable row and column until it is taken
or cleared. From the cycle after a take until the 16th pop, ``o_beat_valid``
is high in every cycle, so cnk_wdma can send the W burst without gaps. Outside
the reverse pass every output is low, and a clear drops the offer and the
head queue. Each rule is a concurrent assertion on the side that relies on
it.

Record writes in cnk_wdma
~~~~~~~~~~~~~~~~~~~~~~~~~

cnk_wdma holds no record data. Each lane has a small offer stage
(``cnk_wdma_rec``) that registers the offered row and column and forms the
scratch address, base + row x stride + 16 x column, in a multiply stage and
an add stage, so an offer can be launched three cycles after it is raised.
The lanes take turns, and the lane that did not launch last goes first. In
the launch cycle we pulse ``o_burst_take``, load the AW register with write ID
1 and hand the burst to the W sender, which pops one beat of the lane's head
queue for every W beat it loads. From there a record burst uses the response
queue, error report and drain of the map bursts. The reverse pass ends when
the answered record bursts reach height x width / 16. During an abort drain no
new burst is taken, but a taken burst is sent to its last beat. The write side
keeps 24 bursts in flight, and cnk_rdma keeps 24 reads in flight over its six
streams with a round-robin arbiter.

Sums and selection
~~~~~~~~~~~~~~~~~~

The four-path sum is at most 2044 and the expanded reverse sum at most 2047,
so cnk_sel works on 12-bit sums in every mode (argmin, second cost,
uniqueness product, right-view windows and sub-pixel divider). The margin
without a second cost is 2047 in four-path jobs, which keeps their confidence
codes, and 4095 in eight-path jobs.

Budget of a 1920x32 eight-path job at 192 levels
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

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

Eight-path mode is a quality mode at about half the rate. Its limit and the
frame rates that follow are in the Chinook-SGM interface specification
(Performance in eight-path mode), and the block's 30 frame pairs per second
are met in four-path mode.

Synthesis and layout
--------------------

``make synth`` synthesizes every unit alone with Yosys onto the ASAP7 RVT
cells of the slow corner, with the RAMs tiled onto macros, and then
``cnk_top`` around them. ABC sees a net into the macros as one lightly loaded
output and leaves small gates driving up to 54 macro pins, so the platform
resizer (``repair_design`` in OpenROAD) resizes and buffers each unit netlist
before timing and changes no logic. OpenSTA times the linked hierarchy at
2353 ps against ``syn/cnk_top.sdc``, which gives every port its own input and
output delay, maximum and minimum. The macro pins are timed at the one
typical corner that the fakeram macros come with. The reset is not timed
before placement, and hold only means something after clock tree synthesis.
The Yosys mapping can use ASAP7 cells that the platform excludes, because only
the resizer applies its list of cells to avoid (``set_dont_use``).

``make timing-<unit>`` synthesizes one unit alone onto the same cells, with
each RAM a black box whose read data arrives 500 ps after the clock, and
times it at 2353 ps with 500 ps of input and output delay on every port
(``syn/unit.sdc``). The figures of both targets are in the README (Measured
results).

In the release 1.0 synthesis (1,139,338 standard cells before the resizer
and 274 macros, 830,056 um2 of which 689,340 um2 are macros) the worst setup
path inside the units (+204 ps) ends on the chip enable of path buffer macros
in ``cnk_sgm``. The three upper paths write the same bank in the same cycle,
so synthesis merges their three enable registers into one flop with 64 loads.
The worst hold slack before the clock tree was -9 ps, from an input port
straight into a ``cnk_rdma`` flop. ``make gls`` simulates a netlist from an
earlier release 1.0 run, made before the layout-width changes to cnk_rect,
cnk_mesh, cnk_sgm and cnk_post_fill, with 1,140,134 standard cells (cnk_post
111,131, cnk_rect 35,702) and the same slack.

Layout flow
~~~~~~~~~~~

``make pnr BLOCK=<name>`` lays out one block with the OpenROAD flow scripts on
ASAP7, from synthesis to detailed route, under ``build/pnr``. Every block uses
one ORFS configuration (``syn/pnr/config.mk``) and one SDC
(``syn/pnr/block.sdc``), and ``syn/pnr/blocks.mk`` gives each block its top
module, file lists, macros, utilization and floorplan options. Setup is
signed off at the slow corner (SS, 0.63 V, 100 C) and hold at the fast corner
(FF, 0.77 V, 25 C), with the fakeram macros at their one liberty view in
both. ``syn/pnr/check.py`` fails the run on a missing report or figure, an
unrouted net, a router violation and negative setup or hold slack.

A whole-engine layout is out of reach at more than a million cells, since
60,000 cells already take 18 GB. The blocks are laid out at an image width of
512, set only in the layout flow through ``CNK_LAYOUT_MAX_WIDTH``, while
``MAX_WIDTH`` in ``cnk_pkg`` stays 1920 in every other build. At 512 every
width-derived depth is a power of two and tiles onto 256-word macros. The
line cache of ``cnk_rect`` becomes 40 fakeram7_256x32, and the path buffer of
one upper path 18 fakeram7_256x256 with two fakeram7_256x32 for its row
minimum, where at 640 or 320 it would need 165 fakeram7_128x64. Little else
depends on the width, so a smaller one would not shrink a block much. ``make
lint`` and ``make elab`` check the whole engine at 1920 and at 512, but only
``cnk_mesh`` and ``cnk_rect`` are simulated at 512 (``make test-layout``).

``syn/pnr/macro_place.tcl`` places the macros in seconds and predictably,
where the flow's own macro placer gave no result on the 40 macros of ``rect``
in 15 minutes. By default the macros stand in rows along the bottom and top
edges of the core, 6 um apart. A fakeram7_256x256 has 525 signal pins on its
left edge, more than the vertical tracks of M3, M5 and M7 in a 6 um gap
(about 385), and ``sgm_pbuf`` kept its global route overflow in rows 6 or
12 um apart. Blocks with that macro therefore use the ``columns`` style, with
the macros in facing column pairs 4 um apart and the left column mirrored, so
that every pin leaves on its own horizontal track towards the standard cells.
Their clock
tree is built without sink clustering and around the macros
(``<block>_CTS_ARGS``). With the flow's options the tree of the 20 macro
clock pins of ``sgm_pbuf`` did not leave its k-means step in 22 minutes, and
wider clusters put a buffer on the seam between two macro columns, where it
could not be legalized.

Port delays
~~~~~~~~~~~

================================================ ================================================================
port                                             delay, ps
================================================ ================================================================
between two units, or two blocks of one unit     1151.5, the cycle after the 50 ps uncertainty split evenly
AXI4 and APB4, towards the SoC                   700, as in ``make synth``
local, facing a register in the body of the unit 400 for the body, which covers the clock-to-output, a small mux
                                                 or compare and a wire across the unit
every input, hold                                50, the neighbour's fastest clock-to-output
every output, hold                               0
================================================ ================================================================

Every unit sits on one balanced clock tree in the engine, so port delays are
counted from the clock pin of one of the block's flops (``-reference_pin``),
which follows the block's propagated tree at each corner. A fixed figure from
the ideal edge cannot follow trees of about 700 ps in ``sgm_pbuf`` at the slow
corner and 110 ps in ``mesh`` at the fast one. The reset is synchronous and
timed like any other input, because the first repair that can touch it runs
after placement has buffered its tree. The clock uncertainty is 50 ps for
setup and 20 ps for hold, which cycle jitter does not enter.

Inputs into a macro data pin limit fast-corner hold. The macro clock arrives
later than that of the reference flop (by 16 ps in ``mesh`` and 51 ps in
``sgm_bank`` on the paths that failed), and the fakeram liberty asks for
50 ps of hold. The flow's hold repair works with no margin, which left
``mesh`` 5.4 ps and ``sgm_bank`` 4.2 ps short on such paths after routing, so
``rect``, ``mesh`` and ``sgm_bank`` aim it at 20 ps (``<block>_HOLD_MARGIN``).
The router still takes part of that margin.

Blocks
~~~~~~

Units above about 60,000 cells are laid out in parts cut at a submodule
boundary. One upper path of ``cnk_sgm`` came to 61,514 cells at 512, so
``cnk_sgm`` is cut into the path buffer (``cnk_sgm_pbuf``, block
``sgm_pbuf``) and the recurrence (``cnk_sgm_path``, block ``sgm_path``). The
path buffer is in turn laid out one group bank at a time (block ``sgm_bank``,
``cnk_ecc_ram`` with the parameters of one bank in ``VERILOG_TOP_PARAMS``,
six fakeram7_256x256 in one column pair). Its row-minimum RAM and event counts
stay with the glue of cnk_sgm. ``cnk_cost`` (89,574 cells and 60 macros at
512), ``cnk_sel`` (87,084 cells) and ``cnk_post`` (122,833 cells and 8
macros) are cut at their own submodules, sized by ``make pnr-floorplan`` of
the whole unit. A block with two copies is laid out once, with the parameters
of lane A or of the left image. What each unit holds in its own body is in no
block: the row limits, line-buffer phase and ECC sum of ``cnk_cost``, the
group delay line, merge and winner taps of ``cnk_sel``, the four bank
trackers, lane arbiter, output skid and ECC register of ``cnk_post``, the
glue of ``cnk_sgm``, and everything of ``cnk_dsi`` but its leaves and
windows.

A port of a block whose other end is a register in the body of its unit,
behind at most a small mux, compare or add, is local, and any other port
keeps the even split. For example, the claim and row of a ``cnk_post_fill``
lane go to the bank trackers and are local, while its word writes to
``cnk_post_rows`` are not. The emitters' valid and ready are split evenly,
because the lane arbiter turns one emitter's valid into the other's ready, and
so are the read path of the path buffer into the recurrence and the request
from ``cnk_dsi``.

Note that a combinational path from an input port straight to an output port
of a block is charged both budgets, so under the even split it has no time of
its own. Before placement such a path was the worst one in five floorplans.
In four of them the input is a descriptor field. cnk_safe loads the
descriptor in the edge that raises ``i_start`` and keeps it until the next
start, which only comes after the clear that ends the job. The field
therefore changes only into a start cycle or an idle one, and in those cycles
every output it reaches is held low by a run flag that the clear or the reset
left low. The block SDC gives these paths two cycles (``set_multicycle_path
-setup 2``, with hold at the launch edge), only in these blocks and only for
these ports.

============ ============================= ==================================
block        fields                        outputs
============ ============================= ==================================
cost_lane    ``i_height``                  ``o_left_read``, ``o_right_read``
cost_linebuf ``i_height``                  ``o_pix_ready``
post_emit    ``i_height``, ``i_median_en`` ``o_read``, ``o_read_bank``
post_fill    ``i_height``                  ``o_credit``, ``o_claim``
============ ============================= ==================================

The read slots and the bank are not gated, but they are only used with their
request. In each of these modules ``a_desc_stable`` checks that the fields
hold still from the cycle after ``i_start`` to the clear, and
``a_idle_outside_job`` checks that the outputs stay low outside a job and in
its start cycle. Two paths keep a single cycle. The row limit into the pixel
ready of ``cost_linebuf`` is no descriptor field, because cnk_cost forms it
from the rows of the active lanes and it grows during the job. The reset
gates ``o_opix_ready`` of ``wdma`` so that no pixel is taken while cnk_wdma is
in reset, and that ready counts in the first cycle of a reset and in the
first cycle after it.

============ ============= ================================ ============= ======================================
block        before, ps    worst path before                after, ps     worst path after
============ ============= ================================ ============= ======================================
cost_lane    -847.8        ``i_height`` to ``o_left_read``  -473.2        ``i_left_written_row`` to
                                                                          ``o_left_read``
cost_linebuf -367.5        ``i_row_limit`` to               -367.5        the same
                           ``o_pix_ready``
post_emit    -747.5        ``i_height`` to ``o_read``       +192.7        flop to ``o_read``
post_fill    -387.6        ``i_height`` to ``o_credit``     -169.0        ``i_write_grant`` to ``o_credit``
wdma         -147.3        ``i_rst_n`` to ``o_opix_ready``  -147.3        the same
============ ============= ================================ ============= ======================================

The slacks are the worst setup slack at the slow corner after floorplan, from
``make pnr-floorplan BLOCK=<name>``. The ``wdma`` figures are of the cnk_wdma
RTL before its record slots were removed. The paths that still fail are real
single-cycle paths that cross the block without a register: the line
buffer's write progress into a fetcher's read request, the row limit into the
pixel ready, the row array's write grant into the fill credit, and the reset
into the pixel ready of cnk_wdma. In the engine ``make synth`` times them from
flop to flop, and they have not been changed in the RTL.

At 512 the node RAM of ``mesh`` (32 x 156 bits) is still above the limit for
flops and takes six fakeram7_64x28 half used, because no fakeram has fewer
than 64 words. The block has 15,784 cells at 512 against 15,702 at 1920
(``make pnr-floorplan BLOCK=mesh``). ``wdma`` is kept whole at 60,880 cells,
just above one run, and would be cut at its histogram (``cnk_wdma_hist``) and
row assemblers (``cnk_wdma_row``).

``cnk_dsi`` cannot be cut below 60,000 cells without RTL changes. A lane
window (``cnk_dsi_window``) is one module of 67,136 cells, nearly all of it
the 20,429 enabled flops of the right SAD columns (7,840) and census words
(11,904). The group selection, leaf input registers and side pipeline sit in
the body of ``cnk_dsi``, where a Yosys run outside the make targets, with
windows and leaves as black boxes, counts 75,256 cells. Only the 64 cost
leaves (``dsi_pe``) fit as they are. The window would have to be split into
its SAD columns and census words, and the leaf registers moved into a module
that serves half of the leaves. The flow has not synthesized the whole of
``cnk_dsi`` at 512.

Layout results
~~~~~~~~~~~~~~

Three blocks are routed with the release 1.0 RTL: ``rect``, ``mesh`` and
``sgm_bank``. Their figures, read from the final reports by
``syn/pnr/check.py``, are in the README (Layout). The router's memory seems
to grow with the core rather than with the macros or its thread count. It
peaks at 20.0 GB in ``rect`` (47,735 um2) and at 12.2 to 13.6 GB in
``sgm_bank`` (36,280 um2).

The whole path buffer (``sgm_pbuf``) reached the detailed router on the
``columns`` floorplan (four columns, a core 1.6 times as high as wide, 40%
utilization). Global route cleared its overflow after 17 extra iterations
with at most 25% of any layer used, and setup and hold were met after it
(hold +0.05 ps). The router held 19 GB within the first tenth of its first
iteration and grew to 24.3 GB, where the build machine ran out of memory at
about 85% of that iteration (5,573 violations counted at 80%). On 3 threads
it held 18.3 GB at the first tenth as well. The path buffer is therefore laid
out as three copies of ``sgm_bank``.

The other blocks have passed synthesis and floorplan only, and ``csr``,
``safe`` and ``rdma`` have not been run. The table gives the standard cells
and macros of the flow's synthesis and the core area at the block's
utilization (``make pnr-floorplan BLOCK=<name>``). The ``sgm_pbuf`` row is of
its floorplan with the macros in rows and a square core.

============ =========================== ====== ====== ====================================== ============== ============================
block        top module                  copies cells  macros                                 core, um2      state
============ =========================== ====== ====== ====================================== ============== ============================
sgm_pbuf     cnk_sgm_pbuf                3      28,000 18 fakeram7_256x256, 2 fakeram7_256x32 136,347 at 40% detailed route out of memory
sgm_bank     cnk_ecc_ram, one group bank 9      10,735 6 fakeram7_256x256                     36,280 at 50%  routed
sgm_path     cnk_sgm_path                4      27,759 none                                   6,934 at 55%   floorplan
wdma         cnk_wdma                    1      60,880 3 fakeregfile_64x64                    16,193 at 55%  floorplan
cost_linebuf cnk_cost_linebuf            2      18,166 30 fakeram7_64x28                      11,863 at 40%  floorplan
cost_lane    cnk_cost_lane               2      28,215 none                                   7,124 at 55%   floorplan
sel_argmin   cnk_sel_argmin              1      5,292  none                                   1,092 at 55%   floorplan
sel_second   cnk_sel_second              1      8,634  none                                   1,788 at 55%   floorplan
sel_refine   cnk_sel_refine              1      2,608  none                                   694 at 55%     floorplan
sel_rwin     cnk_sel_rwin                2      33,860 none                                   8,289 at 55%   floorplan
post_fill    cnk_post_fill               2      50,145 none                                   12,410 at 55%  floorplan
post_emit    cnk_post_emit               2      8,925  none                                   2,137 at 55%   floorplan
post_rows    cnk_post_rows               1      1,975  8 fakeram7_128x64                      7,819 at 40%   floorplan
dsi_pe       cnk_cost_pe                 64     4,643  none                                   1,053 at 55%   floorplan
dsi_window   cnk_dsi_window              2      67,136 none                                   20,819 at 55%  floorplan, above one run
============ =========================== ====== ====== ====================================== ============== ============================

The requirements name 40,000 cells as the size past which a block is laid out
at reduced size or unit by unit. Our cut follows the size of one layout run
instead, so ``post_fill``, ``wdma`` and ``dsi_window`` are above the
requirements' figure. cnk_rev (about 123,000 cells at 1920 in ``make
timing-rev``) has no block, and the eight-path changes of cnk_rect and
cnk_mesh have not been laid out.

The fakeram macros have one liberty view, so the layout times them with their
typical figures at both corners. The platform's fast-corner library of simple
cells is a later release than its slow-corner one, and OpenSTA warns that
some arcs of the half adder, XOR and XNOR cells in the former have no match in
the latter (STA-1111). Those arcs may go untimed at the fast corner, which has
not been examined.

Source tree
-----------

=========== ================================================================================================
folder      contents
=========== ================================================================================================
rtl/        one folder per unit with its file list, rtl/common for the shared leaves, rtl/cnk_top.f for the
            whole design
dv/tb       testbench root, unit benches, top-level testbench, AXI4 memory model, APB host and its C glue,
            macro models
dv/model    bit-exact reference model, floating-point SGM, scene generator and their self-checks
dv/tests    test lists, generators, the performance and accuracy reports, scene parameters in dv/tests/cases
dv/formal   SymbiYosys proofs and their table
dv/mutants  mutant table, draw script, runner, the reset miter proofs and the elaboration check
dv/coverage coverage build configuration, cover point bindings, exclusions and the coverage report
dv/gls      gate-level run of the ``make synth`` netlist
doc/        specification, architecture, verification plan, design review
syn/        elaboration check, unit timing flow, whole-engine synthesis with macro tiling and its SDC, and
            in syn/pnr the layout flow (one ORFS configuration, one SDC, the block table, the macro
            placement and the report check)
sw/         register header and driver
=========== ================================================================================================
