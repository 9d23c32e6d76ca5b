Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through the plan and reported only faults they
could show. A second review of the plan added cases 9 to 14, and a review of
the move of the denoiser and merge stores into RAM macros added cases 15 to
19. Case 20 concerns the timing constraints of the layout runs. Each row gives
the failing case, its severity, the change made, and the test that covers it.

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
     - ``exposure_match``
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
     - ``reset_mid_traffic``, ``stray_responses``
   * - 5
     - Weight sums of 513 and 514 with every contribution at 60,000: table
       plus Newton step is 3.7 LSB low.
     - medium
     - A remainder step after the Newton step corrects the quotient, so the
       result is correctly rounded.
     - ``test-normalizer`` sweeps every weight sum near full scale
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
     - ``align_bracket_clip``
   * - 8
     - The 2-pixel halo makes a 48-byte row cost four beats, so whole-window
       reuse reaches 1.21 to 1.24 of the ideal byte count.
     - high
     - Reads are whole beats, reuse keeps each row's partly used beat, and
       two tiles of columns are read per row burst where the vector allows.
     - byte counts of ``throughput``, ``throughput_aligned``,
       ``align_burst8`` and ``align_video``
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
     - ``pedestal_shadows``
   * - 13
     - Where every frame is clipped, a burst returned the largest frame
       value, not the reference, so noisy highlights were biased upward.
     - medium
     - The output comes from the frame with the largest gain, the reference
       winning ties, so a burst returns its reference.
     - ``clip_rules``, ``invariant_static``
   * - 14
     - Noisy flat tiles get differing vectors, so the equal-vector reuse
       rule misses and a four-frame job reaches 1.16 of the ideal bytes.
     - medium
     - The estimator keeps the left neighbour's vector unless another
       candidate is better by a noise margin.
     - ``align_flat_margin``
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
     - Reset false path before placement, timed in layout. ``make synth``
       leaves ``rst_ni`` out of timing because the reset net has no buffer
       tree before placement. Kept in the layout runs, the same exception
       would hide every recovery and removal failure.
     - medium
     - The constraints apply the false path only when ``RESET_UNTIMED`` is
       1, which only ``make synth`` sets. Layout runs buffer the reset net
       after placement and time its recovery and removal checks at both
       corners.
     - ``make pnr`` (reset slack of every part in its report)
