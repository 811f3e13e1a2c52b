Chinook-SGM interface specification
====================================

Chinook-SGM computes a disparity map from a rectified stereo pair. Software
writes a job descriptor into the staging registers and pushes it into a
four-deep queue. The engine takes one job at a time, reads the left and right
8-bit images and the two warp meshes from memory, rectifies both images,
matches them with census and SAD costs aggregated along four semi-global paths,
and writes a 16-bit disparity map and a 256-bin histogram back to memory. A
job in eight-path mode adds four more paths through a reverse pass over the
frame, whose result travels through a scratch region in memory (Eight-path
mode). A job in 384-level mode searches 384 disparity levels in two passes, a
coarse pass over half-size images that writes a guide map to the scratch
region and a fine pass that searches 192 of the 384 levels at each pixel
(384-level mode).
Each job ends with exactly one status entry, which carries the job's tag, its
end cause and three CRC-32 signatures.

Everything in this document is visible at the ports or the registers, and the
reference model follows it bit for bit. Widths and codes are also defined in
the SystemVerilog package ``cnk_pkg``.

Ports
-----

There is one clock and one synchronous active-low reset. The APB4 slave and
the AXI4 master run on that clock.

.. list-table::
   :header-rows: 1

   * - port
     - width
     - direction
     - meaning
   * - ``i_clk``
     - 1
     - in
     - clock, 425 MHz target
   * - ``i_rst_n``
     - 1
     - in
     - synchronous reset, active low
   * - ``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``
     - 1 each
     - in
     - APB4 control
   * - ``i_apb_paddr``
     - 12
     - in
     - byte address, bits 1:0 ignored
   * - ``i_apb_pwdata``, ``o_apb_prdata``
     - 32
     - in, out
     - APB4 data
   * - ``i_apb_pstrb``
     - 4
     - in
     - byte strobes, honoured on register fields
   * - ``i_apb_pprot``
     - 3
     - in
     - ignored
   * - ``o_apb_pready``, ``o_apb_pslverr``
     - 1 each
     - out
     - APB4 response
   * - ``o_axi_ar*``
     - ID 4, address 32, len 8
     - out
     - read address: ``arvalid``, ``arid``, ``araddr``, ``arlen``,
       ``arsize``, ``arburst``, ``arlock``, ``arcache``, ``arprot``,
       ``arqos``, with ``i_axi_arready``
   * - ``i_axi_r*``
     - data 128
     - in
     - read data: ``rvalid``, ``rid``, ``rdata``, ``rresp``, ``rlast``,
       with ``o_axi_rready``
   * - ``o_axi_aw*``
     - ID 4, address 32, len 8
     - out
     - write address, same fields as the read address, with
       ``i_axi_awready``
   * - ``o_axi_w*``
     - data 128, strobe 16
     - out
     - write data: ``wvalid``, ``wdata``, ``wstrb``, ``wlast``, with
       ``i_axi_wready``
   * - ``i_axi_b*``
     - ID 4
     - in
     - write response: ``bvalid``, ``bid``, ``bresp``, with
       ``o_axi_bready``
   * - ``o_irq``
     - 1
     - out
     - level interrupt, ``IRQ_STATUS & IRQ_ENABLE`` is not zero

Bus behaviour
~~~~~~~~~~~~~

APB transfers complete with no wait state: ``o_apb_pready`` is high in every
access phase outside reset. ``o_apb_pslverr`` is set only for a push into a
full descriptor queue and for a pop of an empty status queue. Unmapped
addresses read as zero and ignore writes without an error. A write to a
read-only register is ignored.

On AXI every burst is INCR with 16-byte beats (``arsize`` and ``awsize`` 4),
at most 16 beats long, and never crosses a 256-byte boundary. ``arlock`` and
``awlock`` are 0, the cache fields are 0011 and the protection and QoS fields
are 0.

.. list-table::
   :header-rows: 1

   * - ID
     - channel
     - stream
   * - 0
     - read
     - left image
   * - 1
     - read
     - right image
   * - 2
     - read
     - left mesh
   * - 3
     - read
     - right mesh
   * - 4
     - read
     - records of even rows (eight-path mode), guide rows of lane A
       (384-level mode)
   * - 5
     - read
     - records of odd rows (eight-path mode), guide rows of lane B
       (384-level mode)
   * - 0
     - write
     - map and histogram, guide rows (384-level mode)
   * - 1
     - write
     - records (eight-path mode)

Data of one read ID returns in order, so each stream is read in order. A
raised ``arvalid``, ``awvalid`` or ``wvalid`` stays high with stable payload
until its handshake. ``awvalid`` and ``wvalid`` are raised only for a burst
whose data is complete in the engine, so ``wvalid`` stays high from the first
to the last beat of a burst, and W beats may be presented before their AW.
``o_axi_rready`` and ``o_axi_bready`` are high from the second cycle after
reset, because every read is issued only after its consumer has reserved room
for it. At least 24 read bursts can be outstanding, and at
least 24 write bursts, in either mode. ``wstrb`` is always all ones because every write
covers whole beats.

Clock and reset
~~~~~~~~~~~~~~~

While ``i_rst_n`` is low, ``o_apb_pready`` is low, every AXI valid and ready
output is low and no transfer is accepted. Reset returns every register to the
value in the register map, empties both queues and clears the interrupt. RAM
contents are not reset and are never read by a job before that job wrote
them. ``i_apb_psel`` must be low while ``i_rst_n`` is low, and a transfer
whose setup phase is in the first cycle after reset is served normally.

Responses to transactions issued before a reset would be taken as responses
to the next job's requests, because the IDs are fixed. The engine must
therefore be reset either together with its AXI interconnect and memory, or
only while ``STATUS.IDLE`` is set. The safe sequence for an engine reset
alone is: set ``CTRL.STOP``, abort the running job, wait for ``STATUS.IDLE``,
then assert reset.

Register map
------------

All registers are 32 bits wide. Reserved bits read as zero. Access types are
RO (read only), RW (read and write), W1C (write one to clear) and WO (write
only, reads as zero). A write to ``D_PUSH`` or ``S_POP`` is the action
whatever the data. ``ABORT`` acts on a write with its byte strobe 0
asserted, and ``ERR_CLEAR`` and ``ECC_CLEAR`` only on a write with bit 0 set
and that strobe asserted.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x434E4B53
     - block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010002
     - major 31:16, minor 15:0
   * - 0x008
     - ``FEATURES``
     - RO
     - 0x0000007F
     - 0 ``SUBPIX``, 1 ``UNIQUE``, 2 ``LR``, 3 ``MEDIAN``, 4 ``CONF``, 5
       ``EIGHT_PATH``, 6 ``COARSE_FINE``: the descriptor enables the engine
       implements, all seven in this release
   * - 0x00C
     - ``CTRL``
     - RW
     - 0
     - 0 ``STOP``: no further descriptor is taken from the queue
   * - 0x010
     - ``STATUS``
     - RO
     - 0x00000002
     - 0 ``BUSY``, 1 ``IDLE``, 2 ``HALTED``, 6:4 ``DESC_COUNT``, 10:8
       ``STAT_COUNT``, 23:16 ``RUN_TAG``
   * - 0x014
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 ``DONE``, 1 ``ERROR``, 2 ``FATAL``, 3 ``OVERFLOW``, 4 ``ECC``
   * - 0x018
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits as ``IRQ_STATUS``
   * - 0x01C
     - ``ABORT``
     - WO
     -
     - 7:0 tag of the job to abort
   * - 0x020
     - ``ERR_CAUSE``
     - RO
     - 0
     - 3:0 cause, 15:8 tag, 31 ``VALID``
   * - 0x024
     - ``ERR_ADDR``
     - RO
     - 0
     - failing address of the event that set the cause of the logged entry,
       0 when that event is not an error response
   * - 0x028
     - ``ERR_CLEAR``
     - WO
     -
     - bit 0 set clears the error log
   * - 0x040
     - ``D_TAG``
     - RW
     - 0
     - 7:0 tag
   * - 0x044
     - ``D_SIZE``
     - RW
     - 0
     - 10:0 ``WIDTH``, 26:16 ``HEIGHT``
   * - 0x048
     - ``D_DISP``
     - RW
     - 0
     - 7:0 ``DMIN``, 17:16 ``GROUPS`` (1, 2 or 3 groups of 64 levels),
       21:20 ``DEFAULT_START`` (384-level mode)
   * - 0x04C
     - ``D_MODE``
     - RW
     - 0
     - 0 ``SUBPIX_EN``, 1 ``UNIQ_EN``, 2 ``LR_EN``, 3 ``MEDIAN_EN``, 4
       ``CONF_EN``, 5 ``EIGHT_PATH``, 6 ``COARSE_FINE``, 11:8
       ``UNIQ_RATIO``, 13:12
       ``LR_THRESH``, 19:16 ``CONF_SHIFT``
   * - 0x050
     - ``D_COST``
     - RW
     - 0
     - 3:0 ``WC``, 7:4 ``WS``, 11:8 ``SHIFT``
   * - 0x054
     - ``D_P1``
     - RW
     - 0
     - 7:0 ``P1``
   * - 0x058 to 0x064
     - ``D_P2_0`` to ``D_P2_3``
     - RW
     - 0
     - P2 table, entry 4n+b in byte b of ``D_P2_n``
   * - 0x068, 0x06C
     - ``D_LEFT_BASE``, ``D_LEFT_STRIDE``
     - RW
     - 0
     - left image
   * - 0x070, 0x074
     - ``D_RIGHT_BASE``, ``D_RIGHT_STRIDE``
     - RW
     - 0
     - right image
   * - 0x078, 0x07C
     - ``D_LMESH_BASE``, ``D_LMESH_STRIDE``
     - RW
     - 0
     - left mesh
   * - 0x080, 0x084
     - ``D_RMESH_BASE``, ``D_RMESH_STRIDE``
     - RW
     - 0
     - right mesh
   * - 0x088, 0x08C
     - ``D_MAP_BASE``, ``D_MAP_STRIDE``
     - RW
     - 0
     - output map
   * - 0x090
     - ``D_HIST_BASE``
     - RW
     - 0
     - histogram
   * - 0x094
     - ``D_WATCHDOG``
     - RW
     - 0
     - cycle limit of the job
   * - 0x098, 0x09C
     - ``D_SCRATCH_BASE``, ``D_SCRATCH_STRIDE``
     - RW
     - 0
     - record region of eight-path mode, guide region of 384-level mode
   * - 0x0A0
     - ``D_PUSH``
     - WO
     -
     - pushes the staged descriptor
   * - 0x100
     - ``S_WORD``
     - RO
     - 0
     - head of the status queue: 7:0 tag, 11:8 cause, 12 ``CORRUPT``, 13
       ``ABORTED``, 14 ``REC_MISMATCH``, 15 ``EIGHT_PATH``, 16
       ``COARSE_FINE``, 17 ``GUIDE_MISMATCH``, 31 ``VALID``
   * - 0x104
     - ``S_ERR_ADDR``
     - RO
     - 0
     - failing address of the event that set the cause, 0 when that event is
       not an error response
   * - 0x108
     - ``S_CRC_LEFT``
     - RO
     - 0
     - CRC-32 of the rectified left image
   * - 0x10C
     - ``S_CRC_RIGHT``
     - RO
     - 0
     - CRC-32 of the rectified right image
   * - 0x110
     - ``S_CRC_MAP``
     - RO
     - 0
     - folded CRC-32 of the output map
   * - 0x114
     - ``S_CYCLES``
     - RO
     - 0
     - cycle of the status push minus the cycle in which the descriptor was
       taken, 0 for ``BAD_DESC`` and ``NOT_STARTED``
   * - 0x118
     - ``S_POP``
     - WO
     -
     - removes the head of the status queue
   * - 0x200 + 8s
     - ``ECC_CORR_s``
     - RO
     - 0
     - 15:0 corrected single-bit errors of source s, saturating
   * - 0x204 + 8s
     - ``ECC_UNCORR_s``
     - RO
     - 0
     - 15:0 double-bit errors of source s, saturating
   * - 0x280
     - ``ECC_CLEAR``
     - WO
     -
     - bit 0 set clears every ECC counter

The ECC sources are 0 left line cache, 1 right line cache, 2 cost line
buffers, 3 path buffer and row minimum, 4 selection, 5 disparity rows, 6 left
mesh node rows, 7 right mesh node rows, 8 histogram bins and 9 the record
buffers of both lanes (eight-path mode). Sources 0 and 1 also count the
decimator row RAM of their camera (384-level mode). Source 5 also counts the
input queue, the left-right pending queue and the right-view winner ring of
both lanes of the post-processing. A queue word is read once, and a winner is
read once for each left pixel checked against it. After an uncorrectable
pending-queue word a lane passes the rest of its job's pixels without the
left-right check. Source 9 counts the record reads of
both passes, those that feed the decoder in the forward pass and those that
send a record burst to the scratch region in the reverse pass. A record read
with an uncorrectable error goes on with its data bits as read, and the job
gets ``CORRUPT``. The selection
keeps its windows and delay lines in flops and has no RAM, so the counters of
source 4 always read zero. The counters count since reset or the last clear, over all jobs.

Each RAM word is stored as one or more SECDED granules, each with its own
Hsiao code. A read counts one corrected error for every granule with a
single-bit error and one double-bit error for every granule with an error it
cannot correct, so one word can add more than one to a counter. Every read
counts, so an error in a word that is read more than once is counted at each
read (with ``MEDIAN_EN`` set, a disparity row word is read for up to three
output rows). Two
single-bit errors in different granules of a word are both corrected. Granule
g occupies bits 39g to 39g + 38 of a stored word of (39,32) granules, with its
data in the low 32 bits and the check bits above them.

.. list-table::
   :header-rows: 1

   * - source
     - RAM
     - granules per word
   * - 0, 1
     - line cache bank
     - four (39,32)
   * - 0, 1
     - decimator row word, one pair sum (9 bits) and its flag in bit 9
     - one (15,10)
   * - 2
     - cost line buffer slot
     - one (80,72)
   * - 3
     - path buffer bank
     - eighteen (39,32)
   * - 3
     - row minimum, the minimum (9 bits) and the window start in bits 10:9
     - one (16,11)
   * - 5
     - disparity row array (four banks)
     - two (39,32)
   * - 5
     - input queue word, one output pixel (code and disparity), per lane
     - one (22,16)
   * - 5
     - pending queue word, the dint (9 bits) and the check flag in bit 9, per lane
     - one (15,10)
   * - 5
     - winner ring word, the right-view winner's dint (9 bits), per lane
     - one (14,9)
   * - 6, 7
     - mesh node rows, four nodes per word
     - four (39,32)
   * - 8
     - histogram word, bins 4k to 4k + 3 in word k
     - four (39,32)
   * - 9
     - record buffer word, one record
     - four (39,32)

A mesh node word is read twice for each node it holds (once for the row
bounds and once for the positions), for every output row whose top or bottom
node row it belongs to. Every read counts all four granules, including those
of nodes the read does not use, so a single error in a node word can count up
to 512 times in one job (4 nodes, 2 reads, 64 output rows).

A histogram word is read only in a job that has counted a pixel into it.
Such a word is read by the count of each later pixel in that word and once
when the histogram is written. A count skips the read when a pixel counted in
one of the three cycles before has the same word, and takes that pixel's
result instead. A count writes its word back corrected, so a single-bit error
in a histogram word is counted once when the word is next read, and not at
all if an update already in flight rewrites the word first.

``STATUS.BUSY`` is set from a job's start to its status push. ``STATUS.IDLE``
is set when no job is running and no AXI transaction is outstanding or
waiting for its handshake. ``RUN_TAG`` is the tag of the running job or of
the last job. The status registers at 0x100 to 0x114 show the head of the
status queue and read as zero while it is empty.

Interrupts
~~~~~~~~~~

``IRQ_STATUS`` bits are set by events and cleared by writing one. ``DONE`` is
set at every status push, ``ERROR`` at every status push whose cause is not
OK or whose ``CORRUPT`` bit is set, ``FATAL`` when the engine halts on a
drain time-out, ``OVERFLOW`` when an APB access gets ``PSLVERR`` and ``ECC``
at every corrected or uncorrectable RAM error. ``o_irq`` is the OR of the set
bits that are enabled.

Job descriptor
--------------

Writing ``D_PUSH`` copies the staging registers into the descriptor queue as
one entry. The staging registers keep their values, so software writes only
the fields that change. Pushing into a full queue is refused with
``PSLVERR``, sets ``IRQ_STATUS.OVERFLOW`` and leaves the queue unchanged.

.. list-table::
   :header-rows: 1

   * - field
     - meaning
     - limit
   * - ``WIDTH``, ``HEIGHT``
     - size W x H of both source images, both rectified images and the map
     - W a multiple of 16 from 16 to 1920 (512 in the layout build,
       ``CNK_LAYOUT_MAX_WIDTH``), H from 1 to 1280
   * - ``DMIN``, ``GROUPS``
     - disparities d = DMIN + k for k from 0 to R-1, R = 64 x ``GROUPS``
     - ``GROUPS`` 1 to 3, DMIN + R at most 256
   * - ``WC``, ``WS``, ``SHIFT``
     - census weight, SAD weight and shift of the cost blend
     - 4 bits each
   * - ``P1``, P2 table
     - SGM penalties
     - 8 bits each
   * - ``SUBPIX_EN``
     - parabolic sub-pixel refinement
     - needs ``FEATURES.SUBPIX``
   * - ``UNIQ_EN``, ``UNIQ_RATIO``
     - uniqueness test with ratio (16 + ``UNIQ_RATIO``) / 16
     - needs ``FEATURES.UNIQUE``
   * - ``LR_EN``, ``LR_THRESH``
     - left-right check with a tolerance of 0 to 3 pixels
     - needs ``FEATURES.LR``
   * - ``MEDIAN_EN``
     - 3x3 median of the checked map
     - needs ``FEATURES.MEDIAN``
   * - ``CONF_EN``, ``CONF_SHIFT``
     - confidence level of valid pixels
     - needs ``FEATURES.CONF``
   * - bases and strides
     - byte addresses of row 0 and distance between rows
     - multiples of 16
   * - ``D_WATCHDOG``
     - cycles a job may run before it is aborted
     - not zero
   * - ``EIGHT_PATH``
     - eight-path mode (Eight-path mode)
     - needs ``FEATURES.EIGHT_PATH``
   * - ``D_SCRATCH_BASE``, ``D_SCRATCH_STRIDE``
     - byte address of record row 0 and distance between record rows,
       read only in eight-path mode, and of guide row 0 and the distance
       between guide rows in 384-level mode
     - multiples of 256, stride at least 16W (eight-path mode) or W
       (384-level mode)
   * - ``COARSE_FINE``, ``DEFAULT_START``
     - 384-level mode and the window start of a pixel without a valid
       coarse neighbour (384-level mode)
     - needs ``FEATURES.COARSE_FINE``, ``EIGHT_PATH`` clear, ``GROUPS`` 3,
       DMIN even and at most 128 in place of DMIN + R at most 256, W a
       multiple of 32, H even

The descriptor check is made when a descriptor is taken from the queue. It
fails when any limit above is broken, when a stride is smaller than the bytes
of one row (W for the images, 2W for the map, 16 x ceil(NC / 4) for a mesh,
NC defined below), or when a region wraps past the top of the 32-bit address
space (base + stride x (rows - 1) + row bytes above 2^32, and
``D_HIST_BASE`` + 1024 above 2^32). In eight-path mode it also fails when
the scratch region wraps (``D_SCRATCH_BASE`` + ``D_SCRATCH_STRIDE`` x (H -
1) + 16W above 2^32) or overlaps the span of either image, either mesh, the
map or the histogram. The span of a region is the bytes from its base up to
its wrap-check end, and two spans overlap when each starts below the other's
end. In 384-level mode the same wrap and overlap checks apply to the guide
region, whose wrap-check end is ``D_SCRATCH_BASE`` + ``D_SCRATCH_STRIDE`` x
(H / 2 - 1) + W. In four-path mode the scratch fields are not checked. A descriptor that
fails ends its job at once with cause ``BAD_DESC`` and no bus transaction.
Regions other than the scratch region that overlap are not detected, and the
map then written is unspecified, but the job still ends with exactly one
status.

Recommended settings
~~~~~~~~~~~~~~~~~~~~

Software should start from these values, with every feature enabled. They
are the settings of ``make accuracy``, which measures the bad-pixel rate and
the agreement with the floating-point SGM on the synthetic scene set. We chose
the cost blend and the P2 table together from 32 settings measured on the 36
scenes of the target set and confirmed the choice with ``make accuracy``, which
gives 0.99% over the set and 4.57% on ``planes_n8_warp_192``. Each comparison
below changes one value and gives the same two figures, the second in
parentheses (``dv/tests/accuracy.py --set name=value``).

.. list-table::
   :header-rows: 1

   * - field
     - value
     - reason
   * - ``WC``, ``WS``, ``SHIFT``
     - 3, 1, 3
     - On three scenes of the set a true match costs about 6 to 37 and a
       wrong one mostly 40 to 100, so the 255 ceiling is not reached.
       ``WC`` 2 gave 0.99% (4.59%), ``WC`` 4 gave 0.99% (4.61%), ``WS`` 2
       gave 1.18% (5.16%), ``SHIFT`` 2 gave 1.21% (5.22%) and ``SHIFT`` 4
       gave 1.15% (4.93%).
   * - ``P1``
     - 12
     - 8 gave 1.04% (4.70%) and 16 gave 0.97% (4.55%). We take 12 to keep
       ``P1`` below every P2 entry.
   * - P2 table, entries 0 to 15
     - 56 48 42 37 34 31 28 26 24 22 21 20 19 18 17 16
     - Entry i is 336 / (6 + i) rounded, so the penalty is halved at entry
       6 and falls across strong intensity steps, where depth edges are
       likely. The same shape from 64 gave 1.00% (4.58%), from 48 it gave
       0.99% (4.63%), and a flat table of 56 gave 0.99% (4.60%). The fall
       gains little here because on the scene set 75% of the path steps use
       entry 0, 22% entry 1 and 3% entry 2, and no step uses an entry above
       4. The tail of the table is therefore not measured.
   * - ``UNIQ_RATIO``
     - 1
     - The test rejects a pixel whose second cost is within 1/16 of its best.
       2 gave 1.08% (4.89%). 0 disables the test and gave 0.90% (4.28%),
       but it then returns ambiguous matches as valid, while the figure
       counts every rejected pixel as bad and so cannot show that benefit.
   * - ``LR_THRESH``
     - 1
     - 0 gave 5.06% (10.15%), because it rejects the many pixels whose
       right-view winner differs by one, as on a slanted surface. 2 gave
       0.97% (4.56%). We keep 1, the tolerance of the bad-pixel test.
   * - ``CONF_SHIFT``
     - 2
     - Codes 0 to 6 then cover margins up to 27, and 7 every larger margin.
       The confidence code moves no disparity, so ``make accuracy`` does not
       measure it.

The record layout of Eight-path mode was chosen the same way. The record
leaves 109 bits for the four fine deltas (F bits each) and the 24 bin codes
(B bits each). We compared the two splits that fill it, F = 6 with B = 3 and
F = 3 with B = 4, in eight-path mode on the whole scene set, and then floor
against nearest bin rounding. The 4-bit bin table was 0, 4, 6, 8, 12, 16, 24,
32, 48, 64, 96, 128, 192, 256, 384, 512, which keeps the ends of the 3-bit
table and adds half-octave steps. F = 6 gave fewer bad pixels than the finer
bins of B = 4 with either rounding, and nearest rounding gained a little on
every figure while only the encoder's thresholds move. We chose F = 6 and B
= 3 with nearest rounding (Record). The differences are small, and every
layout meets the accuracy limits of eight-path mode with a wide margin. Each
row was measured by ``make accuracy`` in eight-path mode with the layout
shown (``dv/tests/accuracy.py --modes eight --record-layout value``).

.. list-table::
   :header-rows: 1

   * - ``--record-layout``
     - bad pixels, target set
     - ``planes_n8_warp_192``
     - lowest agreement with the float SGM
     - valid share
   * - ``6,3,floor``
     - 0.60%
     - 2.86%
     - 99.88%
     - 99.52%
   * - ``3,4,floor``
     - 0.63%
     - 2.87%
     - 99.92%
     - 99.49%
   * - ``6,3,nearest`` (chosen)
     - 0.56%
     - 2.70%
     - 99.94%
     - 99.55%
   * - ``3,4,nearest``
     - 0.62%
     - 2.82%
     - 99.92%
     - 99.50%

Memory layout
-------------

Image pixel (x, y) is the byte at base + y x stride + x. Mesh node (i, j), for
node rows i from 0 to NR - 1 and node columns j from 0 to NC - 1, is the
32-bit little-endian word at base + i x stride + 4j, with NC = ceil(W / 32) +
1 and NR = ceil(H / 32) + 1. Bits 15:0 hold u and bits 31:16 hold v, each a
two's complement number with 4 fractional bits (1/16 pixel). Node (i, j) gives
the source position of output pixel (32j, 32i). A mesh row is read as ceil(NC
/ 4) whole beats, and the unused nodes of the last beat are ignored.

Map pixel (x, y) is the 16-bit little-endian word at map base + y x map
stride + 2x. Histogram bin b is the 32-bit little-endian word at histogram
base + 4b, for b from 0 to 255.

Each source image, each mesh and the map is accessed exactly once per job in
rows (the images and meshes once per pass in eight-path and 384-level mode). Image rows and
mesh rows are read in increasing row order per stream, except in the reverse
pass of Eight-path mode. Each map row is written in increasing column order,
and up to two map rows can be in progress at once. The histogram is written after the last map burst has
been issued.

Rectification
-------------

Both cameras are rectified the same way with their own mesh. All arithmetic
below is on integers, with ``>>`` an arithmetic shift (floor division by a
power of two).

Position of a pixel
~~~~~~~~~~~~~~~~~~~

For output pixel (x, y) let i = y >> 5, f = y & 31, j = x >> 5 and g = x & 31.
With N(i, j) the u or the v value of a node in 1/16 pixel:

::

   A(j) = N(i, j) x (32 - f) + N(i + 1, j) x f          (1/512 pixel)
   P    = A(j) x (32 - g) + A(j + 1) x g                (1/16384 pixel)
   q    = (P + 512) >> 10                               (1/16 pixel)

u and v are computed separately. The nodes i + 1 and j + 1 always exist. The
result fits in 16 signed bits because it is a convex combination of the node
values. Then ``ui = qu >> 4``, ``au = qu & 15``, ``vi = qv >> 4`` and
``av = qv & 15``.

Outside the image
~~~~~~~~~~~~~~~~~

A position lies outside the image when ui < 0, vi < 0, ui > W - 1, vi > H - 1,
au is not zero and ui = W - 1, or av is not zero and vi = H - 1. Its pixel is
flagged with value 0. A position inside the image uses source rows vi and,
when av is not zero, vi + 1. Its low row is vi and its high row is vi + (av
!= 0).

Line-cache window
~~~~~~~~~~~~~~~~~

The rectifier keeps a window of 64 consecutive source rows starting at a base
row. For output row y, let lo(y) and hi(y) be the lowest low row and the
highest high row over the positions of row y that lie inside the image. If row
y has no such position, lo(y) and hi(y) do not exist. The base before row 0 is
0, and

::

   base(y) = max(base(y - 1), lo(y))   if lo(y) exists
   base(y) = base(y - 1)                otherwise

A position inside the image whose low row is below base(y), or whose high row
is above base(y) + 63, is flagged with value 0. Taking the bounds over
positions inside the image only keeps a mesh whose edge nodes point far
outside from dragging the window away from the rows the rest of the image
needs. The window never moves backwards, and source rows are fetched exactly
once in raster order.

Bilinear sample
~~~~~~~~~~~~~~~

A position inside the window gives

::

   p = ((16 - au)(16 - av) S(ui, vi) + au (16 - av) S(ui + 1, vi)
        + (16 - au) av S(ui, vi + 1) + au av S(ui + 1, vi + 1) + 128) >> 8

where S is the source image. Terms with a zero weight read no pixel. The
rectified images L and R are W x H, each pixel with its value and its flag.

Matching
--------

Coordinates outside the image are clamped to the nearest row or column in
every window below. Flagged pixels take part with value 0.

Census and SAD
~~~~~~~~~~~~~~

The census of pixel (x, y) is 62 bits over the 9x7 window of columns x - 4 to
x + 4 and rows y - 3 to y + 3. Bit b is set when the neighbour is less than
the centre, with b counting the neighbours in raster order (row by row from
the top, left to right) and skipping the centre.

For disparity d at pixel (x, y) of the left image, the right pixel is (x - d,
y). H is the Hamming distance between the census of L at (x, y) and of R at
(x - d, y). SAD is the sum over dy and dx from -2 to 2 of the absolute
difference ``|L(x + dx, y + dy) - R(x - d + dx, y + dy)|``, each coordinate
clamped on its own. The cost is

::

   C(x, y, d) = min(255, (WC x H + WS x SAD) >> SHIFT)

Disparity d is invalid at (x, y) when x - d < 0, when L(x, y) is flagged or
when R(x - d, y) is flagged.

Aggregation
~~~~~~~~~~~

Four paths r run left to right (predecessor (x - 1, y)), up-left (x - 1, y -
1), up (x, y - 1) and up-right (x + 1, y - 1). Let C'(p, k) be C(p, DMIN + k)
for valid disparities and 255 for invalid ones. When the predecessor q of p
lies outside the image, L_r(p, k) = C'(p, k). Otherwise, with m the minimum of
L_r(q, k) over all R values of k,

::

   L_r(p, k) = C'(p, k) + min(L_r(q, k), L_r(q, k - 1) + P1,
                             L_r(q, k + 1) + P1, m + P2_r(p)) - m
   P2_r(p)   = P2[|L(p) - L(q)| >> 4]

where the terms for k - 1 and k + 1 are left out at the ends of the range.
Path costs never exceed 255 + P2 and fit in 9 bits. The sum S(p, k) of the
four paths fits in 11 bits.

Selection and codes
-------------------

Let V be the set of valid k at pixel p. The winner k* is the lowest k in V
with the smallest S(p, k), and the integer disparity is dint = DMIN + k*. The
pixel's code is decided in this order:

1. ``OUTSIDE`` (9) when L(p) is flagged.
2. ``NO_MATCH`` (8) when V is empty.
3. ``UNIQUE`` (10) when ``UNIQ_EN`` is set and a second cost exists with
   16 x second < (16 + ``UNIQ_RATIO``) x S(p, k*). The second cost is the
   smallest S(p, k) over k in V with ``|k - k*| > 1``.
4. ``LR`` (11) when ``LR_EN`` is set and the left-right check fails.
5. Otherwise the pixel is valid and its code is its confidence level.

In eight-path mode S(p, k) is the 12-bit sum of Eight-path mode (Sum and
selection) in every rule of this section and the next ones.

The disparity field is 16 x dint for a valid pixel without sub-pixel
refinement, and 0 for an invalid one. Codes 12 to 15 are never produced.

Sub-pixel refinement
~~~~~~~~~~~~~~~~~~~~

With ``SUBPIX_EN`` set, when k* - 1 and k* + 1 are both in V, let c0, c1 and
c2 be S at k* - 1, k* and k* + 1 and den = c0 + c2 - 2 c1. The offset is 0 if
den is 0 and otherwise

::

   off = floor((16 (c0 - c2) + den) / (2 den))

which lies between -8 and 8. The disparity field becomes 16 x dint + off. In
every other case the offset is 0.

Left-right check
~~~~~~~~~~~~~~~~

The right-view winner of right pixel xr in row y is taken over the candidate
pairs (x, k) with x = xr + DMIN + k, x at most W - 1 and k valid at (x, y).
dR(xr) is DMIN plus the lowest k among the candidates with the smallest S(x,
k). A left pixel that is still valid after the uniqueness test fails the check
when ``|dint - dR(x - dint)|`` > ``LR_THRESH``. Its own winner is a candidate, so
dR(x - dint) always exists.

Confidence
~~~~~~~~~~

With ``CONF_EN`` set, the code of a valid pixel is min(7, margin >>
``CONF_SHIFT``), where margin is the second cost of the uniqueness test minus
S(p, k*), or 2047 when no second cost exists (4095 in eight-path mode). Higher codes mean a clearer
minimum. With ``CONF_EN`` clear the code of a valid pixel is 0.

Median
~~~~~~

With ``MEDIAN_EN`` set, every valid pixel takes the median (the fifth of nine
sorted values) of the disparity fields of its 3x3 neighbourhood after the
left-right check, with clamped coordinates. An invalid neighbour counts with
the centre's value. The code is kept. Invalid pixels are not changed.

Output pixel and histogram
~~~~~~~~~~~~~~~~~~~~~~~~~~

A map pixel holds the code in bits 15:12 and the disparity field in bits
11:0. Histogram bin b counts the valid map pixels (code 0 to 7) whose
disparity field shifted right by 4 equals b. In 384-level mode the field is
in 1/8 pixel, so a bin counts two integer disparities.

Signatures
----------

All three signatures use the IEEE 802.3 CRC-32 (reflected polynomial
0xEDB88320, initial value 0xFFFFFFFF, final inversion, bytes taken least
significant bit first). ``S_CRC_LEFT`` and ``S_CRC_RIGHT`` cover the
rectified pixel values of L and R, one byte each, in raster order.
``S_CRC_MAP`` is computed in two steps because two rows are written at once:
the CRC of each map row over its 2W bytes in address order, then the CRC over
these row values, four bytes each, least significant byte first, in row order.
The signatures of a job that did not end with cause OK cover the data
processed until the end and carry no meaning. A job that fails the descriptor
check reports zero signatures.

Jobs and status
---------------

A descriptor is taken from the queue when no job is running, the status queue
has room, ``CTRL.STOP`` is clear and the engine is not halted. The job starts
in the same cycle if its descriptor passes the check, but an abort written in
that cycle does not reach it (Same-cycle rules), and one written in the next
cycle does. It ends when every map
and histogram write has its response and every read that was issued has its
last beat. Reads not issued by then are never issued. Exactly one status entry
is then pushed, and the next descriptor can be taken in the following cycle.
``S_CYCLES`` is the cycle of the status push minus the cycle in which the
descriptor was taken, so it is 0 for a descriptor that fails the check or is
removed as ``NOT_STARTED``.

.. list-table::
   :header-rows: 1

   * - cause
     - value
     - event
   * - ``OK``
     - 0
     - the job completed
   * - ``SLVERR``
     - 1
     - a read beat or write response with SLVERR
   * - ``DECERR``
     - 2
     - a read beat or write response with DECERR
   * - ``WATCHDOG``
     - 3
     - the job ran ``D_WATCHDOG`` cycles without ending
   * - ``BAD_DESC``
     - 4
     - the descriptor check failed
   * - ``ABORT``
     - 5
     - a software abort for the job's tag
   * - ``DRAIN_TIMEOUT``
     - 6
     - the abort drain did not finish within 16,384 cycles
   * - ``NOT_STARTED``
     - 7
     - the job was still queued when the engine halted

The first event of a job sets its cause. For an error response the first
failing address is the address of the failing read beat, or the start
address of the write burst whose response failed. It goes into that job's
status entry, so the address always belongs to the job reported with it. The
error log (``ERR_CAUSE``, ``ERR_ADDR``) holds the first entry with a cause
other than OK that was pushed since reset or the last ``ERR_CLEAR``, with its
tag. A double-bit RAM error does not end the job. It sets ``CORRUPT`` in the
job's status, and the map and histogram of such a job must not be used. A
double-bit error in a mesh node can move the source positions of every output
pixel that uses that node anywhere, also far outside the image, which gives
flagged pixels. The job still writes every map pixel and the histogram and
ends with one status. For a histogram word the wrong count is written back
with a valid code and counting goes on, so the error is reported at most
once. The next job starts from cleared bins.

Abort and errors
~~~~~~~~~~~~~~~~

Writing ``ABORT`` with the running job's tag aborts it, and ``ABORTED`` is set
in its status. An abort whose tag does not match the running job, or that is
written while no job runs, is ignored and has no later effect. Software must
give jobs distinct tags, because an abort always applies to the running job
with that tag. A job counts as running until the cycle of its status push, so
an abort written up to and including that cycle applies to it. If no other
event came first, such an abort wins over the completion and the job ends with
cause ``ABORT``.

Every event except ``BAD_DESC`` and ``NOT_STARTED`` ends the job through the
same drain. No new read or write burst is started after the short delay given
below. Every burst already presented or accepted is completed: each
outstanding read is taken to its last beat and dropped, and each write burst
with a presented or accepted address or data beat is finished with all its
beats and its response. Then the datapath is cleared, the status is pushed and
the next job can start. From the event to the status push takes at most 4,000
cycles with memory latency up to 850 cycles. A second event during the drain
does not change the cause, but a matching abort still sets ``ABORTED``.

The stop takes a few cycles to reach the DMAs, so bursts can still appear on
AR and AW just after the event. A new AR or AW is first presented at most 3
cycles after the event cycle. The one exception is a read burst that was
queued behind an AR still waiting for ``ARREADY``. It is presented in the
cycle after that AR's handshake, however late that is, and no further burst
follows it. The event cycle of each event is given below.

.. list-table::
   :header-rows: 1

   * - event
     - event cycle
   * - read beat with SLVERR or DECERR
     - the R handshake of that beat
   * - write response with SLVERR or DECERR
     - the B handshake
   * - watchdog expiry
     - ``D_WATCHDOG`` cycles after the cycle in which the descriptor was taken
   * - software abort
     - the APB access phase of the ``ABORT`` write

If the drain does not finish within 16,384 cycles, the engine pushes a
``DRAIN_TIMEOUT`` status, sets ``STATUS.HALTED`` and ``IRQ_STATUS.FATAL`` and
starts no further job. Each descriptor that is queued then, or pushed later,
is removed with a ``NOT_STARTED`` status as the status queue has room,
whatever ``CTRL.STOP`` says. Only a reset of the engine together with its AXI
interconnect leaves this state. Read data and write responses that arrive
after the time-out are accepted and taken in the pass of the job that timed
out. They push no status and change no error log or interrupt bit, the ECC
counters count only errors in RAM words that this job wrote, and
``STATUS.IDLE`` is set once nothing is outstanding.

Same-cycle rules
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - requests that meet
     - outcome
   * - ``D_PUSH`` into a full queue while a descriptor is taken
     - refused, the count before the cycle decides
   * - ``S_POP`` of an empty queue while a status is pushed
     - refused, the count before the cycle decides
   * - ``IRQ_STATUS`` write-one-to-clear and a new event on the same bit
     - the bit stays set
   * - ``ERR_CLEAR`` and a new error entry
     - the log holds the new entry
   * - ``ECC_CLEAR`` and a new event
     - the counter holds this cycle's events only
   * - ``ABORT`` and the job's completion
     - the abort wins if it is written by the cycle of the status push
   * - watchdog expiry and the job's completion
     - the watchdog wins if it expires by the cycle of the status push
   * - two events of the running job in one cycle
     - ranked read error, write error, watchdog, abort. The first gives the
       cause and the address, and a matching abort still sets ``ABORTED``
   * - ``ABORT`` and a descriptor being taken with the same tag
     - ignored, the job was not running when the abort was written
   * - a staging write and ``D_PUSH``
     - one APB transfer per cycle, so they never meet
   * - ``CTRL.STOP`` set while a job runs
     - the job completes, no further job starts
   * - an event in the cycle in which the forward or fine pass starts
     - the order is free: the pass may start, and the event ends the job
       with its drain and status as in any other cycle

Eight-path mode
---------------

A job with ``EIGHT_PATH`` set runs the frame twice. The reverse pass scans
the frame bottom to top and right to left and aggregates four more paths,
right, down-right, down and down-left. It writes one 128-bit record per pixel
into the scratch region and writes no map. The forward pass then runs as a
four-path job, reads each pixel's record back, expands it into a reverse sum
for every disparity and adds that to the four-path sum before selection. The
map, the histogram and the three CRC-32 signatures come from the forward pass
only. A job with ``EIGHT_PATH`` clear behaves as described in the sections
above, bit for bit.

Reverse pass
~~~~~~~~~~~~

The reverse pass rectifies both images again, with the same positions,
outside rule and bilinear sample as the forward pass. Only the line-cache
window differs, because it follows the rows in the reverse order. With the
mirrored row number r' = H - 1 - r of source row r, let lo'(y) = H - 1 -
hi(y) and hi'(y) = H - 1 - lo(y) for output row y. The base before row H - 1
is 0, and going from row H - 1 down to row 0

::

   base'(y) = max(base'(y + 1), lo'(y))   if lo'(y) exists
   base'(y) = base'(y + 1)                 otherwise

A position inside the image whose mirrored low row H - 1 - vi - (av != 0)
is below base'(y), or whose mirrored high row H - 1 - vi is above base'(y) +
63, is flagged with value 0. For example, with lo(10) = 100 and lo(11) = 95
the forward pass flags the positions of row 11 that use source rows 95 to 99,
and the reverse pass may flag none. The rectified images of the reverse pass
are called L' and R'. Their pixels can differ from L and R only where one of
the two window rules flags a position.

The costs Cb(x, y, d) are those of Matching with L' and R' in place of L and
R, including the invalid rule. The four reverse paths r run right to left
(predecessor (x + 1, y)), down-right (x + 1, y + 1), down (x, y + 1) and
down-left (x - 1, y + 1), with the recurrence of Aggregation, C' taken from
Cb and P2_r(p) = ``P2[|L'(p) - L'(q)| >> 4]``. The first pixel of a path is the
one whose predecessor lies outside the image. Sb(p, k), the sum of the four
reverse paths, fits in 11 bits. Invalid k keep the aggregated value computed
with C' = 255.

Record
~~~~~~

The record of pixel p is built from Sb(p, k) for k from 0 to R - 1. Its
winner kb is the lowest k with the smallest Sb(p, k), over every k. The fine
delta j, for j of -2, -1, +1 and +2, is min(63, Sb(p, kb + j) - Sb(p, kb)),
or 63 when kb + j lies outside 0 to R - 1. Bin b, for b from 0 to 23, covers
k from 8b to 8b + 7 and holds the smallest Sb(p, k) - Sb(p, kb) over the k of
the bin that lie from 0 to R - 1 and outside kb - 2 to kb + 2. Its code is
the c whose T[c] is nearest to that value, the lower c on a tie, with the bin
table

::

   T = 0, 8, 16, 32, 64, 128, 256, 512          (code 0 to 7)

The code is therefore the number of the midpoints 4, 12, 24, 48, 96, 192 and
384 that lie below the value, so a value of 12 gives code 1 and 13 gives
code 2.

A bin with no such k, including every bin at or past R / 8, has code 0. The
record is packed as below, and its unused bits are 0.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 7:0
     - kb
   * - 18:8
     - Sb(p, kb)
   * - 24:19, 30:25, 36:31, 42:37
     - fine deltas for j = -2, -1, +1, +2
   * - 45 + 3b : 43 + 3b
     - code of bin b, b from 0 to 23
   * - 127:115
     - 0

The expanded reverse sum is

::

   E(p, k) = min(2047, Sb(p, kb) + D(k))
   D(k)    = 0                    for k = kb
             fine delta k - kb    for 0 < |k - kb| <= 2
             T[code of bin k >> 3] otherwise

Sum and selection
~~~~~~~~~~~~~~~~~

In the forward pass of an eight-path job the sum of Selection and codes is
the 12-bit S(p, k) = Sf(p, k) + E(p, k), where Sf is the four-path sum of
Aggregation. V, the flags and the ``OUTSIDE`` code come from the forward pass
(L and R). Every rule of Selection and codes, the sub-pixel fit, the
right-view winners, the left-right check, the median and the histogram then
apply unchanged to S. The margin without a second cost is 4095, so with
``CONF_EN`` set a pixel whose every other valid k lies within one of k* has
code 7 for every ``CONF_SHIFT`` up to 9.

Scratch region and record traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Record (x, y) is the 16 bytes at ``D_SCRATCH_BASE`` + y x
``D_SCRATCH_STRIDE`` + 16x, little-endian, so a row is W / 16 aligned bursts
of 16 beats, burst m holding records 16m to 16m + 15. The reverse pass writes
every record exactly once on write ID 1, in whole 16-beat bursts. The order
of the bursts is free. The forward pass reads every record exactly once, the
records of even rows on read ID 4 and of odd rows on read ID 5, each ID in
increasing address order. Bytes of the scratch region outside the records are
never accessed.

Images and meshes are read once per pass. In the reverse pass image rows and
mesh rows are read in decreasing row order per stream, each burst still in
increasing address order.

Passes
~~~~~~

The reverse pass starts when the job starts. It ends when every record write
has its response and every read that was issued in it has its last beat. A
read that was not issued by then is never issued, and the rows it would have
read are read again in the forward pass. The datapath is then cleared, and
the forward pass starts, so no record read is issued before every record
write of the job has its response. The forward pass ends as a four-path job
does, and its end is the end of the job. The watchdog, the error log, the
ECC counters and the record signature run over the whole job, and
``S_CYCLES`` counts both passes.

Every event of Jobs and status and Abort and errors ends an eight-path job
with the same drain and exactly one status, whether it comes in the reverse
pass, between the passes or in the forward pass, and the next job starts as
after a four-path job. An error response on a record read or write is an
error response like any other. ``S_ERR_ADDR`` then holds the address of the
failing record beat, or the start address of the failing record burst.

Record signature
~~~~~~~~~~~~~~~~

For every record, let c be the CRC-32 of Signatures over 20 bytes (the 16
record bytes in address order, then x and y as 16-bit little-endian numbers).
The record signature adds c x c, the 64-bit square of c, into a 64-bit sum
modulo 2^64. The write sum covers
the records as they are written in the reverse pass. The read sum covers
them as they are used in the forward pass, after the record buffer's ECC,
with the coordinates of the pixel that uses them. An eight-path job that
ends with cause ``OK`` and whose two sums differ gets ``REC_MISMATCH`` and
``CORRUPT`` in its status. The sum, unlike an XOR, also changes when two
records trade places or the same bit is flipped in two records, except for
rare values. The square matters for bursts of equal records, which are
common in flat regions. The CRCs of one record at 16 aligned columns form a
coset of a 4-dimensional subspace, and a plain sum over such a coset does
not change when the whole burst moves to another row. Every job with another cause, every four-path job and a job
with an uncorrectable record buffer error (which sets ``CORRUPT``) may have
``REC_MISMATCH`` set or clear, and its map must not be used either way.
``EIGHT_PATH`` in ``S_WORD`` repeats the mode bit of the job's descriptor in
every status, those with cause ``BAD_DESC`` and ``NOT_STARTED`` included.

Performance in eight-path mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An eight-path job takes about twice the cycles of a four-path job of the same
size. The required figure is at most 6.4 cycles per output pixel for a
1920x32 job at 192 levels under the conditions of Performance. At that rate a
1920x1280 frame pair takes about 35 ms, below 30 frame pairs per second,
while 1920x1080 reaches 30. The 30 frame pairs per second of the block are
met in four-path mode.

384-level mode
--------------

A job with ``COARSE_FINE`` set searches 384 disparity levels, d = DMIN + a
for the absolute level a from 0 to 383, by coarse-to-fine search. It runs the
frame twice. The coarse pass matches the rectified images averaged over 2x2
blocks over 192 levels and writes one 16-bit guide pixel per coarse pixel
into the scratch region. The fine pass matches the full-size rectified
images, and each pixel searches three of the six groups of 64 levels, placed
by its guide pixel. The map, the histogram and the three CRC-32 signatures
come from the fine pass only. A job with ``COARSE_FINE`` clear behaves as
described in the sections above, bit for bit.

Levels are counted in groups G = a >> 6 from 0 to 5. Every pixel of the fine
pass has a window start s from 0 to 3 and searches the window of levels 64s
to 64s + 191, the groups s, s + 1 and s + 2. The window start moves in whole
groups, so a path step between two pixels with different windows changes
which levels both pixels have, never the costs of a level.

Coarse pass
~~~~~~~~~~~

Both images are rectified at full size W x H exactly as in a four-path job
(Rectification) and then averaged over 2x2 blocks into coarse images of W / 2
x H / 2. For coarse pixel (X, Y) with the four rectified pixels L(2X + i, 2Y +
j), i and j 0 or 1,

::

   Lc(X, Y) = (L(2X, 2Y) + L(2X + 1, 2Y) + L(2X, 2Y + 1) + L(2X + 1, 2Y + 1) + 2) >> 2

and likewise Rc from R. A coarse pixel is flagged, with value 0, when any of
its four rectified pixels is flagged. For example rectified values 10, 11, 12
and 12 give 11, and 10, 11, 12 and 13 give 12.

The coarse pass then runs Matching, Aggregation and Selection and codes on Lc
and Rc as a job of W / 2 x H / 2 with minimum disparity DMIN / 2, 192 levels
and the descriptor's cost, penalty, ``UNIQ_EN``, ``UNIQ_RATIO``, ``LR_EN``,
``LR_THRESH``, ``CONF_EN`` and ``CONF_SHIFT`` settings. ``SUBPIX_EN`` and
``MEDIAN_EN`` do not apply to it. This gives each coarse pixel an integer
disparity dc = DMIN / 2 + k* and a code, after the left-right check. A coarse
pixel is valid when its code is 0 to 7, and its level in the fine pass is then
a = 2 dc - DMIN = 2k*, an even level from 0 to 382.

Guide rule
~~~~~~~~~~

The window start of coarse pixel (X, Y) is taken over its 3x3 neighbourhood
with clamped coordinates, the window of the median. Let fit(v) = min(3,
max(0, (v >> 6) - 1)), the start whose window is centred nearest to level v,
so fit(127) is 0 and fit(128) is 1.

1. When no pixel of the neighbourhood is valid, s is ``DEFAULT_START``.
2. Otherwise let lo and hi be the lowest and highest level a of the valid
   pixels of the neighbourhood, c = (lo + hi) >> 1 and s1 = fit(c). When lo
   is at least 64 s1 + 16 (or s1 is 0) and hi is at most 64 s1 + 175 (or s1
   is 3), the levels fit in the window of s1 with a margin of 16 levels, and s
   is s1.
3. Otherwise, when the centre pixel (X, Y) is valid, s is fit of its level.
4. Otherwise s is fit(hi), because a near object must not be lost.

For example, valid levels 100 to 140 give c = 120 and s = 0, whose window
0 to 191 holds them with the margin. Levels 60 to 260 do not fit any window,
so the centre's level 250 gives s = fit(250) = 2.

The guide pixel of (X, Y) holds the window start in bits 1:0, zero in bits
3:2, dc in bits 11:4 (zero when the coarse pixel is invalid) and the coarse
pixel's code in bits 15:12, so software can read the coarse result. The code
is the one a map pixel of the coarse job would carry (Selection and codes,
Confidence), so a valid coarse pixel has code 0 when ``CONF_EN`` is clear.

Fine pass
~~~~~~~~~

Pixel (x, y) of the fine pass has the window start s(x, y) in bits 1:0 of
guide pixel (x >> 1, y >> 1) as it is read from the scratch region. Matching
is as in a four-path job for d = DMIN + a, with a in the pixel's window, and
the invalid rule is unchanged: a is invalid when x - DMIN - a < 0, when L(x,
y) is flagged or when R(x - DMIN - a, y) is flagged. C'(p, a) is C(p, DMIN +
a) for valid levels and 255 for invalid ones.

A path's recurrence uses only the levels that its predecessor q searched.
With W(q) the window of q and m the minimum of L_r(q, a) over a in W(q),

::

   L_r(p, a) = C'(p, a) + min(L_r(q, a), L_r(q, a - 1) + P1,
                             L_r(q, a + 1) + P1, m + P2_r(p)) - m

for every a in the window of p, where a term whose level is not in W(q) is
left out of the minimum, not replaced by a value. The term m + P2_r(p) is
always present, so L_r never exceeds 255 + P2. When q lies outside the image,
L_r(p, a) = C'(p, a) as before. The sum S(p, a) of the four paths is defined
for a in the window of p and fits in 11 bits.

Selection and codes, the sub-pixel fit, the left-right check, confidence,
median and histogram apply with the level a in place of k, over the levels of
the pixel's window: V is the set of valid a in the window, a* the lowest a in
V with the smallest S(p, a), dint = DMIN + a* (up to 511), the second cost
the smallest S(p, a) over a in V with ``|a - a*| > 1``, and the sub-pixel fit
needs a* - 1 and a* + 1 in V. The margin without a second cost is 2047. The
right-view winner of right pixel xr takes the candidate pairs (x, a) with x =
xr + DMIN + a, x at most W - 1 and a in V of pixel (x, y), and dR(xr) is DMIN
plus the lowest a among the candidates with the smallest S(x, a). A level
outside the window of (x, y) is never a candidate, because S(x, a) is not
defined there.

The disparity field of the map is in 1/8 pixel in this mode. With off the
sub-pixel offset in 1/16 pixel (0 without refinement) the field is

::

   field = (16 x dint + off + 1) >> 1

so 8 x dint without refinement, and an offset of +1 rounds up to the next
1/8 while -1 leaves 8 x dint. The median works on these fields.

Guide region and traffic
~~~~~~~~~~~~~~~~~~~~~~~~

Guide pixel (X, j) is the 16-bit little-endian word at ``D_SCRATCH_BASE`` + j
x ``D_SCRATCH_STRIDE`` + 2X, for coarse rows j from 0 to H / 2 - 1 and X from
0 to W / 2 - 1, so a guide row is W bytes. The coarse pass writes each guide
row exactly once on write ID 0, in increasing address order, with up to two
rows in progress, in bursts that follow the map rules. It writes no map and
no histogram. The fine pass reads every guide row twice, once for each lane:
lane A works on the even rows 2j and reads guide row j on read ID 4, lane B
on the odd rows 2j + 1 and reads guide row j on read ID 5, each ID in
increasing address order and each row in bursts of at most 16 beats that do
not cross a 256-byte boundary. Bytes of the scratch region outside the guide
rows are never accessed. Images and meshes are read once per pass.

Passes
~~~~~~

The coarse pass starts when the job starts. It ends when every guide write
has its response and every read that was issued in it has its last beat. A
read that was not issued by then is never issued. The datapath is then
cleared and the fine pass starts, so no guide read is issued before every
guide write of the job has its response. The fine pass ends as a four-path
job does, and its end is the end of the job. The watchdog, the error log and
the ECC counters run over the whole job, and ``S_CYCLES`` counts both passes.

Every event of Jobs and status and Abort and errors ends a 384-level job with
the same drain and exactly one status, whether it comes in the coarse pass,
between the passes or in the fine pass, and the next job starts as after a
four-path job. An error response on a guide read or write is an error
response like any other, and ``S_ERR_ADDR`` holds the address of the failing
guide beat or the start address of the failing guide burst.

Guide signature
~~~~~~~~~~~~~~~

A guide beat is the 16 bytes of guide pixels 8n to 8n + 7 of one guide row
j. For every guide beat let c be the CRC-32 of Signatures over 20 bytes: the
16 beat bytes in address order, then 8n and j as 16-bit little-endian
numbers. A signature adds c x c, the 64-bit square of c, into a 64-bit sum
modulo 2^64, as the record signature does. The write sum covers the guide
beats as the coarse pass writes them. Each lane has its own read sum over the
guide beats it receives in the fine pass, with the coordinates of the address
it read. A 384-level job that ends with cause ``OK`` and whose read sum of
lane A or of lane B differs from the write sum gets ``GUIDE_MISMATCH`` and
``CORRUPT`` in its status. With two read sums a damaged beat is found even
when only one lane receives it. Every job with another cause and every job
of another mode may have ``GUIDE_MISMATCH`` set or clear.
``COARSE_FINE`` in ``S_WORD`` repeats the mode bit of the job's descriptor
in every status, those with cause ``BAD_DESC`` and ``NOT_STARTED`` included.

Performance in 384-level mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The coarse pass adds about a quarter of a four-path job to the fine pass.
The required figure is at most 4.2 cycles per output pixel for a 1920x32 job
in 384-level mode under the conditions of Performance, and at least 36 frame
pairs per second at 1920x1280 derived from the 1920x32 and 1920x64 strips.
Four-path and eight-path jobs keep their figures.

Performance
-----------

A pixel takes three cycles of the core at every range, so a W x H job needs
about 3 W H cycles plus start-up and tail. The required figure is at most 3.2
cycles per output pixel for a 1920x32 job at 192 levels, counted from the
first descriptor write to the status push, with 200 cycles of memory latency
and random backpressure, and 30 frame pairs per second at 1920x1280 and 425
MHz.
