Known issues
============

Each entry is a missing feature, a missed or unmeasured target, a failing
test, or a weakness found by a test, a review or by reasoning.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Alignment
     - The motion estimator is not built. A push with ``ALIGN`` set is
       refused with code 9 and every window is taken at displacement zero.
   * - Spatial denoiser
     - Not built. A push with ``DENOISE`` set is refused with code 9.
   * - Output curve
     - Not built. A push with ``CURVE`` set is refused with code 9.
   * - Clock gating and power
     - Only the ingress datapath sits behind a clock gate. The other units
       are not gated, and the idle-gap power target has not been measured.
   * - Formal proofs, coverage
     - Not run yet.

Targets not measured
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - Timing at 2.60 ns on ASAP7
     - Synthesis has not been run. Several merge and normalizer stages hold
       a multiply somewhat wider than 16 x 16 (20 x 13, 8 x 25, 12 x 21 and
       20 x 16 bits), and the fetcher's burst address and page split and its
       36:1 column select are the paths most likely to need another stage.
   * - AXI bytes of aligned, video and eight-frame jobs
     - Measured only with alignment off (``throughput``).
   * - Idle gap at most 10% of active dynamic power
     - Not measured.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Detail
   * - Defects on the outer two rows and columns
     - The reflection by two at the frame edge makes a pixel in the outer
       two rows or columns count itself among its neighbours, so an isolated
       defect there is never replaced.
   * - Fetch row store size
     - The fetcher's row store is 295 kbit of 1R1W RAM, about twice the
       planned size, and maps to many small register-file macros on ASAP7.
   * - Estimator port
     - An estimator that stops taking read data keeps its read IDs, which
       leaves fewer for window reads.
   * - Pyramid context stall
     - The pyramid builder stalls its input when both frame-context slots
       are busy. No test reaches that state.
