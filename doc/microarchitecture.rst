Tacna-HDR microarchitecture
===========================

The block is split into units that talk only through valid-ready channels and
a few pulses from the job controller. Every channel follows the same rule: a
transfer happens in a cycle where valid and ready are both high, and once
valid is high the payload and valid hold until the transfer. Shared types and
sizes live in ``tcn_pkg``.

.. code-block:: text

   s_axis --> tcn_ingress --(write bursts)--------------------------+
                   ^                                                v
   APB <--> tcn_job_ctrl --(job, start, halt, flush)---------> tcn_out_write --> AW/W/B
   irq <--'        ^                                                ^   ^
                   | done, pending, errors                          |   | stats
   AR/R <--> tcn_tile_fetch --(tile, windows)--> tcn_merge --(rect, pixels)--> tcn_denoise
                   ^
                   +-- tcn_motion_est (vectors, pyramid reads)

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Module
     - Role
   * - ``tcn_job_ctrl``
     - APB registers, descriptor staging and validation, layout derivation, the four-entry queue, ingest and merge shadow sets, completion, interrupts, error capture and the halt sequence.
   * - ``tcn_ingress``
     - Stream parsing, exposure match, faults and padding, defect replacement, black level and pedestal, raw packing, the gray pyramid, and the write bursts for all of them.
   * - ``tcn_tile_fetch``
     - Tile sequencing, the AXI read master with its ID pool and reorder buffer, beat-granular reuse of window rows, edge replication, and window delivery to the merge. It also serves the estimator's reads.
   * - ``tcn_merge``
     - Window buffers, exposure scaling, the 3x3 difference, the noise-model weight, clip rules, the double-buffered accumulator, the normalizer and the tile statistics.
   * - ``tcn_motion_est``
     - Coarse-to-fine block matching on the gray pyramid with the 16-lane SAD array, the coarse vector buffers, fallback and hysteresis, and the pyramid reads through the fetcher.
   * - ``tcn_denoise``
     - The spatial denoiser with its row and column carries, window assembly with edge mirrors, the filter pipeline and the shifted output rectangles. A job without ``DENOISE`` passes the merge's channels through with the unit's clock gated.
   * - ``tcn_out_write``
     - The AXI write master with its ID pool, arbitration between ingress, output and statistics, output packing, and per-job write accounting.

Block top
---------

``tcn_hdr_top`` connects the units and holds a few gates between the block
ports and the units, where a port needs a path that no unit can register:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Gate
     - Reason
   * - ``s_axis_tready_o``, ``m_axi_rready_o`` and ``m_axi_bready_o``
     - each is ``rst_ni`` and the unit's ready, which is a flop or a
       constant, so the port is low in reset and high in the first cycle
       after it
   * - curve bank read and write strobes, bank, word and data
     - decoded from the APB inputs, because a bank is read in the setup
       phase and written in the access phase
   * - ``s_apb_prdata_o``
     - selects the writer's bank word or the job controller's register
       data, because a bank word arrives from the RAMs in the access phase

The write strobe takes ``s_apb_pready_o`` and ``s_apb_pslverr_o`` from the job
controller, so a refused bank write changes nothing. The job controller
registers which of the two sources a read returns.

Job controller
--------------

The APB decoder, the registers and the descriptor checker form the glue part
of ``tcn_job_ctrl``, and ``tcn_job_queue`` is a part of its own. Nothing
crosses the queue combinationally. A write of ``CTRL.ABORT`` and the clear
of ``IRQ_STATUS`` are decoded in the setup phase and reach the queue from
registers in the access phase that completes the write, the same cycle as
the write itself. The queue reads a pending cause from ``IRQ_STATUS`` after
that cycle's clear. The registers repeat the queue's push decision from the
checker's result, the queue count, the halted flag and the halt causes of
the same cycle. The access of a push therefore completes in the cycle after
the checker's result, and the queue takes the entry in the cycle of the
result. Job and ingest completions reach the counters, the completion
records and ``IRQ_STATUS`` one cycle after the queue acts on them.

Job controller channels
-----------------------

``jc_in_start`` pulses for one cycle when the ingest stage starts a job, with
``jc_in_job`` (``tcn_job_t``: queue tag, descriptor and derived layout)
valid from that cycle until the next start. It is issued only while
``in_jc_ready`` is high. Ingress keeps its own copy of whatever its pipeline
tail still needs, because the next start can follow ``in_jc_last`` at once.

Ingress pulses ``in_jc_last`` in the cycle after the last beat of the job's
last frame (or the last padded beat) is taken, which frees the ingest stage.
The pulse is registered like the stream events, so a frame error of that
line, also one of a late line without ``tlast``, reaches the job while it is
ingesting. The stream holds ``s_axis_tready_o`` low for the three cycles
after the last beat, and a start issued on the pulse arrives in the last of
them.
``in_jc_ready`` and ``in_jc_idle`` are registered from the state ingress
will have in the next cycle. The idle flags of the defect stage, the packer,
the pyramid builder and the beat buffers enter a cycle late, so
``in_jc_idle`` can rise one cycle after the datapath has emptied.

Ingress pulses ``in_jc_written`` with ``in_jc_written_tag`` when every write
request of that job has been handed to the write master, no earlier than the
cycle after the last request handshake. ``in_jc_events`` carries one-cycle
pulses of frame errors, sequence errors and dropped frames, which always
concern the job currently ingesting.

``ow_jc_pending[t]`` is high while any ingress write with tag ``t`` has been
accepted by the write master and has not had its response. The merge of job
``t`` may start once ``in_jc_written`` has been seen for it and
``ow_jc_pending[t]`` is low.

``jc_mg_start`` pulses when the merge stage starts a job, with ``jc_mg_job``
valid from that cycle until the next start. The fetcher and the estimator
register the pulse and start the job one cycle later. ``ow_jc_done`` pulses
once the last output rectangle and, with statistics on, the last statistics
record of that job have their responses.

``jc_all_halt`` is high during a halt. The masters then issue no new AR or
AW, clients stop offering new bursts, the read master discards returning
data and the write master completes owed W beats with zero strobes. A burst
already offered when the halt starts stays offered until the writer takes
it, and its beats are dropped. The writer takes the halt for its grant from
a register, so from the second cycle of a halt the grant needs no buffer
space. The stream's ready is a flop that also sees the halt a cycle late, so
a ready that is low when the halt starts rises in its second cycle. The
estimator registers the halt, so a read request it offers when the halt
starts can still be taken in that cycle. The read master takes the requests
of each client into a two-entry buffer, keeps such a request there and never
issues it. Each unit raises its ``*_jc_idle`` when it has nothing
outstanding. The idle flags of the ingress, the fetcher, the estimator, the
merge and the denoiser are registered and follow their state by one cycle. ``jc_all_flush`` pulses once the ingress,
the fetcher, the estimator and the writer are idle, and returns every unit
to its reset state, except for configuration and counters held by the job
controller. The merge and the denoiser are not waited for, because they hold
no bus transfer and stall once the fetcher drops their windows. The flush
resets them where they stopped. Errors arrive as ``*_jc_err_valid`` pulses
with a ``tcn_axi_err_t``; stray responses as ``*_jc_proto_err`` pulses.

Write clients
-------------

A client offers a burst on ``*_ow_req`` (``tcn_wreq_t``: 16-byte aligned
address, beats minus one, tag) only when all its beats are buffered. After the
request handshake the client presents the beats on ``*_ow_dat`` without a gap
until ``last``. The client never offers a burst that crosses a 4 KB boundary
or has more than 16 beats. Ingress is the only external client; output
rectangles and statistics are formed inside the writer.

The ingress arbiter takes a burst's request from the packer or the pyramid
builder into a register, and its beats into a two-entry buffer, before the
request is offered to the writer. Its readies toward both sides then come
from flops, and a stream of beats still passes at one per cycle. The builder
reports a frame written once its last beat has entered that buffer, so a
job's ``in_jc_written`` also waits until no pyramid request of that job is
left in the register. The defect stage hands its pixel pairs to the packer
and the builder through a two-entry buffer for the same reason.

Fetch to merge
--------------

For every tile the fetcher sends one ``tcn_tile_t`` on the tile channel and
then, on the window channel, one 36 x 36 window per frame: the reference
first, then the alternates in ascending frame index. A window is 36 rows of 5
beats; beat ``b`` of a row holds columns ``8b`` to ``8b + 7`` of the window
in ``px[0]`` to ``px[7]``, and columns 36 to 39 of the fifth beat are zero.
Window column 0 is frame column ``32 * col - 2 + 2 * dx``, since vectors are kept in half pixels. Every pixel is a stored
12-bit value with edges already replicated. ``last`` marks a window's final
beat and ``frame`` names its frame. The tile header may run ahead of its
windows by any number of tiles that the merge is willing to accept.

Merge to writer
---------------

For every tile the merge sends a ``tcn_rect_t`` (``x = 32 * col``,
``y = 32 * row``, the tile's width and height, ``last`` on the job's last
tile) and then the tile's pixels in raster order, two per beat, with
``last`` on the rectangle's final beat. With ``STATS`` set the merge sends one
``tcn_stats_t`` per tile, after the tile's rectangle header, directly to the
writer. The writer accepts any rectangle of up to 40 x 36 with ``x`` a
multiple of 8 and issues a tile's record only after a rectangle has been
written for it.

``tcn_denoise`` sits between the merge and the writer. Without ``DENOISE`` it
passes the merge's rectangles and pixels to the writer through a two-entry
FIFO on each channel. These FIFOs run on the ungated clock and load only with
a transfer, and the denoiser's clock gate stays closed. With ``DENOISE`` it takes one
tile and emits that tile's shifted rectangle on the same channel types. Its
output beats carry zero weight sums, which the writer does not read.

Spatial denoiser
----------------

The denoiser streams over the input of one rectangle at one pixel pair per
cycle and emits filtered pairs in the rectangle's raster order. Each cycle is
a slot, in which one input pair enters a register window and, once the window
is complete, the center two pairs to the left and four rows up leaves for the
filter. Positions are local to the rectangle. Local row 0 is frame row
``32 k - 8`` and local pair 0 holds frame columns ``32 j - 12`` and
``32 j - 11``, so a full interior tile streams 40 rows of 22 pairs.

.. list-table::
   :header-rows: 1
   :widths: 24 26 50

   * - Local rows or pairs
     - Source
     - Present
   * - rows 0 to 7, pairs 6 to 21
     - row carry
     - from the second tile row on
   * - pairs 0 to 5
     - column carry
     - from the second tile column on
   * - rows 8 on, pairs 6 on
     - merge tile
     - always
   * - 4 rows after the last
     - none, mirrored
     - in the last tile row
   * - 2 pairs after the last
     - none, mirrored
     - in the last tile column

A tile therefore costs ``(h + 8 + 4) x (w / 2 + 6 + 2)`` slots for a tile of
``w x h`` pixels, leaving out the 8 and 6 in the first tile row and column and
the 4 and 2 everywhere but the last. The stream moves from row to row and
from tile to tile without a gap, because the next tile's header is taken and
decoded while the current tile streams. A slot waits only for its merge pixel
or, if it emits, for output space.

Stores
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 22 20 42

   * - Store
     - Shape
     - Macros
     - Use
   * - line buffers
     - 8 x 32 x 64 bits, 1R1W
     - 4 register files
     - Input row ``r`` is written to buffer ``r mod 8``. A slot reads the
       four buffers of its row's parity, which hold rows ``r - 8`` to
       ``r - 2``, before the same slot overwrites row ``r - 8``. Buffers
       ``2k`` and ``2k + 1`` share a 64-word register file, addressed by
       the row parity and the pair.
   * - thresholds
     - 4 x 32 x 30 bits, 1R1W
     - 4 register files
     - ``t`` of both pixels of a pair that will be a center, written from
       row ``r`` and read four rows later with the center row.
   * - column carry
     - 512 x 64 bits, 1R1W
     - 4 register files
     - Pairs 16 to 21 of every input row, written into the half that the
       next tile of the row reads as its pairs 0 to 5. Halves alternate
       with the tile column's parity.
   * - row carry
     - 11 x 4096 words of up to 39 bits, one-port
     - 22 of 2048 x 39
     - Rows 32 to 39 of every tile, read back as rows 0 to 7 of the tile
       below. Rows 0 to 3 hold the values of a pair (40 bits), and rows 4
       to 7, which are centers of the next rectangle, also their weight
       sums (64 bits).

A row carry address holds one pair of each of the eight rows, 416 bits in
all. Each row keeps its low 39 bits in a word of its own, and the bits above
them (1 of a value row, 25 of a center row) are packed in three shared
words. The upper bits of a row are its second lane's top bits.

.. list-table::
   :header-rows: 1
   :widths: 16 16 44 24

   * - Shared word
     - Written in row
     - Bits, high to low
     - Read in rows
   * - row 5
     - 37
     - row 5 (25), row 4 bits 13 to 0 (14)
     - 4 and 5
   * - row 6
     - 38
     - row 6 (25), row 4 bits 24 to 14 (11), rows 2, 1 and 0 (1 each)
     - 0, 1, 2, 4 and 6
   * - row 7
     - 39
     - row 7 (25), row 3 (1)
     - 3 and 7

The one-port macros have no write mask, so a shared word is written once,
together with the last row it holds. Until then the upper bits of rows 32 to
36 wait in a 16 x 29 bit hold in flops, indexed by the pair within the tile,
and rows 37 to 39 read them back as they write the same pair. The old contents of a shared word need not be kept, because the
tile's own reads in rows 0 to 7 have taken them before row 32.

Every macro has its own registered read and write enables, addresses and
write data, so no net drives more than one macro group. A row carry read
reaches its macro one cycle after its slot issues and a write four cycles
after, so the two meet only when the reading slot issues three cycles after
the writing one. The row carry is read in rows 0 to 7 and written in rows 32
to 39 of a tile, so that can happen only between the last rows of one tile
and the first row of the next. No macro written in row 39 is read in row 0,
and row 39 has at least nine slots, so no macro is read and written in one
cycle. Line buffer and threshold writes land 4 and 16 cycles after their
slot issues, well before any later slot reads the same word, since a row has
at least nine slots. A slot reads one parity of the line buffers and so
one word of each of their register files.

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - issue
     - slot counters, merge pixel from a two-entry input FIFO, read requests
   * - read
     - per-macro read registers
   * - return
     - RAM data, input pair selected from the merge, the row carry or the
       column carry
   * - window
     - 5 rows by 5 pairs of values, the center row's weight sums and
       thresholds, and the accepted range ``u - (16 t + 15)`` to
       ``u + 16 t + 15`` of the center
   * - taps
     - mirror selects, 24 range compares per lane, masked taps
   * - sum
     - three stages of adds to the tap sum, and the count
   * - mean
     - ``sum * R25[count]`` as four partial products over three stages
   * - blend
     - ``M - u`` and the strength, ``S * (M - u)``, rounding and clamp

A neighbor is included when its value lies in the center's accepted range,
which is the specification's test ``d <= t``. ``t`` is computed for each
pixel that will be a center as it enters the window, from ``A * cv``,
``var`` and ``H * var``, with a restoring square root that settles two bits
a stage. ``t = -1`` for ``H = 0`` gives an empty range. Each multiply has its
own stage and its operands are registers that load only with valid data.

Emitting slots are issued only while the 16-entry output FIFO has room for
every emitting slot in flight, so nothing after the issue stage stalls. The
window shifts only in rows that emit, while the input pair loads in every
slot for the line buffers, the carries and the thresholds. The line buffers
and thresholds are read only in rows that emit. The clock gate opens on the
job start, while a tile header or a pixel waits and while any stage holds work.

Merge
-----

The merge keeps two reference and two alternate window slots. Beats are
written as they arrive: window row ``r`` goes to row bank ``r mod 6`` of its
kind, at word ``5 * (r div 6) + b`` of the slot's half of the bank, where
``b`` is the beat. The reference and the alternates have separate banks
because a pass reads both in every cycle.

A fetch sequencer takes each tile header, hands it on to the pass sequencer
through a two-entry FIFO, and walks the tile's passes and rows ahead of the
pass. One fetch step reads word ``w`` of window rows ``y``, ``y + 2`` and
``y + 4``, the tap rows of output row ``y``, from the reference slot and
from the current alternate slot. The three rows always lie in different
banks, so the six reads go out in one cycle. For a tile ``P`` pairs wide a
row is fetched from word 0 to word ``(P - 1) div 4 + 1``. The words enter a
four-entry queue. Pair ``p`` of a row takes its 3x3 taps of both lanes from
the first two entries, which hold words ``p div 4`` and ``p div 4 + 1``, and
registers them for the weight stage. The queue drops one entry after the
fourth pair of each word and two entries after the last pair of a row.

The pass sequencer registers its reads, its items and its take of the tile
header, so the queue sees a read one cycle after the pass decides on it. A
pair is therefore issued when the queue will hold at least two words in the
next cycle, counting the read still in the register and the word arriving in
this one, which keeps one pair per cycle.

The weight stage is 18 cycles deep in each lane and never stalls. It forms
the tap sums and scaled values, then ``d`` and ``V`` with the product
``9 A * M9`` split into two partial products, the 16-bit mantissas of ``d``
and ``V`` from leading-one detectors, the square, the table read and the
two multiplies of the Newton step, ``p1`` and ``p2``, and finally the
rounding shift, saturation and clip rules, one multiply per cycle. The
fetch counts entries that leave in the same cycle as free, so every row of
two or more pairs takes one cycle per pair, and a full tile of an ``N``-frame
job takes ``(N - 1) x 512`` cycles plus at most four. A row of one pair
takes two cycles. A slot is released when its last word has been fetched,
and fetching for the next tile starts once both of its slots are loaded.

Every large array sits in a 1R1W RAM:

.. list-table::
   :header-rows: 1
   :widths: 25 20 15 40

   * - Store
     - Words x bits
     - Instances
     - Use
   * - Window bank
     - 64 x 96
     - 12
     - six row banks each for the reference and the alternate, two slots
       of 30 words per bank, forced to macros
   * - Accumulator
     - 512 x 96
     - 2
     - one per half, the sum and weight sum of both lanes of a pair
   * - Output FIFO
     - 32 x 65
     - 1
     - normalized pairs waiting for the pixel channel, forced to a macro

The accumulator reads a word when its pair leaves the weight stage and
writes it back three cycles later. The newest of the writes still on the
way to the RAM replaces the read data. The drain reads a finished half
only while the output FIFO has room for every read in flight. The next
tile's first pass may write into a half that is still draining, as long as
it stays behind the drain reads. The output FIFO is a ``tcn_fifo_ram`` and
passes one pair per cycle. The statistics take their snapshot of a half one
cycle after its rectangle leaves, and the vectors of the job's alternates are
selected as the tile is captured.

The word queue (four entries of 576 bits), the tap registers, the two
header FIFOs, the statistics sums and the pipeline registers of the weight
stage and the normalizer stay flops. The weight stage's delay lines for the
scaled values are 700 bits per lane with a fixed latency, smaller than a
macro.

Estimator
---------

``tcn_motion_est`` sends the fetcher one vector set per tile on ``me_tf_vec``
(reference entry zero) when ``ALIGN`` is set, two tiles ahead at most, and
reads the pyramid through the fetcher on ``me_tf_rd_req`` with data returned
on ``tf_me_rd_dat`` in request order. Without ``ALIGN`` it issues nothing.

Searches are attached to tiles, which are visited in raster order, and every
tile ends with its own G1 search. The G3 and G2 searches run a block row ahead
of the tiles that use them, so a G2 block finds the G3 vectors below it and to
its right already stored when it reads its seeds, and a tile finds its G2
vector. A search is done only where its block exists.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Tile ``(k, j)``
     - Searches ahead of its G1 search, in order
   * - ``k = 0`` and ``j = 0``
     - G3 block ``(0, 0)``
   * - ``k = 0`` and ``j mod 8 = 0``
     - G3 block ``(0, j / 8 + 1)``
   * - ``k mod 8 = 0`` and ``j mod 8 = 0``
     - G3 block ``(k / 8 + 1, j / 8)``
   * - ``k = 0`` and ``j`` even
     - G2 block ``(0, j / 2)``
   * - ``k`` even and ``j mod 4 = 0``
     - G2 block ``(k / 2 + 1, j / 4)``, for the first ``h`` blocks of the row
   * - ``k`` odd and ``j mod 4 = 0``
     - G2 block ``((k + 1) / 2, h + j / 4)``

``h`` is half the number of G2 blocks in a row, rounded up. One G2 block every
four tiles keeps the estimator within the merge's rate even when every G2
block has three distinct seeds. The first G2 row is searched with the tiles of
the first tile row, which therefore run slower.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Store
     - Contents
   * - G3 vectors
     - four G3 block rows of every frame, block row ``a`` in slot ``a mod 4``,
       in a 256 x 64 RAM (2 register files)
   * - G2 vectors
     - two G2 block rows of every frame, block row ``a`` in slot ``a mod 2``,
       in a 512 x 64 RAM (4 register files)
   * - reference rows
     - two banks of one block, in two 32 x 128 arrays of flops
   * - alternate rows
     - two banks of one window, even and odd rows apart, in two 32 x 320 RAMs
       (5 register files of 64 x 64 each)
   * - kept beats
     - the last two beats of every row of every frame's G1 window and of
       three of its G2 windows, 64 words per frame, in a 512 x 256 RAM
       (16 register files)
   * - left and row-first G1 vectors
     - registers per frame, for the fallback and the hysteresis

A vector word holds the vectors of four neighbouring block columns, and a
vector is written through its own write lane. The estimator reads one vector
per cycle, so two reads never meet in a word. Every estimator RAM is read
without the wrapper's hold register, because its data is registered or
written on in the cycle it arrives.

For each alternate a G2 block reads its three seeds in three cycles, drops a
seed equal to an earlier one and runs one search segment per remaining seed.
Every segment loads its own alternate window. The best candidate carries from
one segment to the next, and the block's vector is stored after the last.
The left block's G2 vector is the fallback read with the first seed. Each
segment tests it against its own window, and its cost, once seen in any
segment, is kept for the hysteresis compare after the last.

The reader keeps the last two beats of every row of a G1 or G2 alternate
window, so that a later window of the same frame that starts at the same level row and one or two
beats further right fetches only the beats it does not hold. A G1 window
takes them from the window of the tile to the left. A G2 window compares
its row and first beat with the three G2 slots of its frame (valid bit, row
and beat, cleared at the job start) and takes the slot that gives the most
beats. It then writes its own last beats over that slot, or over the slot of
its seed index when none matched. Neighbouring G2 blocks in a row mostly
share their seeds, so their windows lie 8 pixels apart at the same rows, and
the block after a G3 block boundary finds its first two seeds swapped, which
the slot match also covers. Rows are counted on the bus, so at least one beat
of every row is still fetched.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Kept words of a frame
     - Rows
     - Window
   * - 0 to 19
     - 20
     - G1
   * - ``20 + 12 s`` to ``31 + 12 s``
     - 12
     - G2 slot ``s`` (0 to 2)

Searches run one at a time, and the window buffers have two banks, so the next
window loads while a search runs. This holds across blocks too, so the next
block's reference and first alternate windows load during the last search of
the block before. The next block's vector reads wait while a search of the
same frame is in flight, because that search may store a vector they read. A
tile's vector set is pushed when its last G1 vector is stored, and the next
tile's first G1 search waits for that push.

The SAD array has 16 lanes and takes one 16-pixel row of a G1 candidate or two
8-pixel rows of a G2 or G3 candidate per cycle. The reference block is held in
two 8-lane halves. A G1 row spans both, and a G2 or G3 row pair shares one
address with the even row in the low half. The alternate window is split into
even and odd rows, so any two adjacent rows are read in the same cycle. The
last two beats of each G1 window row are kept for the next tile's window.

At G2 and G3 a candidate's cost leaves the SAD tree every four cycles. The
candidate compare takes three (partial products, full products, comparison),
so every candidate is compared with the best left by all earlier ones. The
hysteresis compare of G2 and G1 first forms ``SAD_B + MARGIN * n_B`` in two cycles of its
own and then uses the same compare.

Output curve
------------

``tcn_out_curve`` in the writer maps a pixel pair per cycle through the
curve of the job's bank in five stages: the input values, the two points
of each pixel, their difference, the 15 x 12 product, and the rounded sum
with its clamp. A stalled output holds every stage.

Both banks sit in four 1R1W RAMs, each one ``fakeregfile_64x64``:

.. list-table::
   :header-rows: 1
   :widths: 25 20 15 40

   * - Store
     - Words x bits
     - Instances
     - Use
   * - Even points
     - 64 x 56
     - 2
     - ``P[0]`` to ``P[254]`` of both banks, one copy for each pixel of a
       pair, forced to macros
   * - Odd points
     - 64 x 56
     - 2
     - ``P[1]`` to ``P[255]`` of both banks, one copy for each pixel of a
       pair, forced to macros

Register word ``j`` of bank ``b`` (``j`` below 128) sits in lane ``j mod
4`` of word ``32 b + j div 4`` of all four RAMs, its even point in the even
RAMs and its odd point in the odd RAMs, and one write loads it in every
copy. ``P[256]`` of each bank is a register. ``P[seg]`` and ``P[seg + 1]``
are always one even and one odd point, so each pixel of a taken pair
reads one word from its own even RAM and one from its own odd RAM, with
the address formed from the input value. A pixel with ``seg`` 255 takes
``P[256]`` from its register and reads no even word. The RAMs are read
only for a taken pair and for register reads.

The RAMs have no reset. A flag per register word of each bank is cleared
by reset and set by the word's write, and a point whose flag is clear
reads as zero on the register port and in the interpolation, as the
banks' reset value requires. The flags and the ``P[256]`` registers of a
bank are clocked only by the bank's register writes.

The RAMs clear ``READ_HOLD``, so read data is valid only in the cycle
after the read. If the output stalls in that cycle, each pixel keeps its
two points in a hold register, and stage 0 takes them from there when it
moves on.

A register read of a bank is issued in the setup phase to the RAMs of pixel
0, and the read data is formed from their output in the access phase and
kept until the next read. The strobes are decoded in the block top, and the
read data goes to ``s_apb_prdata_o`` through the mux there. Register reads
complete without a wait state, so the register read has priority. A pair
taken in the same cycle reads the points of pixel 1 as usual and those of
pixel 0 in the next cycle, in which the input is not ready and stage 0 waits
while the later stages move on. A register read therefore costs a running
curve job at most one input cycle. Two APB accesses are at least two cycles
apart, so the repeated read never meets another register read.

No RAM word is read and written in the same cycle. The bank is the top
address bit, and a write to a bank that a queued or running job names is
refused, so a register write never reaches the bank that the pixels read.
A halt is the exception, because it empties the queue at once while the
pipeline may still drain. The pixel reads of any cycle in which the job's
bank is written are dropped. The pixels they produce are never written,
because a halt issues no further AW and a burst is offered only once all
its beats are buffered. Register reads and writes never fall in the same
cycle.

Clock gating
------------

The ingress datapath, the fetcher, the estimator, the merge, the denoiser
and the writer each run behind their own ``tcn_clock_gate``. A gate opens on
the job start, on any valid at the unit's ports and while the unit is busy,
and stays open for 16 cycles after the last activity so that registered
pulses clear.

The pyramid builder (``tcn_ingress_pyramid`` with its two filter levels and
three burst writers) has a gate of its own inside ingress, fed from the free
clock. It is open in any cycle with a flush, with a beat offered to the
builder, or with work in the builder: a valid in the quad-sum pipeline or a
filter level, an entry in a writer's data or request buffer, a burst being
handed over, or the frame-written pulse. A beat offered after a long gap
therefore opens the gate in its own cycle and is taken on the next edge, as
it would be on the free clock. Every register of the builder changes only
with a taken beat, a stage valid, a buffer entry or a burst, so the gate can
also close between beats inside a frame. The slot contexts, the line word
and the writers' partial beats hold until the next beat.

The gate needs no hold time. The read flags of the builder's RAM wrappers
clear in the cycle after a read, and the builder always has work in that
cycle. The writers' space flags follow their buffer counts by one cycle,
and cannot change once both counts are zero.

In ingress only the stream parser, the fork flags between the packer and
the pyramid, the pyramid frame list, the job completion flags and the
registered ready and idle toward the job controller run on the free clock.

In the job controller only the APB decoder, the interrupt logic, the queue
control and the halt sequence run on the free clock. The other register
banks have gates of their own, opened only in the cycles that write them:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Bank
     - Gate open
   * - descriptor staging
     - an APB write to a descriptor or frame-block register
   * - queue entry ``t`` (descriptor and layout)
     - the cycle its push is accepted
   * - ingest shadow set
     - the ingest start
   * - merge shadow set
     - the merge start
   * - counters, completion records and the captured error
     - any event they record, or a clear of ``AXI_ERROR``
   * - descriptor checker
     - from the push request until the result

The queue entries and the shadow sets have no write enable apart from their
gate, which opens in the cycle they load. ASAP7 has no enable flop, and an
inner enable would add a hold multiplexer to every bit. The other gated
registers keep their own write enables, and there the gate only removes
clock power. The queue entries stay registers rather than a memory, so the
curve-bank lock reads the bank and curve bits of every entry in the same
cycle, and a staging write right after a push cannot reach the entry it
filled. ``tcn_gated_bank_checker`` asserts that no bank changes in a cycle
after its gate enable was low. It watches the pyramid builder's control
state, pipeline registers and writer flags in the same way.

Storage
-------

RAMs sit behind ``tcn_sram_1p`` and ``tcn_sram_1r1w``, whose simulation
models are in ``rtl/lib/sim`` and whose ASAP7 variants are in
``rtl/lib/asap7``. Read data appears one cycle after the read request and is
registered before any arithmetic. Clock gates sit behind ``tcn_clock_gate``.
The 1R1W wrapper has two parameters beyond its shape:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Parameter
     - Effect
   * - ``LANES``
     - The word is written in lanes of ``WIDTH / LANES`` bits. A lane is
       written only while ``we_i`` and its bit of ``wlane_i`` are both set.
   * - ``READ_HOLD``
     - Set, the read data holds until the next read. Clear, it is valid only
       in the cycle after ``re_i``, and the simulation model drives X in
       every other cycle. Every instance in the design clears it, because
       each user registers the read data in the cycle it arrives.

A 1R1W read of a word that is written in the same cycle, with any lane
enabled, is not allowed, because the register-file macros leave its result
undefined. The simulation model reports every such read as an error naming
the instance, which fails the test, and the bounded proofs of the bus
masters and the rectangle writer, which read the same model, prove it for
their RAMs. The writer's ID address table is read only for a response to an
issued ID, because a stray response can carry the ID being allocated in that
cycle. The one-port model reports an unknown request, and an unknown write
enable or address while requested. Two units merge reads and writes onto a
one-port RAM, the ingress line buffers and the denoiser's row carry. Their
bound checkers assert that a read and a write never meet in a cycle and that
every request reaches the port.

The ASAP7 variants keep an array of up to 4,096 bits in flops, the flow's
limit for inferred memories, unless ``MACRO`` is set. A larger array, or one
with ``MACRO`` set, is tiled from one macro shape in rows and columns. The
shape is the one whose tiling takes the fewest macros, and among equal
counts the least placed area, counted as the LEF outline grown by the 2 um
placement halo. The count comes first because every macro brings its own
power ring, pin access and halo. ``tcn_sram_1p`` chooses among the one-port macros
(``fakeram7_*`` and ``fakeram_*``, no write mask), ``tcn_sram_1r1w`` among
the register files ``fakeregfile_128x64``, ``fakeregfile_64x64`` and
``fakeregfile_32x46``. A unit that never reads and writes in the same cycle
uses ``tcn_sram_1p``. A macro's output is not defined after a write or an
idle cycle, so the one-port wrapper, and the 1R1W wrapper with ``READ_HOLD``
set, keep the last read word in a hold register as wide as the RAM. Each row of
macros has its own clock gate, opened by that row's access (one gate per row
of a one-port array, a write gate and a read gate per row of a register
file), because the macros draw power on every clock edge whatever their
enables.

``tcn_sram_1r1w`` has ``LANES`` write lanes of ``WIDTH / LANES`` bits, each
written only while its bit of ``wlane_i`` and the write enable are set. On
ASAP7 they drive the register files' bit write mask. An array of words
narrower than half a macro word keeps several entries in one word and writes
each through its own lane. The pyramid builder's column accumulators (24
bits, 1,024 at G2 and 256 at G3) are kept two to a word, columns ``c`` and
``c + 2`` together. Adjacent columns are not paired, because the last two
columns of a row can be emitted three cycles apart, the distance from an
accumulator's read to its write, and one column's read would then meet the
other's write in the same word. Columns two apart are emitted at least five
cycles apart. The output curve keeps four 14-bit points in each word, one
per lane. The other register-file arrays of the ingress, the fetcher, the
merge, the denoiser and the writer use more than half of each macro word
and keep one entry per word.

``tcn_fifo`` keeps its entries in flops. ``tcn_fifo_ram`` has the same
ports and cycle behaviour but keeps its entries in a register-file macro
with three output registers. An entry goes straight to the output
registers while the RAM is empty and there is room, so the output is valid
in the cycle after the push, as in ``tcn_fifo``. Otherwise it is written to
the RAM and read back early enough that a stream leaves at one entry per
cycle. The ingress raw and pyramid burst buffers and the merge output FIFO
use it.
