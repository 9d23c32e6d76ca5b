Tacna-HDR interface specification
=================================

Tacna-HDR merges bursts of two to eight 12-bit Bayer frames into one 20-bit
linear frame. Frames arrive on an AXI4-Stream port and are written to memory,
together with a gray pyramid when alignment is wanted. The block then reads
them back tile by tile, merges each tile with noise-adaptive per-pixel weights
and writes the result and per-tile statistics over AXI4. Software programs a
descriptor through APB registers and pushes it into a four-entry queue. Each
job runs through two stages, ingest and merge, and the ingest of one job
overlaps the merge of the previous one.

This document defines what is seen at the ports: signals and handshakes,
registers, the descriptor and its validation, the stream rules, the memory
layout, the arithmetic with every width and rounding, ordering, errors and
reset. It is the reference from which the testbench and the reference model
are written. The internal unit boundaries are described in the
microarchitecture document.

Clock and reset
---------------

The block has one clock, ``clk_i``, and one active-low reset, ``rst_ni``. The
reset is asserted asynchronously and must be released synchronously to
``clk_i`` by the integrator. While ``rst_ni`` is low every valid and ready
output is low, ``irq_o`` is low and no transfer is accepted on any port.

A reset clears the queue, every status bit, counter and captured error, the
descriptor staging registers and every unit. Memory contents are not touched.
The block has no second clock domain, so there is no partial reset.

Because a reset forgets which AXI bursts are outstanding, ``rst_ni`` must be
asserted together with the reset of the AXI interconnect and memory, or only
after an abort has completed (``STATUS.HALTED`` reads 0 and the abort cause is
set). A read or write response whose ID is not outstanding is accepted,
discarded and counted in ``PROTO_ERRORS`` (see `Errors, halt and abort`_).

In the first cycle after ``rst_ni`` rises every port can accept a transfer:
``s_axis_tready_o`` is high, an APB access completes with its normal wait
states, and ``m_axi_rready_o`` and ``m_axi_bready_o`` are high.

Ports
-----

All ports are synchronous to ``clk_i``. AXI, AXI-Stream and APB signals follow
the AMBA specifications; only the rules added here are listed later.

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - Clock, 2.60 ns nominal
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous active-low reset
   * - ``s_axis_tvalid_i``
     - in
     - 1
     - Pixel stream valid
   * - ``s_axis_tready_o``
     - out
     - 1
     - Pixel stream ready
   * - ``s_axis_tdata_i``
     - in
     - 32
     - Two pixels: bits 11:0 even column, bits 27:16 odd column; bits 15:12 and 31:28 ignored
   * - ``s_axis_tuser_i``
     - in
     - 4
     - Bit 0 start of frame, bits 3:1 exposure index (read on the start-of-frame beat)
   * - ``s_axis_tlast_i``
     - in
     - 1
     - End of line
   * - ``s_apb_psel_i``
     - in
     - 1
     - APB select
   * - ``s_apb_penable_i``
     - in
     - 1
     - APB enable
   * - ``s_apb_pwrite_i``
     - in
     - 1
     - APB write
   * - ``s_apb_paddr_i``
     - in
     - 12
     - APB byte address; bits 1:0 are ignored
   * - ``s_apb_pwdata_i``
     - in
     - 32
     - APB write data
   * - ``s_apb_pstrb_i``
     - in
     - 4
     - APB write strobes; a write with any strobe low is refused with PSLVERR
   * - ``s_apb_pprot_i``
     - in
     - 3
     - Ignored
   * - ``s_apb_prdata_o``
     - out
     - 32
     - APB read data
   * - ``s_apb_pready_o``
     - out
     - 1
     - APB ready
   * - ``s_apb_pslverr_o``
     - out
     - 1
     - APB error
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``
   * - ``m_axi_ar*``
     - out
     - 
     - ``arid`` 4, ``araddr`` 40, ``arlen`` 8, ``arsize`` 3, ``arburst`` 2, ``arcache`` 4, ``arprot`` 3, ``arvalid`` 1; ``arready`` 1 in
   * - ``m_axi_r*``
     - in
     - 
     - ``rid`` 4, ``rdata`` 128, ``rresp`` 2, ``rlast`` 1, ``rvalid`` 1; ``rready`` 1 out
   * - ``m_axi_aw*``
     - out
     - 
     - ``awid`` 4, ``awaddr`` 40, ``awlen`` 8, ``awsize`` 3, ``awburst`` 2, ``awcache`` 4, ``awprot`` 3, ``awvalid`` 1; ``awready`` 1 in
   * - ``m_axi_w*``
     - out
     - 
     - ``wdata`` 128, ``wstrb`` 16, ``wlast`` 1, ``wvalid`` 1; ``wready`` 1 in
   * - ``m_axi_b*``
     - in
     - 
     - ``bid`` 4, ``bresp`` 2, ``bvalid`` 1; ``bready`` 1 out

Port names carry the direction suffix ``_i`` or ``_o``, for example
``m_axi_arvalid_o`` and ``m_axi_rdata_i``.

Handshakes
----------

Pixel stream
~~~~~~~~~~~~

A beat is accepted in a cycle where ``s_axis_tvalid_i`` and
``s_axis_tready_o`` are both high. Each beat carries two horizontally adjacent
pixels, even column first. A line therefore has ``width / 2`` beats, and
``s_axis_tlast_i`` marks its last beat. ``s_axis_tuser_i[0]`` marks the first
beat of a frame, and ``s_axis_tuser_i[3:1]`` on that beat carries the
frame's exposure index (zero where the source has none).

The block holds ``s_axis_tready_o`` high except in these cases:

* while it pads a short line or frame (see `Stream faults`_);
* while its write buffer is full because the write master is backpressured;
* for up to three cycles after the last beat of a job, while the next job is
  started;
* at the start of a job whose lines are narrower than those of the previous
  job, until the previous job's last two rows have been corrected, which
  takes at most the time of two of its lines at two pixels per cycle.

Jobs of equal width, as in a video stream, therefore never see the last
case. With no job, or while halted, ready stays high and the data is
discarded.

APB
~~~

Accesses follow APB4. The setup phase is one cycle with ``psel`` high and
``penable`` low; the access phase lasts until ``pready`` is high. Register
reads and writes complete in the first access cycle, with no wait state. A
write of ``CTRL.PUSH`` takes up to 16 wait states while the descriptor is
validated. ``pslverr`` is valid in the cycle where ``pready`` is high. It is
raised for an access to an address not in the register map, for a write with
a strobe low, and for a refused push. A write that is refused changes no
register other than the status it reports.

AXI read master
~~~~~~~~~~~~~~~

Every read is an INCR burst of 16-byte beats (``arsize`` 4, ``arburst`` 1)
with one to sixteen beats, ``arcache`` 4'b0011 and ``arprot`` 0. No burst
crosses a 4 KB boundary. At most sixteen read bursts are outstanding, each
with its own ID, so an ID is never reused before the last beat of its burst
has returned. The interconnect may return bursts in any order and may
interleave beats of different IDs. ``m_axi_rready_o`` is high whenever the
block is out of reset.

AXI write master
~~~~~~~~~~~~~~~~

Every write is an INCR burst of 16-byte beats (``awsize`` 4, ``awburst`` 1)
with one to sixteen beats, ``awcache`` 4'b0011 and ``awprot`` 0. No burst
crosses a 4 KB boundary. At most sixteen write bursts are outstanding, each
with its own ID. W beats are sent in the order of their AW handshakes, never
before the AW handshake of their burst, and the number of W beats of a burst
always equals ``awlen + 1`` with ``wlast`` on the final one. Once the first W
beat of a burst is valid, ``wvalid`` stays high until ``wlast`` is accepted.
``m_axi_bready_o`` is high whenever the block is out of reset.

Register map
------------

All registers are 32 bits wide and little-endian. Unlisted bits read as zero
and ignore writes. Addresses not listed answer with PSLVERR. The C register
header carries the same offsets and fields.

Control and status
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x54434E48
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
   * - 0x008
     - ``CTRL``
     - WO
     - bit 0 ``PUSH``: validate the staged descriptor and queue it; bit 1 ``ABORT``: halt the engine. Reads as zero.
   * - 0x00C
     - ``STATUS``
     - RO
     - 2:0 ``QUEUE_COUNT`` (0 to 4); 4 ``INGEST_BUSY``, the ingest stage holds a job, from its start until the last beat of its last frame is accepted; 5 ``MERGE_BUSY``, the merge stage holds a job, from its start until the job completes; 6 ``HALTED``; 7 ``DRAINING``. A halt clears ``INGEST_BUSY`` and ``MERGE_BUSY``.
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - interrupt causes, see below
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - one enable per cause bit
   * - 0x018
     - ``PUSH_RESULT``
     - RO
     - 3:0 refusal code of the most recent push, 0 when it was accepted
   * - 0x01C
     - ``JOBS_DONE``
     - RO
     - count of completed jobs, wraps
   * - 0x020
     - ``LAST_DONE``
     - RO
     - 15:0 ``JOB_ID`` of the most recent completed job; 16 ``FRAME_ERROR`` and 17 ``SEQUENCE_ERROR`` of that job
   * - 0x024
     - ``FRAMES_DROPPED``
     - RO
     - count of frames dropped at the stream input, wraps
   * - 0x028
     - ``SEQ_ERRORS``
     - RO
     - count of sequence errors, wraps
   * - 0x02C
     - ``AXI_ERRORS``
     - RO
     - count of bursts answered with SLVERR or DECERR (a read burst counts once, however many of its beats fail), wraps
   * - 0x030
     - ``ERR_INFO``
     - RO
     - first captured error: 0 ``VALID``; 1 ``WRITE`` (B channel); 3:2 ``RESP``; 5:4 ``TAG``, the queue entry that held the failing job; 10:8 ``CLIENT``; 31:16 ``JOB_ID``
   * - 0x034
     - ``ERR_ADDR_LO``
     - RO
     - bits 31:0 of the failing burst's address
   * - 0x038
     - ``ERR_ADDR_HI``
     - RO
     - 7:0 bits 39:32 of that address
   * - 0x03C
     - ``PROTO_ERRORS``
     - RO
     - count of responses with an ID that was not outstanding, counted once per R beat and once per B response, wraps
   * - 0x040
     - ``LAST_INGESTED``
     - RO
     - 15:0 ``JOB_ID`` of the most recent job whose ingest completed
   * - 0x044
     - ``FRAME_ERRORS``
     - RO
     - count of frames that had a frame error, wraps

Client codes are 0 ingress, 1 output, 2 statistics, 3 tile window, 4
estimator.

Interrupt causes
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Cause
     - Set when
   * - 0
     - ``JOB_DONE``
     - a job completed: every output and statistics write has its response
   * - 1
     - ``INGEST_DONE``
     - every frame of a job has been received and written, with its responses
   * - 2
     - ``FRAME_ERROR``
     - a frame of a running ingest had a line or frame fault
   * - 3
     - ``SEQUENCE_ERROR``
     - a frame arrived with an unexpected exposure index
   * - 4
     - ``AXI_ERROR``
     - a halt caused by an SLVERR or DECERR has finished
   * - 5
     - ``ABORTED``
     - a halt caused by ``CTRL.ABORT`` has finished
   * - 6
     - ``PUSH_REFUSED``
     - a push was refused
   * - 7
     - ``PROTOCOL_ERROR``
     - a response arrived for an ID that was not outstanding
   * - 8
     - ``FRAME_DROPPED``
     - a frame was dropped at the stream input

A cause that is raised in the same cycle as a write clearing it stays set.
``irq_o`` is registered and rises in the second cycle after the cycle in
which its cause is raised.

Descriptor staging
~~~~~~~~~~~~~~~~~~

The staging registers are read-write and hold their value after a push, so a
job can be pushed again with a few fields changed. Their reset value is zero.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Offset
     - Name
     - Fields
   * - 0x100
     - ``DESC_CTRL``
     - 1:0 ``MODE`` (0 video, 1 burst, 2 bracket); 7:4 ``FRAMES``; 10:8 ``REF_INDEX``; 13:12 ``BAYER``; 16 ``ALIGN``; 17 ``PYRAMID``; 18 ``DEFECT``; 19 ``DENOISE``; 20 ``CURVE``; 21 ``STATS``; 22 ``EXP_MATCH``; 23 ``CURVE_BANK``
   * - 0x104
     - ``DESC_SIZE``
     - 13:0 ``WIDTH``; 28:16 ``HEIGHT``
   * - 0x108
     - ``DESC_JOB_ID``
     - 15:0 ``JOB_ID``, returned in ``LAST_DONE`` and ``LAST_INGESTED``
   * - 0x10C
     - ``DESC_MERGE``
     - 7:0 ``K`` (unsigned Q4.4); 27:16 ``PEDESTAL``
   * - 0x110
     - ``DESC_LEVELS``
     - 11:0 ``CLIP``; 31:16 ``CEILING``
   * - 0x114
     - ``DESC_DEFECT``
     - 11:0 ``THRESHOLD``
   * - 0x118
     - ``DESC_TIMEOUT``
     - 23:0 ``LINE_TIMEOUT`` in cycles, 0 disables
   * - 0x11C
     - ``DESC_DENOISE``
     - 7:0 ``H``, the denoiser's include threshold (unsigned Q4.4)
   * - 0x120 to 0x12C
     - ``DESC_DN_STRENGTH0..3``
     - strength entries ``4 i`` to ``4 i + 3`` of register ``i``, entry ``4 i + k`` in byte ``k`` (unsigned Q0.8)
   * - 0x130
     - ``DESC_IN_BASE_LO``
     - input buffer base, bits 31:0
   * - 0x134
     - ``DESC_IN_BASE_HI``
     - 7:0 input buffer base, bits 39:32
   * - 0x138
     - ``DESC_FRAME_PITCH``
     - bytes between frame regions
   * - 0x140
     - ``DESC_OUT_BASE_LO``
     - output base, bits 31:0
   * - 0x144
     - ``DESC_OUT_BASE_HI``
     - 7:0 output base, bits 39:32
   * - 0x148
     - ``DESC_OUT_STRIDE``
     - 23:0 bytes between output rows
   * - 0x150
     - ``DESC_STATS_BASE_LO``
     - statistics base, bits 31:0
   * - 0x154
     - ``DESC_STATS_BASE_HI``
     - 7:0 statistics base, bits 39:32
   * - 0x158
     - ``DESC_ALIGN``
     - 15:0 ``MARGIN``, the estimator's noise margin (see `Alignment`_)

Each of the eight frames ``f`` has a block of eight registers at
``0x200 + 0x20 * f``.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Offset
     - Name
     - Fields
   * - +0x00
     - ``FRAME_GAIN``
     - 11:0 ``GAIN`` (unsigned Q4.8); 18:16 ``EXP_INDEX``
   * - +0x04
     - ``FRAME_BLACK01``
     - 11:0 black level of channel 0; 27:16 of channel 1
   * - +0x08
     - ``FRAME_BLACK23``
     - 11:0 black level of channel 2; 27:16 of channel 3
   * - +0x0C
     - reserved
     - reads zero, writes ignored
   * - +0x10 to +0x1C
     - ``FRAME_NOISE0..3``
     - per channel: 15:0 ``A`` (unsigned Q8.8); 31:16 ``B`` (unsigned integer)

A channel is a position in the 2x2 Bayer quad, ``c = 2 * (y mod 2) + (x mod
2)`` for the pixel at column ``x`` and row ``y``. ``BAYER`` names the color
at position 0: 0 RGGB, 1 GRBG, 2 GBRG, 3 BGGR. Green therefore sits where
``x + y`` is odd for ``BAYER`` 0 and 3, and where it is even for 1 and 2.

Output curve banks
~~~~~~~~~~~~~~~~~~

Two banks hold the 257 points ``P[0]`` to ``P[256]`` of the output curve.
Both are read-write with a reset value of zero. A halt does not change them.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Offset
     - Name
     - Fields
   * - 0x800 + 4 j (j = 0 to 128)
     - ``CURVE0[j]``
     - 13:0 point ``2 j``; 29:16 point ``2 j + 1``
   * - 0xC00 + 4 j (j = 0 to 128)
     - ``CURVE1[j]``
     - the same for bank 1

Word 128 holds only point 256. Its bits 29:16 read zero and ignore writes.
Addresses from 0xA04 to 0xBFF and from 0xE04 to 0xFFF answer PSLVERR.

A write to bank ``b`` is refused with PSLVERR and changes nothing while a job
that has been pushed and has not completed has ``CURVE`` set and
``CURVE_BANK`` equal to ``b``. Reads always succeed. A push does not check
the contents of the bank, so the bank that a job uses keeps its contents
from the job's push to its completion. Software can load one bank while the
other is in use.

Jobs
----

Push and validation
~~~~~~~~~~~~~~~~~~~

Writing 1 to ``CTRL.PUSH`` validates the staging registers and, when they
pass, copies them with the derived layout into the queue tail. A refused push
answers PSLVERR, sets ``IRQ_STATUS.PUSH_REFUSED`` and writes its code to
``PUSH_RESULT``; nothing is queued. Checks are made in the order of the table
and the first failing one gives the code. Only the frames below ``FRAMES``
are checked.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - Code
     - Name
     - Refused when
   * - 1
     - ``QUEUE_FULL``
     - four jobs are queued
   * - 2
     - ``HALTED``
     - ``STATUS.HALTED`` is set
   * - 3
     - ``MODE``
     - ``MODE`` is 3, or ``FRAMES`` is outside 2 to 3 for video or 2 to 8 for burst and bracket
   * - 4
     - ``REF_INDEX``
     - ``REF_INDEX`` is not below ``FRAMES``
   * - 5
     - ``SIZE``
     - ``WIDTH`` or ``HEIGHT`` is odd, below 64, or above 8192 or 6144; or, in video mode, above 3840 or 2160
   * - 6
     - ``GAIN``
     - a gain is zero, or a burst job has a gain other than 1.0 (256)
   * - 7
     - ``ALIGNMENT``
     - a base is not a multiple of 256, ``FRAME_PITCH`` is not a multiple of 256, or ``OUT_STRIDE`` is not a multiple of 64 or is below 4 times ``WIDTH`` (2 times with ``CURVE`` set)
   * - 8
     - ``PITCH``
     - ``FRAME_PITCH`` is below the frame region size
   * - 9
     - ``FEATURE``
     - reserved, never returned
   * - 10
     - ``PEDESTAL``
     - ``PEDESTAL`` is above a black level

Software computes ``CEILING``, the gray pyramid's common ceiling, as the
smallest ``((CLIP - black(f, c)) * gain(f)) >> 8`` over the job's frames and
channels. The block uses the value as given.

Queue and stages
~~~~~~~~~~~~~~~~

The queue holds four jobs in push order. A job's entry is freed when the job
completes, and a freed entry is available to a push from the next cycle on.
Each job passes through two stages in order.

Ingest
   The ingest stage takes the oldest job that has not been ingested, loads its
   settings into the ingest shadow registers, and receives the job's frames
   from the stream. A job pushed while the stage is idle takes starts of
   frame from the second cycle after the cycle in which its push completes,
   and a start of frame accepted earlier is dropped. The stage is free for
   the next job as soon as the last beat of the job's last frame is
   accepted. Rows of the finished job that are still in the block's line
   buffers are written with that job's own settings. The job's ingest is
   complete when every write of its frames has its response; ``INGEST_DONE``
   is then raised and ``LAST_INGESTED`` updated.

Merge
   The merge stage takes the oldest job once its ingest is complete and the
   previous job has completed. It loads the merge shadow registers, reads the
   frames back, and writes the merged frame and statistics. The job completes
   when every one of those writes has its response, in the third cycle after
   the cycle in which the last response is taken. In that cycle its entry is
   freed, ``JOB_DONE`` is raised, ``JOBS_DONE`` counts and ``LAST_DONE`` is
   updated, so a register read set up in a later cycle sees all of them
   together, and ``irq_o`` rises two cycles later.

Shadow registers change only when their stage starts a job. Ingest of one job
runs while the previous job merges, so a video stream can keep delivering
frames while each pair or triple is merged.

Stream input
------------

Frames and the exposure match
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ingest stage expects ``FRAMES`` frames of ``HEIGHT`` lines of ``WIDTH``
pixels. Frame ``f`` of the job is written to region ``f`` (see `Memory
layout`_). Data before the first start of frame after reset, and every beat
outside a frame that the stage is receiving, is discarded.

With ``EXP_MATCH`` clear, the first start of frame after the stage starts
begins frame 0, and each following start of frame begins the next frame.

With ``EXP_MATCH`` set, a start of frame whose exposure index equals frame
0's ``EXP_INDEX`` begins frame 0, and other frames are dropped while frame 0 is
awaited. During the job, a start of frame whose index is not the next frame's
``EXP_INDEX`` counts a sequence error. If its index equals frame 0's, it
begins frame 0 again; otherwise the frame is dropped and frame 0 is awaited.
Either way the job's frames restart at frame 0, so exposures are never paired
wrongly. Every dropped frame counts in ``FRAMES_DROPPED``.

A start of frame that arrives while no job is ingesting drops that frame.

Stream faults
~~~~~~~~~~~~~

The first fault of a frame sets the job's frame-error flag, counts the frame
in ``FRAME_ERRORS`` and raises ``FRAME_ERROR``. Later faults of the same frame
add nothing. Missing pixels are supplied as raw value 0, at two pixels per
cycle with ``s_axis_tready_o`` low. The job continues and completes.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Fault
     - Outcome
   * - Line ends early (``tlast`` before ``WIDTH / 2`` beats)
     - the rest of the line is padded
   * - Line ends late (no ``tlast`` on the ``WIDTH / 2``-th beat)
     - the fault is counted at that beat, and later beats are discarded up
       to ``tlast``
   * - Too many lines
     - lines after the ``HEIGHT``-th are discarded up to the next start of frame
   * - Too few lines, ended by a start of frame
     - the frame is padded to ``HEIGHT`` lines before the new frame is taken
   * - Start of frame inside a line
     - the current line and frame are padded, then the new frame begins
   * - No beat for ``LINE_TIMEOUT`` cycles inside an unfinished frame
     - the frame is padded to ``HEIGHT`` lines and the job goes on

A late line is a fault whatever follows it. The last line of a frame without
``tlast`` therefore counts for its own frame, also when the next beat starts a
frame.

The timeout counts the cycles with ``s_axis_tready_o`` high since the frame's
last accepted beat, only while a frame has started and not all its lines have
arrived. It covers a sensor that stops in the last frame of a burst, which no
start of frame would end. Lines beyond ``HEIGHT`` in a job's last frame cannot
be told from data with no job and are discarded without a fault.

The start-of-frame beat that ends a short frame, or that arrives inside a
line, is accepted in the cycle it is offered and kept inside the block while
``s_axis_tready_o`` is low for the padding. The new frame begins with that
beat once the padding is complete, and the rules above for a start of frame
apply to it then.

Pixel processing at ingest
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each raw pixel ``p`` (12 bits) is first checked for an isolated defect when
``DEFECT`` is set. Its neighbors ``N`` are the eight pixels of the same color
nearest to it in a 5x5 window:

* for a green pixel, (x +/- 1, y +/- 1), (x +/- 2, y) and (x, y +/- 2);
* for a red or blue pixel, (x +/- 2, y), (x, y +/- 2) and (x +/- 2, y +/- 2).

A neighbour outside the frame is replaced by the one at the opposite offset
from the pixel, row and column independently: (x - 2, y) by (x + 2, y),
(x - 1, y - 1) by (x + 1, y - 1) when x is 0, by (x - 1, y + 1) when y is 0,
and so on. A border pixel therefore never counts itself. Neighbors are raw values before correction. With
``T = THRESHOLD``, ``p' = max(N)`` when ``p > max(N) + T``, ``p' = min(N)``
when ``p < min(N) - T``, and ``p' = p`` otherwise. With ``DEFECT`` clear,
``p' = p``.

The stored value is ``s = clamp(p' - black(f, c) + PEDESTAL, 0, 4095)``. The
pedestal keeps noise below black from being clipped, so that averaging
shadows stays unbiased. It is removed again in the merge as a signed value.

Gray pyramid
~~~~~~~~~~~~

With ``PYRAMID`` or ``ALIGN`` set the ingest writes three gray levels per
frame, in the same pass. Writing the pyramid without ``ALIGN`` is allowed, and software may
use the levels as thumbnails. With ``G = gain(f)`` and values as unsigned
16-bit integers:

* ``G1[r][c] = clamp(floor((sum4 * G + 512) / 1024), 0, CEILING)``, where
  ``sum4`` is the sum of ``s - PEDESTAL`` over the quad at rows ``2r, 2r+1``
  and columns ``2c, 2c+1`` (a signed value);
* ``G2[r][c] = floor((sum over a, b in -2..2 of w[a] w[b] G1[R(4r+1+a)][C(4c+1+b)] + 128) / 256)``
  with ``w = 1, 4, 6, 4, 1``, where ``R`` and ``C`` clamp an index into the
  level (the edge is replicated);
* ``G3`` is formed from ``G2`` in the same way.

Memory layout
-------------

Let ``W = WIDTH`` and ``H = HEIGHT``, and ``up64(n)`` be ``n`` rounded up to a
multiple of 64. Frame ``f``'s region starts at ``IN_BASE + f * FRAME_PITCH``.

.. list-table::
   :header-rows: 1
   :widths: 14 28 28 30

   * - Level
     - Row stride (bytes)
     - Size (width x height)
     - Offset in the region
   * - raw
     - ``RS = up64(3 W / 2)``
     - ``W x H``
     - 0
   * - G1
     - ``S1 = up64(2 * W1)``
     - ``W1 = W / 2``, ``H1 = H / 2``
     - ``O1 = RS * H``
   * - G2
     - ``S2 = up64(2 * W2)``
     - ``W2 = ceil(W / 8)``, ``H2 = ceil(H / 8)``
     - ``O2 = O1 + S1 * H1``
   * - G3
     - ``S3 = up64(2 * W3)``
     - ``W3 = ceil(W / 32)``, ``H3 = ceil(H / 32)``
     - ``O3 = O2 + S2 * H2``

The region size is ``O3 + S3 * H3`` with ``PYRAMID`` or ``ALIGN`` set and
``RS * H`` otherwise.

Raw rows are packed: the pixel pair at columns ``2m`` and ``2m + 1`` is the
24-bit little-endian word ``s(2m) | s(2m + 1) << 12`` at byte ``3m`` of the
row. Pyramid pixels are 16-bit little-endian words. The bytes between a row's
end and the next row are never written.

Output pixels are 32-bit little-endian words at ``OUT_BASE + y * OUT_STRIDE +
4 x``, with the value in bits 19:0 and zero above. With ``CURVE`` set they are
16-bit little-endian words at ``OUT_BASE + y * OUT_STRIDE + 2 x``, with the
curve output in bits 13:0 and zero above. Statistics are one 32-byte
record per tile at ``STATS_BASE + 32 * t``, where ``t`` is the tile's raster
index.

Buffers of jobs that are in the block at the same time must not overlap, and a
job's output must not overlap its own input. The block does not check this;
an overlap gives undefined memory contents but never a hang or an error
response.

Merge
-----

Tiles
~~~~~

The frame is cut into ``ceil(W / 32)`` by ``ceil(H / 32)`` tiles of 32 x 32
pixels, numbered in raster order. The last column and row of tiles may be
narrower, down to 2 pixels. Each tile is merged from every frame's 36 x 36
window, which is the tile with a 2-pixel halo. Halo pixels outside the frame
take the value of the nearest pixel of the same color: a column ``x < 0``
reads ``x mod 2``, and ``x >= W`` reads ``W - 2 + (x mod 2)``, and likewise
for rows. With ``ALIGN`` clear every window is taken at displacement zero.
With ``ALIGN`` set an alternate's window is displaced by the tile's vector for
that frame (see `Alignment`_) and the reference window stays at zero.

Scaled values
~~~~~~~~~~~~~

Every frame value is brought to the reference exposure:
``v = (s - PEDESTAL) * gain(f)``, a signed 25-bit value with 8 fraction bits.
A pixel is clipped in frame ``f`` when ``s + black(f, c) - PEDESTAL > CLIP``.

Weights
~~~~~~~

For the reference frame ``r`` and each alternate ``f``, at every tile pixel,
the 9 taps are the pixel and its same-color neighbors at offsets of 0 and
+/-2 in each axis, read from the windows. With all values integers and
``>>`` a floor shift:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Quantity
     - Definition
   * - ``D9``
     - sum over the 9 taps of ``v_f - v_r`` (signed)
   * - ``M9``
     - sum over the 9 taps of ``v_r`` (signed)
   * - ``d``
     - ``|D9|``, nine times the mean absolute difference
   * - ``V``
     - ``max(20736, ((9 * A(f, c) * max(M9, 0)) >> 8) + 20736 * B(f, c))``, the variance times ``81 * 256``
   * - ``ev``, ``vm``
     - ``ev = msb(V)`` (14 to 38); ``vm = V >> (ev - 15)``, or ``V << (15 - ev)`` when ``ev < 15``, so ``vm`` has its leading one at bit 15
   * - ``R0``
     - ``RECIP[(vm >> 7) & 255]``, with ``RECIP[i] = floor(2^25 / (513 + 2 i) + 1/2)``, 16 bits
   * - ``g``
     - ``2^31 - vm * R0`` (signed, -2^22 to 2^22)
   * - ``R``
     - ``R0 + ((R0 * g) >> 31)``, an arithmetic shift, so ``R`` approximates ``2^31 / vm`` after one Newton step (16 bits)
   * - ``sd``, ``dm``
     - ``sd = msb(d) - 15`` (signed, -15 to 13); ``dm = d >> sd``, or ``d << -sd`` when ``sd`` is negative, so ``dm`` has its leading one at bit 15
   * - ``q``, ``b``, ``qm``
     - ``q = dm * dm`` (32 bits); ``b`` is bit 31 of ``q``; ``qm = q >> (15 + b)``, with its leading one at bit 15
   * - ``p1``
     - ``(qm * R) >> 16`` (16 bits)
   * - ``p2``
     - ``p1 * K``
   * - ``E``
     - ``2 * sd + b - ev + 11`` (signed, -57 to 24)
   * - ``t``
     - ``p2 << E`` when ``E >= 0``, otherwise ``(p2 + 2^(-E - 1)) >> -E``
   * - ``w``
     - 256 when ``d`` is 0; otherwise ``256 - t`` when ``t < 256``, else 0

``t`` is ``256 * (K / 16) * D^2 / var`` rounded to the nearest integer, where
``D = |D9| / 2304`` and ``var = max(1, A * max(M9, 0) / 589824 + B)`` are the
mean absolute difference and the variance in pixel units. The truncated
mantissas, reciprocal and ``p1`` lower ``t`` by less than 0.00019 of its
value, and the floor in ``V`` and its mantissa raise it by less than 0.0001,
so ``t`` is within 0.55 of that value wherever it is at most 256. ``w`` is
therefore the weight in Q0.8 rounded to the nearest step, except where the
exact value lies within 0.05 of a tie. ``w`` lies in 0 to 256. The clip
rules then apply:

* the reference weight is 256, or 0 where the reference is clipped;
* an alternate that is clipped gets weight 0;
* where the reference is clipped, each unclipped alternate gets 256 without
  the difference test.

Accumulation and normalization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Per pixel, ``S`` is the sum of ``w * v`` and ``W`` the sum of ``w`` over the
frames, the reference included. ``S`` is a signed 36-bit value and ``W`` is at
most 2048. The output is

* ``0`` when ``W > 0`` and ``S <= 0``;
* ``min(2^20 - 1, floor((S + 8 W) / (16 W)))`` when ``W > 0`` and ``S > 0``,
  which is ``16 * S / W`` in pixel units, correctly rounded with ties upward;
* when ``W = 0``, which happens only where every frame is clipped,
  ``clamp(floor((v_b + 8) / 16), 0, 2^20 - 1)`` where ``b`` is the frame with
  the largest gain. The reference wins a tie, then the lower frame index, so
  a burst returns its reference.

A 12-bit input at gain 1.0 with every other frame rejected therefore returns
``16 * (s - PEDESTAL)``, clamped at zero.

Spatial denoiser
~~~~~~~~~~~~~~~~

With ``DENOISE`` set, each normalized value ``u`` (20 bits) is filtered before
the curve. The filter also reads the pixel's weight sum ``W``. Its taps are
the pixel at ``(x, y)`` and its 24 same-color neighbors at offsets ``dx`` and
``dy`` of -4, -2, 0, +2 and +4. A tap outside the frame is mirrored about the
edge pixel, so a column ``x < 0`` reads ``-x`` and ``x >= WIDTH`` reads
``2 (WIDTH - 1) - x``, and likewise for rows. This keeps the color.

``A`` and ``B`` are the reference frame's ``FRAME_NOISE`` values for the
center's channel, and ``H`` is ``DESC_DENOISE.H``. With ``>>`` a floor shift:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Quantity
     - Definition
   * - ``cv``
     - ``min(65535, u >> 4)`` for the center
   * - ``var``
     - ``max(1, ((A * cv) >> 8) + B)``
   * - ``t``
     - the largest integer with ``16 * t * t < H * var``, or -1 when ``H = 0``
   * - ``d``
     - ``min(65535, |u_n - u| >> 4)`` for neighbor ``n``
   * - included
     - the center, and every neighbor with ``d <= t``, so ``H`` = 0 keeps the center alone
   * - ``count``, ``sum``
     - the number of included taps (1 to 25) and the sum of their ``u``
   * - ``M``
     - ``(sum * R25[count] + 2^23) >> 24``, with ``R25[k] = round(2^24 / k)`` for ``count`` = 1 to 25
   * - ``S``
     - entry ``min(15, W >> 7)`` of the strength table in ``DESC_DN_STRENGTH0..3``
   * - output
     - ``clamp(u + ((S * (M - u) + 128) >> 8), 0, 2^20 - 1)``, with an arithmetic shift of the signed product

The threshold ``t`` is found once per center, so each neighbor test is a
compare. The rule ``d <= t`` includes exactly the neighbors with ``16 * d * d
< H * var``. ``t`` is below 16,384, because ``H * var`` is below ``2^32``.
``25 * R25[25]`` is ``2^24 + 9``, so ``M`` can reach ``2^20``, and with
``H`` above 0 a flat window at 932,068 or more comes out one higher where
``S`` is at least 128. The output clamp keeps the result within 20 bits.

Software normally programs strengths that fall as the index rises, so pixels
that merged with much weight are filtered less. ``W`` is the weight sum of
`Accumulation and normalization`_, and a pixel with ``W = 0`` uses entry 0.

Because the filter needs pixels below and to the right of each output, the
denoiser emits one rectangle per merge tile that is shifted up and left of
the tile. For tile ``(k, j)`` the rectangle covers rows ``32 k - 4`` to
``32 k + 27`` and columns ``32 j - 8`` to ``32 j + 23``. The first tile row
and column start at 0 instead, and the last tile row and column extend to the
frame edge. The rectangles cover the frame exactly once in raster order, each
is at most 40 x 36 pixels and its first column is a multiple of 8. Without
``DENOISE`` the tiles are written unshifted and the denoiser's registers do not
load.

Output curve
~~~~~~~~~~~~

With ``CURVE`` set, each merged value ``u`` (20 bits) is mapped to 14 bits by
linear interpolation between the points of bank ``CURVE_BANK``:

* ``seg = u >> 12`` (0 to 255) and ``frac = u & 4095``;
* ``D = P[seg + 1] - P[seg]``, a signed value;
* ``y = clamp(P[seg] + ((D * frac + 2048) >> 12), 0, 16383)``, where ``>>``
  is an arithmetic (floor) shift.

The curve may be non-monotonic. Statistics are not affected by it. A job
without the curve never loads the registers of the curve pipeline.

Statistics record
~~~~~~~~~~~~~~~~~

With ``STATS`` set, one record is written per tile. Alternate slots are the
frames other than the reference, in ascending frame index; unused slots are
zero.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Word
     - Fields
   * - 0
     - 15:0 number of tile pixels where the reference is clipped; 23:16 tile column; 31:24 tile row
   * - 1 to 7
     - slot ``word - 1``: 7:0 ``dx`` and 15:8 ``dy`` (signed, half raw pixels); 24:16 mean weight ``floor(sum of w / pixels in the tile)``, with ``w`` after the clip rules, as in ``S`` and ``W``

Output order
~~~~~~~~~~~~

Output and statistics of a job are written tile by tile in raster order, each
tile once. With ``DENOISE`` set the output of a tile is its shifted rectangle
(see `Spatial denoiser`_). A tile's rows are written top to bottom, each
row as one or more bursts, split at 16 beats and at 4 KB boundaries. A row whose byte length is
not a multiple of 16 ends with a partly strobed beat. The statistics record of
a tile is issued after that tile's output rows, or after its rectangle with
``DENOISE`` set.

Writes of ingress and of the merge share the write master. At burst
granularity ingress goes first, then output, then statistics.

Alignment
---------

With ``ALIGN`` set, each alternate frame ``f`` gets one vector per tile,
found coarse to fine on the gray pyramid of the reference frame (``ref``) and
of ``f`` (``alt``). Vectors at a level are in that level's pixels, with ``(u,
v)`` meaning (column, row). The tile's vector ``(dx, dy)`` is its final G1
vector in half raw pixels, so the raw displacement is ``(2 dx, 2 dy)``, even
and within +/-128. Alternate ``f``'s window of tile ``(k, j)`` (tile row
``k``, tile column ``j``) starts at raw column ``32 j - 2 + 2 dx`` and raw row
``32 k - 2 + 2 dy``. The vectors also appear in the statistics record.

Blocks
~~~~~~

Every search works on one block of a level of size ``WL x HL``. Only the
block's pixels that lie inside the level are used, and ``P`` is their number.

.. list-table::
   :header-rows: 1
   :widths: 10 30 20 40

   * - Level
     - Block of tile ``(k, j)``
     - Radius ``R``
     - Prediction ``p``
   * - G3
     - rows ``8a .. 8a + 7``, columns ``8b .. 8b + 7``, with ``a = k >> 3``, ``b = j >> 3``
     - 4
     - ``(0, 0)``
   * - G2
     - rows ``8a .. 8a + 7``, columns ``8b .. 8b + 7``, with ``a = k >> 1``, ``b = j >> 1``
     - 2
     - four times each seed of the block (see `Seeds at G2`_)
   * - G1
     - rows ``16 k .. 16 k + 15``, columns ``16 j .. 16 j + 15``
     - 2
     - four times the vector of the tile's G2 block

Seeds at G2
~~~~~~~~~~~

G2 block ``(a, b)`` lies in G3 block ``(a3, b3)`` with ``a3 = a >> 2`` and
``b3 = b >> 2``. It is searched around three seeds, each the final vector of a G3
block. Two of them come from the G3 blocks nearest to the G2 block, because a
coarse block on periodic texture can lock on an alias that its neighbours
avoid.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Seed
     - G3 block
   * - ``s0``
     - ``(a3, b3)``
   * - ``s1``
     - ``(a3, b3 - 1)`` when ``(b & 3) < 2``, otherwise ``(a3, b3 + 1)``
   * - ``s2``
     - ``(a3 - 1, b3)`` when ``(a & 3) < 2``, otherwise ``(a3 + 1, b3)``

The G3 blocks form a grid of ``ceil(H3 / 8)`` rows by ``ceil(W3 / 8)``
columns. When the block named for ``s1`` or ``s2`` is outside the grid, the
block on the other side of ``(a3, b3)`` is used instead. When that block is
also outside, the seed is ``(0, 0)``.

Cost of a candidate
~~~~~~~~~~~~~~~~~~~

For candidate ``(u, v)`` and every block pixel ``(r, c)``, ``x = ref[r][c]``
and ``y = alt[clampL(r + v, c + u)]``, where ``clampL`` clamps the row into
``0 .. HL - 1`` and the column into ``0 .. WL - 1``. The pixel counts when
``x < CEILING`` and ``y < CEILING``. ``SAD`` is the sum of ``|x - y|`` over
the counted pixels and ``n`` is their number. The candidate is rejected when
``4 n < P``.

Search order and the best candidate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The candidates are ``p + (u, v)`` with ``|u|`` and ``|v|`` at most ``R``.
They are visited in rings ``d = 0 .. R``, where ring ``d`` holds the offsets
with ``max(|u|, |v|) = d``, and each ring in raster order (``v`` ascending,
then ``u`` ascending). At G2 the search runs once for each seed in the order
``s0``, ``s1``, ``s2`` with ``p`` four times the seed, and the three runs form
one sequence of visits. A seed equal to an earlier one is skipped, which does
not change the result. At G1 a candidate with a component of magnitude above
64 is not visited. Candidate ``a`` beats candidate ``b`` when ``SAD_a * n_b <
SAD_b * n_a``, which compares mean differences without a division. The
block's best candidate is the first one visited that is not rejected, and it
is replaced only by a later candidate that beats it.

When no candidate is accepted, because all were rejected or none was
visited, the block takes the vector of the block to its left at the same
level for the same frame. The first block of a row takes the vector of the
first block of the row above, and the first block of the frame takes
``(0, 0)``.

Hysteresis at G2 and G1
~~~~~~~~~~~~~~~~~~~~~~~

Let ``Lv`` be the final vector, at the same level and for the same frame, of
the block to the left: G2 block ``(a, b - 1)`` at G2 and tile ``(k, j - 1)``
at G1. The first block of a row has none. ``Lv`` is in the search window when
each of its components lies within 2 of ``p``, for at least one of the
block's seeds at G2, and also within +/-64 at G1. When ``Lv`` exists, is in
the search window and is not rejected, the block's vector is ``Lv`` unless
the best candidate ``B`` satisfies

``SAD_B * n_L + MARGIN * n_B * n_L < SAD_L * n_B``

in which case it is ``B``. ``MARGIN`` is ``DESC_ALIGN.MARGIN`` at G1 and
``DESC_ALIGN.MARGIN >> 2`` at G2, whose pixels average more of the frame and
so carry less noise. ``SAD_L`` and ``n_L`` are the cost of ``Lv`` as a
candidate of this block.
Otherwise the block's vector is ``B``, or the fallback above when no
candidate was accepted. G3 has no hysteresis, so its blocks stay independent
seeds for the G2 search.

On a flat noisy scene the G2 vector therefore changes along a row of blocks
only where none of the block's seeds keeps ``Lv`` in the window, and the G1
vector follows it, so the estimator and the fetcher reuse window rows at
nearly every tile.

Throughput
~~~~~~~~~~

The estimator reads each block's reference window once and its alternate
window at most once per distinct seed. It evaluates 16 pixels of one
candidate per cycle, which is one row of a G1 block or two rows of a G2 or G3
block.

The estimator keeps the last two beats of every row of an alternate's G1
window for the window of the next tile in the row, and those of up to three
of the alternate's earlier G2 windows for later G2 windows of the same job.
A window that starts at the same level row as a kept window, and whose first
beat is the first or the second kept beat, takes in every row the kept beats
that it covers and reads the rest. At least one beat of every window row is
read. Which beats are read changes the traffic only, never a vector.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Search
     - Cycles
     - Once per
   * - G1
     - 25 x 16 = 400
     - tile
   * - G2
     - 25 x 4 = 100 for each distinct seed, 100 to 300
     - 2 x 2 tiles
   * - G3
     - 81 x 4 = 324
     - 8 x 8 tiles

Per tile and alternate the searches therefore take about 430 cycles with
one distinct seed per G2 block and at most 480 with three, against the
merge's 512. Window loads that cannot overlap a search add to this. A G2 block in the right or lower half of its G3 block can take
a seed from the G3 block to the right or below, so that G3 search must run
before the G2 search that needs it. Two vector sets are buffered ahead of the
fetcher.

Errors, halt and abort
----------------------

An SLVERR or DECERR on any R or B channel halts the engine. The first error
since ``IRQ_STATUS.AXI_ERROR`` was last cleared is captured in ``ERR_INFO`` and
the error address; later ones only count in ``AXI_ERRORS``. Writing
``CTRL.ABORT`` halts the engine the same way without an error. A halt:

1. empties the queue at once and sets ``STATUS.HALTED``, so every later push
   is refused with code 2;
2. stops issuing AR and AW;
3. accepts and discards the R data of every outstanding read;
4. sends the W beats still owed for issued AWs with ``wstrb`` zero (a beat
   already presented when the halt starts keeps its strobes until it is
   taken, as AXI requires);
5. waits for the B response of every outstanding write;
6. waits until the ingress, the fetcher, the motion estimator and the writer
   are idle, then returns every unit to its reset state, so the next job
   starts with an empty estimator even when the halt came in the middle of
   a search, and drops stream data up to the next start of frame;
7. raises ``AXI_ERROR`` or ``ABORTED`` and clears ``STATUS.DRAINING``.

``STATUS.DRAINING`` is set from step 1 to step 7. ``STATUS.HALTED`` stays set
until software clears the raised cause, after which pushes are accepted. The
cause is raised at most 64 cycles after the last outstanding response
arrives, or after the last owed W beat is accepted, whichever is later. An
abort written while a halt is in progress is ignored.

An error response during a halt is counted in ``AXI_ERRORS`` and captured
when nothing is captured yet, but raises no cause of its own, so a halt
started by an abort raises ``ABORTED`` only. Writing 1 to
``IRQ_STATUS.AXI_ERROR`` clears ``ERR_INFO`` and the error address whether
the bit is set or not.

A response whose ID is not outstanding is accepted, discarded, counted in
``PROTO_ERRORS`` and raises ``PROTOCOL_ERROR``. It does not halt the engine.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - A push in the cycle where a job completes
     - the freed entry is not yet counted, so a full queue refuses the push
   * - A W1C write in the cycle where a cause is raised
     - the cause stays set
   * - An error response in the same cycle on R and on B
     - the R error is captured; both are counted
   * - Ingress and merge writes ready in the same cycle
     - the ingress burst is issued first
   * - Output and statistics writes ready in the same cycle
     - the output burst is issued first
   * - A job's merge and its own ingest writes
     - the merge starts only after every ingest write has its response
   * - ``ABORT`` during a halt
     - ignored
   * - An SLVERR or DECERR on the last B response of a job
     - the job is dropped without ``JOB_DONE``, and ``AXI_ERROR`` is raised
   * - ``ABORT`` whose access cycle comes before the third cycle after the running job's last write response
     - the halt wins. The job is dropped without ``JOB_DONE`` and ``ABORTED`` is raised. A job whose last response came three or more cycles before the access cycle completes first.
   * - A start of frame taken in the access cycle of ``ABORT`` while a job is ingesting
     - it begins the job's next frame, which the halt drops with the job, so it is not counted in ``FRAMES_DROPPED``. One taken in any later cycle of the halt, the last included, is dropped and counted.
   * - ``PUSH`` and ``ABORT`` in one write of ``CTRL``
     - the push is validated first. When it is accepted, the abort then halts the engine and empties the queue, the pushed job included. When it is refused, the write changes nothing else and no halt starts.
   * - A staging register written while jobs run
     - only the staging copy changes; queued and running jobs keep theirs
   * - A write to a curve bank used by a queued or running job
     - refused with PSLVERR; the bank is unchanged
   * - Reads of different clients
     - the order of their AR requests is free; each client's data returns in its own request order
