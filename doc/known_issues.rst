Known issues
============

Each entry is a missing feature, a missed or unmeasured target, a failing
test, or a weakness found by a test, a review or by reasoning.

Features not complete
---------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Layout
     - ``make pnr`` lays the merge engine out in 28 parts and the
       tone-mapping engine in 16, the submodules of the units, the own logic
       of each unit top and the own logic of each block top, because every
       unit is above what one run can take on the build machine. No part
       has a combinational path from an input to an output. Six parts have
       been laid out to the end on the RTL of this release and meet setup
       and hold at both corners with no DRC violation: the glue of both
       block tops, of the ingress and of the job controller, and the
       estimator's search and scheduler (see the layout results in the
       implementation document). ``tcn_job_queue``, whose RTL changed, was
       killed in detailed routing when the build machine ran out of memory,
       and four more parts were stopped there earlier for the same reason
       or a full disk. The other parts of the merge engine and the other 15
       parts of the tone-mapping engine have not been laid out since the RTL
       changes that removed the paths across parts, so ``make pnr`` is not
       shown to pass. No layout of either block as one exists, and the wires
       between parts are timed in no run.

Targets missed or not measured
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - Timing at 2.60 ns on ASAP7
     - Met by both blocks before placement (see ``make synth`` in the
       README's results), with ideal clocks, no wires and data pins only,
       after ``repair_design`` has buffered the nets above the library's
       slew and capacitance limits. The reset is left out of that timing and
       driven by an ideal edge, because it has no buffer tree before
       placement. Hold is not checked there. After routing, 384 MHz is shown
       only for the parts in the Layout item above, each against port
       budgets of half the period on each side. The budgets add up for a
       path from a flop in one part to a flop in the next, and no part has a
       path across it from an input to an output, but the wires between
       parts are timed in no run.
   * - Never more than 4 LSB off a float model
     - Missed at near ties of the weight's rounding. Where an alternate's
       exact penalty lies that close to a tie (interface specification,
       Weights), its weight can be one Q0.8 step off the float model's, and
       the output then differs by about ``16 |v_f - u / 16| / (256 W)`` LSB,
       with ``v_f`` the alternate's scaled value in pixel units, ``u`` the
       output and ``W`` the weight sum in units of 1.0. A frame of high gain
       is noisier at the reference exposure, so its variance lets it keep a
       weight at larger differences, and the error grows with the frame's
       gain. At equal exposure such a step moves the float output by up to
       8.173 LSB (``float_tie_shift`` of ``throughput_aligned``), and the
       design is 4.069 LSB off at one pixel of ``throughput``. In the 1:4:16
       bracket ``accuracy_bracket16`` it is 36.224 LSB off at one pixel. The
       share within 1 LSB is met in every case (99.92% or more), and
       ``float_beyond_tie`` is 0 in every case, so every pixel more than 0.5
       LSB off is explained by near ties. Only an exact comparison of the
       products behind the penalty settles a near tie, and the design makes
       none.
   * - AXI bytes at most 1.12 of ideal
     - Missed by ``align_independent8``, eight frames of a 1024 x 512 scene
       whose 256 x 256 blocks each move on their own by up to 64 pixels, so
       that every G2 block has three distinct seeds. It moves 1.141 of the
       ideal bytes. Writes are at the ideal and the excess is in reads. The
       estimator's reader keeps the last two beats of every row of three G2
       windows per frame, which brings the four-frame case
       (``align_independent4``) to 1.107. By a count of the reader's
       traffic, the second and third G2 seeds still cost about 0.44 MB of
       the eight-frame job and the G1 windows about 2.6 MB, so removing
       every extra seed read would still leave this job above 1.12. Every
       other case of the suite meets the target.

Failing tests
-------------

A failing test is listed in the known failures of the test harness, where
each entry excuses one named figure of its case at its measured value. Every
other check of the case still fails the run, and so does any other value of
the excused figure.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``top/align_bracket_clip``
     - The highlight of this three-frame bracket is clipped in the reference
       and the middle frame, so the shortest frame fills it. Of the four
       tiles that hold the highlight, tile (3, 4) of the shortest frame,
       72% of it at the ceiling, gets the vector (-5, 4) where the scene
       moves by (-6, 4), so that frame is read 2 pixels off. 61 of the
       tile's pixels lie more than 30% from the noiseless truth, along the
       edge of the highlight. The design matches the reference model bit
       for bit, and every textured tile away from the highlight gets the
       scene's motion. The entry excuses ``job0.slot1_tile_3_4_vector`` at
       ``-5,4``.
   * - ``top/align_three_seeds``
     - Every 256 x 256 block of this 512 x 512 scene moves on its own, by up
       to 64 pixels, so every G2 block searches three distinct seeds. 18 of
       512 compared tiles, 16 of them within two tiles of an edge between
       blocks that move differently, get a vector other than the scene's
       motion. In six of the seven examined, the G3 vector is right but the
       G2 vector is not, so the G1 search starts more than two pixels from
       the truth. At the true motion the G2 block's window takes in part of
       a neighbouring block that moves differently, and a candidate around
       a neighbour's seed can win. The design matches the reference model
       bit for bit. The merge rate (2.34 pixels per cycle) and the byte
       count (1.092 of ideal) pass. The entry excuses ``job0.wrong_vectors``
       at 18.
   * - ``top/align_independent4``
     - Four frames of a 1024 x 512 scene whose eight 256 x 256 blocks each
       move on their own by up to 64 pixels. The AXI bytes (1.107 of the
       ideal) pass. 43 of 1,073 compared
       tiles get a vector other than the scene's motion, all of them within
       one tile of an edge between blocks, as in ``align_three_seeds``. The
       design matches the reference model bit for bit, and the merge rate
       (2.35 pixels per cycle) passes. The entry excuses
       ``job0.wrong_vectors`` at 43.
   * - ``top/align_independent8``
     - The same kind of scene with eight frames and the reference in the
       middle. The AXI bytes are 1.141 of the ideal, above 1.12 (see the
       target above), and 53 of 2,354
       compared tiles get a vector other than the scene's motion, 51 of them
       within one tile of an edge between blocks. The design matches the
       reference model bit for bit, and the merge rate (2.06 pixels per
       cycle) passes. The entries excuse ``job0.wrong_vectors`` at 53 and
       ``axi_byte_ratio`` at 1.1406.
   * - ``top/throughput``
     - One pixel of this four-frame 1024 x 768 job, at (886, 591), is 4.069
       LSB from the float model of the accuracy target, at a near tie of an
       alternate's weight (see the target above). The entry excuses
       ``job0.float_max_error`` at 4.069. Its share within 1 LSB (99.9855%),
       near-tie check, merge rate and byte count pass.
   * - ``top/accuracy_bracket16``
     - A static 256 x 192 bracket at gains 1.0, 4.0 and 15.996 of a scene
       from 40 to 30,000 DN on a logarithmic scale. One pixel, at (225, 49),
       is 36.224 LSB from the float model. The exact penalty of the
       15.996-gain frame is 241.511 and the design's weight is 15 against
       the float model's 14. That step moves the float output by 36.354 LSB,
       and the design's rounding to 28319 leaves 36.224 (see the target
       above). The entry excuses ``job0.float_max_error`` at 36.224. The
       design matches the reference model bit for bit, and the share within
       1 LSB (99.9226%) and the near-tie check pass.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Detail
   * - Cycle timing differs between simulation builds
     - The merge engine's top-level cases do not run cycle for cycle the
       same in the plain and in the coverage build of the testbench, with
       the same seeds. ``error_read_decerr`` started its first merge two
       cycles apart in the two builds, and answered its error with 16 and
       with 15 reads outstanding. The case now places its error by
       occupancy, so its check holds in both. The cause, an order of
       evaluation that differs between the builds in the testbench or
       around the clock gates, has not been found.
   * - Macro count
     - ``make synth`` places 201 RAM macros, where tens were planned: the
       fetcher 40 (its row store 36, its reorder buffer 4), the merge 42,
       the estimator 36, ingress 39, the denoiser 34 (the row carry 22, the
       line, column and threshold buffers 12) and the writer 10 (the curve
       banks 4). Apart from
       the packed ones, every register-file array uses more than half of
       each macro word, so write lanes would not shrink it further. The
       ingress defect line buffers are 14 one-port macros whose 24-bit
       words use 24 of 39 bits, and they are not packed.
   * - Coarse search
     - A G2 block searches +/-2 around the vectors of its own G3 block and of
       the nearest G3 blocks across its column and row. When all of them lock
       on an alias of periodic texture, or when the G3 level is a single
       block so that the other two seeds are (0, 0), the true motion is out
       of reach. Over the aligned cases with scene seeds 1 to 6 the
       reference model gets 56 of 20,784 compared tiles wrong, for example
       on a 320 x 256 frame moving 124 pixels, where G3 is one block.
   * - Estimator rules without a deciding case
     - The reference model was run over every aligned case with one
       estimator rule changed at a time, and one-line faults in the vector
       store and its reads were run against the estimator cases. The rules
       below decide no tile vector in any case, so a fault in them passes
       every test. Neither script is kept in the repository.

       * The fallback at G3, because no G3 block rejects every candidate.
         Faults that read the left block's or the row above's G3 vector from
         the wrong block, or give the first block a vector other than
         (0, 0), pass. Scenes with a G3 block at the ceiling except for a
         textured hole in its far half show each of them.
       * The G2 fallback of the first block of the frame.
       * The quarter rule's threshold. Rejecting at ``4 n <= P``, or only at
         ``n = 0``, changes no vector, in ``align_g2_fallback`` too.
       * The half of the G3 block that chooses ``s2``.
       * The ceiling test at G3, the comparison by ``SAD`` times ``n`` at G3
         and the raster order inside a ring.
       * The strict comparison of the hysteresis and its clause on a
         rejected ``Lv``.

       The skip of a repeated seed cannot change a vector. A fault that
       searches ``s2`` again when it repeats one earlier seed costs rate
       only (2.482 instead of 2.526 pixels per cycle in ``align_rate``).
   * - Flat tiles
     - G2 and G1 keep the left block's vector only while it lies in the
       window of the new prediction. G3 keeps none, so a G2 block whose
       seeds all moved away from its left neighbour's vector, which happens
       mostly where the seeds change in the middle and at the edge of a G3
       block, can change the vector of a flat noisy row. In
       ``align_flat_noise4`` this leaves the bytes at 1.071 of the ideal.
   * - Hysteresis on weak moving texture
     - With ``MARGIN`` large against a region's texture contrast, the left
       block's wrong vector is kept at G2 and G1, and G1 cannot undo a G2
       error of 8 raw pixels or more. In the reference model, a 10 DN
       texture of 1.5-pixel grain moving 12 raw pixels into a static scene
       loses every tile of the object at ``MARGIN`` 16 (240 of 904 tiles,
       against 15 without G2 hysteresis) and 41 at ``MARGIN`` 8. Beside a
       clipped highlight, 40 DN texture of 3-pixel grain at ``MARGIN`` 16
       gets 78 wrong tiles of 854 against 62 without. A 40 DN texture keeps
       its motion at every margin up to 16. The margin at G2 is a quarter
       of ``MARGIN`` for this reason, so software should keep ``MARGIN``
       near the expected noise of the gray levels. With the full margin at
       G2, a 16-pixel periodic pattern carried its alias into a neighbouring
       region of the same pattern with 10 DN texture at ``MARGIN`` 8, and
       that scene has not been run again with the quarter margin. These
       scenes are model runs, not cases of the suite.
   * - One margin for brackets
     - ``MARGIN`` is one value per job, while the gray levels of an
       alternate are noisier by its gain. On a flat 1x, 4x and 16x bracket
       at ``MARGIN`` 4, the 16x frame's vector still changes at 48% of the
       tiles along a row (18% at ``MARGIN`` 16), in the reference model. No
       case measures the AXI bytes of such a bracket.
   * - Fetch row store size
     - The fetcher's row store is 2,304 words of 128 bits (295 kbit) of 1R1W
       RAM, about twice the planned size, in 36 register files of 128 x 64.
       It uses every bit of its words, so write lanes do not shrink it, and
       only a smaller depth would.
   * - Estimator stores
     - The even and odd alternate-row buffers (32 words of 320 bits each)
       fill their words but only half of the 64 words of each of their ten
       64 x 64 register files. A search reads both buffers in the same cycle
       at different rows, so they cannot share macros, and a tiling from
       32 x 46 register files would take 14 macros instead of 10. The
       kept-beat store grew from 8 to 16 register files of 128 x 64 to hold
       the beats of three G2 windows per frame beside those of the G1
       window, and uses 56 of every frame's 64 words. The two reference
       row stores (32 words of 128 bits) use half the words of their four
       64 x 64 register files.
   * - Estimator read port
     - An estimator that stops taking read data keeps its read IDs, which
       leaves fewer for window reads.
   * - Denoiser rate
     - An interior tile streams 40 rows of 22 pairs, 880 cycles, against
       512 for the merge of a two-frame tile, so two-frame jobs run at the
       denoiser's rate (2.345 input pixels per cycle in
       ``throughput_denoise``).
   * - Denoiser row carry
     - The row carry holds 1.7 Mbit in 22 macros of 2048 x 39, the fewest
       that can hold it. The packing costs a 464-bit hold in flops for the
       upper bits of rows 32 to 36 until their shared word is written, and
       the shared word of row 7 leaves 13 of its 39 bits unused.
   * - Register-file read during a write
     - A 1R1W read of the word written in the same cycle fails a test
       through the simulation model, and is proved absent only for the RAMs
       of the two bus masters and the write master's beat buffer (in every
       reachable state) and of the rectangle writer (within 16 cycles). Elsewhere a collision in a state that no test reaches is not
       seen. The macros' result in that case is not modelled. The one-port
       model's check for unknown controls cannot fire under Verilator,
       which has no X.
   * - Shadows near black
     - ``pedestal_shadows`` checks the pedestal arithmetic bit for bit. No
       case measures the bias of a burst near black or its gain over the
       reference. On the case's four-frame job the model gives a gain of
       5.5 dB and a bias under 0.1 DN with the pedestal at 200, and 5.6 dB
       and the same bias with the pedestal at 0, so the scene cannot show
       the fault of clamping at black.
   * - Pyramid context stall
     - The pyramid builder stalls its input when both frame-context slots
       are busy. ``stall_pyramid_narrow`` aims at that state. A probe in
       simulation, over write latencies up to 8,000 cycles, ready rates down
       to 2% and widths from 64 to 8,192, found a slot released within a
       sixth of the next frame's time after its own frame's last pixel.
       Write backpressure slows the next frame as much as it delays the
       release, so no test reaches the state. Its cover point
       ``pyramid_slots_full`` is waived for that reason in ``make
       coverage``. The state has not been proved unreachable.
   * - Bus-master proof environment
     - The proofs of ``tcn_fetch_axi_rd`` and ``tcn_out_axi_wr`` keep
       ``halt_i`` high in the flush cycle, while the job controller lowers
       the halt in the cycle it raises the flush. The masters' stray and
       retirement rules in that exact input state are checked by the bound
       checkers in simulation only.
   * - Halt sweeps
     - In an iteration of ``stray_halt_*`` or ``frame_halt_sweep`` whose
       stray or start of frame is taken before the ``ABORTED`` interrupt,
       the interrupt it raises cannot be told apart from that of the halt,
       so the case checks the count and the raised cause but no rise of
       ``irq_o`` of its own, and it ends the halt at the status read, which
       checks the drain bound 4 cycles looser.

Tone-mapping engine
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Proofs
     - ``make formal`` proves the controller's queue, shadow set, curve
       bank lock and its share of the abort bound, and the read master's
       burst, ID, stray, order and halt rules. The write master's rules
       (beats matching ``awlen``, one B per burst, the owed beats of a
       halt) and the exactly-once order of plane and output rows have no
       proof yet and are checked only by the concurrent assertions of the
       checkers and the testbench in simulation.
   * - Coverage
     - ``make coverage`` measures the merge engine only. The tone-mapping
       engine's line, branch and cover-point figures have not been taken.
   * - Power and gate level
     - ``make power`` and ``make gls`` run on the merge engine only, so the
       tone-mapping engine's idle-gap power and energy per frame are not
       measured and its netlist has not been simulated. ``make synth`` and
       ``make pnr`` cover it (see Layout above).
   * - Sixteen reads outstanding in every pass
     - The read master gives the raw stream 8 IDs and each plane stream 4,
       so a pass holds at most 8 reads outstanding with one stream (the
       pyramid and fused passes), 12 with two (the apply pass and the inner
       reconstruction levels) and 16 only in a reconstruction level that
       reads three streams. ``abort_sixteen_reads`` aborts each pass at its
       own peak.
   * - Simultaneous requests
     - The outcomes of an abort or an error response in the completion
       cycle, a push and an abort in one write, a curve write in the
       completion cycle, a halt during a push's wait states, and an error
       response during an abort's drain are stated in the specification from
       a reading of the controller. No test drives them.
   * - Fused jobs at larger motion
     - The edge-aware upsampling reaches two level-1 samples, so a fused job
       whose edge moved by more than two quads gives the quads in between
       the other side's gain: the halo is 1.50 stops at 4 and 8 quads of
       motion toward the dark side and 5.20 and 6.00 stops toward the bright
       side (``fused_motion_4``, ``fused_motion_8``). There is no target
       for these, and the specification sends such video to the three-pass
       sequence.
   * - Moved edges at a frame border
     - Near a frame border the clamped taps repeat a blurred sample, so a
       diagonal edge that moved by 2 quads and meets the top border leaves
       its corner quad 1.37 stops off in the model, against 0.32 in a
       three-pass job. No case covers it.
   * - Repeated code
     - The tone-mapping testbench repeats the merge testbench's APB command
       interpreter (about 90 lines) instead of sharing it through
       ``dv/common``, and the tone-mapping write master repeats the response
       table of the merge engine's write master (about 36 lines) instead of
       a common library module. Both copies are tested with their block.
       The read master's proof harness repeats the slave model of the merge
       engine's read-master harness (eight runs of 6 to 16 lines) instead
       of sharing one harness module.
   * - Halt sweeps
     - In an iteration of ``stray_abort_*`` whose stray is taken before the
       ``ABORTED`` interrupt, the case ends the halt at ``HALT_WAIT`` and
       does not check the 64-cycle drain bound. Other abort cases check it.
       That the clock gates are closed when ``stray_abort_idle`` meets the
       idle block with a stray is inferred from the 5,000 idle cycles before
       it and is not seen at the ports.
   * - Reconstruction rate
     - Each fine row of a level loses 3 cycles priming the tap window and
       each level waits for three coarse rows before it starts, about 3.5%
       over one sample per cycle. The whole-job targets are met with it.
