Implementation results
======================

Synthesis size
--------------

``make synth`` synthesizes and times both blocks (``make synth-hdr`` and
``make synth-ltm``), and it fails when the worst setup slack of either is
below 0 ps. For the merge engine it gives 457,879 standard cells after
buffering, 62,794 of them flops and clock-gate cells, and 201 RAM macros,
224,947 um2 in all, with a worst setup slack of +374.7 ps. The flat netlist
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
     - 14,272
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
     - 62,794
     - 201
     - 163,814.5

The tone-mapping engine gives 399,069 standard cells, 343,236 of them
logic cells, and 109 RAM macros, 100,147 um2 in all, with a worst setup slack
of +523.1 ps.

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

The last run of ``make power``, on the netlist of `Synthesis size`_, gave
these figures over 68,848 job cycles and 120,000 gap cycles:

.. list-table::
   :header-rows: 1
   :widths: 40 33 27

   * - Figure
     - Job windows
     - Idle gaps
   * - Dynamic power
     - 28.34 mW
     - 0.286 mW
   * - Sequential
     - 7.60 mW
     - 0.283 mW
   * - Combinational
     - 8.00 mW
     - 0.001 mW
   * - Clock
     - 1.33 mW
     - 0.002 mW
   * - RAM macros
     - 11.41 mW
     - 0.000 mW
   * - Leakage
     - 26.91 mW
     - 26.97 mW

The gap is 1.01% of the active dynamic power. In the gaps every unit gate
and the pyramid builder's gate are closed, and the power left is that of the
logic on the free clock:

.. list-table::
   :header-rows: 1
   :widths: 73 27

   * - Block
     - Gap dynamic power
   * - ``u_ingress.u_stream`` (stream parser)
     - 0.157 mW
   * - ``u_denoise.u_bypass_px_fifo`` and ``u_denoise.u_bypass_rect_fifo``
     - 0.052 mW
   * - ``u_job_ctrl.u_regs`` (APB decoder, interrupt)
     - 0.027 mW
   * - ``u_job_ctrl.u_queue`` (queue control)
     - 0.026 mW
   * - ``u_ingress`` and its frame list
     - 0.013 mW
   * - other units (gate hold counters) and glue logic
     - 0.011 mW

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

The merge engine is laid out in 28 parts and the tone-mapping engine in 16,
listed below. No part has a combinational path from an input to an output,
because the port budgets give such a path no time: every output of a part is
driven from a flop, a macro or a constant. The one exception is the glue of
each block top, whose gates between block ports and unit pins are timed with
the block's own port budget. The RTL of every part was checked for such
paths with a structural script that is not part of the repository. The
layout runs time every path.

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
few gates leaves no room for the M6 straps of the power grid.
``tcn_ltm_top_glue`` is treated the same way.

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - Part
     - Unit
     - Holds
   * - tcn_job_queue
     - tcn_job_ctrl
     - the descriptor queue and halt sequencer
   * - tcn_job_ctrl_glue
     - tcn_job_ctrl
     - the registers, the validator and the unit's own logic
   * - tcn_ingress_pyramid
     - tcn_ingress
     - the submodule
   * - tcn_ingress_defect
     - tcn_ingress
     - the submodule
   * - tcn_ingress_pack
     - tcn_ingress
     - the submodule
   * - tcn_ingress_glue
     - tcn_ingress
     - the stream front end, the write arbiter, the FIFOs and the clock gate
   * - tcn_fetch_window
     - tcn_tile_fetch
     - the submodule
   * - tcn_fetch_axi_rd
     - tcn_tile_fetch
     - the submodule
   * - tcn_fetch_sched
     - tcn_tile_fetch
     - the submodule
   * - tcn_tile_fetch_glue
     - tcn_tile_fetch
     - the unit's own logic
   * - tcn_me_reader
     - tcn_motion_est
     - the submodule
   * - tcn_me_search
     - tcn_motion_est
     - the submodule
   * - tcn_me_sched
     - tcn_motion_est
     - the submodule
   * - tcn_motion_est_glue
     - tcn_motion_est
     - the unit's own logic
   * - tcn_merge_window
     - tcn_merge
     - the submodule
   * - tcn_merge_weight
     - tcn_merge
     - one instance per lane, one run covers both
   * - tcn_merge_accum
     - tcn_merge
     - the submodule
   * - tcn_merge_drain
     - tcn_merge
     - the submodule
   * - tcn_merge_stats
     - tcn_merge
     - the submodule
   * - tcn_merge_pass
     - tcn_merge
     - the submodule
   * - tcn_merge_glue
     - tcn_merge
     - the unit's own logic
   * - tcn_dn_window
     - tcn_denoise
     - the submodule
   * - tcn_dn_store
     - tcn_denoise
     - the submodule
   * - tcn_dn_threshold
     - tcn_denoise
     - the submodule
   * - tcn_dn_filter
     - tcn_denoise
     - one instance per lane, one run covers both
   * - tcn_denoise_glue
     - tcn_denoise
     - the sequencer, the input and bypass FIFOs and the unit's own logic
   * - tcn_out_write_glue
     - tcn_out_write
     - the whole unit
   * - tcn_hdr_top_glue
     - tcn_hdr_top
     - the reset gates of the ready ports, the curve bank decode and the APB read data mux
   * - tcn_ltm_divide
     - tcn_ltm_upsample
     - the submodule
   * - tcn_ltm_upsample_glue
     - tcn_ltm_upsample
     - the upsampler's own logic, in both the reconstruction and the apply unit
   * - tcn_ltm_hist
     - tcn_ltm_luma
     - the submodule
   * - tcn_ltm_luma_g0
     - tcn_ltm_luma
     - the submodule
   * - tcn_ltm_luma_glue
     - tcn_ltm_luma
     - the unit's own logic
   * - tcn_ltm_apply_ring
     - tcn_ltm_apply
     - the submodule
   * - tcn_ltm_apply_glue
     - tcn_ltm_apply
     - the taps, the gain, the packer and the unit's own logic
   * - tcn_ltm_recon_write
     - tcn_ltm_recon
     - the submodule
   * - tcn_ltm_recon_glue
     - tcn_ltm_recon
     - the ingest, ring, feed and detail stages and the unit's own logic
   * - tcn_ltm_pyramid_level
     - tcn_ltm_pyramid
     - one run covers the five levels at the largest width
   * - tcn_ltm_pyramid_glue
     - tcn_ltm_pyramid
     - the level writers and the unit's own logic
   * - tcn_ltm_ctrl_validate
     - tcn_ltm_ctrl
     - the submodule
   * - tcn_ltm_ctrl_glue
     - tcn_ltm_ctrl
     - the registers, the queue, the curve banks and the sequencer
   * - tcn_ltm_rd_glue
     - tcn_ltm_rd
     - the whole unit
   * - tcn_ltm_wr_glue
     - tcn_ltm_wr
     - the whole unit
   * - tcn_ltm_top_glue
     - tcn_ltm_top
     - the reset gates of the AXI ready ports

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
   * - tcn_hdr_top_glue
     - 223
     - 0
     - 18
     - 5.7%
     - 175.7
     - 367.2
     - 62.9
     - 30.1
     - 0
     - 0.01
     - 0:01
     - 0.9
   * - tcn_ingress_glue
     - 16,096
     - 0
     - 2,028
     - 16.2%
     - 122.6
     - 718.9
     - 84.4
     - 10.3
     - 0
     - 4.16
     - 0:35
     - 8.0
   * - tcn_me_search
     - 21,661
     - 14
     - 6,007
     - 46.2%
     - 557.2
     - 918.0
     - 66.4
     - 17.0
     - 0
     - 10.91
     - 0:57
     - 7.5
   * - tcn_me_sched
     - 9,970
     - 6
     - 2,925
     - 47.3%
     - 38.1
     - 691.9
     - 65.1
     - 12.0
     - 0
     - 3.55
     - 0:17
     - 3.8
   * - tcn_job_ctrl_glue
     - 25,299
     - 0
     - 3,052
     - 62.2%
     - 65.6
     - 739.1
     - 86.6
     - 20.6
     - 0
     - 0.61
     - 0:48
     - 6.5
   * - tcn_ltm_top_glue
     - 7
     - 0
     - 1
     - 0.2%
     - 426.1
     - 476.7
     - 344.7
     - 301.4
     - 0
     - 0.00
     - 0:19
     - 0.9

These are the parts laid out to the end from the RTL and the flow settings
of this release, each with ``make pnr PART=<part>`` and two cores beside
other runs (one for ``tcn_hdr_top_glue``). Each meets setup and hold at
both corners with every net routed and no DRC violation.
``tcn_me_sched`` was stopped in detailed routing to free memory and resumed
there, and ``tcn_job_ctrl_glue`` was resumed at the clock tree step with its
larger hold margin, so their times cover the last run only.
``tcn_job_queue`` (about 52,000 cells, run with four cores) passed the clock
tree step and global routing and was killed in detailed routing at 17.8 GB
when the build machine ran out of memory beside other runs, so it has
no result on this RTL.

Four more parts (``tcn_out_write_glue``, ``tcn_merge_drain``,
``tcn_dn_window`` and ``tcn_ingress_defect``), whose RTL is that of this
release, had positive setup slack after the clock tree step (170.2 ps,
474.7 ps, 742.6 ps and 4.6 ps at WC, with hold repaired) but were stopped
in detailed routing when the machine ran out of memory or disk, so they have
no result. ``tcn_merge_weight`` was laid out before the hold buffers were
allowed and met setup and hold at both corners with no DRC violation (setup
46.1 ps at WC and 697.3 ps at BC, hold 79.3 ps and 20.7 ps), but its report
predates the count of unrouted nets, so it is not counted here.

Every other part, including the other 15 parts of the tone-mapping engine,
has not been laid out since the changes that removed the paths across parts,
and a full ``make pnr`` has not been run, so its time is not known. By the
rates above it is about a day on the build machine at two runs at a time.
``tcn_job_queue`` runs alone.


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
     - 31 s, 5.0 GB
     - 3 min 36 s, 1.7 GB
     - passes in 7,669 cycles
   * - ``gls_merge``
     - unknown in every flop
     - 31 s, 4.9 GB
     - 3 min 50 s, 1.7 GB
     - passes in 7,668 cycles
   * - ``gls_full``
     - unknown in every flop
     - 32 s, 4.9 GB
     - 9 min 8 s, 1.7 GB
     - passes in 14,549 cycles
   * - ``gls_full``
     - random in flops without a reset
     - 33 s, 5.0 GB
     - 9 min 30 s, 1.7 GB
     - passes in 14,550 cycles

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
