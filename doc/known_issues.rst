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
   * - Clock gating and power
     - Every unit except the job controller sits behind its own clock gate,
       held open for 16 cycles after its last activity. The job
       controller's queue entries, staging and shadow registers and the
       curve banks are flop banks without a write-only gate, and ``make
       power`` does not exist, so the idle-gap target has not been
       measured.
   * - Cover points
     - Line and branch coverage is measured (``make coverage``), but the
       test plan's functional cover points are not collected.
   * - Estimator idle
     - The estimator reports idle, but the job controller does not wait for
       it in a halt. It issues reads only through the fetcher, whose idle the
       halt does wait for.

Targets missed or not measured
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - Timing at 2.60 ns on ASAP7
     - Missed after two synthesis runs (``make synth``, setup at the slow
       corner before placement, ideal clocks, no buffering, hold not
       checked). The first run, before the denoiser landed, failed by
       252 ps on 12 endpoints: a 40-bit frame-base add behind the stream's
       exposure index in ingress, and the merge's fallback-frame search.
       Both paths were restructured. The second run, with the denoiser,
       failed by 4,224 ps on 30,414 endpoints, all in the denoiser, whose
       row-carry write data drove 192 register-file macros from one gate.
       The denoiser has since been rebuilt with registered requests per
       macro. Synthesized alone, with the flow configuration and
       constraints retargeted to ``tcn_denoise`` outside the repository,
       it meets the clock with 890 ps of worst setup slack on a bypass
       path from input to output, 1,015 ps on registers loaded from its
       inputs and 1,158 ps between its own registers (a 16 x 16 multiply
       stage). The full design has not been synthesized again.
   * - Size
     - The second synthesis gave 1.67 million standard cells and 281,000
       flops, 126,000 of them in the denoiser and 88,000 in the merge. The
       rebuilt denoiser alone synthesizes to 75,618 standard cells, 8,415
       flops and 48 macros. The merge's banked window stores are still
       flops, each bank being under 4,096 bits, and should move to RAM
       macros. The job queue
       entries and two ingress FIFOs are flop arrays above the flow's
       4,096-bit memory limit, which ``syn/config.mk`` raises to 8,192 bits.
   * - Idle gap at most 10% of active dynamic power
     - Not measured.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``top/throughput_aligned``
     - On this 1024 x 768 scene the estimator locks G3 on an alias of the
       periodic test texture, and 220 of 2,139 compared tiles get a vector
       other than the scene's motion. The design matches the reference
       model bit for bit, so the search rule itself is at fault. The merge
       rate, the byte count and the float bound of the case pass.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Detail
   * - Coarse search
     - When the G3 vector is off by more than half a G3 pixel, the +/-2
       search at G2 cannot reach the true motion. Periodic texture can make
       G3 lock on an alias (see the failing test above).
   * - Flat tiles
     - The left tile's vector is kept only while it lies in the window
       around the new prediction, and the prediction changes every two
       tiles, so noisy flat tiles share a vector only within a G2 block.
       With ``MARGIN`` above a tile's texture contrast, one wrong vector can
       carry along a row.
   * - Fetch row store size
     - The fetcher's row store is 295 kbit of 1R1W RAM, about twice the
       planned size, and maps to many small register-file macros on ASAP7.
   * - Estimator read port
     - An estimator that stops taking read data keeps its read IDs, which
       leaves fewer for window reads.
   * - Denoiser rate
     - An interior tile streams 40 rows of 22 pairs, 880 cycles, against
       512 for the merge of a two-frame tile, so two-frame jobs run at the
       denoiser's rate. Copies of the 1024 x 768 rate case with the
       denoiser on gave 2.345 input pixels per cycle for two frames and
       2.661 for four, but no committed rate case runs with the denoiser.
   * - Denoiser row carry
     - The row carry holds 1.7 Mbit in 32 macros of 2048 x 39, where 22
       would hold it. The one-port macros have no write mask, so every row
       and lane has its own array, and rows 0 to 3 use only 20 bits of
       each 39-bit word.
   * - Curve banks
     - The two banks are 7,196 reset flops with 129:1 read multiplexers,
       where a RAM would be smaller.
   * - Pyramid context stall
     - The pyramid builder stalls its input when both frame-context slots
       are busy. No test reaches that state.
