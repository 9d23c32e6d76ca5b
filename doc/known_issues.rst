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
     - ``make pnr`` lays the block out in 29 parts, the submodules of the
       seven units, because every unit is above the 35,000 cells that one
       run may take on the build machine. Three parts have been run to the
       end: ``tcn_ingress_stream``, the part with the least slack before
       placement, ``tcn_merge_accum`` with its 16 macros, and
       ``tcn_fetch_sched``. All three meet setup and hold at the WC and BC
       corners with no DRC violation (worst setup slack 91 ps in
       ``tcn_ingress_stream``, worst hold slack 13 ps), and their figures
       are in the layout section of the README. ``tcn_fetch_axi_rd`` was
       being laid out when this was written, and the other 25 parts have
       not been run. Four of them are above the limit:
       ``tcn_job_queue`` (76,189 cells), ``tcn_out_curve`` (69,399),
       ``tcn_me_search`` (69,081) and ``tcn_fetch_window`` (54,525). They
       need a run alone on the machine or a split one level further down.
       Each part is timed against the port budget of the
       constraints, not against its neighbours, and the logic of the unit
       tops and of ``tcn_hdr_top`` is in no part, so no layout of the
       whole block exists. The synthesized netlist has not been simulated.

Targets missed or not measured
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - Timing at 2.60 ns on ASAP7
     - Met by the whole block only before placement. ``make synth`` gives
       a worst setup slack of 321 ps at the slow corner with ideal clocks,
       no buffering and data pins only, because resets are unbuffered at
       that stage. Hold is not checked there. Two earlier runs failed, by
       252 ps in ingress and the merge and then by 4,224 ps in the
       denoiser, and those paths were rebuilt. After routing, with
       propagated clocks and extracted parasitics, setup and hold are met
       at both corners by the layout parts run so far (see Layout above)
       and not measured for the others.
   * - Idle gap at most 10% of active dynamic power
     - Missed after two measurements with ``make power``. The first, before
       the job controller's bank gates and the macro row gates, gave 75%.
       The second gives 16.3%: 2.20 mW in the gaps against 13.49 mW
       active. Of the gap's power, 2.06 mW is the clocking of the ingress
       pyramid builder's flops, which run on the free clock although the
       ingress datapath gate already waits for the builder's idle. Moving
       the builder behind that gate is the expected fix and has not been
       made or measured. The RAM macros draw nothing in the gaps.
   * - AXI bytes at most 1.12 of ideal
     - Met by every case of the suite, but missed by a 1024 x 512 scene
       whose 256 x 256 blocks each move on their own by up to 64 pixels, so
       that every G2 block has three distinct seeds. It moved 1.136 of the
       ideal bytes with four frames and 1.173 with eight. In the eight-frame
       run the estimator read 4.33 MB of the 22.5 MB, about 0.86 MB of it,
       by count of window rows, for the second and third G2 seeds. The scene
       is not a case of the suite because it takes about four minutes to
       simulate.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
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
       bit for bit. The merge rate (2.32 pixels per cycle) and the byte
       count (1.111 of ideal) pass.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Detail
   * - Macro count
     - ``make synth`` places 222 RAM macros, where tens were planned: the
       fetcher's row store 36 (``fakeregfile_128x64``), the denoiser's row
       carry 32 and line, column and threshold buffers 16, the merge 42, the
       estimator 42, ingress 44 and the writer 6. Many are register files
       of 128 x 64 holding narrow words, for example the estimator's G2
       vectors at 16 bits.
   * - Coarse search
     - A G2 block searches +/-2 around the vectors of its own G3 block and of
       the nearest G3 blocks across its column and row. When all of them lock
       on an alias of periodic texture, or when the G3 level is a single
       block so that the other two seeds are (0, 0), the true motion is out
       of reach. Over the aligned cases with scene seeds 1 to 6 the
       reference model gets 56 of 20,784 compared tiles wrong, for example
       on a 320 x 256 frame moving 124 pixels, where G3 is one block.
   * - Flat tiles
     - The left tile's vector is kept only while it lies in the window
       around the new prediction, and the prediction changes every two
       tiles, so noisy flat tiles share a vector only within a G2 block.
       With ``MARGIN`` above a tile's texture contrast, one wrong vector can
       carry along a row.
   * - Fetch row store size
     - The fetcher's row store is 295 kbit of 1R1W RAM, about twice the
       planned size, and maps to many small register-file macros on ASAP7.
   * - Estimator stores
     - The G3 and G2 vector stores (1,024 and 2,048 words of 16 bits) and the
       even and odd alternate-row buffers (32 words of 320 bits each) map to
       34 register-file macros of 128 x 64, most of each unused. Packing
       several vectors in a word needs a write mask, which the RAM wrapper
       does not offer.
   * - Estimator read port
     - An estimator that stops taking read data keeps its read IDs, which
       leaves fewer for window reads.
   * - Denoiser rate
     - An interior tile streams 40 rows of 22 pairs, 880 cycles, against
       512 for the merge of a two-frame tile, so two-frame jobs run at the
       denoiser's rate (2.345 input pixels per cycle in
       ``throughput_denoise``).
   * - Denoiser row carry
     - The row carry holds 1.7 Mbit in 32 macros of 2048 x 39, where 22
       would hold it. The one-port macros have no write mask, so every row
       and lane has its own array, and rows 0 to 3 use only 20 bits of
       each 39-bit word.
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
