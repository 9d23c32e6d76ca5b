Test plan
=========

Tests are self-checking and run on fixed seeds with assertions on and every
register starting from a random value. Expected memory images come from the
bit-exact Python model of a job, written from the interface specification,
and error bounds from the float model. ``make test`` runs them all.

Unit testbenches
----------------

Only the hardest units have a testbench of their own. Their expected values
come from behavioural models written from the specification, not from the
RTL.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Checks
   * - ``unit/tile_fetch``
     - Windows against a behavioural model for jobs of 2 to 8 frames, widths
       and heights with partial tiles down to 2 pixels, reference index not
       0, random merge backpressure, estimator reads interleaved, reordered
       and interleaved read data with 80-cycle latency, and AXI rules.
       Without alignment every needed beat must be read exactly once, and
       with it no more bytes than whole windows would take.
   * - ``unit/ingress_wr_arb``
     - The ingress write arbiter between the raw and pyramid clients and a
       write master model that writes bursts of its own and has random
       buffer space. Every request taken from a client must reach the
       master unchanged and in order, every beat the master takes is
       compared with the beats of that request, and no client beat may be
       taken before its request. ``raw_done`` is compared with the last raw
       burst of a job, and the pending pyramid request and the next value
       of the burst flag are checked in every cycle. A request
       offered while the master is busy must stay offered and unchanged
       through a halt that starts 1 to 6 cycles later, until the master
       takes it, and no new request may be offered in a halt. 200,000 random
       cycles follow with changing rates and a halt about every 1,500
       cycles, which flushes after 1 or 8 cycles or once the open burst
       has ended.
   * - ``unit/merge``
     - Tiles of 2 to 8 frames with random windows and parameters, the four
       clip situations, rejected alternates returning the reference, partial
       tiles down to 2 x 2, back-to-back tiles, output backpressure,
       statistics, and cycles per full tile. A second weight pipeline takes
       directed points of the weight table (``d`` at 0, 1 and its largest,
       negative ``M9``, ``V`` at its floor and its largest, ``E`` at -57
       and 21, exact ties at ``t`` = 255, 256 and 257, ``K`` at 0 and 255)
       and 20,000 random points with gaps between them.
   * - ``unit/normalizer``
     - Every weight sum from 1 to 2048 with sums near full scale, with
       every contribution at 60,000 and with random contributions, then
       non-positive sums, the zero weight sum, and 200,000 random sums and
       weight sums, all against exact division.
   * - ``model/self_test``
     - The model's normalization against exact fractions, the three
       invariants, the vectorized merge, pyramid and denoiser against
       per-pixel loops, and the denoiser's output rectangles covering the
       frame once. The denoiser loop runs on frames down to 8 x 6 with ``H``
       of 0 to 255, the largest noise values and zero weight sums, and
       reaches every tap count from 1 to 25. The include threshold is
       compared with ``16 * d * d < H * var`` at the squares and on random
       values, and filtered jobs in all four Bayer phases are compared with
       the loop. On the levels of ``align_g2_fallback`` the hole tiles must
       keep the scene's motion, and must lose it when the G2 fallback is
       replaced by (0, 0), by the vector of another alternate, by that of
       a neighbour other than the rule's, or by random vectors.
   * - ``unit/motion_est``
     - Vectors against a behavioural estimator for jobs of 2 to 4 frames and
       odd sizes, global and local shifts, a shift beyond the G1 limit that
       takes the fallback, saturated regions, a flat tile with a margin,
       alignment off, random backpressure, and a flush in mid-job. Every
       window row written to the search buffers is compared with memory,
       including rows that take kept beats, and a job whose G2 blocks reach
       three distinct seeds must reuse kept beats in some G2 window.
   * - ``unit/denoise``
     - Denoised rectangles against a behavioural 5x5 filter written from
       the specification. Lines 3 and 4 pixels from tile, rectangle and
       frame edges, every Bayer phase with its own noise per channel, 2-pixel
       last tile columns and short last tile rows, an 8192-pixel-wide job
       that fills the row carry, back-to-back jobs of different widths, two
       flushes inside a rectangle, bypassed jobs, and random backpressure on
       both sides.
   * - ``unit/lib``
     - The ASAP7 RAM wrappers over behavioural macro models, for shapes that
       land on every macro, several rows and columns of macros, and flops,
       against a reference memory; read data held across writes and idle
       cycles. 1R1W writes with random lane enables, with lanes of 2 to 8 on
       flops and on every register-file macro, one lane crossing a macro
       column, and reads without the hold compared in their valid cycle
       only. ``tcn_fifo_ram`` against ``tcn_fifo`` cycle for cycle for
       six depths and widths, with random rates and flushes.
   * - ``unit/lib_sim``
     - The same testbench over the simulation models, whose same-cycle
       read check is active throughout.
   * - ``model/align_self_test``
     - The vectorized estimator model against a per-candidate loop on four
       sizes with highlights and margins, and the displaced windows against
       direct indexing.

Top-level cases
---------------

Each case in ``dv/tests/cases`` runs through the whole block and compares
every byte written with the model's memory image.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Case
     - Checks
   * - ``video_pair``
     - Two-frame video jobs at equal exposure and as a 2:1 pair, and the
       float-model bound.
   * - ``burst8``
     - An eight-frame burst with defect replacement and statistics.
   * - ``bayer_phases``
     - All four Bayer phases with 2-pixel last tiles and border defects.
   * - ``back_to_back``
     - Three jobs streamed without a pause, each ingest overlapping the
       previous merge.
   * - ``invariant_static``
     - Static noiseless bursts return their input, also above the clip
       level.
   * - ``invariant_reject``
     - A region rejected in every alternate returns the reference exactly.
   * - ``clip_rules``
     - Clipped alternate, clipped reference, and every frame clipped with
       the fallback frame.
   * - ``clip_burst_reference``
     - A noisy four-frame burst with a square clipped in every frame below
       the raw ceiling, so the frames differ there, returns the reference
       exactly in that square.
   * - ``defect_on_off``
     - Hot and cold pixels replaced or passed through.
   * - ``write_backpressure``
     - Defect replacement and pyramid writes of a 256 x 64 burst with AW
       and W ready in 8% and 10% of cycles, so that the stream stalls.
       Only the memory image is checked. That the line buffers fill is not.
   * - ``pedestal_shadows``
     - Shadows near black with per-channel black levels and a pedestal.
   * - ``pyramid``
     - G1, G2 and G3 read back from memory, with clamped edges.
   * - ``statistics``
     - Statistics records of a five-frame bracket, buffers above 4 GB, and
       a tile rejected in every alternate that must return the reference
       exactly.
   * - ``tall_burst``
     - A two-frame burst 4160 lines tall with its input at 8 GB, so that
       the windows of the last tile row start at raw row 4126.
   * - ``tall_bracket``
     - A two-frame bracket at the largest height of 6144 lines with the
       pyramid, defect replacement, the denoiser and statistics, and with
       defects and bright rows on both sides of raw row 4096. The denoiser
       must change at least 85% of the pixels.
   * - ``exposure_match``
     - A late push and a dropped frame in a two-exposure stream.
   * - ``exposure_halt``
     - ``CTRL.ABORT`` in a two-exposure stream while one job ingests and the
       previous one merges, once inside a long frame with the stream
       running and once inside a short frame with the stream stopped. The
       halted jobs must raise neither completion cause and leave
       ``JOBS_DONE``, ``LAST_DONE`` and ``LAST_INGESTED`` unchanged. The
       jobs pushed after the cause is cleared must skip the rest of the cut
       frame and an unpaired short frame, and pair their long and short
       frames.
   * - ``stream_faults``
     - Short and long lines, too few and too many lines, a start of frame
       inside a line, and the line timeout in the last frame.
   * - ``stream_missing_tlast``
     - Complete last lines without ``tlast``, followed at once by the next
       frame of the job, at once by the next job, and after a gap. Each
       faulted job must report a frame error, and the job that follows at
       once must not.
   * - ``refusals``
     - Every refusal code but the reserved code 9, a full queue, and a push
       while halted.
   * - ``feature_refused``
     - ``ALIGN`` refused without room for the pyramid, a bad pedestal
       refused with the curve, and the denoiser fields alone accepted.
   * - ``curve_output``
     - A non-monotonic random curve with steep ends and an identity-like
       curve, 2-pixel last tiles with partly strobed 16-bit rows, junk in
       the unlisted bank bits, and a job without the curve after them.
   * - ``curve_abort``
     - An abort while a curve job is being written under write
       backpressure, then a second curve job that must carry nothing left
       in the curve pipeline.
   * - ``curve_abort_load``
     - As ``curve_abort``, with the aborted job's bank reloaded right after
       the abort while the halt drains the curve pipeline, then a job on the
       reloaded bank.
   * - ``curve_banks``
     - Two queued jobs on different banks: the idle bank rewritten between
       the pushes, writes to a busy bank and beyond 129 words refused with
       PSLVERR and read back unchanged, and a freed bank reloaded for a
       third job.
   * - ``queue_push_restage``
     - Every push followed at once by the staging writes of the next
       descriptor, changed registers first, in reverse, shuffled and
       forward order. The first job enters ingest at once and three wait in
       the queue, and each runs with the values it was pushed with.
   * - ``queue_curve_lock``
     - Writes to a curve bank that a queued job names, repeated across each
       ingest and merge start so that one completes in the cycle of the
       shadow load and others one and two cycles later. After a push into an
       empty block the first write can complete only two cycles after the
       ingest start. Every write is refused and the banks read back
       unchanged.
   * - ``done_timing``
     - Eight jobs, each alone in the block, under write latencies from 16
       to 130 cycles. A ``STATUS`` read set up in the cycle after a job's
       last beat must show ``INGEST_BUSY`` clear. Each job completes in the
       third cycle after its last write response, and ``irq_o`` with only
       ``JOB_DONE`` enabled must rise two cycles later. Back-to-back reads
       from two and three cycles after that response must show
       ``STATUS``, ``JOBS_DONE``, ``LAST_DONE`` and ``JOB_DONE`` change
       together, with each register read just before and just after the
       completion.
   * - ``curve_read_traffic``
     - Both banks read back word by word while two curve jobs stream
       through the curve, so that register reads take the RAM ports of
       taken pairs, and a bank loaded before a reset of which only every
       third word and ``P[256]`` are written after it.
   * - ``curve_stride``
     - ``OUT_STRIDE`` with and without the curve, and a job at exactly twice
       ``WIDTH``.
   * - ``float_bound``
     - A noisy bracket against the float model.
   * - ``accuracy_static8``
     - A static eight-frame 256 x 192 burst with Gaussian noise of 12 DN,
       ``A`` 0 and ``B`` 144, against the float model.
   * - ``accuracy_poisson8``
     - The same scene with Poisson-like noise, ``A`` 256 and ``B`` 16,
       against the float model.
   * - ``accuracy_bracket16``
     - A static 1:4:16 bracket of a scene from 40 to 30,000 DN on a
       logarithmic scale, with Gaussian noise of variance ``2.7 s + 16`` for
       a noiseless signal ``s`` in DN, against the float model.
   * - ``cover_bracket8``
     - An eight-frame bracket with a highlight clipped in every frame but
       the shortest, and a tile rejected in every alternate that must
       return the reference exactly.
   * - ``psnr``
     - A static eight-frame burst gains at least 8.5 dB over its reference.
   * - ``throughput``
     - A four-frame 1024 x 768 job: merge rate, AXI bytes and float bound.
   * - ``throughput_aligned``
     - The same job aligned, with three shifted alternates and a highlight:
       merge rate, AXI bytes, float bound and vectors on at least 600 tiles.
   * - ``align_global``
     - Global shifts of 4, 12, 16, 20 and 124 raw pixels, horizontal,
       vertical and diagonal, with the reference not first in one job.
   * - ``align_regions``
     - A region moving against a static background, and against a
       background that moves too.
   * - ``align_edges``
     - Shifts of 16 pixels that push windows past all four frame edges,
       with 2-pixel last tiles and the Bayer phase 2.
   * - ``align_bracket_clip``
     - A moving bracket whose highlight is clipped in every frame but the
       shortest, which fills it from its displaced window. Besides the
       textured tiles, the four tiles of the highlight must get the scene's
       motion in both alternates. One of them does not, so the case fails
       (see the Known issues document).
   * - ``align_lamp``
     - A lamp at the ceiling beside textured tiles. The candidates that
       overlap it must not win, and the tiles beside it are named in the
       check.
   * - ``align_g2_fallback``
     - Two G2 blocks at the ceiling except for a textured hole in one tile,
       one with a block to its left and one first in its row, in three
       alternates that each move on their own. Every candidate of both
       blocks is rejected, so the hole's tile is searched around the G2
       fallback vector, and the tile before it moves 4 pixels further. The
       six hole tiles must get the motion of their region.
   * - ``align_flat_margin``
     - Noisy flat tiles with ``MARGIN`` set, and the AXI bytes.
   * - ``align_flat_noise4``
     - Four aligned 1024 x 768 frames of one level with independent
       Gaussian noise of 8 DN and no motion, ``MARGIN`` 4, 80-cycle reads
       and AW and W ready 70% of cycles. The G2 and G1 hysteresis must keep
       the row reuse, so the AXI bytes stay at most 1.12 of the ideal (the
       design without G2 hysteresis moved 1.130).
   * - ``align_burst8``
     - An eight-frame aligned burst with the reference in the middle, and the
       AXI bytes.
   * - ``align_video``
     - Aligned two- and three-frame video with per-frame gains, and the AXI
       bytes.
   * - ``video_curve_bytes``
     - The same kind of video jobs with the curve on, a random bank for the
       pair and an identity-like one for the triple, and the AXI bytes with
       16-bit output pixels.
   * - ``align_abort``
     - ``CTRL.ABORT`` while an aligned job estimates and merges, then an
       aligned job of another size from a clean estimator.
   * - ``align_abort_search``
     - ``CTRL.ABORT`` in four aligned jobs during the first tile's search,
       from 12 to 2,500 cycles after the merge start and before the first
       vector set, then two aligned jobs from a clean estimator.
   * - ``align_rate``
     - A four-frame 512 x 384 aligned job with 80-cycle latency: merge rate
       and AXI bytes.
   * - ``align_independent4``, ``align_independent8``
     - Four- and eight-frame 1024 x 512 aligned bursts whose eight 256 x 256
       blocks each move on their own by up to 64 pixels, so that every G2
       block searches three distinct seeds: AXI bytes, merge rate and
       vectors.
   * - ``align_three_seeds``
     - The same kind of scene at 512 x 512 with four frames, where each of
       the four 256 x 256 blocks moves on its own: merge rate, AXI bytes
       and vectors on at least 150 tiles. The vectors fail (see the Known
       issues document).
   * - ``denoise_bayer_phases``
     - Noisy bursts of 2 to 8 frames in all four Bayer phases at 98 x 70,
       66 x 130, 130 x 66 and 66 x 66, so that rectangles cross tile borders
       and taps are mirrored at every edge, with per-channel reference noise
       and falling strength tables read at every index that a weight sum
       reaches (0 and 2 to 15).
   * - ``denoise_lines``
     - Vertical and horizontal lines of high and low contrast 3 and 4 pixels
       from the frame edges, from tile borders and from rectangle borders,
       at 130 x 98 and 98 x 130, where at least 90% of the pixels of each
       job must change.
   * - ``denoise_steps_phases``
     - Step edges at the same distances in all four Bayer phases, at widths
       of 100, 162, 94 and 226 and with last tile rows of 6, 2, 4 and 6
       rows, for ``H`` of 24 to 160 and per-channel noise values. At least
       90% of the pixels of each job must change.
   * - ``denoise_widths``
     - Four denoised jobs of widths 194, 64, 258 and 126 pushed back to
       back, so that each merge overlaps the next ingest.
   * - ``denoise_video_curve``
     - Two- and three-frame video with the denoiser and the curve, on a
       random and an identity-like bank.
   * - ``denoise_h_zero``
     - ``H`` of 0 at full strength keeps the centre alone, so the output
       must equal the merge.
   * - ``denoise_strong``
     - ``H`` and strength of 255 on a flat burst, which must gain at least
       6 dB of PSNR, and on a bright flat bracket near full scale, where
       ``H * var`` comes close to ``2^32``.
   * - ``denoise_statistics``
     - A five-frame bracket with highlights, a rejected region and
       statistics under write backpressure, then a job without the denoiser
       and a narrower one with it. The records are those of the merge.
   * - ``denoise_abort``
     - ``CTRL.ABORT`` while a denoised job writes its rectangles, then a
       denoised job of another size after the cause is cleared.
   * - ``denoise_abort_rectangle``
     - ``CTRL.ABORT`` at two points of two denoised jobs of different
       widths, each with writes and W beats outstanding, then a third
       denoised job that must complete cleanly.
   * - ``throughput_denoise_curve``
     - A four-frame 1024 x 768 job with the denoiser and the curve: merge
       rate of at least 1.8 input pixels per cycle and AXI bytes.
   * - ``throughput_denoise``
     - A two-frame 1024 x 768 video job with the denoiser: merge rate of at
       least 1.8 input pixels per cycle and AXI bytes.

   * - ``idle_gap_video``
     - Two exposure-matched video jobs with about 6,000 idle cycles between
       them, during which three frames are dropped, under the idle gate
       check.
   * - ``power_video``
     - Four aligned two-exposure 128 x 64 video jobs with the curve, the
       first three each followed by 40,000 idle cycles. ``make test``
       checks the memory image only, and ``make power`` takes its activity.
   * - ``idle_wake_first_beat``
     - Aligned jobs after idle gaps of 2,000 cycles and more following a
       completed job. The first beat of one job is offered in the cycle
       after its ingest start and must be taken at once, with its frames
       back to back, and another job waits 1,500 cycles for its first
       frame.
   * - ``idle_wake_back_to_back``
     - Three aligned jobs of two widths pushed after an idle gap, their
       frames arriving with no blanking within and between jobs.
   * - ``idle_wake_held_start``
     - Aligned jobs pushed while the block holds off the frame that begins
       them, because it pads the previous job's short last frame. The
       previous job is once without a pyramid after an idle gap, and once
       aligned with a start of frame inside a line.
   * - ``stall_pyramid_narrow``
     - Pyramid frames back to back with no blanking, a wide job and then
       64-pixel frames, with a 1,500-cycle write latency that uses up the
       write IDs. It aims at the pyramid stall with both frame contexts
       busy but does not reach it (see the known issues).
   * - ``pyramid_gate_wake``
     - An aligned video job and a pyramid burst streamed with 150- to
       400-cycle line gaps, long frame gaps and short beat gaps, so that
       the pyramid builder drains and its clock gate closes inside frames
       and between them. Every following beat must wake the builder, and
       the pyramid and output must match the model.

   * - ``error_read_slverr``
     - SLVERR on a read with sixteen reads outstanding, pushes refused during
       the drain and after it until the cause is cleared, the captured error,
       then a clean job.
   * - ``error_read_decerr``
     - The same with DECERR and reads returned out of order.
   * - ``error_same_cycle``
     - A read and a write error in the same cycle; the read error is the one
       captured.
   * - ``abort_reads``
     - ``CTRL.ABORT`` with sixteen reads outstanding and a push during the
       drain.
   * - ``error_write_owed``
     - SLVERR on an output write with W beats still owed, and an abort
       written during the drain, which is ignored.
   * - ``error_ingest_merging``
     - DECERR on one job's ingest write while the previous job merges.
   * - ``stray_responses``
     - Four responses for IDs that are not outstanding: counted, no halt,
       the job still bit-exact.
   * - ``stray_halt_idle``, ``stray_halt_writes_last``,
       ``stray_halt_reads_last``
     - One stray R or B response per abort, each after a reset and with
       every interrupt enabled, taken in each cycle from the ``CTRL`` write's
       access cycle to at least 20 cycles after the interrupt that ends the
       halt. The block is idle in the first case (cycles 0 to 34). In the
       others a merge is aborted with three reads and one or more writes
       outstanding under fixed latencies (cycles 0 to 80), so that a B
       response or an R beat is the last response of the halt, and a stray
       is also taken in each of the eight cycles after that response. Each
       stray must add exactly one to ``PROTO_ERRORS`` and raise
       ``PROTOCOL_ERROR``.
   * - ``frame_halt_sweep``
     - One start of frame per abort, each after a reset and with every
       interrupt enabled, taken in each cycle from the ``CTRL`` write's
       access cycle to at least 20 cycles after the end of the halt, so that
       one lands in the cycle where the halt returns the units to their
       reset state. The block is idle in the first sweep (cycles 0 to 34).
       In the others a two-frame job is aborted during its ingest with
       writes outstanding under fixed latencies, once between its frames
       (cycles 0 to 120) and once inside a frame whose stream has stopped
       (cycles 1 to 120). A start of frame that no job can take must add
       exactly one to ``FRAMES_DROPPED`` and raise ``FRAME_DROPPED`` and
       ``irq_o``. One taken in the access cycle between frames begins the
       job's next frame, which the halt discards without a count or a cause.
   * - ``halt_stream_ready``
     - Six aborts of two-frame jobs without alignment (128 x 64, 256 x 64,
       64 x 128, 192 x 96 and 384 x 64), each while the frames stream with
       ``tvalid`` high and AW and W ready are held low, so that the full
       write buffer holds off a beat: three in the first frame and three in
       the second, at different beats. ``s_axis_tready_o`` must be high in
       every cycle from the cycle after the ``CTRL`` write's access cycle
       until the write that clears ``ABORTED``, through 300 cycles with the
       writes still held and ``STATUS`` showing ``HALTED`` and
       ``DRAINING``, the drain after their release and the rest of the
       stream, whose starts of frame are dropped. A clean job follows each
       abort.
   * - ``reset_mid_traffic``
     - Reset with sixteen reads outstanding, with every port used in the
       first cycle after it, and again with W beats owed, followed by
       ordinary accesses. A job runs right after each reset.
   * - ``reset_idle_access``
     - Reset of the idle block before the first job and after a completed
       job, with every port used in the first cycle after each, then a job
       after each.
   * - ``reset_align_phases``
     - Reset inside an aligned job's last frame while the pyramid is built
       and ingest W beats are owed, and reset during an aligned merge
       with sixteen reads outstanding. Every port is used in the first
       cycle after each reset, and an aligned job follows each.

Every case that halts checks the drain bound: the cause must be raised
within 64 cycles of the later of the halt start and the last response or
owed W beat, with nothing outstanding by then.

The ``align`` cases compare the vectors in the model's statistics records
with the motion of the scene, on every full tile whose truth is unambiguous
and on any tile that the case names with its expected vector. A tile's truth
is unambiguous when it has texture above the case's ``min_texture``
(standard deviation of its 2 x 2 means, in DN), no pixel within 64 DN of the
clip level in the reference or at the displaced position, and a displaced
tile that lies inside the frame and inside exactly one region of uniform
motion. The memory compare then holds the design's records to the model's.
Scenes for these cases use the ``layered`` texture, whose coarse waves keep
G2 and G3 textured, and a ``margin`` drawn around the frame so that a shift
brings in new content instead of wrapping.

Random cases
------------

A random case is drawn from a seed by the random case generator described
in the verification README. It runs a sequence of legal jobs in up to four
phases, with at most 160,000 frame pixels (frames times width times height)
in the whole case. A phase either pushes one to four jobs back to back,
streams their frames as one stream and awaits each completion, or runs a
fault that halts the block, which about 45% of the cases have. After
every phase the interrupt causes raised since the previous phase are
checked, ``irq_o`` included, and cleared.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Parameter
     - Range
   * - Jobs
     - Mode video (2 or 3 frames), burst or bracket (2 to 8 frames), with
       at most 80,000 frame pixels per job. Width 64 to 224 and height 64
       to 160, even, a fifth of them a multiple of 32, so that most jobs
       have partial last tiles and many have an odd number of beats per
       line. Any reference index and Bayer phase.
   * - Exposure and levels
     - Gains of 0.5 to 6.0 in brackets and video, black levels of 16 to 184
       per channel, pedestal up to the lowest black level, clip level 3,000
       to 4,095, ``K`` of 0.25 to 6.0, and in 15% of jobs a ``CEILING``
       drawn from 256 to 65,535 instead of the software value.
   * - Features
     - Alignment in 40% of jobs with ``MARGIN`` 0 to 96, the pyramid alone
       in 12%, defect replacement in 30% with thresholds of 0 to 600, the
       denoiser in 35% with ``H`` 0 to 255 and a falling random strength
       table, the curve in 35% on either bank (random or identity-like
       contents, reloaded between phases), statistics in 50%, exposure
       match in 20% with distinct exposure indices.
   * - Scene
     - Any of the four textures, photon and read noise or none,
       highlights above the clip level, a rejected rectangle, hot and cold
       pixels. Scene motion in 80% of aligned jobs and 30% of the others:
       even shifts of up to 24 raw pixels on most alternates and regions
       moving by up to 16 pixels.
   * - Bus
     - Read and write latencies of 1 to 40, 40 to 200 or 200 to 600 cycles,
       reordered or in-order read data, AR, AW and W ready in 100%, 50 to
       100% or 10 to 100% of cycles, and in 15% of cases a stray R or B
       response.
   * - Stream
     - Junk in the ignored bits, beat gaps on up to 10% of beats, line gaps
       of up to 8 cycles and frame gaps of 1 to 64 cycles. In two thirds of
       the cases 10% or 30% of the frames carry one stream fault: a short
       or long line, too few or too many lines, a start of frame inside a
       line, or a source that stops until the line timeout (20,000 to
       40,000 cycles). The first two and last two lines and the shortest
       and longest truncations are drawn more often than others.
       Exposure-matched jobs may get a dropped leading frame and a sequence
       error that restarts the job.
   * - Refused pushes
     - A phase may begin with a push that breaks one field (codes 3 to 8
       and 10), and a phase of four jobs is followed by a push refused as
       the queue is full.
   * - Halts
     - One small job, sometimes with a second queued behind it that never
       receives frames, then ``CTRL.ABORT`` (right after the job's last
       beat or after the first read of its merge, with up to 300 further
       cycles) or an SLVERR or DECERR on a read of a raw row of the
       reference, a read of a pyramid row, a write of an output row or a
       statistics record, or the write of the job's last raw row. A push
       is refused with code 2 before the cause is cleared, then a clean job
       follows.

Every byte written is compared with the model, except in the buffers of
jobs that a halt dropped, and no byte outside the expected ones may be
written. Each completion is checked through ``JOBS_DONE`` and ``LAST_DONE``
with its error flags, the queue count after the pushes, every refusal code,
the cause, ``STATUS``, ``ERR_INFO``, the error address and ``AXI_ERRORS``
of each halt with the drain bound and no request during it, and the
counters and ``IRQ_STATUS`` at the end. A case that exceeds its cycle
budget fails through the watchdog.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Case
     - Seed and content
   * - ``random_estimator_error``
     - Seed 10006. Exposure-matched brackets of five and eight frames with
       a dropped frame and a restart, then a DECERR on a pyramid read of
       an aligned burst's reference with a second job queued, under
       500-cycle latencies with W ready in 17% of cycles, and a clean job
       after the halt.
   * - ``random_abort_strays``
     - Seed 10027. An abort during an aligned bracket's merge with a
       second job queued, then ten stream faults with the line timeout
       across bursts and video, an exposure-matched seven-frame burst, two
       refused pushes and a stray R response.
   * - ``random_ingest_error``
     - Seed 10016. Video and brackets with exposure-match restarts and
       stream faults, a DECERR on the write of a job's last raw row, and
       pushes refused with codes 3 and 10.
   * - ``random_queue_full``
     - Seed 10070. Four jobs of different widths queued and a fifth
       refused as the queue is full, streamed back to back with stream
       faults and the line timeout, then a seven-frame exposure-matched
       bracket, with 473-cycle reads returned in order.
   * - ``random_stats_error``
     - Seed 10001. An SLVERR on a statistics write with a second job
       queued, AW ready in 12% of cycles, aligned, pyramid and curve jobs,
       and pushes refused with codes 7 and 8.
   * - ``random_long_last_line``
     - Reduced from a random case. The last line of a job's last frame
       carries three extra beats and the next job's frames follow at once.
       The job must report a frame error and the next job must not take
       the beats.

Seeds 10001 to 11169 of the generator were run offline with
``scripts/run_random.py`` and all passed. They held 5,318 accepted jobs
(1,703 of two frames and 255 of eight), 519 halts (198 aborts and 321
error responses, 26 of them on pyramid reads), 2,648 stream faults,
1,079 exposure-matched jobs, 593 refused pushes besides those of a halt,
and 187 stray responses. They took 272 million cycles, from 110,510 to
674,447 per seed. The generator did not then place a long line last in a
job's last frame. It does now, and seeds 20001 to 20060 were run with it
and passed, three of them with such a line. An earlier generator, which
drew fault lines uniformly, ran seeds 1 to 235. Seed 117 failed on the late
last line of a job's last frame, which ``random_long_last_line`` keeps, and
the other 234 passed.

Bound checkers
--------------

Concurrent assertions are bound into the top and into every unit: AXI
payload stability, one response per burst, no ID reused while outstanding,
W beats equal to ``AWLEN + 1``, no 4 KB crossing, no response for an ID that
is not outstanding, AXI-Stream and APB handshakes, FIFO and queue bounds,
weights within 0 to 256, shadow registers changing only at a stage
start, no clock-gated register bank of the job controller or the curve,
and no register of the pyramid builder, changing while its gate is closed,
the builder's gate open for every transfer and closed when it has nothing,
no curve bank written while a queued job uses it, a curve pipeline that
stays empty in jobs without the curve, and a denoiser that finds exactly
one threshold for each pair it emits.

Two more checkers at the top run in every case. The order checker keeps the
descriptors pushed at the APB port and requires the job started by the merge
to match the oldest of them. Each output burst of that job must then be the
next row burst of the next tile in raster order, or of the next shifted
rectangle with ``DENOISE`` set, with strobes covering exactly the row's
bytes. Each statistics record must follow its rectangle, and every rectangle
and record must be written by the job's completion. The idle gate checker
requires the gate enables of the ingress datapath, the pyramid builder, the
fetcher, the estimator, the merge, the denoiser and the writer to be low
once the block has been idle for 64 cycles, which means no job pushed and not completed, no AXI burst or W beat
outstanding, no halt and no APB access. The job controller's APB decoder
and queue control and the ingress frame-start watcher run on the ungated
clock. The gates of the job controller's staging, queue entries, shadow
sets and descriptor checker, and of the two curve banks, must be closed as
well. The record bank is left out, because it opens for one cycle to count a
frame dropped between jobs.

Formal proofs
-------------

SymbiYosys proves the queue bounds, the shadow rule, the stage order and
the abort bound on the job queue (``job_queue``), the tile order on the
fetch scheduler for every legal frame size, frame count and reference
(``fetch_sched``), the ID, beat-count and response rules of both bus
masters (``fetch_axi_rd`` and ``out_axi_wr``), and the order of the write
master's beat buffer (``out_beat_fifo``), all unbounded. The row order of
the rectangle writer (``out_rect``) is proved to a depth of 16 cycles. The
cover runs reach sixteen bursts outstanding on both masters and a 16-beat
burst completing.
The proofs read the 1R1W simulation model, so they also prove that no RAM of
those units is read in the cycle its word is written. ``make formal`` runs
them. The proof table, with each depth, run time and
the checker assertion that mirrors each property in simulation, is in the
Formal proofs document.

Code coverage
-------------

``make coverage`` builds the top-level and unit testbenches with Verilator
line coverage, runs every top-level case and unit testbench once on seed 1,
and merges the results. Verilator counts each arm of an ``if``, ``case`` and
``?:`` as a branch. Figures cover the RTL only, and a line counts as covered
when any instance of its module reaches it.

.. list-table::
   :header-rows: 1

   * - Measure
     - Required
     - Measured
   * - Lines
     - 90%
     - 97.8% (1437 of 1470)
   * - Branches
     - 90%
     - 98.0% (1557 of 1588)

Waived lines are listed with a reason each beside the coverage target, and
only lines that cannot be reached by design are waived (defaults of case
statements whose items cover every value). Most remaining gaps are clamp
arms and backpressure branches. Case items that end in ``return`` inside a
function are never counted by Verilator, so they stay uncovered.

Cover points
------------

The cover points are cover properties of a checker module bound into the
top, built with Verilator's user coverage by ``make coverage``. They watch
the ports and the signals between units, so that they stay valid while a
unit's internals change. The line timeout and the pyramid builder's stall
are seen inside the ingress unit, because no port shows them. A count is
the number of cycles in which the condition held, summed over every run.

The report lists every point with its count and the runs that hit it. A
point that is not hit fails ``make coverage`` unless
``dv/cover_waivers.txt`` lists it with a reason. A waiver for a point that
is hit or does not exist also fails, as do a run without coverage data, a
line of the data that cannot be parsed, and a labelled cover property that
is missing from the data.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Cover point
     - Condition
     - Case
   * - ``window_off_left``, ``window_off_right``, ``window_off_top``,
       ``window_off_bottom``
     - A tile goes to the merge with an alternate whose displaced tile
       (the window without its halo) reaches past that edge of the frame.
       Taken from the tile descriptor and the job's size and reference.
     - ``align_edges``
   * - ``clipped_but_shortest``
     - In a job of three or more frames, a tile pixel is clipped in every
       frame but the one with the largest gain, which must be unique.
       Taken from the window beats with the job's clip, black levels and
       pedestal.
     - ``align_bracket_clip``, ``cover_bracket8``
   * - ``partial_width_bayer0`` to ``partial_width_bayer3``
     - A merge starts on a job whose width is not a multiple of 32, for
       each ``BAYER`` value.
     - ``bayer_phases``
   * - ``slverr_sixteen_reads``
     - A read beat answers SLVERR while sixteen read bursts are
       outstanding.
     - ``error_read_slverr``
   * - ``abort_sixteen_reads``
     - ``CTRL.ABORT`` is written outside a halt while sixteen read bursts
       are outstanding.
     - ``abort_reads``
   * - ``push_queue_full``
     - A push is refused while four accepted jobs have not completed. Jobs
       are counted from accepted pushes and job completions, and a halt
       clears the count.
     - ``refusals``
   * - ``push_while_halted``
     - A push is refused between the start of a halt and the write to
       ``IRQ_STATUS`` that clears its cause after the drain.
     - ``refusals``, ``abort_reads``
   * - ``stray_read_response``, ``stray_write_response``
     - An R or B handshake carries an ID with no burst outstanding.
     - ``stray_responses``, ``reset_mid_traffic``
   * - ``line_timeout_padded``
     - The stream input starts padding a frame after ``LINE_TIMEOUT`` idle
       cycles.
     - ``stream_faults``
   * - ``curve_write_refused``
     - A write with every strobe set to a word of either curve bank is
       answered with PSLVERR.
     - ``curve_banks``
   * - ``video_2_frames``, ``video_3_frames``, ``burst_2_frames``,
       ``burst_8_frames``, ``bracket_2_frames``, ``bracket_8_frames``
     - A merge starts on a job of that mode and frame count.
     - ``video_pair``, ``align_video``, ``stray_responses``, ``burst8``,
       ``clip_rules``, ``cover_bracket8``
   * - ``slot0_rejected`` to ``slot6_rejected``
     - The merge hands over a statistics record whose alternate slot has
       a mean weight of 0, for each slot the job uses.
     - ``statistics`` (slots 0 to 3), ``cover_bracket8`` (all)
   * - ``pyramid_slots_full``
     - The first pixel of a frame waits at the pyramid builder while both
       frame-context slots are busy.
     - none, although ``stall_pyramid_narrow`` aims at it (see the Known
       issues document)

Power
-----

``make power`` takes the register activity of a ``power_video`` run into
OpenSTA on the synthesized netlist and compares the dynamic power of the
idle gaps with that of the jobs. The target is at most 10%, and the README
gives the measured figure. ``make test`` runs the same
case for its memory image only. In every case the idle gate checker
requires the unit gates to be closed once the block has been idle for 64
cycles.

Acceptance requirements
-----------------------

Each requirement of the acceptance list is traced below to the tests that
check it. "Bit-exact" means the memory image is compared with the model's.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Requirement
     - Tests and checks
   * - Every AXI burst gets exactly one response, and no ID is reused
       while outstanding
     - Proofs ``fetch_axi_rd prove`` (unbounded, k-induction with k = 2)
       and ``out_axi_wr prove`` (unbounded, k = 1): no AR or AW on an
       outstanding ID, each burst retired exactly once on its response,
       and a stray response reported without a retirement. In every case
       ``tcn_axi_checker`` flags a reused ID and any response, other than
       an injected stray, for an ID with nothing outstanding.
   * - Write beats match AWLEN
     - ``out_axi_wr prove`` (unbounded, k = 1), with
       ``out_beat_fifo prove`` (unbounded, k = 1) for the writer's beat
       buffer, and ``tcn_axi_checker`` in every case.
   * - Every tile of a job is written exactly once, in raster order
     - ``fetch_sched prove`` (unbounded, k = 6) for the tile headers of
       every legal size, frame count and reference, and ``out_rect bmc``
       (16 cycles) for the row bursts of each rectangle. The order checker
       holds every output burst of every case to the next row burst of the
       next tile in raster order, and every rectangle to be written by the
       job's completion.
   * - Shadow registers change only at a job boundary
     - ``job_queue prove`` (unbounded, pdr), and ``tcn_job_ctrl_checker``
       in every case.
   * - The descriptor queue never overflows or underflows
     - ``job_queue prove`` (unbounded, pdr), ``tcn_job_ctrl_checker`` in
       every case, and the full queue of ``refusals``.
   * - Abort completes within a stated bound
     - ``job_queue prove`` (unbounded, pdr): the halt ends with the flush
       at most 4 cycles after every unit reports idle. Every case that
       halts checks the 64-cycle drain bound in simulation.
   * - Weights within 0 to 1
     - The merge checker's assertions "alternate weight above one" and
       "contribution weight above two" in every top-level case and in
       ``unit/merge``. ``model/self_test`` holds a million random weights
       to 0 to 256 and, within the truncation of the table, to
       ``256 - 256 K d^2 / var``.
   * - A region where every alternate is rejected returns the reference
       exactly
     - ``invariant_reject`` compares every pixel of a region inside the
       offset rectangle with ``16 * (s - PEDESTAL)`` of the stored
       reference, and ``statistics`` and ``cover_bracket8`` do the same in
       brackets of five and eight frames. ``unit/merge`` and
       ``model/self_test`` check it on random tiles.
   * - A static noiseless burst returns its input
     - ``invariant_static`` compares every pixel of both jobs, including
       pixels above the clip level, with the stored reference scaled the
       same way. ``model/self_test`` checks the same for 2, 4 and 8 frames.
   * - A displaced window off the frame edge
     - ``align_edges``, bit-exact, with windows past all four edges. The
       model's displaced windows are checked against direct indexing in
       ``model/align_self_test``. Cover points ``window_off_left`` to
       ``window_off_bottom``.
   * - Highlights clipped in every frame but the shortest
     - ``cover_bracket8`` bit-exact, and ``align_bracket_clip`` bit-exact
       with the highlight tiles' vectors, which fail for one tile. Cover
       point ``clipped_but_shortest``.
   * - Widths not a multiple of 32 in all four Bayer phases
     - ``bayer_phases`` (widths 66, 98, 130 and 66 in phases 0 to 3),
       ``denoise_bayer_phases`` and ``denoise_steps_phases``, all
       bit-exact. Cover points ``partial_width_bayer0`` to
       ``partial_width_bayer3``.
   * - An SLVERR or abort with sixteen reads outstanding
     - ``error_read_slverr`` and ``abort_reads`` require at least sixteen
       reads outstanding when the halt starts, the drain bound, no request
       during the halt and a clean job after it. ``error_read_decerr`` does
       the same with DECERR.
   * - Merge rate of at least 1.8 input pixels per cycle, four frames,
       80-cycle read latency, random write backpressure
     - ``throughput``, ``throughput_aligned``,
       ``throughput_denoise_curve``, ``align_rate`` and
       ``align_independent4``, with AW and W ready in 70% of cycles.
   * - Within 1 LSB of 20 bits on 99.9% of pixels and never more than 4
       LSB
     - ``accuracy_static8``, ``accuracy_poisson8``, ``accuracy_bracket16``,
       ``float_bound``, ``psnr``, ``throughput``, ``throughput_aligned`` and
       ``video_pair`` measure ``float_within_1`` and ``float_max_error``
       against the float model of the target. It is the requirement's merge
       in double precision, with exact nine-tap means of ``d`` and ``m``, the
       penalty ``256 (K / 16) d^2 / var`` rounded to the nearest integer as
       the interface specification states, and its clip and fallback rules.
       The same cases check ``float_beyond_tie``, which counts the pixels
       that a near tie of the weight does not explain. The misses of the
       largest error, in ``throughput`` and ``accuracy_bracket16``, are
       listed known failures. ``model/self_test`` shows that
       ``accuracy_static8`` misses the target with ``d`` and ``m`` floored to
       whole pixels, and that the near-tie check counts a step of a weight
       that is not near a tie. The ``own_weights`` figures of the same cases
       measure accumulation and normalization against a float merge with the
       model's own weights and fallback frame.
   * - PSNR gain of a static eight-frame burst of at least 8.5 dB
     - ``psnr``
   * - AXI bytes per job at most 1.12 of ideal
     - ``throughput``, ``throughput_aligned``, ``throughput_denoise``,
       ``throughput_denoise_curve``, ``align_rate``, ``align_burst8``,
       ``align_video``, ``video_curve_bytes``, ``align_flat_margin``,
       ``align_flat_noise4``, ``align_three_seeds`` and
       ``align_independent4``.
       ``align_independent8`` misses it.
   * - Idle gap at most 10% of active dynamic power by ``make power``
     - ``make power`` on ``power_video`` (see Power above).
   * - Reset alone
     - Every case starts from a reset with every register at a random
       value. ``reset_idle_access`` resets the idle block before its first
       job and again after a completed job, each time with every port used
       in the first cycle after the release.
   * - Reset in mid-traffic
     - ``reset_mid_traffic`` and ``reset_align_phases`` require sixteen
       reads outstanding, or W beats owed, or a frame still streaming, when
       each reset starts, and a bit-exact job after it.
   * - An access in the first cycle after reset
     - The first reset of ``reset_mid_traffic`` and both resets of
       ``reset_align_phases`` and ``reset_idle_access``: an APB write and read without wait states,
       ready high on the stream, R and B ports, a start of frame and stray R
       and B responses offered at the first edge and taken at the next, and
       no AR, AW or W for two cycles.
   * - Backpressure, errors and reset under traffic, from a random initial
       state, with assertions on
     - Every case and unit testbench runs with Verilator assertions on and
       random initial values. Ready percentages are drawn from 60 to 100
       unless a case sets them, and ``write_backpressure``,
       ``curve_abort``, ``denoise_abort`` and ``denoise_statistics`` set
       them low. The ``error_`` cases inject error responses and the reset
       cases above reset the block, each while bursts are outstanding. The
       random cases draw ready percentages down to 10 and latencies up to
       600 cycles, and halt the block by an abort or an error response on
       each client under that traffic.

Tone-mapping engine
-------------------

The tone-mapping engine has its own testbench, ``tb_ltm_top``, which plays a
case folder against ``tcn_ltm_top`` as a black box and checks every byte
written against the bit-exact model (``dv/ltm/model``), written from the
Tacna-LTM interface specification. The folder format is in the tone-mapping
verification document. ``scripts/run_tests.py --block ltm`` runs the
engine's tests alone.

Unit testbenches
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Checks
   * - ``unit/ltm_ctrl``
     - Register reset values and access rules, each refusal code and their
       priority, the plane layout for several sizes against formulas in the
       testbench, the pass sequence and stream settings of both sequences at
       N = 2 and 5 with done pulses from a stub in random order and delay,
       the fence, completion and the interrupt, the curve lock, an abort and
       an error with the halt, flush and cause.
   * - ``unit/ltm_axi``
     - Both masters against a behavioural AXI slave with random latency up
       to 120 cycles, reordered and interleaved R, 70% ready, B reordering,
       errors and stray responses: chunked and plain streams at widths that
       are not a multiple of the chunk and across 4 KB, consumers that wait
       on each other, every write byte once with its strobes, a halt with
       sixteen reads outstanding and owed W beats, and the raw stream's
       sustained rate.
   * - ``unit/ltm_luma_pyramid``
     - G0, histogram records and level planes against a behavioural model
       in the testbench for the smallest frame at N = 5, odd level sizes in
       all four Bayer phases, both containers, the 8192-wide and 6144-high
       frames, saturated counts, slow writes and a flush in mid-pass.
   * - ``unit/ltm_upsample``
     - The edge-aware upsample against vectors from the bit-exact model,
       including constant planes and extreme weight sums, and its divider
       against integer division over every weight sum and 42-bit sums.
   * - ``unit/ltm_recon``
     - E planes and gain planes against the bit-exact model for eight level
       shapes, with saturation, stalls and a flush in mid-pass.
   * - ``unit/ltm_apply``
     - Output bursts against the bit-exact model with a gain plane, with an
       earlier frame's plane and without one, at widths from 64 to 8192,
       both containers and output widths, both clamps, at full rate and
       with random gaps.
   * - ``model/ltm_self_test``
     - A sample-by-sample implementation of the arithmetic against the
       vectorized model, validation, layout and the post-run checks' own
       fault detection.

Top-level cases
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Checks
   * - ``still_three_pass``
     - A three-pass still job.
   * - ``fused_chain3``, ``fused_no_plane``, ``three_pass_between_fused``
     - A fused sequence of three jobs chaining gain planes, a fused job
       without an input plane, and a three-pass job between fused ones.
   * - ``identity_exact``
     - Identity curves return ``round((p - P_in) 2^-S) + P_out`` exactly,
       in both containers and output widths.
   * - ``flat_frame``, ``gain_clamps``, ``quad_one_gain``
     - One gain over a flat frame, gains at both clamps, one gain per quad.
   * - ``tone_halo_n2`` to ``tone_halo_n5``
     - Two regions 12 stops apart with 0.25-stop textures at N = 2 to 5:
       tone, texture and halo as the specification defines them.
   * - ``fused_motion_2``, ``fused_motion_4``, ``fused_motion_8``
     - Edges moved by 2, 4 and 8 quads in fused jobs; the 2-quad halo at
       most 1 stop, the others measured.
   * - ``accuracy_n5``, ``accuracy_range_edge``
     - Final log gain within 1/128 stop of the float model on every quad,
       and the output against the float scaling of the design's own log
       gain.
   * - ``rate_fused``, ``rate_three_pass``
     - 1024 x 576 at N = 5 with 80-cycle read latency and AW and W ready
       70% of cycles: each full-resolution pass, each whole job and the AXI
       bytes against their targets.
   * - ``odd_widths``, ``smallest_n5``, ``bayer_phases``,
       ``containers_outputs``
     - Widths that are not a multiple of the chunk and odd level sizes, the
       smallest frame at N = 5, all four Bayer phases, both containers and
       output widths.
   * - ``hist_same_bin``, ``curve_lock``, ``refusals``, ``slow_memory``
     - Back-to-back quads in one histogram bin, a curve write to a locked
       bank, every refusal code, and slow AR, AW and W readiness.
   * - ``error_read_each_pass``, ``error_write_each_pass``,
       ``error_read_recon_drain``
     - An SLVERR or DECERR on R and on B in each pass of both sequences,
       with the captured error, the counts, and a clean job after the cause
       is cleared.
   * - ``abort_sixteen_reads``, ``abort_owed_writes``
     - An abort in each pass at the most reads the pass keeps outstanding
       (sixteen in the level-1 reconstruction), and with W beats owed.
   * - ``halt_recon_no_plane``, ``push_during_halt``, ``stray_responses``
     - A halt in the reconstruction pass followed by a job without an input
       plane, pushes refused during a drain, and stray R and B responses.
   * - ``stray_abort_idle``, ``stray_abort_read_last``,
       ``stray_abort_write_last``
     - One stray R or B per halt, in every cycle from the ``ABORT`` write to
       past the raised cause: on the idle block, and on a fused job aborted
       with reads and writes outstanding at fixed latencies, also counted
       from the cycle after the last outstanding response, which is an R
       beat in one case and a B response in the other. With every cause
       enabled each stray adds exactly one to ``PROTO_ERRORS`` and raises
       ``PROTOCOL_ERROR`` and ``irq_o``. A stray R and a stray B on the idle
       block long after the last halt are each counted once.
   * - ``reset_mid_pass``, ``reset_access``
     - Resets in mid-pass with traffic outstanding, and every port used in
       the first cycle after a reset.

A pass runs from its first AR or AW to the B response that completes its
writes, and a job from the later of its push and the previous job's last B
response to its own last B response. Every case runs with the port rules of
the specification checked each cycle and with the units' checkers bound.

Proofs
~~~~~~

SymbiYosys proves the queue count, the refusal of a push to a full queue,
the push order and the shadow rule on the queue alone with descriptors of
full width (``ltm_ctrl_queue``), and completion, one job at a time, the
curve bank lock and the controller's share of the abort bound behind the
APB port (``ltm_ctrl``). It proves the read master's burst shape, ID use,
stray handling, stream order and halt (``ltm_rd``). All three are
unbounded, and their cover runs reach every cover statement. The write
master and the order of plane and output rows have no proof yet. The
Formal proofs document gives each property with its checker assertion.
