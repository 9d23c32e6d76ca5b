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

Job controller channels
-----------------------

``jc_in_start`` pulses for one cycle when the ingest stage starts a job, with
``jc_in_job`` (``tcn_job_t``: queue tag, descriptor and derived layout)
valid from that cycle until the next start. It is issued only while
``in_jc_ready`` is high. Ingress keeps its own copy of whatever its pipeline
tail still needs, because the next start can follow ``in_jc_last`` at once.

Ingress pulses ``in_jc_last`` in the cycle where the last beat of the job's
last frame (or the last padded beat) is taken, which frees the ingest stage.
It pulses ``in_jc_written`` with ``in_jc_written_tag`` when every write
request of that job has been handed to the write master, no earlier than the
cycle after the last request handshake. ``in_jc_events`` carries one-cycle
pulses of frame errors, sequence errors and dropped frames, which always
concern the job currently ingesting.

``ow_jc_pending[t]`` is high while any ingress write with tag ``t`` has been
accepted by the write master and has not had its response. The merge of job
``t`` may start once ``in_jc_written`` has been seen for it and
``ow_jc_pending[t]`` is low.

``jc_mg_start`` pulses when the merge stage starts a job, with ``jc_mg_job``
valid from that cycle until the next start. ``ow_jc_done`` pulses once the
last output rectangle and, with statistics on, the last statistics record of
that job have their responses.

``jc_all_halt`` is high during a halt. The masters then issue no new AR or
AW, clients stop offering new bursts, the read master discards returning data
and the write master completes owed W beats with zero strobes. Each unit
raises its ``*_jc_idle`` when it has nothing outstanding. ``jc_all_flush``
pulses once every unit is idle and returns every unit to its reset state,
except for configuration and counters held by the job controller. Errors
arrive as ``*_jc_err_valid`` pulses with a ``tcn_axi_err_t``; stray responses
as ``*_jc_proto_err`` pulses.

Write clients
-------------

A client offers a burst on ``*_ow_req`` (``tcn_wreq_t``: 16-byte aligned
address, beats minus one, tag) only when all its beats are buffered. After the
request handshake the client presents the beats on ``*_ow_dat`` without a gap
until ``last``. The client never offers a burst that crosses a 4 KB boundary
or has more than 16 beats. Ingress is the only external client; output
rectangles and statistics are formed inside the writer.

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
connects the merge's rectangle and pixel channels to the writer
combinationally and its clock gate stays closed. With ``DENOISE`` it takes one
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
     - 8 register files
     - Input row ``r`` is written to buffer ``r mod 8``. A slot reads the
       four buffers of its row's parity, which hold rows ``r - 8`` to
       ``r - 2``, before the same slot overwrites row ``r - 8``.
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
     - 8 rows x 2 lanes x 4096 words, one-port
     - 32 of 2048 x 39
     - Rows 32 to 39 of every tile, read back as rows 0 to 7 of the tile
       below. Rows 0 to 3 hold values (20 bits), and rows 4 to 7, which
       are centers of the next rectangle, also their weight sums (32
       bits).

Every macro has its own registered read and write enables, addresses and
write data, so no net drives more than one macro group. A row carry group is
read in rows 0 to 7 and written in rows 32 to 39 of a tile, so its read and
write never meet in a cycle. Line buffer and threshold writes land 4 and 16
cycles after their slot issues, well before any later slot reads the same
word, since a row has at least nine slots.

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - issue
     - slot counters, merge handshake, read requests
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
job start, while a tile header waits and while any stage holds work.

Estimator ports
---------------

``tcn_motion_est`` sends the fetcher one vector set per tile on
``me_tf_vec`` (reference entry zero) when ``ALIGN`` is set, two tiles ahead
at most, and reads the pyramid through the fetcher on ``me_tf_rd_req`` with
data returned on ``tf_me_rd_dat`` in request order. It searches from window
buffers loaded once per block, loads the next alternate's window into a
second bank while the current search runs, and reuses the last two beats of
each G1 window row for the next tile. Without ``ALIGN`` it issues nothing.

Clock gating
------------

The ingress datapath, the fetcher, the estimator, the merge, the denoiser
and the writer each run behind their own ``tcn_clock_gate``. A gate opens on
the job start, on any valid at the unit's ports and while the unit is busy,
and stays open for 16 cycles after the last activity so that registered
pulses clear. The job controller runs on the ungated clock.

Storage
-------

RAMs sit behind ``tcn_sram_1p`` and ``tcn_sram_1r1w``, whose simulation
models are in ``rtl/lib/sim`` and whose ASAP7 variants, mapping arrays over
4,096 bits to the platform's macros, are in ``rtl/lib/asap7``. Read data
appears one cycle after the read request and is registered before any
arithmetic. Clock gates sit behind ``tcn_clock_gate``.
