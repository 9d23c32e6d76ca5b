Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through the plan and reported only faults they
could show, which are cases 1 to 8. A second review of the plan added cases
9 to 14, and a review of the move of the denoiser and merge stores into RAM
macros added cases 15 to 19. Cases 20 to 22 concern the RAM wrappers
themselves. Case 23 was found by the idle-gap power measurement, cases 24
and 25 concern the reach of the formal proofs, and case 26 concerns the
timing constraints of the layout runs. Cases 27 and 29 were found by the
gate-level simulation, case 28 by the byte count of a scene whose blocks
move independently, case 30 by the random job family, and case 31 by
the layout runs of the glue parts. Case 32 was found in a frame taller than
4096 lines, and case 33 in the float model of the accuracy target. A review
of the weight arithmetic that followed, and of port budgets that add up
across parts, gave cases 34 to 40. Case 41 was found by ``exposure_halt``
once the longer weight pipeline moved its abort against the output traffic.
Cases 42 and 43 were found by the layout runs under port budgets that add
up to one period, case 44 by a check of every port sentence after case 42,
and case 45 by the byte count of a flat noisy scene. The change for case 45
was reviewed by a reviewer who had no part in it, with the reference model,
which gave cases 46 and 47. Each row gives the
failing case, its severity, the change made, and the test, proof or run that
covers it. Where a row's test does not reach the whole case, the row says so.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A burst shifted by 16 raw pixels. With +/-1 refinement after 4:1
       decimation, every shift of 4 mod 8 is unreachable and some end 6
       pixels off.
     - high
     - Refinement is +/-2 at G2 and G1, the smallest radius that tiles the
       coarser grid.
     - ``align_global`` (shifts of 4, 12, 16, 20 and 124), ``align_regions``
   * - 2
     - Two-exposure video where a late push or a dropped frame makes a job
       pair S with the next L, and every later job stays swapped.
     - high
     - The exposure index travels in TUSER[3:1]. With ``EXP_MATCH`` set a
       job starts only at frame 0's index and an unexpected index restarts
       it with a sequence error. The ingest stage frees at the last
       accepted beat.
     - ``exposure_match`` (a push one frame late and a frame lost at the
       sensor), ``exposure_halt`` (an abort inside a long frame and inside
       a short frame of an ingesting job, then new jobs).
   * - 3
     - SLVERR with 15 reads outstanding, and a push accepted during the
       drain that is then silently removed with the queue.
     - high
     - A halt empties the queue at once and refuses pushes until software
       has cleared the cause.
     - ``error_read_slverr``, ``error_read_decerr``, ``abort_reads``
   * - 4
     - A reset with bursts outstanding; stale R and B responses from the
       interconnect are taken as new data and counts.
     - high
     - The reset must come with the interconnect's. A response for an ID
       that is not outstanding is discarded and counted as a protocol error.
     - ``reset_mid_traffic``, ``reset_align_phases``, ``stray_responses``
   * - 5
     - Weight sums of 513 and 514 with every contribution at 60,000: table
       plus Newton step is 3.7 LSB low.
     - medium
     - A remainder step after the Newton step corrects the quotient, so the
       result is correctly rounded.
     - ``unit/normalizer`` against exact division for every weight sum
       from 1 to 2048 at eleven fixed levels and one random level, and
       200,000 random sums. The levels include every contribution at
       60,000, in output units and in sixteenths, so sums of 513 and 514
       at that level are checked. ``float_bound`` holds a noisy bracket
       to the float model at the top level.
   * - 6
     - A static burst with a highlight above the clip level returns
       ``16 * (clip - black)`` instead of its input; weight was zero at the
       clip level instead of above it.
     - medium
     - Weight is zero only above the clip level; where every frame is
       clipped the output comes from one chosen frame (see row 13).
     - ``invariant_static``, ``clip_rules``
   * - 7
     - A bracket whose highlight is clipped only in the long reference:
       flat ceiling values tie every SAD candidate and the merge takes a
       short frame 8 pixels off.
     - medium
     - Pixels at the ceiling in either frame are left out of the SAD, and a
       block with under a quarter counted takes its neighbour's vector.
     - ``align_bracket_clip`` compares the vectors of the textured tiles
       and of the four highlight tiles with the scene motion. One highlight
       tile of the shortest frame is 2 pixels off, so the case fails (see
       the Known issues document). ``align_g2_fallback`` makes two G2
       blocks reject every candidate and names the tiles whose vectors
       their neighbour's vector decides.
   * - 8
     - The 2-pixel halo makes a 48-byte row cost four beats, so whole-window
       reuse reaches 1.21 to 1.24 of the ideal byte count.
     - high
     - Reads are whole beats, reuse keeps each row's partly used beat, and
       two tiles of columns are read per row burst where the vector allows.
     - AXI bytes of ``throughput_aligned`` (four frames aligned),
       ``align_video`` (two- and three-frame video), ``align_burst8``
       (eight frames), ``throughput``, ``throughput_denoise_curve`` and
       ``video_curve_bytes`` (two- and three-frame video with the curve).
   * - 9
     - Leaving clipped pixels out of a SAD sum favours a candidate that
       overlaps a lamp, because fewer pixels count. The vector ends 128
       pixels wrong with half the block still counted.
     - high
     - Candidates are compared by mean difference (each SAD multiplied by
       the other candidate's count), and a candidate with under a quarter of
       its pixels counted is rejected.
     - ``align_lamp``
   * - 10
     - An eight-frame burst whose last frame is one line short hangs,
       because no later start of frame ever ends it.
     - high
     - A line timeout inside a frame ends and pads the frame, sets the frame
       error and lets the job complete.
     - ``stream_faults``
   * - 11
     - Back-to-back video jobs with different buffers: the last rows of job
       n, still in the line buffers, leave with job n+1's base and gain.
     - high
     - Rows in flight carry their own job's context; the next job's settings
       apply from its first frame.
     - ``back_to_back``
   * - 12
     - Clamping at black before averaging biases shadows upward, so an
       eight-frame burst near black gains only 3.9 dB.
     - high
     - Ingress stores the black-subtracted value plus a pedestal; the merge
       removes it as a signed value and clamps only after normalization.
     - ``pedestal_shadows`` checks the stored frames and the output
       bit for bit against the model. No case measures the bias or the gain
       of a burst near black (see the Known issues document).
   * - 13
     - Where every frame is clipped, a burst returned the largest frame
       value, not the reference, so noisy highlights were biased upward.
     - medium
     - The output comes from the frame with the largest gain, the reference
       winning ties, so a burst returns its reference.
     - ``unit/merge`` (every frame clipped in a noisy burst, and in brackets
       whose largest gain is shared), ``clip_rules`` (the largest gain in a
       bracket), ``clip_burst_reference`` (a noisy burst clipped in every
       frame returns its reference exactly).
   * - 14
     - Noisy flat tiles get differing vectors, so the equal-vector reuse
       rule misses and a four-frame job reaches 1.16 of the ideal bytes.
     - medium
     - The estimator keeps the left neighbour's vector unless another
       candidate is better by a noise margin.
     - ``align_flat_margin``, ``align_flat_noise4`` (see case 45)
   * - 15
     - An interior pixel at (100, 100) is filtered from the taps at offsets
       -2, 0 and +2 only, 9 of the 25 of a 5x5 same-color filter, and the
       carries and line buffers were sized for that reach.
     - high
     - The filter takes offsets -4 to +4 in steps of 2. Rectangles stay
       shifted 4 rows up and 8 columns left, the row carry holds 8 rows and
       the column carry 12 columns.
     - ``denoise_lines``, ``denoise_steps_phases``, ``denoise_widths``,
       ``unit/denoise``, ``model/self_test``
   * - 16
     - Queue entries copied word by word into a register file after a push.
       A staging write two cycles later lands in the entry that was already
       validated, so a burst checked at gain 1.0 runs at 2.0.
     - medium
     - Queue entries stay registers, each behind its own clock gate that
       opens only for its push.
     - ``queue_push_restage``
   * - 17
     - With entries in a one-port register file, the curve-bank lock cannot
       read every queued job's bank within one APB access, so a bank that a
       pending job names can be rewritten.
     - medium
     - Covered by case 16. The bank and curve bits of every entry are read
       from registers.
     - ``queue_curve_lock``
   * - 18
     - Reference and alternate windows in one row bank. A 2-pixel-wide edge
       tile needs a reference and an alternate word from the same bank in
       every cycle, twice the port.
     - low
     - The reference and the alternate have their own row banks. A narrow
       partial tile may take an extra cycle per row.
     - ``unit/merge`` (every tile width from 2 to 32), ``bayer_phases``,
       ``throughput``
   * - 19
     - A fetcher that streams 4.5 words per window row would put half words
       in the wrong bank.
     - low
     - None needed. The fetcher delivers five aligned words per row.
     - ``unit/tile_fetch``
   * - 20
     - The register files' bit write mask is left unused, so an array of
       narrow words takes whole macro words. The pyramid accumulators use
       24 of 64 bits in 10 register files, and the row carry's value rows 20
       of 39 bits in 32 one-port macros.
     - low
     - ``tcn_sram_1r1w`` has write lanes. Pyramid accumulators for columns
       ``c`` and ``c + 2`` share a word, in 5 register files. The row carry
       keeps each row's low 39 bits in a word of its own and the rest in
       three shared words, each written once from a hold, in 22 macros.
     - ``pyramid``, ``stall_pyramid_narrow``, ``align_edges``,
       ``throughput_aligned``, ``unit/denoise``, ``denoise_widths``,
       ``denoise_steps_phases``, ``throughput_denoise``
   * - 21
     - A 1R1W read of the word that is written in the same cycle. Flops
       return the old word and the register-file macros an undefined one.
       The writer read its ID address table for every B response, so a
       stray response for the ID allocated in that cycle read the word
       being written.
     - medium
     - The 1R1W simulation model fails the test on every such read. The
       writer reads its address table only for responses to issued IDs.
       The ingress line buffers and the denoiser's row carry, which merge
       reads and writes onto one-port RAMs, are checked for a read and a
       write in one cycle and for a request that does not reach the port.
     - the ``out_axi_wr`` proof and its cover of a stray response in the
       allocation cycle, ``unit/lib_sim``, and the simulation model's
       assertion "read in the cycle it is written" in every unit testbench
       and top-level case
   * - 22
     - Every ASAP7 1R1W instance on macros keeps a hold register as wide as
       the RAM, about 1,400 flops over the merge's 15 instances, although
       every user registers the read data in the cycle it arrives.
     - low
     - ``READ_HOLD`` is cleared on every instance, which removes 4,294 flop
       bits from the elaborated design. The simulation model drives X
       outside the cycle after a read, so a user that relies on the hold
       fails its tests.
     - every unit test and top-level case, ``unit/lib``, ``unit/lib_sim``
   * - 23
     - The pyramid builder on the free-running clock. Between two
       128 x 64 video jobs the clocking of its flops drew 2.06 mW of the
       2.20 mW idle gap, which was 16.3% of the active dynamic power
       against a limit of 10%.
     - medium
     - The builder runs behind its own clock gate, open for a flush, an
       offered beat or any work in its pipeline, levels, writers or burst
       arbiter.
     - ``make power`` on ``power_video``, ``tcn_idle_gate_checker`` in
       every case and over the long gap of ``idle_gap_video``,
       ``tcn_gated_bank_checker`` on the builder, ``pyramid_gate_wake``,
       ``pyramid``, ``align_video``, ``stall_pyramid_narrow``
   * - 24
     - Shallow bus-master proofs. The read master was proved for 14 cycles
       and the write master for 24, too few to reach sixteen bursts
       outstanding with a full 16-beat burst behind them. An ID reused or a
       W beat miscounted only in that state would have passed.
     - medium
     - Both proofs are unbounded by k-induction, with lemmas that tie the ID
       table, order queues, data credit and burst queue to the harness, and
       the write proof uses the writer's own 64-beat buffer and 8-burst
       queue. The beat buffer has a proof of its own, which lets the write
       proof replace its output with an in-order model. Both cover runs
       reach sixteen IDs outstanding and a 16-beat burst completing.
     - proofs ``fetch_axi_rd prove``, ``out_axi_wr prove`` and
       ``out_beat_fifo prove``, and covers ``fetch_axi_rd cover``,
       ``out_axi_wr cover_ids`` and ``out_axi_wr cover_beats``
   * - 25
     - Fixed-size tile-walk proof. The tile order was proved for 96 x 70
       with two frames and 66 x 64 with three only, so a wrong partial tile
       or last flag at another size, such as an 8190-pixel frame with a
       30-pixel last column, was outside the proof.
     - medium
     - Width, height, frame count and reference are free at each job start
       within the descriptor limits, and the tile size and index are also
       checked in simulation.
     - ``fetch_sched prove`` and ``fetch_sched cover``,
       ``tcn_tile_fetch_checker`` in every case
   * - 26
     - Reset false path before placement, timed in layout. ``make synth``
       leaves ``rst_ni`` out of timing because the reset net has no buffer
       tree before placement. Kept in the layout runs, the same exception
       would hide every recovery and removal failure.
     - medium
     - The constraints apply the false path only when ``RESET_UNTIMED`` is
       1, which only ``make synth`` sets. Layout runs buffer the reset net
       after placement and time its recovery and removal checks at both
       corners.
     - ``make pnr``, whose report gives the reset's recovery and removal
       slack of each part at both corners. Not every part has been laid out
       on the current RTL (see the known issues).
   * - 27
     - The fetch window replicated the frame edges with ``coord_t'(y[0])``
       inside a function. Simulation zero-extends the bit, and the
       synthesis front end sign-extended it, so the netlist read window row
       -1 from frame row -1 instead of row 1 and merged unknown pixels at
       the top and left edges.
     - high
     - The parity is masked (``y & 1``), which both give as simulated.
     - ``unit/tile_fetch`` on the fetch window synthesized to generic gates,
       run once by hand, which the window before the fix fails, and ``make
       gls`` on the whole block with the fix, in both starts.
   * - 28
     - A 1024 x 512 scene whose 256 x 256 blocks each move on their own, so
       that every G2 block searches three distinct seeds. It moved 1.136 of
       the ideal bytes with four frames and 1.173 with eight, against at
       most 1.12 for every job.
     - medium
     - The estimator's reader keeps the last two beats of every row of
       three G2 windows per frame, and a later G2 window on the same rows
       fetches only the beats it does not hold. In ``align_independent4``, a
       scene of the same kind, the four-frame job went from 1.127 to 1.108
       of the ideal bytes and meets the target. The eight-frame job of
       ``align_independent8`` went from 1.170 to 1.142 and still misses it
       (see the Known issues document).
     - AXI bytes of ``align_independent4`` and ``align_independent8``. Both
       cases fail on the vectors of tiles next to block edges, and the
       eight-frame case on its bytes as well.
   * - 29
     - With every flop unknown at gate level, the first merge read address
       and the first AW address carried unknown bits, and the estimator
       reader clocked its kept-beats RAM with an unknown read enable. The
       synthesized loads of ``row_addr_q`` and ``row_id_q`` (fetch
       scheduler) and ``address_q`` (output rectangle) also read their old
       values, and the read enable came from ``load_q.reuse``, which a job
       without alignment never loads. Silicon starts at 0 or 1 and is not
       affected.
     - low
     - The three registers have a reset, and the kept-beats read is
       enabled only outside the reader's idle state.
     - ``make gls GLS_START=x`` with both gate-level cases on the netlist
       of the current RTL
   * - 30
     - Two queued 2-frame jobs, where the last line of the first job's last
       frame carries three beats after its ``WIDTH / 2``-th before
       ``tlast`` and the next job's frames follow at once. The extra beats
       were discarded, but no frame error was raised, because beats after
       the end of a frame were flagged only while the job still expected
       another frame.
     - medium
     - The stream raises the fault on the line's ``WIDTH / 2``-th beat when
       it carries no ``tlast`` and ends the job's last frame. ``in_jc_last``
       then comes one cycle later, so that the registered error is counted
       against the job that is still ingesting.
     - ``random_long_last_line``
   * - 31
     - ``tcn_out_write_glue`` and ``tcn_denoise_glue``: hold repair after
       the clock tree reached the flow's buffer limit at -25 ps and -82 ps.
       Their inputs were timed at the ideal edge of ``clk_i`` with the
       130 ps minimum delay, but reach flops that the tree clocks about
       300 ps later, which in the block sit at both ends of the path.
     - medium
     - The constraints time every data port of a glue part against the
       clock at one of the part's own flops behind the gate. No minimum
       delay is dropped.
     - ``make pnr`` of both parts and of ``tcn_motion_est_glue``, which
       meet hold at both corners
   * - 32
     - A two-frame 64 x 4160 burst. Tile row 129 starts its windows at row
       4126, and the fetcher read that row at ``0x2_1FF8_0F00`` instead of
       ``0x2_0008_0F00``, so every output row from 4128 on was merged from
       memory outside both frames. The row was narrowed to 13 bits by a size
       cast of the signed ``coord_t``, which keeps the sign, and then widened,
       so rows 4096 to 6143 went negative. With the cast replaced by a
       part-select, simulation passed, but the synthesis front end still
       takes a part-select of ``coord_t`` as signed.
     - high
     - The row is converted with ``$unsigned`` of a part-select before it is
       widened. Every other sign extension of both blocks was listed from
       the elaborated trees of slang and Verilator, and no other one can
       carry a negative value where an unsigned one is meant.
     - ``tall_burst`` (64 x 4160), ``tall_bracket`` (64 x 6144 with the
       pyramid, defects, denoiser and statistics), and ``tcn_fetch_sched``
       synthesized alone and run in the top testbench on both cases, once
       by hand
   * - 33
     - The float model of the accuracy target was handed the bit-exact
       model's weights, so it checked only the normalizer and could not
       fail. Against the requirement's formula with exact means, a static
       eight-frame burst at a noise of 12 DN had 86% of pixels within 1
       LSB and errors up to 12 LSB, mostly from ``d`` floored to whole
       pixels.
     - high
     - The float model computes its own weights from the formula, and the
       weight table was rebuilt (cases 34 to 37). The old measurement is
       kept as a check of accumulation and normalization.
     - ``accuracy_static8``, ``accuracy_poisson8`` and the float figures of
       every case that measures the target; ``model/self_test``, where the
       old table misses the target on ``accuracy_static8``
   * - 34
     - A table with four fraction bits of ``d`` and ``m``. With ``D9`` of
       4031, ``A`` of 0, ``B`` of 4 and ``K`` of 16, ``d`` truncated to
       1/16 pixel still gave ``w`` 75 against 60 from the formula, an error
       of about ``32 / sqrt(var)`` steps that always raises the weight.
     - high
     - ``d`` is ``|D9|`` itself with a 16-bit mantissa, and the 1/81 of its
       square is folded into the variance.
     - ``unit/merge`` and ``model/self_test`` (4 million random inputs at
       every register extreme, ``t`` within 0.55 of the formula)
   * - 35
     - With the variance floored to a whole code and ``m`` truncated, ``A``
       of 256, ``B`` of 1 and ``M9`` of 4585 gave a variance of 2 against
       2.99 and ``w`` 129 against 170.
     - high
     - The variance is computed from ``M9`` as ``V``, 81 * 256 times the
       variance, with no rounding before its 16-bit mantissa.
     - as case 34
   * - 36
     - The 8-bit reciprocal index leaves up to 2^-9 of relative error in the
       penalty, half a step near a weight of 0, and the penalty was
       truncated, which raised 83% to 96% of weights by one step against a
       weight rounded to the nearest step.
     - medium
     - One Newton step refines the reciprocal, and ``t`` is rounded to the
       nearest integer. The float model rounds the same way.
     - as case 34
   * - 37
     - The float model was not defined for a negative reference mean, which
       the pedestal gives in dark areas.
     - medium
     - The specification and the float model clamp the mean at 0 and the
       variance at 1.
     - ``model/self_test``
   * - 38
     - On a scene where one Q0.8 step of an alternate's weight moves the
       output by several LSB (an alternate far from the reference at a low
       weight), any disagreement with the formula's rounding shows. In a
       1:4:16 bracket one step of the 15.996-gain frame's weight moves the
       output by 36.354 LSB at a pixel whose exact penalty is 0.011 from a
       tie, because that frame's variance lets it keep a weight at large
       differences.
     - medium
     - None in the design, which would need an exact comparison about 70
       bits wide. The known issues give the size of the step and list the
       misses, and every float-bound case checks that each pixel off by more
       than 0.5 LSB is explained by a near tie.
     - ``accuracy_bracket16``, and ``float_beyond_tie`` in every float-bound
       case
   * - 39
     - With port budgets of 0.3 T on each side, a path from a flop in one
       layout part to a flop in the next could take 0.7 T in each, so the
       part figures bounded no path between parts. With 0.5 T on each side
       the two halves add up, but a path that crosses a part from an input
       to an output gets no time at all: ``free_slots_i`` to
       ``req_valid_o`` in ``tcn_fetch_sched`` (363 ps of logic) and
       ``job_i`` to ``beat_o`` in ``tcn_ingress_stream``. A uniform budget
       cannot give such paths time, because a path through one part would
       need four budgets to add up to twice the period.
     - high
     - Budgets of 0.5 T on each side, with the receiver's minimum input
       delay made the driver's minimum output delay. Paths that cross a part
       are not bounded, which needs budgets per port or a timing of the
       block over the parts' netlists, and are listed in the known issues.
     - ``make pnr`` of ``tcn_fetch_sched``, ``tcn_ingress_stream`` and
       ``tcn_merge_accum``
   * - 40
     - Ports timed at the ideal edge of ``clk_i``, while each part's flops
       sit 170 ps to 320 ps later after CTS, so an input gained the part's
       latency and an output lost it. The glue parts, timed at a gated flop,
       and their neighbours then assumed different edges, by about 240 ps.
       Wires between parts are timed in no run.
     - medium
     - Every part's ports are timed at the clock of one of its own flops, so
       the latency cancels across a port. Wires between parts stay
       unbudgeted and are listed.
     - ``make pnr`` of the three parts above
   * - 41
     - An abort four cycles into an ingress write request that the writer
       has not taken, because it is busy with an output burst. The ingress
       arbiter withdrew the request on the halt, where the writer would have
       taken and discarded it two cycles later, so a valid fell before its
       handshake. The ingress checker exempted halts from the rule, and only
       the writer's checker saw it.
     - medium
     - The arbiter keeps an offered request through a halt until the writer
       takes it, and the ingress checker holds the rule during a halt too.
     - ``exposure_halt`` and ``unit/ingress_wr_arb``, whose halts 1 to 6
       cycles into an offer fail without the fix
   * - 42
     - A path that crosses a layout part from an input to an output, even a
       single gate or a plain wire, gets no time when every port has a
       budget of half the period. The RTL had about 70 such paths in 26 of
       the 36 parts: readies passed back through the read master, the write
       arbiter and the denoiser bypass, the halt gating readies and idle
       flags, the APB decode reaching the curve banks, ``rst_ni`` gating the
       stream and AXI readies, and a path of 56 cells from the stream inputs
       to the job controller. ``tcn_ingress_stream`` failed setup by 828 ps.
     - high
     - Every part output is driven from flops or a macro. Readies come from
       two-entry buffers or from flops, and the halt, start, idle and done
       flags are registered where they reach another part. The gates that
       the specification needs between block ports (the reset gate of each
       ready port, the curve bank decode and the APB read data mux) are the
       block top's own logic, laid out as ``tcn_hdr_top_glue`` with the
       block's port budget. Small submodules joined their unit's glue part,
       and the output writer is one part. The changed latencies are
       internal (see case 44 for three that were not).
     - ``make pnr``, which times the ports of every part; the whole suite
       passes with the new latencies. Not every part has been laid out
       since the change (see the known issues).
   * - 43
     - A flop that drives a part output must hold it 130 ps at the BC
       corner, about 90 ps more than its clock-to-Q delay with the margin.
       With BUFx2 alone, about 15 ps each, hold repair reached the flow's
       limit of 20% of the instances and stopped the clock tree step of
       ``tcn_out_write_glue`` and ``tcn_ingress_pack``.
     - medium
     - The hold pass may use the library's hold buffers (HB4xp67 adds about
       45 ps) and insert up to the instance count. The setup pass runs
       without them.
     - ``make pnr``; ``tcn_out_write_glue`` meets hold at both corners
   * - 44
     - After case 42, three port values lagged their specification by a
       cycle. In an abort while a beat is held off, ``s_axis_tready_o`` was
       low in the first cycle of ``STATUS.HALTED``, because the ingress
       loads its ready flop from the registered halt. ``JOB_DONE``,
       ``JOBS_DONE`` and ``LAST_DONE`` changed a cycle after the queue had
       freed the job's entry, so a ``STATUS`` read could show the job gone
       with the old count, and ``irq_o`` rose a cycle late.
       ``STATUS.INGEST_BUSY`` read 1 in the cycle after the last beat.
     - medium
     - The block top raises the stream ready with the halt, and the ingress
       accepts and discards on the same condition. The registers form the
       job completion from the writer's done and the queue's busy and
       halted flops, in the queue's own cycle, and read the job's id and
       error flags from the queue's entry flops. ``INGEST_BUSY`` is masked
       by the ingress's last-beat flag.
     - ``halt_stream_ready``, which fails without the fix in all six of its
       aborts, and a stream checker assertion that holds the ready high
       while ``HALTED`` is set; ``done_timing`` for the completion and
       ``INGEST_BUSY`` cycles
   * - 45
     - Four aligned 1024 x 768 frames of one level with Gaussian noise of 8
       DN and no motion moved up to 1.129 of the ideal AXI bytes. The G1
       hysteresis keeps the left tile's vector only inside the window of
       the tile's G2 prediction, G2 had none, so its vector changed at most
       G2 block edges and the row reuse of the estimator and the fetcher
       missed at every other tile.
     - medium
     - G2 keeps the left block's vector by the same margin rule when it lies
       in the window of any of the block's seeds. G3 keeps none, so its
       blocks stay independent seeds against periodic texture.
     - ``align_flat_noise4`` (1.130 of ideal before the change, 1.071
       after), ``unit/motion_est`` (G2 blocks kept through a later seed's
       window and blocks whose best candidate beats the left by the margin)
   * - 46
     - With the full ``MARGIN`` at G2, a textured object moving 12 raw
       pixels into a static scene kept the background's vector along the
       row. At ``MARGIN`` 16 a 40 DN texture lost 240 of 904 tiles, and the
       merge over it was worse than the reference alone. Beside a clipped
       highlight the same carry reached the end of the row.
     - high
     - G2 uses a quarter of ``MARGIN``, because its pixels carry less noise.
       The 40 DN object then keeps its motion at every margin up to 16, and
       flat rows still keep one vector. Weaker texture at large margins is
       still lost (see the known issues).
     - ``unit/motion_est`` (the G2 margin rounded down to a quarter) and the
       model runs in the known issues
   * - 47
     - In a 1x, 4x and 16x bracket of a flat scene, one ``MARGIN`` per job
       cannot suit every alternate, because the gray levels of each carry
       noise in proportion to its gain. At ``MARGIN`` 4 the 16x frame's
       vector changes at about half the tiles of a row.
     - medium
     - None. A margin per frame would change the register map. The
       weakness is listed in the known issues.
     - None

Tone-mapping engine
-------------------

The plan of the tone-mapping engine was reviewed before design work by a
reviewer who worked an edge, a moving edge, the cycle budgets and a halt
through it with a small float model, which gave cases 1 to 5. Case 6 was found
when the edge-aware upsampling was settled on the float model. The
specification as built was then reviewed by a reviewer who had no part in it,
which gave cases 7 to 18. Case 19 was found by the layout part check of the
merge engine's case 42. Cases of the simultaneous-request kind (13) are
stated in the specification from a reading of the controller, and no test
drives them yet.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A vertical edge, G0 at 18 stops left and 6 right, base slope 0.5,
       N = 5. With plain bilinear upsampling of the gain the output
       overshoots by about 3 stops on either side, and a detail curve only
       brings the peak to 0.95 of that.
     - high
     - The gain is carried down the pyramid as
       E(k) = U_G(E(k+1)) + M(k)(D(k)) - D(k), with U_G an edge-aware
       upsampling normalized through the reciprocal table, down to the
       quads, guided there by G0. Identity curves give a zero gain.
     - ``tone_halo_n2`` to ``tone_halo_n5`` (halo at most 0.5 stop),
       ``identity_exact``
   * - 2
     - A fused video job applies the gain of the previous frame, whose edge
       was 2 quads to the left. The quads between the two edge positions
       get the other side's gain, 2.65 stops too high.
     - high
     - Each job chooses the fused or the three-pass sequence, and the last
       upsampling step of a fused job is guided by the current frame's G0.
       The specification states the error against motion.
     - ``fused_motion_2`` (at most 1 stop), ``fused_motion_4``,
       ``fused_motion_8`` (measured), ``three_pass_between_fused``
   * - 3
     - 1024 x 576, N = 5: full passes at exactly 1.8 pixels per cycle and
       the reconstruction take 0.639 cycles per pixel for a video job
       against a target of 0.62, before any fence.
     - medium
     - The whole-job targets are 0.66 cycles per pixel for a fused job and
       1.22 for a three-pass job, and the microarchitecture document budgets
       the losses.
     - ``rate_fused``, ``rate_three_pass``
   * - 4
     - Input and output gain planes in one buffer, and an SLVERR in the
       reconstruction pass after half the gain rows are written. The next
       job applies a plane that is half new and half old.
     - low
     - The specification states that a halted job leaves its planes partly
       written, and that software then starts with a job without
       ``GAIN_IN`` or alternates two buffers.
     - ``halt_recon_no_plane``
   * - 5
     - E planes of 16 bits with 11 fraction bits reach about 13 LSB of
       error through five levels, against a target of 1/256 stop.
     - medium
     - The target is the final log gain within 1/128 stop on every quad,
       and the E planes carry 16 fraction bits in 32-bit words.
     - ``accuracy_n5``
   * - 6
     - A fused job whose edge moved 2 quads, with the plan's upsampling
       taps at coarse offsets -1, 0 and +1: a quad next to the moved edge
       finds no level-1 sample of its own side and the halo is 4.93 stops.
     - high
     - The taps reach two coarse samples out (offsets -2, 0, +2 for an even
       index, -1 and +2 for an odd one), so the gain-plane ring and the
       reconstruction rings hold five coarse rows instead of three.
     - ``fused_motion_2``
   * - 7
     - A 5.5-stop edge with a one-quad column between, N = 3. With the range
       weight rounded to 6 fraction bits the final log gain is 0.0087 stop
       from the float model, above 1/128 stop.
     - medium
     - The range weight keeps 8 fraction bits (16 bits), the weight sum is
       20 bits and the weighted sum 42 bits.
     - ``accuracy_range_edge`` (0.0014 stop), ``unit/ltm_upsample``
   * - 8
     - A curve that drives E(1) past 16 stops: the gain plane saturates it
       and a float model that does not would report an error.
     - low
     - The float model saturates E(1) to the plane's range, as the
       specification states.
     - ``accuracy_n5``
   * - 9
     - An SLVERR, or a job completing, during the wait states of a push.
       Checked at the start, the push would land in a queue that the halt
       has emptied.
     - medium
     - Every check and the queue write take effect in the last wait state,
       so a halt during the wait refuses the push.
     - ``push_during_halt`` (pushes during the drain); the halt within the
       wait states is not driven by a test
   * - 10
     - An abort with sixteen reads outstanding, one of which returns SLVERR
       during the drain. The cause to raise was not stated.
     - medium
     - The error is counted and captured but raises no cause of its own,
       and a write of 1 to ``AXI_ERROR`` clears the capture.
     - ``abort_sixteen_reads`` (drain bound); an error during the drain is
       not driven by a test
   * - 11
     - The block's targets and its cycle and SRAM budgets were in no
       document, and the plan's SRAM figures predate the five-row rings.
     - medium
     - The microarchitecture document states the targets with their frame,
       the cycle margins and the SRAM at 8192-pixel width.
     - document
   * - 12
     - A flush "returns every unit to its reset state", which would clear
       the controller's staging, banks and counters.
     - low
     - The specification lists what a halt clears and what it keeps.
     - ``error_read_each_pass``, ``error_write_each_pass``
   * - 13
     - ABORT in the completion cycle, an error on a job's last B, PUSH and
       ABORT in one write, a curve write in the completion cycle: no stated
       outcome.
     - low
     - The table of meeting requests gives each outcome.
     - not driven by a test
   * - 14
     - Stray responses: counted per beat or per burst, and whether a stray
       SLVERR is an AXI error, was not stated.
     - low
     - A stray counts once per R beat and once per B and is only a
       protocol error.
     - ``stray_responses``
   * - 15
     - Formulas such as ``A + B >> n`` read differently in C and in the
       intended meaning.
     - low
     - Every shift in the arithmetic is bracketed.
     - document
   * - 16
     - Stated ranges that cannot be reached (Y up to 2^31 - 1, the largest
       G0 47104).
     - low
     - Y is at most 2^30 - 1024 and G0 at most 45056.
     - document
   * - 17
     - A diagonal edge that moved 2 quads meets the top border: the
       clamped taps leave only blurred level-1 samples on the quad's own
       side and the fused output is 1.37 stops off.
     - low
     - The specification limits the claim to the interior and states the
       border case. No design change.
     - listed in the known issues; no test
   * - 18
     - A reset during the level-1 reconstruction leaves a shared gain buffer
       mixed, as a halt does, and with per-frame curves at most two jobs can
       be queued because both banks are locked.
     - low
     - The specification extends the gain-buffer advice to resets and
       states the queue limit.
     - ``reset_mid_pass`` runs a job bit-exact after a reset in mid-pass;
       the advice and the limit are statements of the document
   * - 19
     - The merge engine's case 42 in this engine: readies and done flags
       passed combinationally across its layout parts, a gate in the block
       top joined the readies of two units on a shared read stream, and the
       pyramid glue gated each level's input valid.
     - high
     - Readies come from flops or two-entry buffers, done flags and the
       level count are registered, the read master forms the shared ready
       itself, and the block top keeps only the reset gates of the AXI
       readies, laid out as ``tcn_ltm_top_glue``.
     - ``make pnr``, in which ``tcn_ltm_top_glue`` meets setup and hold at
       both corners. The engine's other parts have not been laid out since
       the change (see the known issues). The engine's suite passes with the
       new latencies.
