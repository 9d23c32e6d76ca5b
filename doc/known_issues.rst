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
     - Every unit sits behind its own clock gate, held open for 16 cycles
       after its last activity, and the job controller's register banks are
       gated on their writes. The curve banks are flop banks without a
       write-only gate, and ``make power`` does not exist, so the idle-gap
       target has not been measured.
   * - Cover points
     - Line and branch coverage is measured (``make coverage``), but the
       test plan's functional cover points are not collected.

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
       fails by 4,224 ps on 30,414 endpoints, all in the denoiser. Its worst
       path is a merge FIFO pointer that reaches the denoiser's row-carry
       write data through 624 ps of logic and then one unbuffered gate
       driving 192 register-file macros. The row carry's write data must be
       registered and fanned out in the RTL before the next run.
   * - Size
     - The second synthesis gave 1.67 million standard cells and 281,000
       flops, 126,000 of them in the denoiser and 88,000 in the merge.
       Their banked window stores are flops by design, each bank being
       under 4,096 bits, and should move to RAM macros. No inferred memory
       is above the flow's default limit of 4,096 bits (checked with
       Yosys after ``proc`` and ``memory_collect``), but the synthesis has
       not been rerun since.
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
     - A last-column rectangle up to 40 pixels wide takes up to 640 cycles
       against the merge's 512 per tile for two frames, so the merge may
       stall briefly. No top-level rate case runs with the denoiser on.
   * - Curve banks
     - The two banks are 7,196 reset flops with 129:1 read multiplexers,
       where a RAM would be smaller.
   * - RAM read hold in the merge
     - The ASAP7 1R1W wrapper keeps the last word read in a hold register as
       wide as the RAM. In the merge that is about 1,400 flops over 15
       instances, although the merge registers every read in the next cycle
       and never relies on the hold.
   * - Register-file read during a write
     - A 1R1W read of the word written in the same cycle returns the old
       word from flops. The macros' behaviour in that case is not modelled,
       and the wrapper unit test issues no such read.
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
