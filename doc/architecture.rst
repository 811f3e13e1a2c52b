Chinook-SGM architecture
========================

The engine is a streaming pipeline with one job inside it at a time. Two DMA
units sit at the ends, the registers and the job sequencer sit beside it, and
everything between them moves pixels in raster order under valid/ready or
credit flow control. The whole block runs on one 425 MHz clock.

::

   APB4 --> cnk_csr <----> cnk_safe (sequencer, CRCs, ECC counters, watchdog)
                               | desc, start, clear, stop_issue
                               v
   AXI AR/R  cnk_rdma --> cnk_mesh L --> cnk_rect L --+
             4 streams    cnk_mesh R --> cnk_rect R --+--> cnk_cost --> cnk_dsi
                                                                          |
   AXI AW/W/B  cnk_wdma <-- cnk_post <-- cnk_sel <-- cnk_sgm <------------+

Rates and the lagged-pair schedule
----------------------------------

The core evaluates 64 disparities per cycle, so a pixel occupies a slot of
three cycles, one cycle per group of 64 disparities, at every range. At 64 and
128 levels the unused group cycles stay empty. A 1920x1280 frame needs 7.37
million slot cycles, which is 17.3 ms or 57 frames per second before
overheads.

The left path needs the minimum over all disparities of pixel x before it can
start pixel x + 1. Three cycles are not enough for that loop, so rows are
processed in lagged pairs. Lane A takes the even rows and lane B the odd rows,
and the slot scheduler in cnk_dsi gives even slots to lane A and odd slots to
lane B. Each lane then sees its next pixel six cycles after the previous one,
and the loop from the group-2 path costs of pixel x to the group-0 recurrence
of pixel x + 1 has four cycles. Slots always start on phase 0 of a free
running modulo-3 counter, and group g always uses phase g.

The upper paths need the row above. Row r may issue pixel x only after row r -
1 has written back pixel x + 1, or all of its pixels. cnk_sgm exports each
lane's written-back progress for this check. At the start of a frame lane B
waits for the fifth rectified row (its census window reaches row 4), which
puts it about 160 pixels behind lane A. When a lane finishes row r it starts
row r + 2 at once. A lane that cannot issue leaves its slot empty, and an
empty slot never changes a result.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - work
     - storage
   * - cnk_csr
     - APB4 registers, descriptor queue with check, status queue,
       interrupt, error log
     - flops
   * - cnk_safe
     - job sequencer with the two passes of eight-path jobs, drain,
       watchdog, ECC counters, the three CRC-32 signatures
     - flops
   * - cnk_rdma
     - four 2D read streams and two record streams, credits from each
       consumer, 24 bursts outstanding
     - burst trackers
   * - cnk_mesh (two)
     - node rows, vertical then horizontal interpolation, source-row
       bounds of each output row
     - four node rows, SECDED
   * - cnk_rect (two)
     - 64-row line cache filled from read beats, window base, bilinear
       sampler at up to two samples per cycle
     - 4 banks of 32 x 1920 bytes
   * - cnk_cost
     - rectified-row buffers of both images, census, SAD columns and P2
       pixels per lane
     - at least 10 rows per image
   * - cnk_dsi
     - slot scheduler, left window and right shift window per lane, 64 cost
       leaves
     - window flops
   * - cnk_sgm
     - four aggregation paths, path buffer, row minimum, path sums
     - path buffer and row minimum, SECDED
   * - cnk_rev
     - record encoder of the reverse pass, record buffers, decoder and the
       12-bit sum of the forward pass, record signatures
     - two record RAMs of 256 x 128 bits, SECDED, queues in flops
   * - cnk_sel
     - argmin, then sub-pixel, uniqueness and right-view winners
     - cost vectors, winner windows
   * - cnk_post
     - per-lane buffers and credits, left-right check, median, codes,
       packing
     - 4 disparity rows, SECDED
   * - cnk_wdma
     - map bursts per row, record bursts per lane, histogram counted by
       read-modify-write, 24 bursts outstanding
     - burst buffers, record slots, histogram RAM, SECDED

Unit interfaces
---------------

The types are in ``cnk_pkg``. Every datapath unit gets the active descriptor
(``i_desc``), a one-cycle ``i_start`` and a one-cycle ``i_clear``.
``i_desc`` is stable from ``i_start`` until ``i_clear``. ``i_clear`` returns
the unit to its idle state in the next cycle, and ``i_start`` of the next job
can follow in the cycle after ``i_clear``.

.. list-table::
   :header-rows: 1

   * - from, to
     - signals
     - rules
   * - cnk_rdma to cnk_rect and cnk_mesh
     - ``cnk_beat_t`` (row, word, 128 data bits), ``rows_allowed``
     - A consumer accepts every beat, so there is no ready. It allows rows
       by raising ``rows_allowed``, the number of rows from row 0 that it
       has room for, which never falls during a job and is 0 after clear.
       cnk_rdma issues a burst only for a row below ``rows_allowed``. Beats
       of one stream arrive in order.
   * - cnk_mesh to cnk_rect
     - ``cnk_bounds_t`` and ``cnk_pos_t``, valid/ready each
     - For each output row one bounds transfer and W / 2 position transfers
       (pixels 2k and 2k + 1), the last one flagged. The bounds of a row
       are sent before its positions, and may be sent while the previous
       row's positions are still flowing.
   * - cnk_rect to cnk_cost
     - ``cnk_rpix_t``, valid/ready
     - One or two pixels per transfer in raster order. A pair is always an
       even pixel and the odd one after it.
   * - cnk_cost to cnk_dsi
     - ``cnk_feat_t`` per lane, valid/ready
     - Lane A gets the even rows, lane B the odd rows, each row in column
       order. The first entry of a row carries the four left columns
       -2 to 1 and the four right columns -DMIN-2 to -DMIN+1 (clamped)
       that prime the windows. An entry for column x carries the left SAD
       column x + 2 and the right SAD column x - DMIN + 2 (clamped), the
       censuses and flags of left column x and right column x - DMIN, and
       the five P2 pixels.
   * - cnk_dsi to cnk_sgm
     - ``cnk_dsi_out_t`` every cycle
     - For each issued pixel ``GROUPS`` consecutive cycles with group 0
       upwards, starting on phase 0. No backpressure. Every group carries
       the same four P2 indices, those of its pixel. The left flag of the
       pixel travels with it, so cnk_sel can tell ``OUTSIDE`` from
       ``NO_MATCH``.
   * - cnk_sgm to cnk_dsi
     - ``cnk_wb_t`` per lane
     - Row and number of columns of that row whose path costs and minimum
       are both written back.
   * - cnk_sgm to cnk_sel
     - ``cnk_sgm_out_t`` every cycle
     - Same group sequence as its input, fixed latency.
   * - cnk_sel to cnk_post
     - ``cnk_disp_t`` and ``cnk_rwin_t``
     - One transfer per pixel, fixed latency, no backpressure.
   * - cnk_post to cnk_dsi
     - one credit pulse per lane
     - cnk_dsi starts each job with ``POST_CREDITS`` per lane and issues a
       pixel only while its lane holds a credit. cnk_post returns the credit
       when the pixel's buffer place is free again.
   * - cnk_post to cnk_wdma
     - ``cnk_opix_t``, valid/ready
     - Each row in column order, at most two rows interleaved.
   * - cnk_rdma, cnk_wdma to cnk_safe
     - ``o_idle``, ``o_err``, ``o_done``
     - ``o_idle`` is set when no transaction is outstanding or waiting for
       its handshake. ``o_err`` reports each error beat with its address.
       ``o_done`` (cnk_wdma) stays set from the last response of the map
       and histogram until clear.

cnk_sel drains a finished row's right-view winners to cnk_post between the
lane's own pixels, and that only works because a lane's pixels are at least
two cycles apart. The slot schedule of cnk_dsi guarantees that and assertions
check it, but nothing in cnk_sel enforces it.

``i_stop_issue`` tells both DMA units to start no new burst. A raised valid
stays up until its handshake, and cnk_wdma completes every burst whose address
or any data beat was presented.

Job sequencing
--------------

cnk_safe takes a descriptor from cnk_csr when the engine is idle, the status
queue has room and ``CTRL.STOP`` is clear. A failed check gives a status at
once. Otherwise it drives ``o_start`` with the descriptor. When cnk_wdma
reports done, cnk_safe raises ``o_stop_issue`` so cnk_rdma drops the reads it
has not issued, waits until cnk_rdma is idle, pushes the status and pulses
``o_clear``. An error, the watchdog or a software abort take the same drain
path earlier.

Rectification window
--------------------

cnk_mesh runs two walkers over the node rows it holds. The scan walker
computes the bounds of output rows ahead of the send walker, which produces the
positions, so cnk_rect knows the window base of a row before it samples it.
Each walker interpolates vertically per node pair as it goes, so no
interpolated row is stored. cnk_rect moves its base to base(y) and frees every
cached row below it. Its credit base follows once no read of an older row is
still waiting to issue, and ``rows_allowed`` is the credit base plus 64, capped
at H, so a refill never overwrites a row that is still in use. Before it
samples row y it waits until every source row up to min(hi(y), base(y) + 63,
H - 1) is in the cache. Samples that need a row outside the window are
flagged, never stalled.

Mesh node RAM
-------------

Each cnk_mesh holds four node rows in one single-port RAM behind
``cnk_ecc_ram``. A word is one read beat of four nodes, stored as four
(39,32) granules, and the slot (node row mod 4) forms the upper two address
bits, so the RAM is 64 x 156 bits. A slot spans a power-of-two number of
words. At 1920 a node row of 61 nodes fills all 16 words of its slot, while at
the layout width of 512 a row of 17 nodes takes five of eight words, and the
RAM is 32 x 156 bits. A beat is written in the cycle it arrives, because
cnk_rdma cannot hold a beat back.

A walker needs the top and bottom node of one column once per 32-pixel span,
which is once every 16 cycles at two positions per cycle. It sends a request
for the pair to a small arbiter in front of the RAM, and the port serves it as
a top read and then a bottom read. Writes come first, then the bottom read of
an open pair, then a new pair, with round robin between the scan and the send
walker. Each read returns two cycles later, and the pair is registered in the
walker, which interpolates it vertically as before. A walker counts its pairs
in flight against its four-entry span queue, so a returning pair always has
room and the arbiter never waits for a walker.

The port can serve one pair every two cycles, and the two walkers at full rate
use one pair per eight cycles between them. For example, a node row of a
1920-wide mesh is 16 beats long. If those beats arrive back to back they block
the port for 16 cycles, which the four spans (64 cycles) queued in each walker
cover.

A read counts errors in all four granules of its word, also the three nodes
the walker does not use. A node with a double-bit error comes out of the
decoder with its stored bits, so the positions around it can move anywhere,
far outside the image included. That cannot stall the unit, because nothing in
the walkers depends on node values. Every row still gives one bounds transfer
and W / 2 position pairs, positions outside the image are flagged, and the
bounds only cover positions inside the image. The job finishes and its status
carries ``CORRUPT``.

Memories
--------

Every RAM but the histogram is single-port, sits behind ``cnk_ram_1p`` and is
wrapped in SECDED by ``cnk_ecc_ram`` (two-cycle read). The histogram needs a
read and a write in every cycle, so it sits behind the two-port
``cnk_ram_2p`` and ``cnk_ecc_ram_2p``, which keep the same granules and the
same two-cycle read. Arrays above 4,096 bits map to ASAP7 fakeram macros, or
fakeregfile macros for the two-port wrapper, and smaller ones are flops. ``cnk_ecc_ram`` can cut a word into
granules, each with its own Hsiao code, and we size the granules so that a
code word fills a macro column. For example, a path buffer bank word holds 64
costs of 9 bits, or 576 bits, which is exactly 18 (39,32) granules and so 18
fakeram7_2048x39 macros side by side. Eight 80-bit granules of 72 data bits,
by comparison, would fill only 80 of the 117 bits of three macros each.

With ``CNK_RAM_MACROS`` defined, as ``make synth`` does, ``cnk_ram_1p`` hands
an array to ``cnk_ram_tiles`` (``cnk_ram_2p`` to ``cnk_ram_2p_tiles``), which
picks
the macro shape with the smallest footprint, counting a 2 um placement halo
around every macro, and tiles the array in rows and columns of that macro.
When there is more than one row, the read row is selected with the registered
upper address bits after the macro outputs, in the same cycle. The macros have
no write mask, and no RAM user writes part of a word, because every write goes
through the SECDED encoder of the whole word.

The table lists every array above 4,096 bits at full size. The last column is
the share of the macro bits that hold a code bit, depth and width together.

.. list-table::
   :header-rows: 1

   * - array
     - words x bits, ECC word
     - macro
     - count
     - use of the macro bits
   * - rect line cache, 4 banks per camera
     - 1920 x 156, four (39,32)
     - fakeram7_2048x39
     - 4 per bank, 32
     - 94%
   * - cost line buffers, 10 row slots per image
     - 240 x 80, one (80,72)
     - fakeram7_256x32
     - 3 per slot, 60
     - 78%
   * - sgm path buffer, 3 banks per upper path
     - 1920 x 702, eighteen (39,32)
     - fakeram7_2048x39
     - 18 per bank, 162
     - 94%
   * - sgm row minimum, one per upper path
     - 1920 x 14, one (14,9)
     - fakeram7_2048x39
     - 1 per path, 3
     - 34%
   * - post disparity rows, 4 banks in one array
     - 1920 x 78, two (39,32), words of 4 pixels
     - fakeram7_2048x39
     - 2
     - 94%
   * - mesh node rows, 4 slots in one array per camera
     - 64 x 156, four (39,32), words of 4 nodes
     - fakeram7_64x28
     - 6 per camera, 12
     - 93%
   * - wdma histogram, one read and one write port
     - 64 x 156, four (39,32), words of 4 bins
     - fakeregfile_64x64
     - 3
     - 81%

All together the engine holds 199 fakeram7_2048x39, 60 fakeram7_256x32,
12 fakeram7_64x28 and 3 fakeregfile_64x64 macros, 274 in all. The
fakeregfile pins are taken from their liberty files (separate read and write
clocks, enables and addresses, and a write mask that we tie high). The
liberty files give no polarity and the platform's Verilog model of the
fakeregfile does not compile, so we connect the enables as active high. The
tiling bench runs the histogram tiling on our own macro models, written from
the liberty files (Verification, Macro models and the tiling bench), so the
connection is simulated, but only against the polarity we assumed.

The disparity row array of cnk_post is single-port. Writes win over the
emitters' reads, and two emitters at full output rate together with both
lanes' row-end writes can briefly want more than the port gives. The
measured rates (``top_perf_feat_1920x32``) show no loss.

An uncorrectable read in cnk_sgm turns the path-cost bound assertion
``a_cost_bound`` off for the rest of the job (``i_bound_check`` of
cnk_sgm_path), because the corrupted minimum makes the recurrence
meaningless. Such a job reports ``CORRUPT``.

The row minimum is the one poor fit. It is read at column x + 1 by the up-right
path and at column x by the other two, so the three paths cannot share a word,
and a 1920-deep array has no narrower macro of that depth. Tiling it from
64-deep macros would take 30 of them for a smaller footprint gain than the halos
cost. The right-view winners of cnk_sel stay in flops. Each lane keeps a
shift window of 192 columns with a found bit, an 11-bit sum and an 8-bit level
(3,840 bits), and a drain window of 192 found bits and levels (1,728 bits).
Every group updates 64 entries of the window in one cycle, which no
single-port RAM can do.

The path buffer holds one row per upper path. Each cycle reads one group bank
and writes back a result read L cycles earlier, with L mod 3 = 1, so the read
and the write always use different banks.

Histogram
---------

cnk_wdma counts every valid output pixel into one of 256 bins of 32 bits.
The bins sit in a RAM of 64 words, each holding the four bins of one
histogram beat as four (39,32) granules, so the read-out at the end of the
job takes one read per W beat. A count is a read-modify-write of one word at
one pixel per cycle, which is why this RAM has a read and a write port. Each
counted pixel goes through four stages.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - take
     - The bin is registered. Its word is compared with the words in the
       next three stages, and the RAM read is issued only if none matches
       and the word's used flag is set.
   * - array
     - The RAM reads the word.
   * - decode
     - The wrapper has decoded and registered the word. The base word is
       the word read, the newest matching word from the pipeline, or zero,
       and the pixel's bin gets one added.
   * - write
     - The new word is written and the word's used flag is set.

A pixel writes its word three cycles after its own read, so the three pixels
behind it would read a stale copy. Instead of reading, a pixel whose word
matches one of those stages takes the nearest match (array, then decode,
then write), because the nearest holds every earlier count. At the decode
stage that word is in the write register or in one of the two registers that
keep the words written in the two cycles before. For example, bins 17, 18 and
17 in three consecutive cycles all use word 4. The second pixel finds the
first one in the array stage and the third finds the second there, so the
third starts from a word that already holds both earlier counts. A pixel
that matches never reads, so the RAM is never asked for the word it writes in
the same cycle, which the macros leave undefined.

A job start clears the 64 used flags, which are flops, and a word whose flag
is clear counts as zero without a read. The first write of a word in a job
writes all four bins, with zeros in those not yet counted, so no sweep of the
RAM is needed and the RAM contents are never reset.

Once the map is flushed and the count pipeline is empty, the words are read
in beat order into a four-entry queue. A read is issued only while the queue
has room for it and for the reads in flight, so with two cycles of read
latency the queue gives one beat per cycle. The W sender takes histogram
beats from the queue and waits when it is empty, which AXI allows between
beats. A read of an unused word is skipped and gives a zero beat.

Every read whose data is used reports its granule errors on source 8. A
single-bit error found by a count is corrected and written back with the
update, so it is counted once. A double-bit error leaves a wrong count in
the word, which is then written back with a valid code. The job's status gets
``CORRUPT`` and the job completes, and the next job starts from cleared
flags. Reads still in flight at a clear are dropped without a count, so they
cannot mark the next job corrupt.

Storage arrays
--------------

The table lists every storage array above 1,024 bits, per copy, largest
first. The limit is the 4,096 bits above which an array is placed on
macros. Pipeline registers, such as the cost and path vectors that move down
the cnk_sgm and cnk_dsi datapaths, and the registered read data of the RAM
wrappers are not arrays and are left out. The list comes from the flops and
memories that Yosys elaborates for ``cnk_top``, grouped by signal, and the
RTL of each candidate was read to tell arrays from pipeline registers.

.. list-table::
   :header-rows: 1

   * - unit, copies
     - array
     - depth x width
     - bits
     - storage
     - reason
   * - cnk_sgm, 9 (3 banks per upper path)
     - path buffer bank
     - 1920 x 702
     - 1,347,840
     - RAM, SECDED
     - above the limit
   * - cnk_rect, 8 (4 banks per camera)
     - line cache bank
     - 1920 x 156
     - 299,520
     - RAM, SECDED
     - above the limit
   * - cnk_post, 1
     - disparity rows (4 banks in one array)
     - 1920 x 78
     - 149,760
     - RAM, SECDED
     - above the limit
   * - cnk_sgm, 3
     - row minimum
     - 1920 x 14
     - 26,880
     - RAM, SECDED
     - above the limit
   * - cnk_cost, 20 (10 per image)
     - line buffer slot
     - 240 x 80
     - 19,200
     - RAM, SECDED
     - above the limit
   * - cnk_dsi, 2 (one per lane)
     - right census window
     - 192 x 62
     - 11,904
     - flops
     - The window moves by one column per pixel and the 64 cost leaves read 64 columns in the same cycle.
   * - cnk_wdma, 1
     - histogram bins
     - 64 x 156
     - 9,984
     - RAM, SECDED, one read and one write port
     - above the limit
   * - cnk_mesh, 2 (one per camera)
     - node rows
     - 4 rows of 61 x 32
     - 7,808
     - RAM, SECDED
     - above the limit
   * - cnk_dsi, 2 (one per lane)
     - right SAD column window
     - 196 x 40
     - 7,840
     - flops
     - as the census window
   * - cnk_sel, 1
     - group delay line
     - 6 x 795
     - 4,770
     - flops
     - a fixed delay, which does not need flops (see below)
   * - cnk_wdma, 2 (one per row assembler)
     - burst buffer, two halves of 16 beats
     - 32 x 128
     - 4,096
     - flops
     - Not above the limit. A pixel writes 16 bits of a beat, which a macro without a write mask cannot do.
   * - cnk_post, 2 (one per lane)
     - input queue
     - 256 x 16
     - 4,096
     - flops
     - not above the limit
   * - cnk_sel, 2 (one per lane)
     - right-view winner window (found bit, sum, level)
     - 192 x 20
     - 3,840
     - flops
     - Every group updates 64 entries along the diagonal in one cycle.
   * - cnk_sgm, 1
     - left-path predecessors (2 lanes x 3 groups)
     - 6 x 576
     - 3,456
     - flops
     - below the limit
   * - cnk_sgm, 1
     - up-left column store (2 lanes x 3 groups)
     - 6 x 576
     - 3,456
     - flops
     - below the limit
   * - cnk_rect, 2 (one per camera)
     - line cache fill queue
     - 24 x 142
     - 3,408
     - flops
     - below the limit
   * - cnk_cost, 2 (one per lane)
     - feature queue
     - 4 x 590
     - 2,360
     - flops
     - below the limit
   * - cnk_csr, 1
     - descriptor queue
     - 4 x 587
     - 2,348
     - flops
     - below the limit
   * - cnk_post, 2 (one per lane)
     - left-right pending queue
     - 256 x 9
     - 2,304
     - flops
     - below the limit
   * - cnk_post, 2 (one per lane)
     - left-right ring
     - 256 x 8
     - 2,048
     - flops
     - below the limit
   * - cnk_sel, 2 (one per lane)
     - winner drain window (found bit, level)
     - 192 x 9
     - 1,728
     - flops
     - below the limit

Three arrays above the limit stay in flops. The two DSI windows shift and
are read at 64 places in every cycle, which no RAM port allows. The group
delay line of cnk_sel is the exception. It only delays the path sums and
their control by six cycles so that they meet the argmin result, and it is
read at its input and its end. A circular buffer in a two-port RAM would do
the same, but six words of 795 bits would take 18 fakeregfile_32x46 macros
for 4,770 bits, which is why it has been left in flops.

The per-lane queues of cnk_post (input queue, left-right pending queue and
ring) are each below the limit and together hold about 17 kbit of flops. The
pending queue is 256 deep, where about 200 places are used at 192 levels.

Eight-path mode
---------------

An eight-path job runs the frame twice through the same units. The reverse
pass scans the frame bottom to top and right to left and aggregates it with
the unchanged recurrences of cnk_sgm, which in that scan give the right,
down-right, down and down-left paths. It writes one 128-bit record per pixel
to the scratch region and no map. The forward pass is a four-path job whose
sums pick up each pixel's expanded reverse sum on the way to cnk_sel. The
forward pass comes second so that cnk_sel, cnk_post and the map side of
cnk_wdma keep their order, and the right-view winners, the left-right check,
the median and the signatures work as in four-path mode.

Storing the reverse sums themselves would take 264 bytes per pixel, about 37
GB/s each way at the core's pixel rate, against the 6.8 GB/s that one 128-bit
AXI port carries per direction. A record of one beat per pixel needs 5.3
bytes per cycle each way, about a third of the port.

Passes
~~~~~~

cnk_safe starts the reverse pass with ``o_rev`` high. Every unit latches the
pass at its ``i_start``. When cnk_wdma reports every record burst answered,
cnk_safe raises the stop to cnk_rdma (reads not yet issued are dropped, as at
the end of a job) and waits until both DMA units are idle. One clear cycle
then returns the datapath to idle, ``o_rev`` falls, and the forward pass
starts. Because the switch waits for every record write response, no record
read can overtake a write to the same address. The watchdog, ``S_CYCLES``,
the ECC counters and the record sums of cnk_rev are not cleared between the
passes. An event in either pass or during the switch takes the drain of
Job sequencing.

The reverse scan in each unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

From cnk_rect's output onward every unit works in scan coordinates x' = W -
1 - x and y' = H - 1 - y and sees the rotated images as ordinary ones. Census,
SAD, clamping and the P2 pixels are symmetric, so only the right image needs
new handling.

.. list-table::
   :header-rows: 1

   * - unit
     - reverse pass
   * - cnk_rdma
     - Image and mesh rows from the last one down, each burst ascending, beats
       tagged with the real row. The start address of the last row is built
       one bit per cycle after the start (at most 12 cycles), so no
       multiplier is needed. Row credits keep counting rows in fetch order.
   * - cnk_mesh
     - Output rows from H - 1 down, node columns fetched from the right and
       each span walked from its right end. The 16-pixel tail span becomes
       the first span of a row. One more walker stage, taken in both passes,
       keeps the span offset off the critical path.
   * - cnk_rect
     - Row bounds are mirrored as they enter the window queue, so base, row
       admission and credits run unchanged on mirrored rows. The sampler
       receives its window as a range of real rows, and cache slots, banks and
       the blend work on real rows and real weights. Every unflagged sample
       equals its forward value.
   * - cnk_cost
     - The right features run DMIN + R - 1 columns ahead of the left ones,
       and every row starts with R + 3 priming entries (a priming bit in the
       feature entry) that fill the right window with clamped columns.
   * - cnk_dsi
     - The right windows shift the other way, so the group multiplexers and
       cost leaves are unchanged. Priming entries pass through a one-entry
       stage per lane outside the lane's group slots. Disparities past the
       scan's right edge are invalid.
   * - cnk_sgm
     - Unchanged.

Priming costs about R cycles of a lane per row, 1.7% at 192 levels.

Records in cnk_rev
~~~~~~~~~~~~~~~~~~

cnk_rev sits between cnk_sgm and cnk_sel with a fixed latency of three cycles
in every mode and pass. In four-path jobs it only widens the sums to 12 bits.

In the reverse pass its encoder takes a pixel's groups as they arrive. A
three-stage argmin tree per group also yields the eight bin minimums of the
group, and a running winner per lane folds the groups together. The raw sums
wait in a per-lane store until the winner is known, and four more stages cut
out the two bins around kb, mask kb - 2 to kb + 2, form the fine deltas and
the nearest bin codes and pack the record in image coordinates. The encoder
takes one pixel every three cycles with the lanes alternating. Each lane has
an output queue of 16 records in front of cnk_wdma, and a record leaving it
returns an issue credit to cnk_dsi, which starts each lane of the pass with
16 credits.

In the forward pass each lane receives its record stream from cnk_rdma (read
ID 4 for even rows, 5 for odd rows). A beat cannot be held back, so it goes
into a one-burst fill queue in front of the lane's record RAM (256 records of
128 bits behind ``cnk_ecc_ram``). RAM reads take the port first unless the
fill queue is full. Reads that always won overflowed the queue in the bench
when a lane's bursts arrived back to back, and a deferred read only delays a
credit. Read records enter an eight-deep register queue, and each one
entering it gives cnk_dsi the credit to issue that pixel. The decoder takes
the head record when the pixel's first group arrives, expands it for the 64
disparities of each group, saturates at 2047 and adds it to the sum, and pops
the record after the pixel's last group. cnk_rdma may have issued 16 bursts
of a lane plus the number of bursts already read out of its RAM.

Two signature blocks take the CRC-32 of each record with its coordinates,
square it in two stages (three 16-bit products, then their shifted sum) and
add the square into a 64-bit sum kept as two 32-bit halves, one for the
records written and one for the records used. The squares are what make the
sum see a burst of equal records moved to another row.

Record writes in cnk_wdma
~~~~~~~~~~~~~~~~~~~~~~~~~

Each lane has two 16-record slots (``cnk_wdma_rec``), filled in any order
within a burst, whose scratch address is formed while they fill. A full slot
goes out on write ID 1 through the AW and W path, response queue, error
report and drain of the map bursts, with the lanes taking turns. The slots
are 8,192 flops. The map assemblers sit idle in the reverse pass and could
hold them, which is not done. The write side keeps 24 bursts in flight, and
cnk_rdma keeps 24 reads in flight over its six streams with a round-robin
arbiter.

Sums and selection
~~~~~~~~~~~~~~~~~~

The four-path sum is at most 2044 and the expanded reverse sum at most 2047,
so cnk_sel works on 12-bit sums in every mode: argmin, second cost,
uniqueness product, right-view windows and the sub-pixel divider. The margin
without a second cost is 2047 in four-path jobs, which keeps their
confidence codes, and 4095 in eight-path jobs.

Budget of a 1920x32 eight-path job at 192 levels
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - step
     - cycles, about
   * - reverse pass start-up, as the forward one
     - 4,300
   * - 16 rows of 1920 pixels per lane at 6 cycles
     - + 184,320
   * - window priming, 16 rows per lane
     - + 3,200
   * - last record bursts and their responses, clear
     - + 450
   * - forward pass, as a four-path job
     - + 189,200
   * - total
     - 381,500, or 6.21 cycles per pixel

The required figure is at most 6.4 cycles per output pixel. A 1920x1280
frame then takes about 35 ms, below 30 frame pairs per second, while
1920x1080 reaches 30. Eight-path mode is a quality mode at half the rate, and
the 30 frame pairs per second of the block are met in four-path mode.

Synthesis and layout
--------------------

``make synth`` synthesizes every unit on its own with Yosys onto the ASAP7 RVT
cells of the slow corner, with the RAMs tiled onto macros, and then
synthesizes ``cnk_top`` around the units. ABC sees a net into the macros as
one output with a light load, so it leaves small gates driving up to 54 macro
pins. The platform resizer (``repair_design`` in OpenROAD) therefore resizes
and buffers each unit netlist before timing, as the layout flow would before
placement, and changes no logic. OpenSTA then times the linked hierarchy at
2353 ps against ``syn/cnk_top.sdc``, which gives every port its own input or
output delay, maximum and minimum. The fakeram macros come with one typical
corner only, so the macro pins are timed at that corner. The reset is not
timed before placement, and hold is only meaningful after clock tree
synthesis.

.. list-table::
   :header-rows: 1

   * - unit
     - copies
     - standard cells
     - area, um2
     - macros
   * - cnk_dsi
     - 1
     - 419,253
     - 52,957
     - 0
   * - cnk_sgm
     - 1
     - 233,046
     - 581,368
     - 165
   * - cnk_post
     - 1
     - 110,797
     - 20,613
     - 2
   * - cnk_cost
     - 1
     - 86,943
     - 30,541
     - 60
   * - cnk_sel
     - 1
     - 82,097
     - 10,870
     - 0
   * - cnk_wdma
     - 1
     - 56,708
     - 7,682
     - 3
   * - cnk_rect
     - 2
     - 35,471
     - 57,749
     - 16
   * - cnk_csr
     - 1
     - 31,528
     - 3,649
     - 0
   * - cnk_mesh
     - 2
     - 13,771
     - 2,136
     - 6
   * - cnk_rdma
     - 1
     - 12,705
     - 1,623
     - 0
   * - cnk_safe
     - 1
     - 7,777
     - 984
     - 0

The figures are per copy and the area includes the macros. The cell counts and
areas are those of Yosys, before the resizer. In all the engine has 1,139,338
standard cells and 274 macros (689,340 um2 of the 830,056 um2 total). The
worst setup slack is +204 ps, on the chip enable of path buffer macros in
``cnk_sgm``. Its register holds the write enable of one bank, and because the
three upper paths write the same bank in the same cycle, synthesis merges
their three copies into one flop with 64 loads. The worst hold slack before
the clock tree is -9 ps, from an input port straight into a ``cnk_rdma`` flop,
and has no meaning until the clock tree is built.

With ``SYNTH_JOBS=2`` the last ``make synth`` run took 23 min 17 s of wall
time on an 8-core machine that was running two layouts and a CI run at the
same time, and its largest process peaked at 3.2 GB. The gate-level run of
Verification (Gate-level simulation) used the netlists of the run before it,
made before the layout-width changes to cnk_rect, cnk_mesh, cnk_sgm and
cnk_post_fill. That run had 1,140,134 standard cells, with cnk_post at 111,131
and cnk_rect at 35,702, and the same slack figures.

The Yosys mapping of ``make synth`` can use ASAP7 cells that the platform's
configuration excludes, because only the resizer step applies the platform's
list of cells to avoid (``set_dont_use``).

Each unit is also timed alone with ``make timing-<unit>``. The unit is
synthesized with Yosys onto the same slow-corner cells, every RAM stays a black
box whose read data arrives 500 ps after the clock, and OpenSTA times the
netlist at 2353 ps with 500 ps of input and output delay on every port
(``syn/unit.sdc``). The table gives the figures of the RTL as it stands, each from its
own ``make timing-<unit>`` run. The cell counts differ a little from those
above, because here the RAMs are black boxes and are not tiled onto macros.
Path ends are named by the flop output in the flattened netlist unless they
are marked as a port, and two start points are flops whose names synthesis
did not keep. The largest run, ``cnk_dsi``, took 12 minutes on the shared
8-core machine and peaked at 2.3 GB of memory.

.. list-table::
   :header-rows: 1

   * - unit
     - standard cells
     - worst setup slack, ps
     - worst path starts at
     - worst path ends at
   * - cnk_dsi
     - 419,253
     - +474.3
     - port ``i_desc[524]``
     - ``g_leaf[3].u_pe.blend_r[15]``
   * - cnk_sgm
     - 231,249
     - +566.0
     - ``ctrl_p[2]``
     - ``g_path[1].u_path.best_r[441]``
   * - cnk_post
     - 110,478
     - +476.0
     - port ``i_desc[561]``
     - a flop without a name
   * - cnk_cost
     - 86,760
     - +414.8
     - port ``i_desc[551]``
     - ``g_lane[1].u_lane.u_fetch_right.u_queue.entry_r[1][432]``
   * - cnk_sel
     - 82,097
     - +366.2
     - port ``i_desc[548]``
     - ``u_second.u_argmin.stage1_r[158]``
   * - cnk_wdma
     - 56,597
     - +860.7
     - ``g_row[0].u_row.i_map_stride[1]``
     - ``g_row[0].u_row.product_r[27]``
   * - cnk_rect
     - 35,432
     - +981.7
     - a flop without a name
     - a flop without a name
   * - cnk_csr
     - 31,528
     - +336.4
     - ``u_desc_queue.check_slot_r[0]``
     - ``u_desc_queue.u_check.s1_base_end_r[65]``
   * - cnk_mesh
     - 13,756
     - +891.5
     - ``u_send.node_top_r[18]``
     - ``u_send.vert_v_r[20]``
   * - cnk_rdma
     - 12,705
     - +1201.0
     - port ``i_stop_issue``
     - ``g_stream[1].u_stream.o_burst[16]``
   * - cnk_safe
     - 7,777
     - +748.3
     - port ``i_abort_tag[0]``
     - port ``o_stat_entry[128]``

``make pnr BLOCK=<name>`` lays out one block with the OpenROAD flow scripts
on ASAP7, from synthesis to detailed route, in its own run folder under
``build/pnr``. Every block uses the same ORFS configuration
(``syn/pnr/config.mk``) and the same constraints (``syn/pnr/block.sdc``), and
a small table (``syn/pnr/blocks.mk``) gives each block its top module, file
lists, macros and core utilization. The layout is signed off at both corners
of the platform, the slow one (SS, 0.63 V, 100 C) for setup and the fast one
(FF, 0.77 V, 25 C) for hold, with the fakeram macros at their one liberty view
in both. ``syn/pnr/check.py`` then fails the run on a missing report or
figure, any unrouted net, any router violation and any negative setup or hold
slack.

A whole-engine layout is out of reach at 1.14 million cells (``make
synth``), since 60,000 cells already take 18 GB. The layout builds are
therefore made at a reduced image width. ``MAX_WIDTH`` in ``cnk_pkg`` stays
1920 in every other build, and the layout flow sets it to 512 through the
define ``CNK_LAYOUT_MAX_WIDTH``. We
chose 512 because every depth derived from the width is then a power of two
and tiles exactly onto 256-word macros. The line cache of ``cnk_rect`` becomes
40 ``fakeram7_256x32`` (four banks of 512 words by 156 bits), and the path
buffer of one upper path becomes 18 ``fakeram7_256x256`` with two
``fakeram7_256x32`` for its row minimum. At 640 or 320 the depths are not
powers of two, the tiling rule picks ``fakeram7_128x64``, and one path buffer
would need 165 macros. The width changes the RAM depths and a few address
widths, and almost nothing else, so a smaller width would not make a block
much smaller. ``make lint`` and ``make elab`` check the whole engine at 1920
and again at the layout width, so a unit that does not build at 512 is caught
there and not in the layout flow. Only ``cnk_mesh`` and ``cnk_rect`` are also
simulated at 512 (``make test-layout``).

The macros are placed by ``syn/pnr/macro_place.tcl`` in one of two styles,
chosen per block in ``syn/pnr/blocks.mk``. By default they stand in rows
along the bottom and top edges of the core, 6 um apart so that the pins on
each macro's left edge can escape, and the standard cells fill the band
between the rows. A fakeram7_256x256 has 525 signal pins on that edge, more
than the vertical tracks of M3, M5 and M7 in a 6 um gap (about 385), and the
global route of ``sgm_pbuf`` in rows did not clear its overflow with gaps of
6 or 12 um (Layout runs). ``sgm_pbuf`` therefore uses the ``columns`` style.
Its macros stand in four columns in facing pairs, 4 um apart
(``sgm_pbuf_MACRO_GAP``). The left column of a pair is mirrored, so the pin
edges of both columns face the band of standard cells between them and every
pin leaves on its own horizontal track. The core is 1.6 times as high as it
is wide (``sgm_pbuf_ASPECT_RATIO``), at 40% utilization. With this floorplan
the global route of ``sgm_pbuf`` clears its overflow (Layout runs). Its clock
tree is built without sink clustering and around the macros
(``sgm_pbuf_CTS_ARGS``), because with the flow's clustering the tree of the
20 macro clock pins did not get past its k-means step, and with wider macro
clusters a buffer of the register tree landed on the seam between two
back-to-back macro columns, where it could not be legalized.

We place the macros with a script because the flow's own macro placer, in an
earlier ``make pnr BLOCK=rect`` run, worked for more than 15 minutes on the 40
line cache macros without a result and was stopped. The script takes seconds
and gives a predictable floorplan.

Port delays follow where a block sits in the engine. A port between two units
splits the cycle after the 50 ps uncertainty evenly, 1151.5 ps on each side,
so the neighbour keeps the same share as the block. The AXI4 and APB4 ports
leave the SoC 700 ps, as in ``make synth``. In the engine every unit sits on
one balanced clock tree, so the neighbour's flops see the same insertion
delay as the block's own. Port delays are therefore counted from the clock
pin of one of the block's flops (``-reference_pin``), which moves with the
block's propagated tree at each corner. An input between two units arrives
1151.5 ps after that pin's clock for setup and 50 ps after it for hold (the
neighbour's fastest clock-to-output), and an output must arrive 1151.5 ps
before the next edge at that pin and must not change before the edge itself.
Before clock tree synthesis the pin sits on the ideal clock. The reset is
synchronous and is timed like any other input, because the first timing
repair that can touch it runs after placement has buffered its tree. The
clock uncertainty is 50 ps for setup and 20 ps for hold. A hold check
compares two edges of the same cycle, so cycle jitter does not enter it, and
with the setup figure for hold the first ``cnk_rect`` layout placed about
7,000 hold buffers, most of them between flops on the same clock leaf.

The port delays were first counted from the ideal edge, with 400 ps added to
each input delay and taken from each output delay for the block's tree at
the slow corner, and 200 ps for hold. The ``rect`` layout in the table was
made that way, with a tree of about 460 ps at the slow corner. The tree of
``sgm_pbuf`` grows to about 700 ps there (eight buffer levels, balanced
against its 20 macros). In its first run the hold repair after clock tree
synthesis found 3,669 endpoints, most of them path buffer inputs that go
straight into a flop or macro pin, with -478 ps at worst, and stopped at its
buffer limit after 11,256 hold buffers. With the input delays counted from
the reference pin the same placement needed 55 hold buffers. The first
``mesh`` run then failed hold at the fast corner by 26 ps on an output,
because its tree there is 110 ps against the 200 ps that the fixed output
figure assumed for the neighbour, and the output delays moved to the
reference pin as well.

Units above about 60,000 cells are laid out in parts cut at a submodule
boundary. One upper path of ``cnk_sgm`` with its path buffer and minimum tree
came to 61,514 cells in the flow's synthesis at the layout width, in a block
that held that path whole and has since left ``syn/pnr/blocks.mk``, so
``cnk_sgm`` is cut one level lower, into the path buffer (``cnk_sgm_pbuf``,
block ``sgm_pbuf``) and the recurrence (``cnk_sgm_path``, block
``sgm_path``). For the ports of these blocks that come from ``cnk_sgm``
registers, or go to them, the rest of ``cnk_sgm`` keeps 400 ps, which covers
the clock-to-output, a small mux or compare and a wire across the unit. The ports on the path from the
buffer's read register through the group mux into the recurrence, and those
that carry the request from ``cnk_dsi``, get the even split.

``cnk_cost``, ``cnk_sel`` and ``cnk_post`` are cut at their own submodules.
In the flow's synthesis at the layout width (``make pnr-floorplan`` of the
whole unit, stopped after synthesis) ``cnk_cost`` has 89,574 cells and 60
macros, ``cnk_sel`` 87,084 cells and ``cnk_post`` 122,833 cells and 8
macros. The blocks are:

.. list-table::
   :header-rows: 1

   * - unit
     - blocks
   * - ``cnk_cost``
     - two line buffers (``cnk_cost_linebuf``, block ``cost_linebuf``) and two
       lane generators (``cnk_cost_lane``, block ``cost_lane``)
   * - ``cnk_sel``
     - the group argmin (``cnk_sel_argmin``, ``sel_argmin``), the second pass
       (``cnk_sel_second``, ``sel_second``), the codes and divider
       (``cnk_sel_refine``, ``sel_refine``) and two right-view winner arrays
       (``cnk_sel_rwin``, ``sel_rwin``)
   * - ``cnk_post``
     - two lane input buffers with their left-right check (``cnk_post_fill``,
       ``post_fill``), two emitters with their median (``cnk_post_emit``,
       ``post_emit``) and the shared row array (``cnk_post_rows``,
       ``post_rows``)

A block with two copies is laid out once, with its default parameters, which
are those of lane A or of the left image. What each unit holds in its own
body is in no block: the row limits, the line-buffer phase and the ECC sum of
``cnk_cost``, the group delay line, the merge and the winner taps of
``cnk_sel``, and the four bank trackers, the lane arbiter, the output skid and
the ECC register of ``cnk_post``.

The port classes follow the rule of the ``cnk_sgm`` cut. A port whose other
end is a register in the body of its unit, behind at most a small mux,
compare or add, is local and leaves the body 400 ps. A port that leads to
another block of the same unit, or out of the unit, keeps the even split.
For example, the claim and row of a ``cnk_post_fill`` lane go to the bank
trackers and are local, while its word writes go to ``cnk_post_rows`` and are
split evenly. The valid and ready of the two emitters stay in the even split
too, because the lane arbiter turns one emitter's valid into the other's
ready. Note that a combinational path from an input port straight to an
output port of a block is charged both budgets. The floorplan timing, before
any placement or repair, has such a path as the worst one in five blocks:
from the image height into a read request or a credit (``cost_lane``,
``post_emit``, ``post_fill``), from the row limit into the pixel ready of
``cost_linebuf``, and from the reset into ``o_opix_ready`` of ``wdma``. In
``cost_lane`` the path from ``i_height`` to ``o_right_read`` has -850 ps in
``make pnr-floorplan BLOCK=cost_lane``. In the first four blocks the input is
a descriptor field that holds still for a whole job, and the SDC has no
exception for it yet. The ``wdma`` path starts at the reset, which is timed
like any other input. In the engine the same paths are timed by ``make
synth``. They have not been examined further.

The ``mesh`` block is built at 512 like the other blocks. Its node RAM is
then 32 x 156 bits, still above the 4,096 bits kept in flops, and tiles onto
six ``fakeram7_64x28`` with half of each macro used, because no fakeram shape
is shallower than 64 words. The flow's synthesis (``make pnr-floorplan
BLOCK=mesh``) gives 15,784 standard cells at 512 against 15,702 at 1920. Only
the node address narrows, so the two are nearly equal. ``cnk_wdma`` came to
60,880 cells at 512, just above the size of one run, and is kept whole for
now. Its histogram (``cnk_wdma_hist``) and row assemblers (``cnk_wdma_row``)
are the submodules to cut at if its layout does not fit.

``cnk_dsi`` cannot be cut below 60,000 cells without changes to its RTL, for
two reasons. A lane window (``cnk_dsi_window``, block ``dsi_window``) is a
single module of 67,136 cells, nearly all of it the 20,429 enabled flops of
the right SAD columns and census words. The group selection, the leaf input
registers and the side pipeline are written in the body of ``cnk_dsi``, and
a Yosys synthesis outside the make targets, with the windows and leaves as
black boxes, counts 75,256 cells there. Only the 64 cost leaves
(``cnk_cost_pe``, block ``dsi_pe``, 4,643 cells each) fit as they are. Two
changes would allow the cut. The window can be split into one module for the
196 SAD columns (7,840 flops) and one for the 192 census words (11,904
flops). The group selection and the leaf registers can move into a module
that serves a slice of the leaves, instantiated for each half of the 64,
because a leaf reads only its own census word and five columns. The whole of
``cnk_dsi`` has not been synthesized by the flow at the layout width. At
1920 it has 419,253 cells (``make synth``), far above one layout run.

Layout runs
~~~~~~~~~~~

The README (Layout) holds the table of routed blocks. Its figures are those
that ``syn/pnr/check.py`` reads from the final reports, and the standard cells
include the buffers that the flow adds. The runs use 4 cores (``PNR_CORES``)
unless said otherwise, and their wall time and peak memory are those of the
whole flow as ``/usr/bin/time`` reports them.

``rect`` was the first block to pass ``make pnr``, on an earlier RTL and SDC.
The run placed 1,790 hold buffers. Its detailed router needed six iterations
(9,490 violations after the first, mostly end-of-line keep-out on M2, 1,102
after the second, 665 after the third, none after the sixth) and 2 h 27 min
of the run's 3 h 12 min. It held about 18 GB from the middle of the first
iteration and peaked at 19.4 GB. The fast-corner hold margin was thin
(+7.7 ps). Since that run the line cache address of ``cnk_rect`` was fixed
for the layout width (it placed its half rows 60 words apart at every width,
which at 512 wraps the bank address), the block SDC counts every port delay
from a flop clock pin of the block, and the hold repair of ``rect`` aims at
20 ps (``rect_HOLD_MARGIN``).

The second ``rect`` run, on the RTL and SDC of this release and on 6 cores,
is the one in the README. It placed 92 hold buffers, and global route left
setup at +210 ps. The router took seven iterations (9,513, 981, 559, 17, 2, 2
and 0 violations) and 1 h 4 min of the run's 1 h 36 min. Its memory grew
with the share of the first iteration done, 6.7 GB at a tenth, 12.8 GB at a
fifth, 15.6 GB at three tenths and 18.4 GB at eight tenths, and peaked at
20.0 GB in the second iteration, so no other large job can run beside it. Hold at the fast corner
came out at +19.8 ps.

``mesh`` has had two runs. The first, with the output hold figure of the SDC
of that time, routed cleanly but failed hold at the fast corner by 26.3 ps on
an output. The second, with every port delay counted from a flop clock pin,
routed with no violation and passes setup at both corners and hold at the
slow one. It fails hold at the fast corner by 5.4 ps, from the input
``i_beat[4]`` into the data pin of a node RAM macro, whose clock arrives
16 ps later than that of the reference flop and whose liberty hold time is
50 ps. The flow's hold repair works with no margin. The README row is the
second run.

``sgm_pbuf`` has no layout yet. Its first run stopped in clock tree
synthesis, where the hold repair found 3,669 failing endpoints (-478 ps at
the slow corner) under the fixed input hold figure of the SDC of that time
and reached its buffer limit. The second run took the same placement through
clock tree synthesis with the input delays counted from a flop clock pin (55
hold buffers) and was stopped in global route after 55 minutes and 17 extra
iterations to remove overflow, because the pins on each fakeram7_256x256 edge
do not escape through a 6 um gap. A third run, with the macros in rows 12 um
apart at 40% utilization, passed clock tree synthesis with 1,291 hold buffers
and was stopped in global route after 8 extra iterations with the overflow
not cleared. None of the three reached the detailed router, so we do not
count them as attempts at the block's targets.

The fourth run, on the ``columns`` floorplan, is the first to reach the
detailed router. Its clock tree synthesis with the flow's options stayed in
the k-means step of the macro tree for 22 minutes and was stopped, and the
step was repeated with the options now in ``syn/pnr/blocks.mk`` (25 s, 5,169
hold buffers after it, most of them on macro data inputs, whose clock
arrives about 400 ps after the registers' at the slow corner). Global route
cleared its overflow after 17 extra iterations, with at most 25% of any
layer used, and the repair after it added 846 buffers and 670 more hold
buffers (setup met, hold +0.05 ps). The run used 6 cores. The detailed
router held
19 GB from the first tenth of its first iteration and grew to 24.3 GB, where
the machine ran out of memory and ended it after 44 minutes, at about 85% of
that iteration with 5,573 violations counted at 80%. A short run of the
same step on 3 threads held 18.3 GB at the first tenth as well, so the
router's memory does not come from its thread count, and fewer threads
would not bring the block under 24 GB. In the second ``rect`` run the
router's memory grew with the share of its first iteration done, and the
``sgm_bank`` run below, on a smaller core with large macros, held 12.2 GB, so
the core size rather than the macros seems to set it.

Because the router's memory seems to follow the size of the core, the path
buffer can also be laid out one group bank at a time. Block ``sgm_bank`` is
cnk_ecc_ram with the parameters of one bank at the layout width (512 words of
576 bits in 18 granules, ``sgm_bank_PARAMS``), which the flow passes to the
top module as ``VERILOG_TOP_PARAMS``. Its six fakeram7_256x256 stand in one
facing column pair, and its core of 36,280 um2 is about a quarter of that of
``sgm_pbuf`` and below that of ``rect``. The rest of cnk_sgm_pbuf, the
row-minimum RAM and the event counts, is small and stays with the glue of
cnk_sgm.

The first ``sgm_bank`` run, on 4 cores, routed with no violation after five
router iterations (2,840, 270, 143, 4 and 0) in 50 minutes, and the router
held 12.2 GB at most, against 20.0 GB for ``rect``. This supports the core
size as what drives the router's memory. The run met setup at both corners
and hold at the slow one, and failed hold at the fast corner by 4.2 ps, on
the path from the input ``i_wdata`` into the data pin of a macro whose clock
arrives 51 ps after that of the reference flop, with the 50 ps hold time of
the fakeram liberty. It is the path that failed in ``mesh``, and the block
now aims its hold repair at 20 ps (``sgm_bank_HOLD_MARGIN``) as well. Its
figures were 15,149 cells with the 1,717 hold buffers of the repairs after
clock tree synthesis and global route, 51.5% utilization, setup +398.4 ps
and hold +80.6 ps at the slow corner, setup +739.8 ps at the fast one, and
75 minutes in all.

The second run, with the 20 ps margin and on 8 cores, is the one in the
README. Its repairs placed 2,384 hold buffers, and the router took seven
iterations (2,684, 348, 205, 4, 2, 2 and 0 violations) in 30 minutes and
held 13.6 GB at most. It passes every check, but fast-corner hold came out at
+3.0 ps, so the router took about 17 ps of the margin on the macro input
paths. The run took 59 minutes.

``csr``, ``safe`` and ``rdma`` are in the block table and have not been run.
The blocks below have passed synthesis and floorplan only. The figures are
the standard cells and macros of the flow's synthesis and the core area at
the block's utilization, from ``make pnr-floorplan BLOCK=<name>``. The
``sgm_pbuf`` row is of the floorplan with the macros in rows and a square
core. A block with several copies in the engine is laid out once, with the
parameters of lane A or of the left image.

.. list-table::
   :header-rows: 1

   * - block
     - top module
     - copies
     - standard cells
     - macros
     - core, um2
     - floorplan
   * - ``sgm_pbuf``
     - cnk_sgm_pbuf
     - 3
     - 28,000
     - 18 fakeram7_256x256, 2 fakeram7_256x32
     - 136,347 at 40%
     - passed, global route not finished
   * - ``sgm_bank``
     - cnk_ecc_ram, one group bank of cnk_sgm_pbuf
     - 9
     - 10,735
     - 6 fakeram7_256x256
     - 36,280 at 50%
     - passed
   * - ``sgm_path``
     - cnk_sgm_path
     - 4
     - 27,759
     - none
     - 6,934 at 55%
     - passed
   * - ``wdma``
     - cnk_wdma
     - 1
     - 60,880
     - 3 fakeregfile_64x64
     - 16,193 at 55%
     - passed
   * - ``cost_linebuf``
     - cnk_cost_linebuf
     - 2
     - 18,166
     - 30 fakeram7_64x28
     - 11,863 at 40%
     - passed
   * - ``cost_lane``
     - cnk_cost_lane
     - 2
     - 28,215
     - none
     - 7,124 at 55%
     - passed
   * - ``sel_argmin``
     - cnk_sel_argmin
     - 1
     - 5,292
     - none
     - 1,092 at 55%
     - passed
   * - ``sel_second``
     - cnk_sel_second
     - 1
     - 8,634
     - none
     - 1,788 at 55%
     - passed
   * - ``sel_refine``
     - cnk_sel_refine
     - 1
     - 2,608
     - none
     - 694 at 55%
     - passed
   * - ``sel_rwin``
     - cnk_sel_rwin
     - 2
     - 33,860
     - none
     - 8,289 at 55%
     - passed
   * - ``post_fill``
     - cnk_post_fill
     - 2
     - 50,145
     - none
     - 12,410 at 55%
     - passed
   * - ``post_emit``
     - cnk_post_emit
     - 2
     - 8,925
     - none
     - 2,137 at 55%
     - passed
   * - ``post_rows``
     - cnk_post_rows
     - 1
     - 1,975
     - 8 fakeram7_128x64
     - 7,819 at 40%
     - passed
   * - ``dsi_pe``
     - cnk_cost_pe
     - 64
     - 4,643
     - none
     - 1,053 at 55%
     - passed
   * - ``dsi_window``
     - cnk_dsi_window
     - 2
     - 67,136
     - none
     - 20,819 at 55%
     - passed, above one layout run

The requirements name 40,000 cells as the size past which a block is laid
out at reduced size or unit by unit. The cut above follows the size of one
layout run instead, so ``rect`` (41,848 cells as routed), ``post_fill``,
``wdma`` and ``dsi_window`` are above the requirements' figure. This is an
open point of the layout, listed in the README (Known issues).

The fakeram macros have one liberty view, so the layout times them with their
typical figures at both corners. The platform's fast-corner library of simple
cells is a later release than its slow-corner one, and OpenSTA warns that
some arcs of the half adder, XOR and XNOR cells in the former have no match in
the latter (STA-1111). Those arcs may go untimed at the fast corner, which
has not been examined further.

Budget of a 1920x32 job at 192 levels
-------------------------------------

.. list-table::
   :header-rows: 1

   * - step
     - cycles, about
   * - descriptor, mesh rows and first source rows (200-cycle latency)
     - 450
   * - rectified rows 0 to 3 up to column 4, lane A starts
     - 3,350
   * - rectified row 4, lane B starts
     - 4,300
   * - 16 rows of 1920 pixels per lane at 6 cycles
     - + 184,320
   * - tail: median, map and histogram writes and responses
     - + 600
   * - total
     - 189,200, or 3.08 cycles per pixel

Source tree
-----------

.. list-table::
   :header-rows: 1

   * - folder
     - contents
   * - rtl/
     - one folder per unit with its file list, rtl/common for the shared
       leaves, rtl/cnk_top.f for the whole design
   * - dv/tb
     - testbench root, unit benches, top-level testbench, AXI4 memory model,
       APB host and its C glue
   * - dv/model
     - bit-exact reference model, floating-point SGM, scene generator and
       their self-checks
   * - dv/tests
     - test lists, generators, the performance and accuracy reports, scene
       parameters in dv/tests/cases
   * - dv/mutants
     - mutant table, draw script, runner, the reset miter proofs and the
       elaboration check
   * - dv/coverage
     - coverage build configuration, cover point bindings, exclusions and the
       coverage report
   * - doc/
     - specification, architecture, verification plan, design review
   * - syn/
     - elaboration check, unit timing flow, whole-engine synthesis with macro
       tiling and its SDC, and in syn/pnr the layout flow (one ORFS config,
       one SDC, the block table, the macro placement and the report check)
   * - sw/
     - register header and driver
