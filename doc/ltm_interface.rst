Tacna-LTM interface specification
=================================

Tacna-LTM is a local tone-mapping engine. It reads one linear Bayer frame from
memory, such as the 20-bit output of the Tacna-HDR merge engine, and writes a
12- or 14-bit Bayer frame whose dynamic range is compressed by a smooth,
edge-aware local gain. The gain is computed in the log2 domain on a Gaussian
pyramid of the frame's quad luma, carried down the pyramid level by level with
an edge-aware upsampling, and applied to the four pixels of each Bayer quad
alike, so color ratios are kept. Software programs a descriptor through APB
registers and pushes it into a four-entry queue. Jobs run one at a time in
queue order, each as a sequence of passes over memory.

This document defines what is seen at the ports: signals and handshakes,
registers, the descriptor and its validation, the passes, the memory layout of
every plane, the arithmetic with every width and rounding, ordering, errors and
reset. The testbench and the reference model are written from it. The unit
boundaries are described in the Tacna-LTM microarchitecture document.

Clock and reset
---------------

The block has one clock, ``clk_i``, and one active-low reset, ``rst_ni``. The
reset is asserted asynchronously and must be released synchronously to
``clk_i``. While ``rst_ni`` is low, ``s_apb_pready_o``, every AXI valid and
ready output and ``irq_o`` are low, so no port accepts a transfer.

A reset clears the queue, the staging registers, both curve banks, every status
bit, counter and captured error, and every unit. Memory contents are not
touched. The block has no second clock domain, so there is no partial reset.

A reset forgets which AXI bursts are outstanding, so ``rst_ni`` must be
asserted together with the reset of the AXI interconnect and memory, or only
after an abort has finished. A response whose ID is not outstanding is
accepted, discarded and reported (see `Errors, halt and abort`_).

In the first cycle after ``rst_ni`` rises every port can accept a transfer:
an APB access completes, and ``m_axi_rready_o`` and ``m_axi_bready_o`` are
high.

Ports
-----

All ports are synchronous to ``clk_i``. AXI and APB signals follow the AMBA
specifications, and only the rules added here are listed later.

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 56

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - clock, 384 MHz nominal
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``s_apb_psel_i``, ``s_apb_penable_i``, ``s_apb_pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``s_apb_paddr_i``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``s_apb_pwdata_i``
     - in
     - 32
     - write data
   * - ``s_apb_pstrb_i``
     - in
     - 4
     - write strobes; a write with any strobe low is refused
   * - ``s_apb_pprot_i``
     - in
     - 3
     - ignored
   * - ``s_apb_prdata_o``
     - out
     - 32
     - read data
   * - ``s_apb_pready_o``, ``s_apb_pslverr_o``
     - out
     - 1
     - APB4 response
   * - ``irq_o``
     - out
     - 1
     - level interrupt, high while any enabled cause is set
   * - ``m_axi_ar*``, ``m_axi_r*``
     - 
     - 
     - AXI4 read master: ``arid`` 4, ``araddr`` 40, ``arlen`` 8, ``arsize`` 3, ``arburst`` 2, ``arcache`` 4, ``arprot`` 3, ``rdata`` 128, ``rresp`` 2
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - 
     - 
     - AXI4 write master: ``awid`` 4, ``awaddr`` 40, ``awlen`` 8, ``wdata`` 128, ``wstrb`` 16, ``bresp`` 2

Handshakes
----------

APB
~~~

Accesses follow APB4. Reads and writes complete in the first access cycle with
no wait state, except a write of ``CTRL.PUSH``, which takes up to 16 wait
states while the descriptor is validated. ``pslverr`` is valid in the cycle
where ``pready`` is high. It is raised for an address not in the register map,
for a write with a strobe low, for a write to a read-only register, for a
refused push, and for a write to a curve bank that a queued or running job
names. A refused write changes no register other than the status it reports.

AXI read master
~~~~~~~~~~~~~~~

Every read is an INCR burst of 16-byte beats (``arsize`` 4, ``arburst`` 1) of
one to sixteen beats, with ``arcache`` 4'b0011 and ``arprot`` 0. No burst
crosses a 4 KB boundary. At most sixteen read bursts are outstanding, each
with its own ID, so an ID is never reused before the last beat of its burst
has returned. The interconnect may return bursts in any order and may
interleave beats of different IDs. ``m_axi_rready_o`` is high whenever the
block is out of reset.

AXI write master
~~~~~~~~~~~~~~~~

Every write is an INCR burst of 16-byte beats (``awsize`` 4, ``awburst`` 1) of
one to sixteen beats, with ``awcache`` 4'b0011 and ``awprot`` 0. No burst
crosses a 4 KB boundary. At most sixteen write bursts are outstanding, each
with its own ID. W beats are sent in the order of their AW handshakes, never
before the AW handshake of their burst, and a burst has exactly ``awlen + 1``
beats with ``wlast`` on the last. Once a burst's first W beat is valid,
``wvalid`` stays high until ``wlast`` is accepted. ``m_axi_bready_o`` is high
whenever the block is out of reset. Bytes outside a plane's rows are never
written: their strobes are low.

Register map
------------

All registers are 32 bits wide. Unlisted bits read as zero and ignore writes.
An address not listed answers with PSLVERR. The C header
``sw/tcn_ltm_regs.h`` carries the same offsets and fields.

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
     - 0x54434E4C
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
   * - 0x008
     - ``CTRL``
     - WO
     - 0 ``PUSH``: validate the staged descriptor and queue it; 1 ``ABORT``: halt the engine. Reads as zero.
   * - 0x00C
     - ``STATUS``
     - RO
     - 2:0 ``QUEUE_COUNT`` (0 to 4, the running job included); 4 ``BUSY``; 6:5 ``PASS`` of the running job; 10:8 ``LEVEL`` of a reconstruction pass, the level k whose E(k) (or, at 1, the gain plane) is being written; 12 ``HALTED``; 13 ``DRAINING``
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
     - 15:0 ``JOB_ID`` of the most recent completed job
   * - 0x02C
     - ``AXI_ERRORS``
     - RO
     - count of bursts answered with SLVERR or DECERR (a read burst counts once however many of its beats fail), wraps
   * - 0x030
     - ``ERR_INFO``
     - RO
     - first captured error: 0 ``VALID``; 1 ``WRITE`` (B channel); 3:2 ``RESP``; 5:4 ``PASS``; 9:8 ``SOURCE``; 31:16 ``JOB_ID``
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
     - count of responses whose ID was not outstanding, wraps

``PASS`` codes are 0 pyramid, 1 reconstruction, 2 apply and 3 fused.
``SOURCE`` is the read stream of a read error (0 raw or fine level, 1 gain
plane or coarse level, 2 coarse E plane) or the write client of a write error
(0 output, 1 levels, 2 E and gain planes, 3 histogram). ``ERR_INFO`` and the
error address are cleared when ``IRQ_STATUS.AXI_ERROR`` is cleared.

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
     - a job completed: every write of its last pass has its response
   * - 1
     - ``AXI_ERROR``
     - a halt caused by an SLVERR or DECERR has finished
   * - 2
     - ``ABORTED``
     - a halt caused by ``CTRL.ABORT`` has finished
   * - 3
     - ``PUSH_REFUSED``
     - a push was refused
   * - 4
     - ``PROTOCOL_ERROR``
     - a response arrived for an ID that was not outstanding

A cause raised in the same cycle as a write clearing it stays set. ``irq_o``
is registered and rises in the second cycle after the cycle in which its
cause is raised.

Descriptor staging
~~~~~~~~~~~~~~~~~~

The staging registers are read-write with a reset value of zero, and they keep
their value after a push, so a job can be pushed again with a few fields
changed. Every base address and stride is in bytes.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Offset
     - Name
     - Fields
   * - 0x100
     - ``DESC_CTRL``
     - 0 ``SEQ`` (0 three-pass, 1 fused); 3:1 ``LEVELS`` (N, 2 to 5); 5:4 ``BAYER``; 6 ``IN_16`` (16-bit input containers); 7 ``OUT_14`` (14-bit output); 8 ``GAIN_IN`` (a fused job reads an input gain plane); 9 ``HIST``; 10 ``CURVE_BANK``
   * - 0x104
     - ``DESC_SIZE``
     - 13:0 ``WIDTH``; 28:16 ``HEIGHT``, in raw pixels
   * - 0x108
     - ``DESC_JOB_ID``
     - 15:0 ``JOB_ID``, returned in ``LAST_DONE``
   * - 0x10C
     - ``DESC_IN_PEDESTAL``
     - 19:0 ``P_IN``
   * - 0x110
     - ``DESC_IN_CLIP``
     - 19:0 ``IN_CLIP``, the input clip level of the histogram's clip count
   * - 0x114
     - ``DESC_OUT``
     - 13:0 ``P_OUT``; 20:16 ``SHIFT`` (S)
   * - 0x118
     - ``DESC_WEIGHT0``
     - 8:0 ``WEIGHT_R``; 24:16 ``WEIGHT_GR`` (unsigned Q1.8, 256 is 1.0)
   * - 0x11C
     - ``DESC_WEIGHT1``
     - 8:0 ``WEIGHT_GB``; 24:16 ``WEIGHT_B``
   * - 0x120
     - ``DESC_GAIN_LIMITS``
     - 15:0 ``GAIN_MIN``; 31:16 ``GAIN_MAX`` (log2 gains, signed Q4.11)
   * - 0x124
     - ``DESC_HIST``
     - 15:0 ``HIST_LOW`` (Q5.11); 19:16 ``HIST_SHIFT``
   * - 0x130, 0x134
     - ``DESC_IN_BASE_LO``, ``_HI``
     - input frame base, bits 31:0 and 7:0 for bits 39:32
   * - 0x138
     - ``DESC_IN_STRIDE``
     - 23:0 bytes between input rows
   * - 0x140, 0x144
     - ``DESC_OUT_BASE_LO``, ``_HI``
     - output frame base
   * - 0x148
     - ``DESC_OUT_STRIDE``
     - 23:0 bytes between output rows
   * - 0x150, 0x154
     - ``DESC_LEVEL_BASE_LO``, ``_HI``
     - base of the level planes G(1) to G(N)
   * - 0x158, 0x15C
     - ``DESC_E_BASE_LO``, ``_HI``
     - base of the E planes E(2) to E(N-1)
   * - 0x160, 0x164
     - ``DESC_GAIN_IN_BASE_LO``, ``_HI``
     - gain plane read by a fused job
   * - 0x168, 0x16C
     - ``DESC_GAIN_OUT_BASE_LO``, ``_HI``
     - gain plane written by the reconstruction pass
   * - 0x170, 0x174
     - ``DESC_HIST_BASE_LO``, ``_HI``
     - histogram record

A Bayer quad is the 2x2 block of raw pixels at columns ``2x`` and ``2x + 1``
and rows ``2y`` and ``2y + 1``. Its position ``c = 2 * (row mod 2) + (column
mod 2)`` names each pixel. ``BAYER`` gives the colors at positions 0 to 3:
0 RGGB, 1 GRBG, 2 GBRG, 3 BGGR, where Gr is the green of the red rows and Gb
that of the blue rows. So RGGB puts R, Gr, Gb and B at positions 0 to 3, GRBG
puts Gr, R, B and Gb, GBRG puts Gb, B, R and Gr, and BGGR puts B, Gb, Gr and R.

Push and validation
~~~~~~~~~~~~~~~~~~~

A write of ``CTRL.PUSH`` validates the staged descriptor. An accepted
descriptor is copied into the queue, and ``PUSH_RESULT`` reads 0. Every check
and the queue write take effect in the last wait state, the cycle before
``pready``, so a halt that starts during the wait states refuses the push
with code 1, and a job that completes before that cycle frees its entry for
the push. A halt caused by an error response starts in the cycle after an R
beat with the error is accepted, and in the second cycle after such a B
response is accepted. An error response accepted in the last wait state, or a
B response one cycle earlier, therefore does not refuse the push, and the
halt then drops the pushed job. A refused
one queues nothing, answers with PSLVERR, writes its code to ``PUSH_RESULT``
and raises ``PUSH_REFUSED``. When several checks fail, the lowest code is
reported.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Code
     - Refused when
   * - 1
     - a halt is in progress, or ``AXI_ERROR`` or ``ABORTED`` is set
   * - 2
     - the queue holds four jobs, the running one included
   * - 3
     - ``WIDTH`` or ``HEIGHT`` is odd, or outside 64 to 8192 and 64 to 6144
   * - 4
     - ``LEVELS`` is outside 2 to 5
   * - 5
     - a base address or stride that the job uses is not a multiple of 16
   * - 6
     - ``IN_STRIDE`` is below the input row bytes (``WIDTH`` times 4, or 2 with ``IN_16``), or ``OUT_STRIDE`` is below ``WIDTH`` times 2
   * - 7
     - ``GAIN_MIN`` is above ``GAIN_MAX``
   * - 8
     - a luma weight is above 256
   * - 9
     - ``P_OUT`` is not below 2 to the power of the output width

A job uses ``IN_BASE``, ``IN_STRIDE``, ``OUT_BASE``, ``OUT_STRIDE``,
``LEVEL_BASE``, ``GAIN_OUT_BASE``, ``E_BASE`` when N is 3 or more,
``HIST_BASE`` with ``HIST``, and ``GAIN_IN_BASE`` in a fused job with
``GAIN_IN``.

The queue and the shadow set
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The queue holds up to four jobs, the running one included. A job is started
when the previous one has completed. Its descriptor is then loaded into the
shadow set that the units read, and the shadow set changes at no other time.
Staging writes while jobs run change only the staging copy.

Curve banks
~~~~~~~~~~~

Two curve banks hold the base curve, the four detail curves and the range
table. ``CURVE_BANK`` names the bank a job uses. Each entry is a register of
its own, read-write, with a reset value of zero. A write to a bank named by a
queued or running job is refused with PSLVERR and leaves the bank unchanged.
Reads are always answered. Because a bank stays locked from the push of the
first job that names it to the completion of the last, software that loads
new curves for every frame can keep at most two jobs in the queue, one per
bank.

.. list-table::
   :header-rows: 1
   :widths: 24 24 52

   * - Offset in the bank
     - Name
     - Fields
   * - 0x000 + 4 i, i = 0 to 32
     - ``BASE[i]``
     - 15:0 point i of the base curve B, at G = i stops (Q5.11)
   * - 0x100 + 0x40 (k - 1) + 4 (j - 1), k = 1 to 4, j = 1 to 16
     - ``DETAIL[k][j]``
     - 15:0 point j of the detail curve M(k), at a detail of j/4 stop (Q5.11)
   * - 0x200 + 4 i, i = 0 to 15
     - ``RANGE[i]``
     - 7:0 entry i of the range table

Bank 0 is at 0x800 and bank 1 at 0xC00. The arithmetic section gives the
meaning of each point and the recommended defaults.

Jobs and passes
---------------

A job runs as a sequence of passes. ``SEQ`` chooses one of two sequences.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Sequence
     - Passes, in order
   * - Three-pass
     - pyramid pass: the raw frame is read, and the level planes G(1) to G(N) and the histogram record are written. Reconstruction pass: one level at a time from N-1 down to 1, E(k) is written for k of 2 or more and the gain plane last. Apply pass: the raw frame and the gain plane at ``GAIN_OUT_BASE`` are read and the output is written.
   * - Fused
     - fused pass: the raw frame is read, the output is written with the gain plane at ``GAIN_IN_BASE`` (or a zero log gain everywhere without ``GAIN_IN``), and G(1) to G(N) and the histogram record of this frame are written. Reconstruction pass: as in the three-pass sequence, writing this frame's gain plane at ``GAIN_OUT_BASE`` for a later job.

A pass starts only when every write of the previous pass, or of the previous
level of the reconstruction pass, has its B response. A job completes, and
raises ``JOB_DONE``, in the second cycle after the B response of the last
write of its last pass.
Because every read of the input gain plane comes before the reconstruction
pass, ``GAIN_IN_BASE`` and ``GAIN_OUT_BASE`` can name one buffer. A fused job
applies the gain computed from an earlier frame, which is how video tone
mapping is normally run. Its last upsampling step is guided by the current
frame's luma, so away from the frame borders the gain follows an edge that
moved by up to a level-1 sample spacing (two quads). The error at larger
motion is given under `Tone targets`_.

A still of 8192 x 6144 runs for about 60 M cycles, and a job queued behind it
waits that long.

Memory layout
-------------

Every plane is stored row by row, and each row starts at a multiple of 16
bytes. Level k has width ``W(k)`` and height ``H(k)``: ``W(0) = WIDTH / 2`` and
``H(0) = HEIGHT / 2`` (the quad grid), and ``W(k+1) = ceil(W(k) / 2)``,
``H(k+1) = ceil(H(k) / 2)``. ``roundup16(n)`` is n rounded up to a multiple of
16.

.. list-table::
   :header-rows: 1
   :widths: 18 22 18 42

   * - Plane
     - Base
     - Row stride
     - Sample
   * - raw input
     - ``IN_BASE``
     - ``IN_STRIDE``
     - 20-bit value in bits 19:0 of a 32-bit container (bits 31:20 ignored), or with ``IN_16`` a 16-bit container, little-endian, ``WIDTH`` per row
   * - output
     - ``OUT_BASE``
     - ``OUT_STRIDE``
     - 12- or 14-bit value in a 16-bit container, upper bits zero
   * - G(k), k = 1 to N
     - ``LEVEL_BASE`` + ``Goff(k)``
     - ``roundup16(2 W(k))``
     - unsigned Q5.11 in 16 bits
   * - E(k), k = 2 to N-1
     - ``E_BASE`` + ``Eoff(k)``
     - ``roundup16(4 W(k))``
     - signed, 16 fraction bits, in 32 bits
   * - gain plane
     - ``GAIN_OUT_BASE`` (written), ``GAIN_IN_BASE`` (read by a fused job)
     - ``roundup16(4 W(1))``
     - bits 15:0 G(1), bits 31:16 E(1) (signed Q4.11)
   * - histogram record
     - ``HIST_BASE``
     - 
     - 68 32-bit words: 0 to 63 the bin counts, 64 the clip count, 65 to 67 zero

``Goff(1) = 0`` and ``Goff(k+1) = Goff(k) + roundup16(2 W(k)) H(k)``.
``Eoff(2) = 0`` and ``Eoff(k+1) = Eoff(k) + roundup16(4 W(k)) H(k)``. Software
reserves ``Goff(N+1)`` bytes at ``LEVEL_BASE`` and ``Eoff(N)`` bytes at
``E_BASE``. The level and E planes are scratch, read only by the job that
wrote them. Bytes of a row beyond its samples, up to the stride, are never
written.

Read and write order
--------------------

The raw frame is read by quad row. For quad row y, each row is cut into chunks
of one 16-beat burst (64 pixels in 32-bit containers, 128 in 16-bit ones), and
for each chunk from left to right the chunk of row ``2y`` is read and then the
same chunk of row ``2y + 1``. The last chunk of a row can be shorter.

The output is written in the same chunk order: for each quad row, chunk by
chunk from left to right, the chunk of row ``2y`` and then that of row
``2y + 1``. An output chunk holds the pixels of one raw chunk, 128 bytes with
32-bit input containers and 256 bytes with 16-bit ones. So the output is not written in raster order. Every output byte of
the frame is written exactly once per job. A burst never crosses 4 KB, so a
chunk can take two bursts.

The level, E and gain planes are read and written in raster order, row by row,
in bursts of up to 16 beats split at 4 KB. Within a plane, writes go in
increasing address order and every row is written exactly once per pass. The
order of bursts of different planes and different sources on the AXI port is
free. The histogram record is written after the last quad of the pyramid or
fused pass has been counted, in increasing address order.

Arithmetic
----------

Every step between the quad luma and the final gain works on integers in the log2 domain. The
reference model computes each step exactly as written here, and the design must match it bit for
bit. In the formulas, ``>>`` is an arithmetic right shift (a floor division by a power of two,
also for negative values), ``floor`` rounds toward minus infinity, ``clamp(v, a, b)`` limits v to
the range a to b, and ``sat`` is a clamp to the stated range of a format.

Formats
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Range
   * - Quad luma Y
     - unsigned, 8 fraction bits
     - 0 to 2^30 - 1024
   * - G0 to G(N)
     - unsigned Q5.11, 16 bits
     - 0 to 32 stops
   * - Plain upsample U4, detail band D(k)
     - signed, 13 fraction bits
     - U4 unsigned 18 bits, D signed 19 bits
   * - E(N) to E(2), working value of E(1)
     - signed, E_FRAC = 16 fraction bits, stored sign-extended in 32-bit words
     - -2^21 to 2^21 - 1 (-32 to 32 stops)
   * - E(1) in the gain plane, E(0)
     - signed Q4.11, 16 bits
     - -16 to 16 - 2^-11 stops
   * - Range weight r
     - unsigned, 8 fraction bits, 16 bits
     - 256 to 65280
   * - Weight sum W of the upsample
     - unsigned, 8 fraction bits, 20 bits
     - 1024 to 587520
   * - Weighted sum S of the upsample
     - signed, 42 bits for E planes, 36 bits for the gain plane's E(1)
     - W times the range of the upsampled plane
   * - Exp2 mantissa M
     - unsigned Q1.15, 16 bits
     - 32768 to 65535

Quad luma and G0
~~~~~~~~~~~~~~~~

The quad at (x, y) contains the raw pixels (2x + i, 2y + j) for i, j in 0 and 1, at position
c = 2j + i. BAYER names the colour of each position as follows.

.. list-table::
   :header-rows: 1

   * - BAYER
     - Position 0
     - Position 1
     - Position 2
     - Position 3
   * - 0 (RGGB)
     - R
     - Gr
     - Gb
     - B
   * - 1 (GRBG)
     - Gr
     - R
     - B
     - Gb
   * - 2 (GBRG)
     - Gb
     - B
     - R
     - Gr
   * - 3 (BGGR)
     - B
     - Gb
     - Gr
     - R

The luma is Y = sum over c of w(c) * max(p_c - P_in, 0), where w(c) is the unsigned 9-bit weight
(256 is 1.0) of the colour at position c.

G0 is log2(max(Y, 256) / 256) in Q5.11, computed from v = max(Y, 256) as follows:

1. L is the position of the leading one of v (8 to 29).
2. m is the 14 bits below the leading one, zero padded on the right when L is below 14:
   m = (v << (14 - L)) mod 2^14 for L <= 14, and (v >> (L - 14)) mod 2^14 otherwise.
3. i = m >> 8 (6 bits) and r = m mod 256.
4. fraction = T[i] + (((T[i+1] - T[i]) * r + 128) >> 8), with the 65-entry table
   T[i] = floor(2048 * log2(1 + i/64) + 1/2), T[0] = 0 and T[64] = 2048.
5. G0 = (L - 8) * 2048 + fraction. A fraction of 2048 carries into the integer part.

The table is generated into tcn_ltm_log2_table (7-bit index, 12-bit value). The largest G0 is
45056 (22 stops).

Gaussian levels
~~~~~~~~~~~~~~~

Level k has size Wk x Hk, with W0 = W/2 and H0 = H/2, and level k + 1 has size ceil(Wk/2) x
ceil(Hk/2). With the taps h = (1, 4, 6, 4, 1),

   V(i, j) = sum over a, b in -2..2 of h[a+2] * h[b+2] * G(k)(clamp(2i + a, 0, Wk - 1), clamp(2j + b, 0, Hk - 1))

and G(k+1)(i, j) = (V + 128) >> 8.

Plain upsample and detail band
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The plain upsample of level k + 1 to the size of level k is four times the co-sited average,
without rounding. Along each axis a fine index x maps to the coarse indices a = x >> 1 and
b = min(a + (x mod 2), Wc - 1), where Wc is the coarse size, so an even index uses one sample
twice. Then U4(x, y) = sum of G(k+1) over the two row indices and the two column indices (four
terms), and D(k)(x, y) = 4 * G(k)(x, y) - U4(x, y).

Base curve
~~~~~~~~~~

The base curve has 33 unsigned 16-bit points P[i] at G = i stops. For G = 2048 i + f, with
i = G >> 11 and f = G mod 2048,

   B(G) = P[i] + (((P[i+1] - P[i]) * f + 1024) >> 11)

The shift is a floor, so a falling segment is allowed. The identity curve P[i] = 2048 i gives
B(G) = G.

Detail curves
~~~~~~~~~~~~~

The detail curve of level k (k = 1 to 4) has 16 unsigned 16-bit points Q[1] to Q[16] at
abs(D) = j/4 stop, with Q[0] = 0. With a = abs(D(k)), j = min(a >> 11, 15) and f = a - 2048 j,

   M(a) = 4 * Q[j] + ((4 * (Q[j+1] - Q[j]) * f + 1024) >> 11)

and M(k)(D) = M(a) for D >= 0 and -M(a) otherwise. For a at or above 4 stops (j held at 15),
the last segment extends past Q[16]. The identity curve Q[j] = 512 j gives M(k)(D) = D.

Edge-aware upsample
~~~~~~~~~~~~~~~~~~~

The edge-aware upsample U_G takes a coarse plane E_c at level k + 1, the coarse guide G_c (the
G(k+1) of each coarse sample) and the fine guide G_f (the G(k) of the fine sample), and returns a
plane at the size of level k in the fraction format of E_c.

Neighbourhood
   Along each axis a fine index x selects the coarse indices below, each clamped to
   [0, Wc - 1]. A clamped index that repeats is a separate tap.

   .. list-table::
      :header-rows: 1

      * - Fine index
        - Coarse indices
      * - x even, a = x/2
        - a - 2, a, a + 2
      * - x odd, a = (x - 1)/2
        - a - 1, a + 2

   The taps are every pair of a row index and a column index, so a fine sample has 9, 6 or 4
   taps. Every spatial weight is 1.

Range weight
   For each tap, d = abs(G_f - G_c) (0 to 65535), i = d >> 9 and f = d mod 512. The range table
   holds 16 unsigned 8-bit entries R[0] to R[15] at steps of 1/4 stop, and every entry is used
   as R'[i] = max(R[i], 1). Then

      r = 256 * R'[15] for i >= 15, and
      r = 256 * R'[i] + (((R'[i+1] - R'[i]) * f + 1) >> 1) otherwise.

   The weight of the tap is w = r.

Normalization
   With the weight sum W = sum of w over the taps and the weighted sum S = sum of w * E_c, in
   the formats given above, the result is

      E_f = floor((2S + W) / (2W))

   which is the quotient rounded half up. A constant plane upsamples to itself exactly.

Reconstruction and gain plane
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The base gain is E(N) = (B(G(N)) - G(N)) << 5 and is computed from G(N) when needed, never
stored. For k = N - 1 down to 1,

   E(k) = sat(U_G(E(k+1); G(k), G(k+1)) + ((M(k)(D(k)) - D(k)) << 3), -2^21, 2^21 - 1)

E(2) to E(N-1) are written as 32-bit words. E(1) is rounded half up and saturated to Q4.11,

   E1 = sat((E(1) + 16) >> 5, -32768, 32767)

and the gain plane word of each level-1 sample is {E1[15:0], G(1)[15:0]}, E1 in bits 31:16.

Apply
~~~~~

The final log gain of a quad is

   E(0) = clamp(U_G(E1; G0, G1), GAIN_MIN, GAIN_MAX)

where E1 and G1 are read from the gain plane. In a fused job the plane comes from an earlier
frame, so G1 is that frame's level 1 and G0 is this frame's. When a fused job names no input
plane, E(0) = clamp(0, GAIN_MIN, GAIN_MAX).

The gain is formed from n = E(0) >> 11 (-16 to 15) and f = E(0) mod 2048. With i = f >> 5,
s = f mod 32 and the 65-entry table X[i] = floor(32768 * 2^(i/64) + 1/2) (X[0] = 32768,
X[64] = 65536), the mantissa is

   M = X[i] + (((X[i+1] - X[i]) * s + 16) >> 5)

The table is generated into tcn_ltm_exp2_table (7-bit index, 17-bit value). Every pixel p of the
quad is then scaled with t = 15 + S - n (0 to 62):

   o = clamp((((p - P_in) * M + h) >> t) + P_out, 0, 2^OW - 1)

with h = 2^(t-1) for t >= 1 and h = 0 for t = 0. The difference p - P_in is signed (21 bits) and
the product is signed 37 bits. With identity curves every E(k) is 0, M = 32768 and the output is
the clamp of (((p - P_in) + 2^(S-1)) >> S) + P_out (of p - P_in + P_out when S = 0), which is the
scaled input rounded half up.

Histogram
~~~~~~~~~

Each quad adds one to bin clamp((G0 - HIST_LOW) >> HIST_SHIFT, 0, 63), where G0 - HIST_LOW is
signed. The 64 counts are 32-bit and saturate at 2^32 - 1. The clip count is the number of quads
in which any of the four raw values is at or above IN_CLIP.

Default tables
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Table
     - Default
   * - Range R[0] to R[15]
     - 255, 250, 224, 180, 128, 80, 45, 22, 10, 4, 2, 1, 1, 1, 1, 1
   * - Base P[i]
     - 7168 + 1024 i (slope 0.5, 3.5 stops at G = 0 and 13.5 stops at G = 20)
   * - Detail Q[j], every level
     - 512 j (identity)

With S = 0 and a 14-bit output, the default base curve maps a 20-bit input at full scale to
about 13.5 stops, and leaves half a stop of headroom for local gain.

Tone targets
------------

The tone, halo and texture figures are measured on the output of an edge scene, so the testbench
can compute them the same way from the model's output and the design's output.

Scene
   The frame is 1024 x 64 pixels (512 x 32 quads) with neutral colour, so the four pixels of a
   quad are equal. The quad at (x, y) has the log level 18 stops for x < e and 6 stops for
   x >= e, plus the texture t(x, y) = +0.25 stop when floor(x/2) + floor(y/2) is even and
   -0.25 stop otherwise. Every pixel is p = floor(2^(level + t) + 1/2) + P_in. The edge column
   e is 256 + q for q = 0 to 7, and a figure is the worst over the eight edge positions.

Job
   The default tables, equal luma weights of 64, S = 0, OW = 14, P_out = 0 and clamps at the
   format limits. N is 2, 3, 4 or 5.

Output level
   L(x, y) = log2(max(sum over c of w(c) * (o_c - P_out), 1) / 256) for every quad, and the
   column profile m(x) is the mean of L over the 32 quad rows. Because the height in quads is a
   multiple of the texture period, the texture cancels in m.

Far levels
   The bright far window is the columns 8 <= x < e - 128, and the dark far window is the
   columns e + 128 <= x < W(0) - 8. L_bright and L_dark are the means of m over these windows.

Figures
   The tone is L_bright - L_dark. The halo is the largest of abs(m(x) - L_bright) over x < e and
   abs(m(x) - L_dark) over x >= e, taken over every column. The texture amplitude of a side is half
   the difference between the mean of L over the quads of its far window with t > 0 and the
   mean over the quads with t < 0.

Fused motion
   A fused job with no input plane runs on a frame whose edge is at e - v, and a second fused
   job runs on the frame with the edge at e, with the first job's gain plane as its input. The
   figures are taken from the second job's output, for v = 2, -2, 4, -4, 8 and -8 quads, at
   N = 5.

The targets are a tone of 6 +/- 0.3 stops, a texture amplitude of 0.225 to 0.275 stop on each
side, a halo of at most 0.5 stop in a three-pass job at every N, and a halo of at most 1 stop in
a fused job at v = 2 and v = -2.

At larger motion the quads between the old and the new edge position find no level-1 sample of
their own side within the taps' reach and take the other side's gain. The bit-exact model gives a
halo of 1.50 stops at v = 4 and v = 8, and of 5.20 and 6.00 stops at v = -4 and v = -8, where the
bright side moves into the dark one. Video with faster motion at high-contrast edges uses the
three-pass sequence. At a frame border the clamped taps repeat a sample, so there a moved edge
can keep the other side's gain even at two quads of motion (1.37 stops for a diagonal edge
meeting the top border in the model).

The float model of these targets follows the same formats where a plane's range ends: E(1) is
saturated to the Q4.11 range of the gain plane in both models.

Errors, halt and abort
----------------------

An SLVERR or DECERR on any R or B halts the engine. The first error since
``IRQ_STATUS.AXI_ERROR`` was last cleared is captured in ``ERR_INFO`` and the
error address, and later ones only count in ``AXI_ERRORS``. Writing
``CTRL.ABORT`` halts the engine the same way without an error. A halt:

1. empties the queue at once, drops the running job and sets
   ``STATUS.HALTED`` and ``STATUS.DRAINING``, so every later push is refused
   with code 1;
2. stops issuing AR and AW;
3. accepts and discards the R data of every outstanding read;
4. sends the W beats still owed for issued AWs with ``wstrb`` zero (a beat
   already presented keeps its strobes until it is taken, as AXI requires);
5. waits for the B response of every outstanding write;
6. returns the read and write masters and the datapath units to their reset
   state, staged writes included, while the descriptor staging, the curve
   banks, the counters and the captured error are kept;
7. raises ``AXI_ERROR`` or ``ABORTED`` and clears ``STATUS.DRAINING``.

``STATUS.HALTED`` stays set until software clears the raised cause, after
which pushes are accepted. An error response during a halt is counted in
``AXI_ERRORS`` and captured when nothing is captured yet, but raises no
cause of its own, so a halt started by an abort raises ``ABORTED`` only.
Writing 1 to ``IRQ_STATUS.AXI_ERROR`` clears ``ERR_INFO`` and the error
address whether the bit is set or not. The cause is raised at most 64 cycles after the
last outstanding response arrives or the last owed W beat is accepted,
whichever is later. An abort written while ``STATUS.HALTED`` is set is ignored, and an error
response then starts no new halt.
An abort of an idle block halts it like any other.

A halted job leaves the planes of its passes partly written. A fused job that
names that job's gain plane as ``GAIN_IN_BASE`` would apply a gain made of two
frames, so after a halt, or a reset during a job, software starts a video
sequence with a job without ``GAIN_IN``, or alternates two gain buffers.

A response whose ID is not outstanding is accepted, discarded, counted in
``PROTO_ERRORS`` and raises ``PROTOCOL_ERROR``. It does not halt the engine.
It counts once per R beat and once per B response, and its response code is
neither counted in ``AXI_ERRORS`` nor captured.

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
     - the R error is captured, and both are counted
   * - ``ABORT`` during a halt
     - ignored
   * - ``ABORT`` in the cycle where the running job would complete
     - the halt wins: the job is dropped without ``JOB_DONE`` and ``ABORTED`` is raised
   * - An SLVERR or DECERR on the last B response of a job
     - the job is dropped without ``JOB_DONE`` and ``AXI_ERROR`` is raised
   * - ``PUSH`` and ``ABORT`` in one write of ``CTRL``
     - the push is validated first; when it is accepted the abort then halts the engine and
       empties the queue, the pushed job included, and when it is refused the write changes
       nothing else and no halt starts
   * - A curve bank write whose setup cycle is the cycle where the last job naming the bank
       completes
     - refused with PSLVERR, because the lock is checked in the setup cycle and released at
       the end of the completion cycle, so a write whose access cycle falls up to the third
       cycle after the job's last B response is refused and a later one is taken
   * - A staging register written while jobs run
     - only the staging copy changes
   * - A write to a curve bank named by a queued or running job
     - refused with PSLVERR, and the bank is unchanged
   * - Writes of different sources ready in the same cycle
     - the order of their bursts is free; each source's bursts keep their own order
   * - Reads of different streams
     - the order of their AR requests is free; each stream's data is used in its own order
