Tacna-LTM microarchitecture
===========================

The engine is built from seven units around one job controller. The read
master feeds up to three row streams per pass, the luma unit turns raw quads
into G0, and the pyramid, reconstruction and apply units each write their own
planes through the write master. Every unit runs at one quad every two cycles
in the full-resolution passes and one level sample per cycle in the
reconstruction pass.

::

   APB <──> tcn_ltm_ctrl ──(job, curves, pass, halt, flush)──> every unit
   irq <──┘      ^ done, idle, errors

   AXI AR/R <──> tcn_ltm_rd ─(stream 0: raw chunk pairs)──> tcn_ltm_luma ─(G0)──> tcn_ltm_pyramid ─(levels)──┐
                  │   │                                         │ (quads with G0)                         │
                  │   └─(stream 1: gain plane)──> tcn_ltm_apply <┘ ──(output)───────────────────────────────┤
                  └─(streams 0 to 2: G(k), G(k+1), E(k+1))──> tcn_ltm_recon ──(E and gain planes)────────────┤
                                                   tcn_ltm_luma ──(histogram record)─────────────────────────┤
                                                                                                             v
                                                                                   tcn_ltm_wr ──> AXI AW/W/B

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Module
     - Work
   * - ``tcn_ltm_ctrl``
     - APB registers, staging, validation at push with the plane layout, the four-entry queue, the shadow set, the two curve banks and their lock, the pass sequencer with its fences, completion, error capture, halt, abort and the interrupt
   * - ``tcn_ltm_rd``
     - AXI reads of up to three streams per pass, each burst with its own ID, a reorder buffer with a share of IDs and space per stream, and in-order delivery per stream
   * - ``tcn_ltm_luma``
     - pairing of the two raw rows of a chunk, pedestal, weights, log2, histogram and clip count, and the histogram record
   * - ``tcn_ltm_pyramid``
     - levels 1 to N from G0 with line buffers in RAM macros, and the level rows toward the write master
   * - ``tcn_ltm_recon``
     - base and detail curves, plain and edge-aware upsampling from small row rings, and the E and gain plane rows
   * - ``tcn_ltm_apply``
     - the gain-plane row ring, the edge-aware upsampling to quads guided by G0, clamp, exp2, the gain multiply in 16x16 stages, pedestals, output clamp and packing in chunk order
   * - ``tcn_ltm_wr``
     - AXI writes for four clients, with staging per client, 16 IDs, and the idle flag that the fences use

The engine shares the common library with the merge engine: the FIFOs, the
RAM and clock-gate wrappers, and the reciprocal table of the normalizer,
which the divider of the edge-aware upsampling uses as it is. The merge
engine's bus masters serve one window buffer or two fixed clients, and its
pyramid builder decimates by four with accumulators, so neither fits the
three ordered read streams, the four staged write clients or the 2:1 levels
here, and the engine has its own.

Passes
------

In the layout that the controller derives at push, index 0 is the quad grid,
with its width and height and zero bases, ``e_base[1]`` is ``GAIN_OUT_BASE``
and ``e_stride[1]`` the gain plane's stride. Levels above N are computed too
and not used. A disabled read stream is all zero, and ``pass.level`` is 0
outside the reconstruction pass.

The controller starts a pass with a one-cycle ``pass_start`` and holds
``pass`` (kind, level, read stream settings) until the next start. The shadow
job ``job`` and the selected bank's ``curves`` are stable from the first pass
of a job to its completion. Every unit that takes part in a pass pulses its
``done`` once for that pass, after its last handshake of the pass. The next
pass starts when every participant has pulsed ``done`` and the write master is
idle, which is the fence of the specification. The controller reads the
idle flag from the second cycle after the last done pulse, so a write master
that turns busy a cycle late is still seen.

.. list-table::
   :header-rows: 1
   :widths: 16 28 56

   * - Pass
     - Units
     - Read streams
   * - pyramid
     - rd, luma, pyramid
     - 0: raw chunk pairs
   * - reconstruction at level k
     - rd, recon
     - 0: G(k); 1: G(k+1); 2: E(k+1) when k + 1 is below N
   * - apply
     - rd, luma, apply
     - 0: raw chunk pairs; 1: gain plane
   * - fused
     - rd, luma, pyramid, apply
     - 0: raw chunk pairs; 1: gain plane with ``GAIN_IN``

Channels
--------

Every channel is a valid and ready pair with the data held while valid is
high and ready low. A ready that leaves a unit comes from a flop and can be
high before its valid, because every unit is laid out as its own parts and
a path from an input straight to an output gets no time there. The
reconstruction unit therefore takes its three read streams through two-entry
skid buffers, which keeps one beat per cycle. The read and write masters
drive ``rready`` and ``bready`` high, and the block top ANDs them with
``rst_ni``.

Read streams
~~~~~~~~~~~~

``tcn_ltm_rd`` delivers each enabled stream of the pass as 128-bit beats in
stream order (``tcn_ltm_rd_beat_t``). A stream is a number of rows of
``row_bytes`` each, ``ceil(row_bytes / 16)`` beats per row, starting at
``base`` and ``stride`` apart. A chunked stream reads two rows per quad row,
in 16-beat chunks, top chunk first (``bottom`` low) then the same chunk of the
bottom row. ``chunk_last`` marks the last beat of every chunk of either row,
``row_last`` the last beat of a row (in a chunked stream, of the bottom row),
and ``frame_last`` the stream's last beat. In a plain stream ``chunk_last``
marks every sixteenth beat of a row and the row's last beat, and ``bottom`` is
low. The ``rows`` of a chunked stream counts memory rows, so it reads
``rows / 2`` quad rows. Beats past the row's bytes carry
whatever memory holds, and consumers ignore them.

Stream 0 goes to both the luma and the reconstruction unit, and stream 1 to
both the apply and the reconstruction unit. Each consumer holds its ready low
outside its own passes, so the top ORs the readies.

Write clients
~~~~~~~~~~~~~

A client pushes beats (``tcn_ltm_wbeat_t``, data and strobes) and burst
commands (``tcn_ltm_wburst_t``, address and length) on two channels, each in
burst order. A burst has one to sixteen beats and never crosses 4 KB, which
every client ensures with ``beats_to_page``. Each client's beats enter the
write master through a two-entry skid buffer. The write master stages at least
32 beats per client and issues a client's burst on AW only once all its beats
are staged, so W never waits on a client. Between clients it arbitrates
round robin at burst boundaries. ``idle`` is high when no burst awaits its
response, no W beat is owed, and no beat or burst is staged. The clients are
the apply (output), the pyramid (levels), the reconstruction (E and gain
planes) and the luma (histogram record).

Datapath
~~~~~~~~

The luma sends one ``tcn_ltm_g0_t`` per quad to the pyramid in the pyramid
and fused passes, and one ``tcn_ltm_quad_t`` per quad (four raw pixels and G0)
to the apply in the apply and fused passes, both in raster order of the quad
grid. ``chunk_last`` marks the last quad of a chunk, where the apply closes the
top and bottom output chunks.

Halt and flush
~~~~~~~~~~~~~~

``halt`` is high from the start of a halt until the flush. The read master
issues no AR and discards R data, and the write master issues no new AW and
sends the W beats owed for issued AWs with zero strobes. The write master's
staging and idle flag see the halt one cycle later than its AW and W logic,
so from the second cycle of a halt every client beat and burst is taken and
dropped. Datapath units may
stall meanwhile. Once both masters have nothing outstanding, the controller
pulses ``flush`` for one cycle, which returns every unit to its reset state,
staging included.

Clock gating
~~~~~~~~~~~~

Every unit gates its own clock through ``tcn_clock_gate``, open while it has a
pass, data or a flush to handle. The read and write masters also open on
``rvalid`` and ``bvalid``, so a stray response is taken at any time.

Targets
-------

The block's targets are its own. Each is measured by a top-level case of the
test plan.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Figure
   * - Full-resolution passes
     - at least 1.8 input pixels per cycle averaged over the pass, with
       80-cycle read latency and AW and W ready 70% of cycles, on a
       1024 x 576 frame with N = 5
   * - Whole jobs
     - at most 0.66 cycles per input pixel for a fused job and 1.22 for a
       three-pass job, every pass and fence included, on the same frame
   * - AXI bytes
     - at most 1.05 times the ideal on the same frame, the ideal being every
       plane that a pass needs read once and every plane it produces written
       once, with no stride padding
   * - Accuracy
     - output within 1 LSB of a float model, given the design's own final log
       gain, on 99.9% of pixels and never more than 2 LSB off; the final log
       gain within 1/128 stop of a float model of the whole algorithm, with
       the same curve and range tables, on every quad
   * - Invariants
     - identity curves return the scaled input exactly; a flat frame gets one
       gain; every gain lies within the job's clamps; the four pixels of a
       quad get one gain
   * - Tone
     - as stated under Tone targets in the interface specification: 6 +/- 0.3
       stops between regions 12 stops apart, texture within 10%, halo at most
       0.5 stop at every N in a three-pass job and 1 stop in a fused job whose
       edge moved 2 quads
   * - Power
     - an idle gap between video jobs at most 10% of active dynamic power;
       energy per 3840 x 2160 video frame reported for both sequences
   * - Timing and layout
     - slack at or above 0 at 2.60 ns before placement, the layout rules of
       the merge engine, and a gate-level test

The byte target is stated for its frame because small frames of odd size
lose more to the rounding of short rows up to whole beats (a 66 x 66
three-pass job in 16-bit containers reads and writes 1.14 of its ideal).

Budgets
-------

A full-resolution pass handles one quad every two cycles, so a 1024 x 576
frame takes 294,912 cycles at the peak rate and 327,680 at 1.8 pixels per
cycle. The reconstruction pass handles one level sample per cycle, about
49,000 cycles at N = 5. A fused job at exactly 1.8 pixels per cycle and one
sample per cycle needs 376,640 cycles of the 389,284 that 0.66 allows, and a
three-pass job 704,320 of 719,585. The margins, 12,644 and 15,265 cycles,
pay for the fences (one per pass and per reconstruction level, each about one
write latency plus the last burst, under 300 cycles), the switch between the
two rows of a chunk pair (absorbed by the luma's double-buffered chunk
buffer), and write backpressure (absorbed by the write master's staging of
at least 32 beats per client).

.. list-table:: SRAM at 8192-pixel width
   :header-rows: 1
   :widths: 40 60

   * - Store
     - Size
   * - Pyramid line buffers (level-1 input is 4096 samples wide)
     - about 0.5 Mbit
   * - Gain-plane ring, five level-1 rows and one being filled
     - 6 x 2048 x 32 bits, 393 kbit
   * - Reconstruction rings, five coarse rows of G and E and one being filled
     - 6 x 1024 x (16 + 22) bits, 233 kbit
   * - Read reorder buffer
     - 256 beats of 128 bits, 32 kbit
   * - Write staging
     - at least 32 beats of 128 bits per client
   * - Histogram and curve banks
     - 2 kbit and 3.4 kbit, in flops

Algorithm choices
-----------------

The edge-aware upsample, the range table, E_FRAC and the default curves were chosen on a float
model of the whole algorithm (float log2, float levels, the same spatial taps, the same curve
points and a linearly interpolated range table without rounding) and then checked with the
bit-exact model.

Neighbourhood
~~~~~~~~~~~~~

A quad next to an edge that moved since the previous frame must find a level-1 sample of its own
side. Level-1 samples within one sample of an edge are mixed by the Gaussian, and with two quads
of motion the nearest sample of the right side can be two coarse samples away. The taps therefore
reach two coarse samples out in each direction (offsets -2, 0, +2 for an even index and -1, +2
for an odd one). This keeps the 3 x 3 tap count but needs coarse rows a - 2 to a + 2, so the
gain-plane ring and the reconstruction rings hold five coarse rows instead of three. The spatial
weights are all 1, because the range weight alone separates the sides and a flat weight keeps a
linear ramp exact.

.. list-table:: Halo of the candidate neighbourhoods, float model, default range table
   :header-rows: 1

   * - Neighbourhood (even index / odd index)
     - Taps
     - Three-pass halo, worst N
     - Fused halo, 2 quads
   * - a-1, a, a+1 weighted 1, 2, 1 / a, a+1
     - 9, 6, 4
     - 0.46 stop
     - 4.93 stops
   * - a-2 to a+2 weighted 1, 2, 2, 2, 1 / a-1 to a+2 weighted 1, 2, 2, 1
     - 25, 20, 16
     - 0.24 stop
     - 0.38 stop
   * - a-2, a, a+2 / a-1, a+2, all weighted 1 (chosen)
     - 9, 6, 4
     - 0.21 stop
     - 0.25 stop

The range weight is 16 bits, with 8 fraction bits kept from the interpolation of the table.
Fewer bits fail where the coarse taps of a quad next to an edge fall on the 2-to-1 segment of
the default table, because there the rounding of two small weights shifts the weighted mean
between the two sides. On a step from 5626 to 127 through one column of 780 at N = 3 with the
default tables, the bit-exact model is 0.0087 stop from the float model with 6 fraction bits,
above the 1/128 stop target, and 0.0014 stop with 8 bits, the same as with the interpolation
not rounded at all.

Measured figures
~~~~~~~~~~~~~~~~

.. list-table:: Tone figures, default tables, worst over eight edge positions
   :header-rows: 1

   * - Case
     - Halo, float model
     - Halo, bit-exact model
     - Tone
     - Texture amplitude
   * - Three-pass, N = 2
     - 0.186
     - 0.186
     - 5.999 to 6.005
     - 0.247 to 0.250
   * - Three-pass, N = 3
     - 0.138
     - 0.138
     - 5.999 to 6.005
     - 0.247 to 0.250
   * - Three-pass, N = 4
     - 0.167
     - 0.158
     - 5.999 to 6.005
     - 0.247 to 0.250
   * - Three-pass, N = 5
     - 0.209
     - 0.202
     - 6.001 to 6.007
     - 0.247 to 0.250
   * - Fused, 2 quads of motion
     - 0.254
     - 0.249
     - 6.001 to 6.007
     - 0.247 to 0.250
   * - Fused, 4 quads of motion
     - 4.968
     - 5.202
     - 6.000 to 6.008
     - 0.247 to 0.250
   * - Fused, 8 quads of motion
     - 5.945
     - 5.995
     - 5.999 to 6.008
     - 0.247 to 0.250

Halo, tone and texture are in stops. At 4 and 8 quads of motion the quads between the old and
the new edge position find no level-1 sample of their own side within reach, so they take the
gain of the other side, which is nearly the full 6-stop difference of the two regions' gains.
Video with faster motion at high-contrast edges must use the three-pass sequence.

Accuracy
~~~~~~~~

The accuracy case is a 1024 x 576 frame at N = 5 with 40 regions between 3 and 19 stops, a
texture of +/-0.3 stop, a 2-stop bar, Poisson-Gaussian noise, a pedestal of 256, unequal luma
weights and each of the four Bayer phases, with strong curves: a base curve with slopes from 0.9
down to -0.19, and detail curves of slope 2, 1.5, 0.5 and 1.25 below half a stop.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Target
   * - Final log gain against the float model, every quad
     - 0.0010 stop
     - 1/128 stop (0.0078)
   * - Output against the float scaling of the design's own log gain, beyond 1 LSB
     - 2.1e-6 of pixels
     - 0.1 %
   * - Largest output error
     - 1.09 LSB
     - 2 LSB

An output error above 1 LSB needs an output near full scale, where the mantissa error of the
interpolated exp2 table (up to 1.65 units of 2^-15) adds up to 0.65 LSB to the rounding.

Error budget
~~~~~~~~~~~~

.. list-table:: Log-domain error against the float model
   :header-rows: 1

   * - Source
     - Bound or measured value
   * - G0 table, interpolation and rounding
     - 0.00055 stop measured
   * - Level rounding, G(1) to G(5)
     - 0.00044 stop measured
   * - Base curve rounding
     - 2^-12 stop (0.00024)
   * - Detail curve rounding, per level
     - 2^-14 stop (0.00006)
   * - Total with the range table interpolated without rounding, mostly quantized guides
       through the range weights
     - 0.0010 stop measured
   * - Range weight rounding (8 fraction bits)
     - no change of the measured total
   * - Division rounding, E(4) to E(1)
     - 2^-17 stop per level
   * - E(1) rounding to Q4.11 and the final division
     - 2^-11 stop (0.00049)
   * - Total, measured
     - 0.0010 stop, against 0.0078

The E planes carry 16 fraction bits. With 13 fraction bits the measured total was 0.0022 stop,
so 16 bits leaves the budget to the guides and the weights and costs nothing in a 32-bit word.
