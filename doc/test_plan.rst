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
       and interleaved read data with 80-cycle latency, AXI rules, and the
       read byte count against the ideal.
   * - ``unit/merge``
     - Tiles of 2 to 8 frames with random windows and parameters, the four
       clip situations, rejected alternates returning the reference, partial
       tiles down to 2 x 2, back-to-back tiles, output backpressure,
       statistics, and cycles per full tile.
   * - ``unit/normalizer``
     - Every weight sum from 1 to 2048 with sums near full scale and random
       sums, non-positive sums and the zero weight sum.
   * - ``model/self_test``
     - The model's normalization against exact fractions, the three
       invariants, and the vectorized merge and pyramid against per-pixel
       loops.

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
   * - ``defect_on_off``
     - Hot and cold pixels replaced or passed through.
   * - ``pedestal_shadows``
     - Shadows near black with per-channel black levels and a pedestal.
   * - ``pyramid``
     - G1, G2 and G3 read back from memory, with clamped edges.
   * - ``statistics``
     - Statistics records of a five-frame bracket, buffers above 4 GB.
   * - ``exposure_match``
     - A late push and a dropped frame in a two-exposure stream.
   * - ``stream_faults``
     - Short and long lines, too few and too many lines, a start of frame
       inside a line, and the line timeout in the last frame.
   * - ``refusals``
     - Every refusal code, a full queue, and a push while halted.
   * - ``feature_refused``
     - Alignment, denoiser and curve refused.
   * - ``float_bound``
     - A noisy bracket against the float model.
   * - ``psnr``
     - A static eight-frame burst gains at least 8.5 dB over its reference.
   * - ``throughput``
     - A four-frame 1024 x 768 job: merge rate, AXI bytes and float bound.

Bound checkers
--------------

Concurrent assertions are bound into the top and into every unit: AXI
payload stability, one response per burst, no ID reused while outstanding,
W beats equal to ``AWLEN + 1``, no 4 KB crossing, no response for an ID that
is not outstanding, AXI-Stream and APB handshakes, FIFO and queue bounds,
weights within 0 to 256, and shadow registers changing only at a stage
start.

Planned
-------

These tests wait for the parts they cover:

* alignment: global shifts of 4, 12, 16, 20 and 124 raw pixels and
  per-region shifts, with vectors checked against the scene; a displaced
  window off every frame edge; a bracket whose highlight is clipped in every
  frame but the shortest, with motion; a block beside a lamp, where the
  candidate overlapping the lamp must not win; noisy flat tiles, where the
  byte count must stay within 1.12 of the ideal; aligned byte counts for
  video and eight-frame bursts;
* errors and reset: SLVERR and abort with sixteen reads outstanding, an
  error during ingest while another job merges, an error on a write with W
  beats owed, the drain bound, a stray response, reset in mid-traffic with
  the memory model reset too, and an access on every port in the first
  cycle after reset;
* denoiser and curve: edges in all four phases, tile borders, a bank change
  between queued jobs and the refused bank write, and a checker that no flop
  of a bypassed unit toggles;
* formal proofs of the AXI, queue, shadow and tile-order properties;
* coverage and the power measurement.
