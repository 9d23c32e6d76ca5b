Implementation results
======================

Synthesis size
--------------

``make synth`` synthesizes and times both blocks (``make synth-hdr`` and
``make synth-ltm``), and it fails when the worst setup slack of either is
below 0 ps. For the merge engine it gives 456,917 standard cells after
buffering, 62,813 of them flops and clock-gate cells, and 201 RAM macros,
224,822 um2 in all, with a worst setup slack of +221.2 ps. The flat netlist
keeps the unit in the names of flops and macros only, so logic cells are
counted for the whole block.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18

   * - Unit
     - Flops
     - RAM macros
     - Macro area (um2)
   * - tcn_ingress
     - 9,505
     - 39
     - 53,878.3
   * - tcn_job_ctrl
     - 14,291
     - 0
     - 0.0
   * - tcn_tile_fetch
     - 6,395
     - 40
     - 11,235.8
   * - tcn_motion_est
     - 4,789
     - 36
     - 9,456.8
   * - tcn_merge
     - 14,764
     - 42
     - 10,316.5
   * - tcn_denoise
     - 8,298
     - 34
     - 76,982.0
   * - tcn_out_write
     - 4,751
     - 10
     - 1,945.0
   * - top level
     - 20
     - 0
     - 0.0
   * - total
     - 62,813
     - 201
     - 163,814.5

The tone-mapping engine gives 399,765 standard cells, 343,937 of them
logic cells, and 109 RAM macros, 100,286 um2 in all, with a worst setup slack
of +513.3 ps. That run was made before the last changes to the pyramid's
level enables and the read master's shared readies.

Power
-----

``make power`` reads the netlist of the last ``make synth`` into OpenSTA
with register activity from a simulation of ``power_video``, four aligned
two-exposure 128x64 video jobs with the curve on and the denoiser off, with
an idle gap longer than a job after each of the first three. The case is
also checked against the model. ``syn/power_vcd.py`` cuts the VCD into an
active file (the job windows, from push to ``JOB_DONE``) and a gap file (the
idle gaps), and ``report_power`` runs once on each. The target fails when
the gap is above 10% of the active dynamic power, or when any flop output,
input port or clock-gate output of the netlist has no activity from the
simulation.

Simulation names are matched to the flat netlist as follows. A flop is
named after the RTL bit it drives, with a dot between levels and a Yosys
suffix (bit 3 of ``x_q`` in ``u_merge/u_window`` is
``u_merge.u_window.x_q[3]$_DFF_P_``).
The script strips the suffix, finds the bit among the signals dumped under
``tb_top.u_dut``, and writes one 1-bit variable per pin under its OpenSTA
path, inverted on a QN pin. The exceptions are:

- An unpacked array kept in flops becomes one vector, element 0 at the
  most significant end, or the one word of a memory with element ``e`` at
  bit ``e * W`` upward.
- A flop left unnamed by synthesis takes the activity of the named flop
  with the same data, clock and reset nets. Seven flops with no such twin
  are left to OpenSTA's propagation.
- State machines recoded one-hot are decoded from the RTL state. The bit
  that resets to 1 is the resting state, which the gaps see exactly, and
  the order of the others is assumed.
- Registers of the RAM wrappers' macro path take the simulation model's
  matching signal (read data, read enable, top address bits), which can
  only overstate their activity.
- AXI and AXI4-Stream payload inputs hold their value while their valid is
  low, as an interconnect would, and tie cells have no activity.

Clock-gate outputs are annotated per window rather than through the VCD.
Each ICG cell is named after its ``tcn_clock_gate`` wrapper with ``.u_icg``
added. For every wrapper the script counts the cycles of the window in
which ``en_latched`` is high just before a rising edge of the wrapper's own
``clk_i``. The row gates of the RAM wrappers exist only in synthesis, and
take the request, write or read enable of the simulation model with the
top address bits equal to the row. A gate open in a share ``s`` of the
window's cycles is given ``set_power_activity -activity 2s -duty s/2``, in
transitions per clock period, and the clock pins behind it take that
activity by propagation. The target fails when a gate output or any clock
pin behind it reads back a different activity.

OpenSTA caps the activity of a pin at one transition per slew, and an
unbuffered gated clock net before clock tree synthesis has slews above
20 ns. The gate outputs are therefore assigned the ideal clock's slew of 0
with ``set_assigned_transition``. The internal power of clock pins is looked
up at the ideal slew in any case.

RAM macros have no sequential model in their liberty files, so OpenSTA
leaves their outputs idle in both windows, which can only raise the gap's
share. Every macro row has its own clock gate, because the liberty files
charge each clock edge whatever the enables. Energy per merged frame is the
active power, dynamic and leakage, times the mean job window, and the
3840x2160 figure scales it by the pixel count.

The last run of ``make power`` gave these figures over 68,803 job cycles and
120,000 gap cycles:

.. list-table::
   :header-rows: 1
   :widths: 40 33 27

   * - Figure
     - Job windows
     - Idle gaps
   * - Dynamic power
     - 27.86 mW
     - 0.118 mW
   * - Sequential
     - 7.24 mW
     - 0.116 mW
   * - Combinational
     - 7.91 mW
     - 0.001 mW
   * - Clock
     - 1.30 mW
     - 0.002 mW
   * - RAM macros
     - 11.42 mW
     - 0.000 mW
   * - Leakage
     - 26.89 mW
     - 26.94 mW

In the gaps every unit gate and the pyramid builder's gate are closed, and
the power left is that of the logic on the free clock:

.. list-table::
   :header-rows: 1
   :widths: 73 27

   * - Block
     - Gap dynamic power
   * - ``u_ingress.u_stream`` (stream parser)
     - 0.054 mW
   * - ``u_job_ctrl.u_regs`` (APB decoder, interrupt)
     - 0.023 mW
   * - ``u_job_ctrl.u_queue`` (queue control)
     - 0.019 mW
   * - ``u_ingress`` (fork, job completion, frame list)
     - 0.012 mW
   * - other units (gate hold counters) and glue logic
     - 0.010 mW
   * - ``u_ingress.u_pyramid``
     - 0.000 mW

Layout
------

The block is laid out in parts with the stock flow. Every unit is larger
than one run may be on the 8-core, 24 GB build machine next to other work
(about 35,000 cells), so each part is a submodule of a unit or the unit
top's own logic, listed by ``PNR_PARTS`` in ``syn/parts.mk``. The parts of
the tone-mapping engine are listed by ``LTM_PNR_PARTS`` in
``syn/ltm_parts.mk``, and a part in that list is synthesized from the
engine's file list with ``tcn_ltm_top`` as its block.
``make pnr PART=<part>`` synthesizes, places, builds the clock tree for and
routes one part in ``build/pnr/<part>``, then reports it.

``make pnr`` first synthesizes every part of both lists, six at a time,
and then lays them out largest first by their cell count after synthesis,
two runs of two threads at once (``PNR_JOBS`` and ``PNR_CORES``), because
detailed routing of a part of 15,000 to 35,000 cells peaks at 6.5 to 10 GB. A part
above 40,000 cells (``PNR_ALONE_CELLS``) runs alone, with the threads of
every job, to keep within the machine's memory. A run starts beside others
only while 8 GB (``PNR_FREE_GB``) is available. Every part runs even when
another fails. The log of each part is ``pnr-synth.log`` and ``pnr.log`` in
its folder, and at the end the table of every part is printed. The target
fails when a part fails or did not run. ``make pnr-report`` prints one row
for each part run so far.

A run takes the configuration and constraints of ``make synth`` with the
part as the top (``PART`` sets ``DESIGN_NAME``) and the file list of its
block. It uses 2 threads, a core utilization of 45%, a placement
density of 0.60 and a 2 um halo around every macro. Parts with many ports
for their logic take a lower utilization from ``syn/config.mk``, because pin
placement needs about 0.1 um of die edge per port. The platform's power grid
ties the M4 rails of each macro to the M5 stripes. The part's ports take the
port budget of the constraints against the 2.60 ns clock, measured from the
clock at one of the part's own flops (behind the unit's gate in a glue
part), so that a part's clock latency after CTS cancels across a port. Every
input and output has a maximum delay of half the period (1,300 ps), so the
driver's and the receiver's shares of a path between two parts add up to one
period. Every input has a minimum delay of 130 ps, and every output a
minimum delay of -130 ps, so a driver holds its outputs for as long as its
receiver assumes. A path that crosses a part combinationally from an input
to an output gets no time under these budgets, and the wires between parts
are timed in no run (see the known issues). The whole block's own ports
keep the integration budget of 780 ps outside the block and a 130 ps hold
requirement there, in ``make synth`` and in the glue part of the block top.
Every part has
its default parameters in the block (``tcn_out_axi_wr`` is given values
equal to its defaults), so no part needs parameters of its own. The logic of
each unit top is a glue part of its own, described below.

Hold is repaired after CTS and again after global routing, with a margin of
20 ps. A flop that drives a port directly must hold it 130 ps after the
reference flop's clock, but its clock-to-Q delay at the BC corner is about
47 ps, and a BUFx2 adds only about 15 ps there. The platform leaves the
library's hold buffers (HB1xp67 to HB4xp67) out with every other xp cell,
so a hook of both steps (``syn/hold_repair.tcl``) allows them in the hold
pass only, where an HB4xp67 adds about 45 ps, and lets that pass insert
buffers up to the instance count of the part (``HOLD_BUFFER_PERCENT``). The
setup pass runs before it without them. With BUFx2 alone and the flow's
limit of 20% of the instances, ``tcn_out_write_glue`` and
``tcn_ingress_pack`` stopped in the clock tree step.

The constraints make ``rst_ni`` a false path only when ``RESET_UNTIMED`` is 1,
which ``make synth`` sets because the reset net has no buffer tree before
placement. In a layout run the reset net is buffered after placement, and
its recovery and removal checks are timed with the other setup and hold
checks.

After the flow, ``syn/pnr_report.tcl`` loads the final database with its
extracted parasitics and writes ``pnr.rpt``, and ``syn/pnr_table.py`` reads it
with the router's log and the run's time. A part fails when a report or
figure is missing or does not parse, when the worst setup or hold slack at
the WC or BC corner is below 0 ps, in the reset port's recovery and
removal checks as well as overall, when detailed routing leaves a DRC
violation, when a signal net with two or more pins has no routed wire, when
a macro is unplaced, or when ``check_power_grid`` finds an
instance cut off from VDD or VSS. A part without sequential cells has no
recovery or removal check. The report gives the count of sequential cells,
and only when it is 0 does the table take a missing reset figure as not
applicable. Power is the total at the WC corner with the tool's default
activity, for comparing parts only.

Parts
~~~~~

Cells are standard cells after the flow's synthesis of the part alone on
the current RTL, and macros are counted apart. Slack is the part's worst
setup endpoint in the ``make synth`` run of `Synthesis size`_.
``tcn_merge_weight`` and
``tcn_dn_filter`` have one instance per lane, and one run covers both. The
parts hold 201 macros.

A part named ``<unit>_glue`` holds the logic of a unit top that lies in no
submodule: the clock gate, the FIFOs, the job settings and the registers
between submodules. Its run synthesizes the unit top with every other part
and unit black-boxed (``SYNTH_BLACKBOXES``), and a hook of the canonicalize
step (``syn/glue.tcl`` with ``syn/glue.py``) replaces the black-box
instances by ports. A bit becomes a port only where a black box meets the
unit's own logic, so wires between two parts, and between a part and a port
of the unit, stay outside. The ports are listed in ``glue_ports.txt`` with
the synthesis reports. A gated clock leaves the part through an output named
``<instance>__clk_i``, which takes no output delay. The same list names
every black box clocked by the glue's own logic and the port carrying its
clock (``clock u_pack u_defect__clk_i``). In the block such a box sits
behind the unit's clock gate, so the constraints time its data ports against
the clock at the gate output (``-reference_pin``) instead of at ``clk_i``.
Placement buffers the ``__clk_i`` outputs like any other port, and CTS takes
a buffer on a clock net for a tree of its own and skips the net, which would
leave the gate driving its flops without a tree. A hook of the clock tree
step (``syn/cts_pre.tcl``) removes these buffers first. ``clk_i`` and
``rst_ni`` stay ports even where the glue has no flops. The front end cannot
black-box a module with a type parameter,
so ``tcn_fifo`` always stays inside.

``tcn_hdr_top_glue`` holds the gates of ``tcn_hdr_top`` itself, with every
unit black-boxed. Its ports that are ports of the block keep the block's
integration budget, and its ports that stand for unit pins (those that
``glue_ports.txt`` gives as bits of a box pin) take the part budget. It has
a fixed die of 20 um by 20 um, because a die sized by the utilization of a
few gates leaves no room for the M6 straps of the power grid. The glue of
``tcn_ltm_top``, if it is given one, is treated the same way.

``tcn_job_queue`` (51,726 cells) is the one part above the limit, and
``tcn_merge_drain`` and ``tcn_me_reader`` are just at it. Four parts were
brought down by changes to the RTL: the curve banks moved from flops into
register files (``tcn_out_curve``, 69,399 to 8,323 cells), the estimator's
reference rows, which sat exactly at the wrapper's flop limit, moved into
register files (``tcn_me_search``, 67,321 to 20,710), the fetch window picks
each output lane's column before its pixels (``tcn_fetch_window``, 53,697 to
32,471), and the job queue no longer tests the enable of its gated banks
inside them (``tcn_job_queue``, 76,189 to 51,726).

.. list-table::
   :header-rows: 1
   :widths: 20 15 6 6 29 24

   * - Part
     - Unit
     - Cells
     - Macros
     - Slack before placement (ps)
     - Layout
   * - tcn_ingress_stream
     - tcn_ingress
     - 2,935
     - 0
     - 340
     - failed
   * - tcn_ingress_pyramid
     - tcn_ingress
     - 31,921
     - 22
     - 375
     - not run
   * - tcn_merge_accum
     - tcn_merge
     - 6,782
     - 16
     - 804
     - passed
   * - tcn_dn_threshold
     - tcn_denoise
     - 10,420
     - 0
     - 902
     - passed
   * - tcn_merge_weight
     - tcn_merge
     - 30,883
     - 0
     - 886
     - not run
   * - tcn_dn_filter
     - tcn_denoise
     - 10,058
     - 0
     - 887
     - not run
   * - tcn_merge_drain
     - tcn_merge
     - 35,993
     - 2
     - 903
     - not run
   * - tcn_fetch_window
     - tcn_tile_fetch
     - 32,471
     - 36
     - 900
     - not run
   * - tcn_fetch_sched
     - tcn_tile_fetch
     - 10,413
     - 0
     - 1,020
     - failed
   * - tcn_me_sched
     - tcn_motion_est
     - 8,789
     - 6
     - 872
     - passed
   * - tcn_me_reader
     - tcn_motion_est
     - 35,545
     - 16
     - 917
     - not run
   * - tcn_dn_window
     - tcn_denoise
     - 29,819
     - 0
     - 914
     - not run
   * - tcn_out_rect
     - tcn_out_write
     - 9,622
     - 3
     - 996
     - passed
   * - tcn_fetch_axi_rd
     - tcn_tile_fetch
     - 11,634
     - 4
     - 933
     - failed
   * - tcn_me_search
     - tcn_motion_est
     - 20,710
     - 14
     - 976
     - not run
   * - tcn_job_queue
     - tcn_job_ctrl
     - 51,726
     - 0
     - 336
     - over the limit, not run
   * - tcn_job_regs
     - tcn_job_ctrl
     - 12,958
     - 0
     - 231
     - not run
   * - tcn_ingress_defect
     - tcn_ingress
     - 16,282
     - 14
     - 1,008
     - not run
   * - tcn_out_curve
     - tcn_out_write
     - 8,323
     - 4
     - 335
     - passed
   * - tcn_ingress_pack
     - tcn_ingress
     - 5,302
     - 3
     - 975
     - passed
   * - tcn_ingress_glue
     - tcn_ingress
     - 773
     - 0
     - 1,078
     - passed
   * - tcn_out_write_glue
     - tcn_out_write
     - 1,865
     - 0
     - 1,228
     - passed
   * - tcn_merge_stats
     - tcn_merge
     - 4,825
     - 0
     - 1,209
     - passed
   * - tcn_job_validate
     - tcn_job_ctrl
     - 3,742
     - 0
     - 1,269
     - passed
   * - tcn_out_axi_wr
     - tcn_out_write
     - 10,335
     - 3
     - 1,270
     - not run
   * - tcn_merge_window
     - tcn_merge
     - 19,510
     - 24
     - 1,402
     - not run
   * - tcn_tile_fetch_glue
     - tcn_tile_fetch
     - 2,190
     - 0
     - 1,518
     - passed
   * - tcn_out_stats
     - tcn_out_write
     - 2,329
     - 0
     - 1,238
     - passed
   * - tcn_merge_glue
     - tcn_merge
     - 11,516
     - 0
     - 1,256
     - not run
   * - tcn_merge_pass
     - tcn_merge
     - 1,403
     - 0
     - 1,627
     - passed
   * - tcn_dn_seq
     - tcn_denoise
     - 1,221
     - 0
     - 1,704
     - passed
   * - tcn_denoise_glue
     - tcn_denoise
     - 7,261
     - 0
     - 1,710
     - passed
   * - tcn_dn_store
     - tcn_denoise
     - 11,925
     - 34
     - 1,673
     - not run
   * - tcn_ingress_wr_arb
     - tcn_ingress
     - 475
     - 0
     - 2,004
     - failed
   * - tcn_motion_est_glue
     - tcn_motion_est
     - 1,178
     - 0
     - 2,116
     - passed
   * - tcn_job_ctrl_glue
     - tcn_job_ctrl
     - 212
     - 0
     - \-
     - passed
   * - tcn_hdr_top_glue
     - tcn_hdr_top
     - 1
     - 0
     - \-
     - failed

Results
~~~~~~~

``make pnr-report`` gives the rows below. Slack is in picoseconds, worst over
every endpoint including the reset's recovery and removal checks. Area
counts standard cells and macros, and utilization is that area over the
core. Time is the wall time of the flow on the shared machine, and memory
the peak of its largest step.

.. list-table::
   :header-rows: 1
   :widths: 16 5 5 9 9 7 7 6 6 3 9 9 9

   * - Part
     - Cells
     - Macros
     - Area (um2)
     - Utilization
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - DRC
     - Power (mW)
     - Time (h:mm)
     - Memory (GB)
   * - tcn_ingress_stream
     - 4,122
     - 0
     - 438
     - 5.6%
     - -827.5
     - -397.4
     - 12.5
     - 5.9
     - 0
     - 0.27
     - 0:26
     - 6.1
   * - tcn_merge_accum
     - 8,601
     - 16
     - 5,486
     - 46.4%
     - 446.7
     - 869.8
     - 69.3
     - 9.4
     - 0
     - 6.03
     - 0:42
     - 4.5
   * - tcn_fetch_sched
     - 12,567
     - 0
     - 1,621
     - 51.3%
     - -362.3
     - -165.6
     - 84.8
     - -4.6
     - 0
     - 4.33
     - 0:38
     - 3.8
   * - tcn_ingress_wr_arb
     - 1,073
     - 0
     - 131
     - 30.8%
     - -147.9
     - -68.7
     - 77.7
     - 10.3
     - 0
     - 0.07
     - 0:06
     - 1.2
   * - tcn_dn_seq
     - 1,555
     - 0
     - 208
     - 54.8%
     - -231.5
     - -111.2
     - 95.7
     - 12.4
     - 0
     - 0.26
     - 0:15
     - 1.3
   * - tcn_merge_pass
     - 2,664
     - 0
     - 344
     - 69.9%
     - -312.6
     - -143.0
     - 103.9
     - 14.1
     - 0
     - 0.39
     - 0:24
     - 4.5
   * - tcn_out_stats
     - 2,599
     - 0
     - 360
     - 48.9%
     - 572.2
     - 816.7
     - 23.9
     - 51.4
     - 0
     - 0.54
     - 0:10
     - 1.6
   * - tcn_dn_threshold
     - 10,280
     - 0
     - 1,374
     - 45.7%
     - 611.5
     - 1,272.7
     - 36.2
     - 38.7
     - 0
     - 4.69
     - 0:27
     - 3.8
   * - tcn_fetch_axi_rd
     - 14,458
     - 4
     - 2,925
     - 49.3%
     - -283.2
     - -142.2
     - 59.6
     - 11.0
     - 0
     - 5.18
     - 0:26
     - 5.1
   * - tcn_ingress_glue
     - 879
     - 0
     - 115
     - 48.4%
     - 836.5
     - 945.9
     - 85.5
     - 38.6
     - 0
     - 0.17
     - 0:18
     - 1.2
   * - tcn_hdr_top_glue
     - 4
     - 0
     - 0
     - 0.2%
     - -83.5
     - -38.8
     - 72.8
     - 36.3
     - 0
     - 0.00
     - 0:05
     - 0.9
   * - tcn_job_ctrl_glue
     - 296
     - 0
     - 27
     - 56.8%
     - 670.0
     - 883.7
     - 387.1
     - 319.4
     - 0
     - 0.01
     - 0:02
     - 1.0
   * - tcn_job_validate
     - 4,409
     - 0
     - 518
     - 11.2%
     - 230.3
     - 662.3
     - 18.0
     - 51.7
     - 0
     - 0.97
     - 0:12
     - 3.4
   * - tcn_motion_est_glue
     - 1,457
     - 0
     - 201
     - 51.0%
     - 873.4
     - 962.1
     - 103.9
     - 51.2
     - 0
     - 0.32
     - 0:13
     - 1.3
   * - tcn_out_write_glue
     - 3,379
     - 0
     - 399
     - 26.3%
     - -269.4
     - -122.5
     - 74.4
     - 11.8
     - 0
     - 0.39
     - 0:18
     - 1.9
   * - tcn_denoise_glue
     - 8,639
     - 0
     - 1,048
     - 12.6%
     - 652.3
     - 855.1
     - 104.1
     - 51.6
     - 0
     - 0.93
     - 1:35
     - 6.2
   * - tcn_me_sched
     - 11,448
     - 6
     - 3,012
     - 48.7%
     - 251.9
     - 1,053.6
     - 23.3
     - 11.2
     - 0
     - 3.86
     - 2:24
     - 4.2
   * - tcn_out_rect
     - 10,020
     - 3
     - 1,655
     - 47.1%
     - 805.6
     - 985.0
     - 28.2
     - 12.2
     - 0
     - 6.37
     - 1:15
     - 3.6
   * - tcn_tile_fetch_glue
     - 2,192
     - 0
     - 304
     - 45.9%
     - 843.3
     - 950.8
     - 104.0
     - 51.5
     - 0
     - 0.56
     - 0:24
     - 1.6
   * - tcn_merge_stats
     - 5,052
     - 0
     - 690
     - 47.4%
     - 575.1
     - 831.9
     - 11.7
     - 49.2
     - 0
     - 0.85
     - 0:15
     - 3.6
   * - tcn_ingress_pack
     - 5,997
     - 3
     - 1,553
     - 47.2%
     - 734.7
     - 898.3
     - 26.0
     - 0.6
     - 0
     - 6.03
     - 0:22
     - 3.3
   * - tcn_out_curve
     - 8,816
     - 4
     - 1,999
     - 46.6%
     - 488.4
     - 907.1
     - 10.6
     - 36.1
     - 0
     - 5.24
     - 0:25
     - 4.1

Every part of the table was laid out from the current RTL. Eight of them
were laid out under the port budgets described above.
``tcn_ingress_stream``, ``tcn_merge_accum``, ``tcn_fetch_sched`` and
``tcn_fetch_axi_rd`` ran before the hold buffers were allowed, with a 20 ps
hold margin for the second run of ``tcn_merge_accum``.
``tcn_ingress_wr_arb``, ``tcn_dn_seq``, ``tcn_merge_pass`` and
``tcn_out_write_glue`` ran with the hold buffers and the 20 ps margin, the
first three in one ``make pnr`` with ``PNR_JOBS=2`` and the fourth alone,
all with ``PNR_CORES=2`` beside other work. They meet hold at both corners
(10.3 ps to 14.1 ps at BC). ``tcn_merge_accum`` meets setup and hold at both
corners. The other seven fail setup on paths that cross them from an input
to an output, which the budgets give no time: ``free_slots_i`` to
``req_valid_o`` in ``tcn_fetch_sched``, ``job_i`` to ``beat_o``,
``frame_push_o`` and ``job_last_o`` in ``tcn_ingress_stream``, the client
data to ``dat_o`` in ``tcn_ingress_wr_arb``, and ``m_axi_arready_i`` to
``win_req_ready_o`` in ``tcn_fetch_axi_rd``. In the four parts run with the
hold buffers, the worst path to every failing endpoint starts at an input
port (196 endpoints in ``tcn_ingress_wr_arb``, 7 in ``tcn_dn_seq``, 9 in
``tcn_merge_pass`` and 209 in ``tcn_out_write_glue``). The reset figures of the
report take every path from ``rst_ni``, and in two parts the worst of
them also crosses the part to an output: ``rst_ni`` to ``job_last_o`` in
``tcn_ingress_stream`` (-682.8 ps at WC, -311.1 ps at BC) and ``rst_ni``
to ``m_axi_rready_o`` in ``tcn_fetch_axi_rd`` (-66.6 ps and -32.3 ps).
Their recovery and removal checks are met. ``tcn_fetch_sched`` misses
hold at BC on outputs held for the neighbour's 130 ps, and a second run
with the 20 ps hold margin stopped in the clock tree step at the flow's
buffer limit, so its row is the first run. ``tcn_merge_accum`` and
``tcn_fetch_sched`` ran two at a time with ``PNR_CORES=2`` beside other
work. ``tcn_fetch_axi_rd`` (``PNR_CORES=4``)
and ``tcn_ingress_stream`` (``PNR_CORES=2``) ran together beside ``make
synth``. The other 13 rows were laid out under earlier budgets of 780 ps
maximum on each side of a port, at the ideal edge of ``clk_i`` for every
part but the glue parts, and bound no path between parts. The glue parts
were timed at one of their own flops, except ``tcn_job_ctrl_glue``, which
has no flop and is timed at ``clk_i``. ``tcn_job_ctrl_glue`` has no
sequential cells, so its reset recovery and removal figures do not apply.
The small parts and the glue parts were run with ``PNR_CORES=2`` or 4, one
run at a time except the second run of ``tcn_ingress_glue``, which ran
beside another small part.

The glue parts first stopped in the clock tree step, where no tree had been
built behind the clock gate and hold repair reached the flow's buffer limit.
With the port buffers removed and the gated neighbours timed at the gate
output, four of them pass. Their hold repair inserts many buffers (139 in
``tcn_ingress_glue``) on inputs from the free-running side (``u_stream``, the
job controller and ``rst_ni``), which reach flops with a clock latency near
240 ps, because CTS delays the free-running flops to the latency of the
gated tree. ``tcn_out_write_glue`` and ``tcn_denoise_glue`` failed there:
hold repair after CTS reached the flow's buffer limit with the worst hold
slack at -25 ps and -82 ps, on flops of the glue that take data from the
free-running side and from neighbours' ports timed at ``clk_i``. In the block
the flops at both ends of a port are leaves of one balanced clock tree, so
the constraints now time every data port of a glue part against the clock
at one of the part's own flops behind the gate, not at the ideal edge of
``clk_i``. With that, both parts and ``tcn_motion_est_glue`` pass with hold
slack above 37 ps at both corners, and no minimum delay was dropped.
A later run of ``tcn_out_write_glue`` under the budgets of half the period
stopped in the clock tree step again, at the buffer limit with 679 BUFx2
inserted and the worst hold slack at -40.7 ps. With the hold buffers it
passes that step with about 350 of them.

``tcn_hdr_top_glue`` holds the one gate of the current top, which combines
the idle outputs of the merge and denoise units into ``mg_jc_idle_i`` of the
job controller. It ran alone with ``PNR_CORES=2`` beside other work, meets
hold at both corners and fails setup on that path between two units
(-83.5 ps at WC), which the part budget gives no time. It has no sequential
cells. A scratch copy of the top that also gates ``s_axis_tready_o`` and
``m_axi_bready_o`` with ``rst_ni`` gave those outputs 780 ps output delays
and 422 ps of setup slack at WC.

15 of the 37 parts have not been laid out: ``tcn_ingress_pyramid``,
``tcn_merge_weight``, ``tcn_dn_filter``, ``tcn_merge_drain``,
``tcn_fetch_window``, ``tcn_me_reader``, ``tcn_dn_window``,
``tcn_me_search``, ``tcn_job_queue``, ``tcn_job_regs``,
``tcn_ingress_defect``, ``tcn_out_axi_wr``, ``tcn_merge_window``,
``tcn_merge_glue``, ``tcn_dn_store``. At the rate of the runs above, one run
at a time, they need about a day and a half of the machine. No layout of the
whole block as one exists, and each part is timed against the port budget of
the constraints, not against its neighbours.

Gate-level simulation
---------------------

``make gls`` simulates the netlist of the last ``make synth`` in Icarus
Verilog, a four-state simulator, with the platform's RVT standard-cell
models and the testbench's own models of the RAM macros. ``GLS_NETLIST``
selects another netlist, and the target fails when the netlist is missing.
The testbench plays a case from the reference model and requires every
valid, ready, ``irq_o`` and AXI handshake output to be known in every cycle
after reset, and the memory image, output image and statistics to match the
model bit for bit (`Tacna-HDR verification <../dv/README.rst>`_ lists its
checks). ``make gls-rtl`` runs the same testbench and case on the RTL in
Verilator, where it passes in about a minute. ``GLS_CASE`` selects the case:

.. list-table::
   :header-rows: 1
   :widths: 25 55 20

   * - Case
     - Job
     - Cycles on the RTL
   * - ``dv/gls/gls_merge.json`` (default)
     - a 64x64 two-exposure video pair at gains 1 and 2 with a clipped
       highlight and statistics on, without alignment
     - 7,673
   * - ``dv/gls/gls_full.json``
     - a 96x64 two-exposure video pair with alignment, the denoiser, the
       curve and statistics on, the short frame moved by (6, -4)
     - 14,533

Flops without a reset start at random values, as in silicon, and flops with
a reset and the macro contents start unknown. ``GLS_START=x`` starts every
flop unknown. ``GLS_ZERO`` lists patterns of flop names that start at 0 in
either mode, which stands in for a reset on them until the next synthesis.
A run takes one core. These runs used the netlist of `Synthesis size`_, four
at a time beside other work:

.. list-table::
   :header-rows: 1
   :widths: 11 33 12 20 24

   * - Case
     - Start
     - Compile
     - Simulation
     - Result
   * - ``gls_merge``
     - random in flops without a reset
     - 42 s, 4.9 GB
     - 7 min 15 s, 1.7 GB
     - passes in 7,675 cycles
   * - ``gls_merge``
     - unknown in every flop
     - 40 s, 4.8 GB
     - 6 min 11 s, 1.7 GB
     - passes in 7,674 cycles
   * - ``gls_full``
     - unknown in every flop
     - 1 min 12 s, 4.8 GB
     - 17 min 35 s, 1.7 GB
     - passes in 14,534 cycles
   * - ``gls_full``
     - random in flops without a reset
     - 37 s, 4.9 GB
     - 17 min 22 s, 1.7 GB
     - passes in 14,535 cycles

::

   make gls
   make gls GLS_START=x
   make gls GLS_START=x GLS_CASE=dv/gls/gls_full.json
   make gls GLS_CASE=dv/gls/gls_full.json

Gate-level simulation found two kinds of fault. A netlist failed both starts
with wrong and unknown output pixels from a mismatch between the netlist and
the RTL in the fetch window. The window replicates the frame edges in
``source_row`` and ``source_column``, which returned ``coord_t'(y[0])`` or
``coord_t'(x[0])`` for a coordinate before the first row or column. A
bit-select is unsigned, so Icarus and Verilator zero-extend it and window
row -1 reads frame row 1. Inside a function, the synthesis front end
(``read_slang``) sign-extends it, so the netlist read row -1 instead and, in
the first window of the second frame, a store row that was never written.
The functions now mask the parity (``y & 1``), which ``read_slang``
synthesizes as simulated.

The unknown start also stopped at gate-level pessimism. Registers without a
reset were loaded before use, but their synthesized load logic also reads
the old value on paths that cancel, so an unknown old value survived a load
that a 0 or a 1 would not. Each was found in turn by starting it at 0 with
``GLS_ZERO``, and each now has a reset.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Register
     - Where the unknown value appeared
   * - ``u_tile_fetch.u_sched.row_addr_q``
     - bit 23 of the first merge read address
   * - ``u_out_write.u_rect.address_q``
     - bits 26, 38 and 39 of the first AW address
   * - ``u_tile_fetch.u_sched.row_id_q``
     - the upper write address bits of the fetch window's row store, then
       the merge output

The motion estimator's reader also enabled the read of its kept-beats RAM
from ``load_q.reuse``, which is never loaded in a job without alignment, so
the RAM was clocked with an unknown enable. The read is now enabled only
while the reader is out of its idle state.

CI does not run ``make gls``, because it needs the netlist of ``make synth``,
which runs outside CI, and one case takes 6 to 18 minutes.
