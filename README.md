# Tacna-HDR

Tacna-HDR is a multi-frame raw merge engine for a camera subsystem. It takes
bursts of two to eight 12-bit Bayer frames from an AXI4-Stream port, stores
them in memory with a gray pyramid, aligns them by coarse-to-fine block
matching, and merges them tile by tile with noise-adaptive per-pixel weights
into one 20-bit linear frame. An edge-preserving denoiser and a 14-bit output
curve can follow. The result and per-tile statistics are written over AXI4.
Software drives the block through APB registers and a four-entry job queue.
The RTL is hand-written SystemVerilog for one clock near 384 MHz on ASAP7.

The repository also holds its first companion block, the Tacna-LTM local
tone-mapping engine, which is described in [its own section](#tacna-ltm-tone-mapping-engine).

```
 s_axis ──> tcn_ingress ──(raw and pyramid bursts)──────────────────┐
               ^                                                    v
 APB <──> tcn_job_ctrl ──(job, start, halt, flush)──────────> tcn_out_write ──> AXI AW/W/B
 irq <──┘      ^ done, pending, errors                         ^         ^
               │                                               │ rects   │ stats
 AXI AR/R <──> tcn_tile_fetch ──(tiles, windows)──> tcn_merge ──> tcn_denoise
                 ^    │ pyramid reads
   vectors       │    v
               tcn_motion_est
```

## Features

- Video, burst and bracket jobs with the reference frame, exposure gains
  (Q4.8), black levels, pedestal, clip level, Bayer phase and noise model
  chosen per job, validated at push and queued four deep. Ingest of one job
  overlaps the merge of the previous one.
- Ingest at two pixels per clock with exposure matching on TUSER, stream
  fault handling with padding and a line timeout, isolated-defect
  replacement, black level with a pedestal, 12-bit packing, and the
  three-level gray pyramid in the same pass.
- Coarse-to-fine motion estimation on the pyramid with a 16-lane SAD array.
  Each G2 block is searched around its own G3 vector and those of the two
  nearest G3 blocks, so a periodic texture cannot lock the search on an
  alias. Candidates are compared by mean difference without clipped pixels,
  and a noise margin keeps flat tiles on one vector.
- Tile fetch with sixteen outstanding read IDs, a reorder buffer,
  same-color edge replication and beat-granular row reuse.
- The merge with exposure scaling, the 3x3 same-color difference, the
  noise-model weight, clip rules, a double-buffered accumulator and a
  correctly rounded normalizer. Its windows sit in six row banks of
  register-file macros.
- A 5x5 same-color edge-preserving denoiser whose strength falls as the
  merged weight rises. It streams each output rectangle from line buffers,
  a column carry and an 8-row carry in RAM macros, so it filters across
  tile borders without a tile-sized store.
- A 257-point output curve in two banks of register files, 20-bit or
  14-bit output, and per-tile statistics records over a write master with
  sixteen outstanding IDs.
- Error capture for SLVERR and DECERR, abort, and a halt that drains every
  outstanding burst before the interrupt.
- A clock gate on every unit and on the pyramid builder, and on each
  register bank of the job controller and the flag bank of each curve
  bank, opened only while it has work or is written.

What is missing or short of its target is listed in
[known issues](doc/known_issues.rst).

## Release 1.0

This is release 1.0 of Tacna-HDR. It contains the RTL of the seven units
and the top (`rtl/`), the reference model, testbenches, checkers, proofs
and mutant table (`dv/`), the register header (`sw/`), the synthesis,
power, layout and gate-level flows (`syn/`, `dv/gls/`) and the documents
below. The known issues list no missing or reduced feature. The
figures are in the tables below, each beside its target and the case or
make target that measured it. The synthesis, power and gate-level figures
and the last CI run are from the RTL of this release.

Not met or not run in this release, each with its entry in the known
issues:

- Layout: the block is laid out in 36 parts, and 21 of them are
  routed and meet setup and hold at both corners with no DRC violation.
  15 parts have not been laid out, among them `tcn_job_queue`, which needs
  the machine alone. No layout of the whole block as one exists.
- AXI bytes: the eight-frame job of `align_independent8`, whose 256x256
  blocks each move on their own, moves 1.142 of the ideal bytes against at
  most 1.12.
- Alignment: four cases get vectors other than the scene's motion in a
  few tiles, bit-exact with the model. In `align_three_seeds`,
  `align_independent4` and `align_independent8` these tiles lie near the
  edges of blocks that move on their own, and in `align_bracket_clip` the
  tile is a clipped highlight. They are listed known failures and do not
  fail `make test`.
- Timing after placement is measured only in the layout parts that have
  been run.

No known issue is a data corruption, a hang or a lost interrupt.

## Documents

- [Interface specification](doc/interface.rst): ports, registers,
  descriptor, memory layout, arithmetic, errors and ordering.
- [Microarchitecture](doc/microarchitecture.rst): units and their channels.
- [Design review](doc/design_review.rst), [test plan](doc/test_plan.rst) and
  [known issues](doc/known_issues.rst).
- [Verification](dv/README.rst): case files and the testbench.
- Register header for software: `sw/tcn_hdr_regs.h`.
- Tone-mapping engine: [interface specification](doc/ltm_interface.rst),
  [microarchitecture](doc/ltm_microarchitecture.rst),
  [verification](dv/ltm/README.rst) and `sw/tcn_ltm_regs.h`. Its review
  rows, test plan and known issues are sections of the common documents.

## Building and testing

The flow needs Verilator 5, slang, Yosys with read_slang, SymbiYosys, eqy,
Icarus Verilog, Python 3 with NumPy, and OpenROAD-flow-scripts with the
ASAP7 platform in `$FLOW_HOME`.

```
make lint    # Verilator -Wall and slang on the simulation and synthesis builds
make elab    # Yosys: no latch, combinational loop, undriven or multiply driven net
make test    # unit testbenches, model self-test and top-level cases
make formal  # SymbiYosys proofs of the queue, shadow, abort, tile-order and bus rules
make coverage # line and branch coverage of the RTL, and the test plan's cover points
make mutants # deliberate one-line faults against the tests that should catch them
make synth   # stock-flow synthesis for ASAP7 and slow-corner timing, outside CI
make power   # power of the synthesized netlist from simulated activity, outside CI
make pnr PART=tcn_merge_accum  # layout of one part, outside CI
make pnr-report  # one row for every layout part run so far
make gls     # four-state simulation of the synthesized netlist, outside CI
```

`make lint`, `make elab` and `make test` cover both blocks. `BLOCK=hdr` or
`BLOCK=ltm` gives lint and elaboration one block, and
`scripts/run_tests.py --block hdr` or `--block ltm` runs one block's tests.
`make formal`, `make coverage`, `make synth`, `make power`, `make pnr` and
`make gls` cover the merge engine only.

CI runs `.ci/run` on a clean clone, which calls `make lint`, `make elab`
and `make formal` beside `make coverage test`, and then `make mutants`. It
must finish within 45 minutes on 8 cores and 75 minutes on 2. Given together,
`coverage` and `test` run every test once: the merge block's cases and unit
testbenches run from their coverage builds, and `make test` prints its
summary from the same runs. Builds go through ccache, which CI keeps in
`build/ccache`, so a mutant tree recompiles little more than its changed
module. Its last run on a clean clone of this code, with both blocks, took
33 minutes pinned to six cores (beside the two-core run below, a layout run
and other builds) and ended with 136 passed, 0 failed. A run pinned to two
cores with `taskset -c 0,1`, on the tree just before the tone-mapping
engine's last three test additions and the missing-tlast fix, took 70
minutes: every check passed except `make mutants`, whose rows 42, 53 and 57
survived the tests of that tree and are killed by the later ones.

## Measured results

Figures of the first group come from the top-level cases run by `make test`,
bit-exact against the reference model. The ideal of the AXI byte figures
counts each frame's raw rows written once and read once at 3 bytes per two
pixels, the pyramid levels written once and, with `ALIGN`, read once at 2
bytes per pixel, and the output and statistics written once.

| Figure | Target | Measured | Case |
|---|---|---|---|
| Merge input pixels per cycle, four frames, 1024x768, alignment off | >= 1.8 | 2.662 | `throughput` |
| Merge input pixels per cycle, four frames, 1024x768, aligned | >= 1.8 | 2.572 | `throughput_aligned` |
| Merge input pixels per cycle, four frames, 1024x768, denoiser and curve on | >= 1.8 | 2.661 | `throughput_denoise_curve` |
| Merge input pixels per cycle, two frames, 1024x768, denoiser on | >= 1.8 | 2.345 | `throughput_denoise` |
| AXI bytes over ideal, four frames, 1024x768 | <= 1.12 | 1.045 (off), 1.068 (aligned), 1.051 (denoiser and curve) | `throughput`, `throughput_aligned`, `throughput_denoise_curve` |
| AXI bytes over ideal, aligned eight-frame burst | <= 1.12 | 1.067 | `align_burst8` |
| AXI bytes over ideal, aligned 2- and 3-frame video | <= 1.12 | 1.046 | `align_video` |
| AXI bytes over ideal, aligned 2- and 3-frame video with the curve | <= 1.12 | 1.056 | `video_curve_bytes` |
| AXI bytes over ideal, every G2 block with three distinct seeds | <= 1.12 | 1.092 | `align_three_seeds` |
| AXI bytes over ideal, 1024x512 with every 256x256 block moving on its own, four frames | <= 1.12 | 1.108 | `align_independent4` |
| AXI bytes over ideal, the same with eight frames | <= 1.12 | 1.142 (missed, see known issues) | `align_independent8` |
| Pixels within 1 LSB of the float model | >= 99.9% | 100% | `float_bound`, `psnr`, `throughput` |
| Largest error against the float model | <= 4 LSB | 0.5 LSB | same |
| PSNR gain of a static eight-frame burst | >= 8.5 dB | 8.84 dB | `psnr` |

| Figure | Target | Measured | Make target |
|---|---|---|---|
| RTL lines covered | >= 90% | 97.7% | `make coverage` |
| RTL branches covered | >= 90% | 98.0% | `make coverage` |
| Test plan cover points hit | all | 30 of 31, the pyramid builder's context stall waived with its reason | `make coverage` |
| Mutants killed, proved equivalent or waived | 30 | 30 (26 killed, 2 proved by eqy, 2 waived) | `make mutants` |
| Worst setup slack at 2.60 ns, slow corner, before placement, high-fanout nets buffered | >= 0 ps | 316 ps | `make synth` |
| Worst setup and hold slack at 2.60 ns, WC and BC, after routing | >= 0 ps | met by the 21 of 36 parts run to the end (worst setup 91 ps, worst hold 0.6 ps). 15 parts have not been run | `make pnr` |
| Gate-level simulation of the netlist, two cases, random and unknown start | pass | pass in all four runs | `make gls` |
| Idle gap over active dynamic power | <= 10% | 0.47% | `make power` |
| Active dynamic power, four 128x64 two-exposure video jobs | none | 25.33 mW (0.118 mW in the gap) | `make power` |
| Energy per merged 128x64 frame, dynamic and leakage | none | 2.33 uJ (1.13 uJ dynamic) | `make power` |
| Energy per merged two-exposure 3840x2160 frame, scaled by pixel count | none | 2.36 mJ (1.14 mJ dynamic) | `make power` |

The synthesis and power figures are from before placement, with ideal
clocks. `make synth` times the netlist after `repair_design` has buffered
the nets above the library's slew and capacitance limits, as the layout flow
does after placement, and leaves the reset out with an ideal edge. The known
issues list what is short of its target.

## Size

`make synth` gives 436,474 standard cells after buffering, 59,992 of them
flops, 234 clock-gate cells and 201 RAM macros. The flat netlist keeps the
unit in the names of flops and macros only, so logic cells are counted for
the whole block. Flops in the table include the clock gates.

| Unit | Flops | fakeram7_2048x39 | fakeregfile_128x64 | fakeregfile_64x64 | fakeregfile_32x46 |
|---|---|---|---|---|---|
| tcn_ingress | 8,391 | 14 | 13 | 12 | 0 |
| tcn_job_ctrl | 14,245 | 0 | 0 | 0 | 0 |
| tcn_tile_fetch | 6,180 | 0 | 40 | 0 | 0 |
| tcn_motion_est | 4,786 | 0 | 22 | 14 | 0 |
| tcn_merge | 13,833 | 0 | 16 | 24 | 2 |
| tcn_denoise | 8,021 | 22 | 4 | 4 | 4 |
| tcn_out_write | 4,750 | 0 | 0 | 7 | 3 |
| top level | 20 | 0 | 0 | 0 | 0 |
| total | 60,226 | 36 | 95 | 61 | 9 |

## Power

`make power` reads the netlist of the last `make synth` into OpenSTA with
register activity from a simulation of `power_video`, four aligned
two-exposure 128x64 video jobs with the curve on and the denoiser off, with
an idle gap longer than a job after each of the first three. The case is also checked
against the model. `syn/power_vcd.py` cuts the VCD into an active file (the
job windows, from push to `JOB_DONE`) and a gap file (the idle gaps), and
`report_power` runs once on each. The target fails when the gap is above
10% of the active dynamic power, or when any flop output, input port or
clock-gate output of the netlist has no activity from the simulation.

Simulation names are matched to the flat netlist as follows. A flop is
named after the RTL bit it drives, with a dot between levels and a Yosys
suffix (bit 3 of `x_q` in `u_merge/u_window` is `u_merge.u_window.x_q[3]$_DFF_P_`).
The script strips the suffix, finds the bit among the signals dumped under
`tb_top.u_dut`, and writes one 1-bit variable per pin under its OpenSTA
path, inverted on a QN pin. The exceptions are:

- An unpacked array kept in flops becomes one vector, element 0 at the
  most significant end, or the one word of a memory with element `e` at
  bit `e * W` upward.
- A flop left unnamed by synthesis takes the activity of the named flop
  with the same data, clock and reset nets. Four flops with no such twin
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
Each ICG cell is named after its `tcn_clock_gate` wrapper with `.u_icg`
added. For every wrapper the script counts the cycles of the window in
which `en_latched` is high just before a rising edge of the wrapper's own
`clk_i`. The row gates of the RAM wrappers exist only in synthesis, and
take the request, write or read enable of the simulation model with the
top address bits equal to the row. A gate open in a share `s` of the
window's cycles is given `set_power_activity -activity 2s -duty s/2`, in
transitions per clock period, and the clock pins behind it take that
activity by propagation. The target fails when a gate output or any clock
pin behind it reads back a different activity.

OpenSTA caps the activity of a pin at one transition per slew, and an
unbuffered gated clock net before clock tree synthesis has slews above
20 ns. The gate outputs are therefore assigned the ideal clock's slew of 0
with `set_assigned_transition`. The internal power of clock pins is looked
up at the ideal slew in any case.

RAM macros have no sequential model in their liberty files, so OpenSTA
leaves their outputs idle in both windows, which can only raise the gap's
share. Every macro row has its own clock gate, because the liberty files
charge each clock edge whatever the enables. Energy per merged frame is the
active power, dynamic and leakage, times the mean job window, and the
3840x2160 figure scales it by the pixel count.

The last run of `make power` gave these figures over 68,668 job cycles and
120,000 gap cycles:

| Figure | Job windows | Idle gaps |
|---|---|---|
| Dynamic power | 25.33 mW | 0.118 mW |
| Sequential | 7.05 mW | 0.116 mW |
| Combinational | 5.58 mW | 0.001 mW |
| Clock | 1.27 mW | 0.002 mW |
| RAM macros | 11.43 mW | 0.000 mW |
| Leakage | 26.86 mW | 26.92 mW |

In the gaps every unit gate and the pyramid builder's gate are closed, and
the power left is that of the logic on the free clock:

| Block | Gap dynamic power |
|---|---|
| `u_ingress.u_stream` (stream parser) | 0.054 mW |
| `u_job_ctrl.u_regs` (APB decoder, interrupt) | 0.023 mW |
| `u_job_ctrl.u_queue` (queue control) | 0.019 mW |
| `u_ingress` (fork, job completion, frame list) | 0.012 mW |
| other units (gate hold counters) and glue logic | 0.010 mW |
| `u_ingress.u_pyramid` | 0.000 mW |

## Layout

The block is laid out in parts with the stock flow. Every unit is larger
than one run may be on the 8-core, 24 GB build machine next to other work
(about 35,000 cells), so each part is a submodule of a unit or the unit
top's own logic, listed by `PNR_PARTS` in `syn/parts.mk`.
`make pnr PART=<part>` synthesizes, places, builds the clock tree for and
routes one part in `build/pnr/<part>`, then reports it. `make pnr` runs every part in turn, and `make pnr-report`
prints one row for each part run so far.

A run takes the configuration and constraints of `make synth` with the part
as the top (`PART` sets `DESIGN_NAME`) and the file list of the whole block.
It uses 4 threads, a core utilization of 45%, a placement density of 0.60
and a 2 um halo around every macro. Parts with many ports for their logic
take a lower utilization from `syn/config.mk`, because pin placement needs
about 0.1 um of die edge per port. The platform's power grid ties the M4
rails of each macro to the M5 stripes. The part's ports take the input and
output delays of the constraints (780 ps maximum, 130 ps minimum) against
the 2.60 ns clock on `clk_i`. In the block each part sits behind its unit's
clock gate and next to other parts, so a run sees neither the gate's
insertion delay nor the real delays of its neighbours. Every part has its
default parameters in the block (`tcn_out_axi_wr` is given values equal to
its defaults), so no part needs parameters of its own. The logic of each
unit top is a glue part of its own, described below.

The constraints make `rst_ni` a false path only when `RESET_UNTIMED` is 1,
which `make synth` sets because the reset net has no buffer tree before
placement. In a layout run the reset net is buffered after placement, and
its recovery and removal checks are timed with the other setup and hold
checks.

After the flow, `syn/pnr_report.tcl` loads the final database with its
extracted parasitics and writes `pnr.rpt`, and `syn/pnr_table.py` reads it
with the router's log and the run's time. A part fails when a report or
figure is missing or does not parse, when the worst setup or hold slack at
the WC or BC corner is below 0 ps, in the reset port's recovery and
removal checks as well as overall, when detailed routing leaves a DRC
violation, when a macro is unplaced, or when `check_power_grid` finds an
instance cut off from VDD or VSS. A part without sequential cells has no
recovery or removal check. The report gives the count of sequential cells,
and only when it is 0 does the table take a missing reset figure as not
applicable. Power is the total at the WC corner with the tool's default
activity, for comparing parts only.

### Parts

Cells are standard cells after the flow's synthesis of the part alone on
the current RTL, and macros are counted apart. Slack is the part's worst
setup endpoint in the `make synth` run of the Size section, and
`tcn_job_ctrl_glue` has no flop to end a path. `tcn_merge_weight` and
`tcn_dn_filter` have one instance per lane, and one run covers both. The
parts hold 201 macros.

A part named `<unit>_glue` holds the logic of a unit top that lies in no
submodule: the clock gate, the FIFOs, the job settings and the registers
between submodules. Its run synthesizes the unit top with every other part
and unit black-boxed (`SYNTH_BLACKBOXES`), and a hook of the canonicalize
step (`syn/glue.tcl` with `syn/glue.py`) replaces the black-box instances by
ports. A bit becomes a port only where a black box meets the unit's own
logic, so wires between two parts, and between a part and a port of the
unit, stay outside. The ports are listed in `glue_ports.txt` with the
synthesis reports. A gated clock leaves the part through an output named
`<instance>__clk_i`, which takes no output delay. The same list names every
black box clocked by the glue's own logic and the port carrying its clock
(`clock u_pack u_defect__clk_i`). In the block such a box sits behind the
unit's clock gate, so the constraints time its data ports against the clock
at the gate output (`-reference_pin`) instead of at `clk_i`. Placement
buffers the `__clk_i` outputs like any other port, and CTS takes a buffer on
a clock net for a tree of its own and skips the net, which would leave the
gate driving its flops without a tree. A hook of the clock tree step
(`syn/cts_pre.tcl`) removes these buffers first. `clk_i` and `rst_ni` stay
ports even where the glue has no flops (`tcn_job_ctrl_glue`).
`tcn_hdr_top` only connects the units, so it has no glue part. The front end
cannot black-box a module with a type parameter, so `tcn_fifo` always stays
inside.

`tcn_job_queue` (51,726 cells) is the one part above the limit, and
`tcn_merge_drain` and `tcn_me_reader` are just at it. Four parts were
brought down by changes to the RTL: the curve banks moved from flops into
register files (`tcn_out_curve`, 69,399 to 8,323 cells), the estimator's
reference rows, which sat exactly at the wrapper's flop limit, moved into
register files (`tcn_me_search`, 67,321 to 20,710), the fetch window picks
each output lane's column before its pixels (`tcn_fetch_window`, 53,697 to
32,471), and the job queue no longer tests the enable of its gated banks
inside them (`tcn_job_queue`, 76,189 to 51,726).

| Part | Unit | Cells | Macros | Slack before placement (ps) | Layout |
|---|---|---|---|---|---|
| tcn_ingress_stream | tcn_ingress | 2,656 | 0 | 316 | passed |
| tcn_ingress_pyramid | tcn_ingress | 31,921 | 22 | 375 | not run |
| tcn_merge_accum | tcn_merge | 6,766 | 16 | 657 | passed |
| tcn_dn_threshold | tcn_denoise | 10,420 | 0 | 769 | passed |
| tcn_merge_weight | tcn_merge | 24,761 | 0 | 780 | not run |
| tcn_dn_filter | tcn_denoise | 10,058 | 0 | 793 | not run |
| tcn_merge_drain | tcn_merge | 35,993 | 2 | 819 | not run |
| tcn_fetch_window | tcn_tile_fetch | 32,471 | 36 | 820 | not run |
| tcn_fetch_sched | tcn_tile_fetch | 10,618 | 0 | 865 | passed |
| tcn_me_sched | tcn_motion_est | 8,789 | 6 | 872 | passed |
| tcn_me_reader | tcn_motion_est | 35,545 | 16 | 874 | not run |
| tcn_dn_window | tcn_denoise | 29,819 | 0 | 895 | not run |
| tcn_out_rect | tcn_out_write | 9,622 | 3 | 915 | passed |
| tcn_fetch_axi_rd | tcn_tile_fetch | 11,635 | 4 | 933 | passed |
| tcn_me_search | tcn_motion_est | 20,710 | 14 | 943 | not run |
| tcn_job_queue | tcn_job_ctrl | 51,726 | 0 | 993 | over the limit, not run |
| tcn_job_regs | tcn_job_ctrl | 12,958 | 0 | 1,038 | not run |
| tcn_ingress_defect | tcn_ingress | 16,282 | 14 | 1,044 | not run |
| tcn_out_curve | tcn_out_write | 8,323 | 4 | 1,048 | passed |
| tcn_ingress_pack | tcn_ingress | 5,302 | 3 | 1,065 | passed |
| tcn_ingress_glue | tcn_ingress | 773 | 0 | 1,172 | passed |
| tcn_out_write_glue | tcn_out_write | 1,865 | 0 | 1,203 | passed |
| tcn_merge_stats | tcn_merge | 4,825 | 0 | 1,206 | passed |
| tcn_job_validate | tcn_job_ctrl | 3,742 | 0 | 1,239 | passed |
| tcn_out_axi_wr | tcn_out_write | 10,308 | 3 | 1,270 | not run |
| tcn_merge_window | tcn_merge | 19,510 | 24 | 1,360 | not run |
| tcn_tile_fetch_glue | tcn_tile_fetch | 2,190 | 0 | 1,510 | passed |
| tcn_out_stats | tcn_out_write | 2,329 | 0 | 1,525 | passed |
| tcn_merge_glue | tcn_merge | 11,318 | 0 | 1,543 | not run |
| tcn_merge_pass | tcn_merge | 1,403 | 0 | 1,616 | passed |
| tcn_dn_seq | tcn_denoise | 1,221 | 0 | 1,634 | passed |
| tcn_denoise_glue | tcn_denoise | 7,261 | 0 | 1,655 | passed |
| tcn_dn_store | tcn_denoise | 11,925 | 34 | 1,691 | not run |
| tcn_ingress_wr_arb | tcn_ingress | 478 | 0 | 2,006 | passed |
| tcn_motion_est_glue | tcn_motion_est | 1,178 | 0 | 2,066 | passed |
| tcn_job_ctrl_glue | tcn_job_ctrl | 212 | 0 | - | passed |

### Results

`make pnr-report` gives the rows below. Slack is in picoseconds, worst over
every endpoint including the reset's recovery and removal checks. Area
counts standard cells and macros, and utilization is that area over the
core. Time is the wall time of the flow on the shared machine, and memory
the peak of its largest step.

| Part | Cells | Macros | Area (um2) | Utilization | Setup WC | Setup BC | Hold WC | Hold BC | DRC | Power (mW) | Time (h:mm) | Memory (GB) |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| tcn_ingress_stream | 3,115 | 0 | 328 | 4.5% | 91.2 | 608.1 | 35.9 | 39.4 | 0 | 0.22 | 0:18 | 4.7 |
| tcn_merge_accum | 9,596 | 16 | 5,620 | 46.7% | 597.4 | 1,230.2 | 13.1 | 21.2 | 0 | 6.12 | 0:57 | 5.0 |
| tcn_fetch_sched | 11,209 | 0 | 1,533 | 47.2% | 656.4 | 864.9 | 22.9 | 40.7 | 0 | 4.29 | 1:02 | 4.2 |
| tcn_ingress_wr_arb | 1,041 | 0 | 85 | 19.8% | 872.6 | 963.2 | 70.3 | 44.5 | 0 | 0.04 | 0:04 | 1.2 |
| tcn_dn_seq | 1,314 | 0 | 182 | 48.1% | 648.1 | 862.1 | 19.4 | 48.1 | 0 | 0.25 | 0:09 | 2.5 |
| tcn_merge_pass | 1,915 | 0 | 267 | 54.2% | 655.9 | 863.4 | 14.7 | 49.5 | 0 | 0.37 | 0:12 | 1.6 |
| tcn_out_stats | 2,599 | 0 | 360 | 48.9% | 572.2 | 816.7 | 23.9 | 51.4 | 0 | 0.54 | 0:10 | 1.6 |
| tcn_dn_threshold | 10,280 | 0 | 1,374 | 45.7% | 611.5 | 1,272.7 | 36.2 | 38.7 | 0 | 4.69 | 0:27 | 3.8 |
| tcn_fetch_axi_rd | 12,587 | 4 | 2,788 | 47.1% | 457.4 | 771.9 | 27.1 | 36.6 | 0 | 3.46 | 1:03 | 4.9 |
| tcn_ingress_glue | 879 | 0 | 115 | 48.4% | 836.5 | 945.9 | 85.5 | 38.6 | 0 | 0.17 | 0:18 | 1.2 |
| tcn_job_ctrl_glue | 296 | 0 | 27 | 56.8% | 670.0 | 883.7 | 387.1 | 319.4 | 0 | 0.01 | 0:02 | 1.0 |
| tcn_job_validate | 4,409 | 0 | 518 | 11.2% | 230.3 | 662.3 | 18.0 | 51.7 | 0 | 0.97 | 0:12 | 3.4 |
| tcn_motion_est_glue | 1,457 | 0 | 201 | 51.0% | 873.4 | 962.1 | 103.9 | 51.2 | 0 | 0.32 | 0:13 | 1.3 |
| tcn_out_write_glue | 2,984 | 0 | 315 | 20.8% | 569.7 | 819.2 | 83.6 | 37.9 | 0 | 0.34 | 0:39 | 1.8 |
| tcn_denoise_glue | 8,639 | 0 | 1,048 | 12.6% | 652.3 | 855.1 | 104.1 | 51.6 | 0 | 0.93 | 1:35 | 6.2 |
| tcn_me_sched | 11,448 | 6 | 3,012 | 48.7% | 251.9 | 1,053.6 | 23.3 | 11.2 | 0 | 3.86 | 2:24 | 4.2 |
| tcn_out_rect | 10,020 | 3 | 1,655 | 47.1% | 805.6 | 985.0 | 28.2 | 12.2 | 0 | 6.37 | 1:15 | 3.6 |
| tcn_tile_fetch_glue | 2,192 | 0 | 304 | 45.9% | 843.3 | 950.8 | 104.0 | 51.5 | 0 | 0.56 | 0:24 | 1.6 |
| tcn_merge_stats | 5,052 | 0 | 690 | 47.4% | 575.1 | 831.9 | 11.7 | 49.2 | 0 | 0.85 | 0:15 | 3.6 |
| tcn_ingress_pack | 5,997 | 3 | 1,553 | 47.2% | 734.7 | 898.3 | 26.0 | 0.6 | 0 | 6.03 | 0:22 | 3.3 |
| tcn_out_curve | 8,816 | 4 | 1,999 | 46.6% | 488.4 | 907.1 | 10.6 | 36.1 | 0 | 5.24 | 0:25 | 4.1 |

Every part of the table was laid out from the current RTL except
`tcn_fetch_sched`, whose row address and row store index have been
given a reset since its run. The glue parts were laid out with the current constraints, which time a
glue part's ports at one of its own flops, except `tcn_job_ctrl_glue`,
which has no flop and is timed at `clk_i`. `tcn_job_ctrl_glue` has no sequential cells, so
its reset recovery and removal figures do not apply. The first run of
`tcn_ingress_stream` stopped at pin placement, with 2,838 ports on a die
sized for 45%, and its second run at 4% passed. The small parts and the
glue parts were run with `PNR_CORES=2` or 4, one run at a time except the
second run of `tcn_ingress_glue`, which ran beside another small part.

The glue parts first stopped in the clock tree step, where no tree had been
built behind the clock gate and hold repair reached the flow's buffer limit.
With the port buffers removed and the gated neighbours timed at the gate
output, four of them pass. Their hold repair inserts many buffers (139 in
`tcn_ingress_glue`) on inputs from the free-running side (`u_stream`, the
job controller and `rst_ni`), which reach flops with a clock latency near
240 ps, because CTS delays the free-running flops to the latency of the
gated tree. `tcn_out_write_glue` and `tcn_denoise_glue` failed there:
hold repair after CTS reached the flow's buffer limit with the worst hold
slack at -25 ps and -82 ps, on flops of the glue that take data from the
free-running side and from neighbours' ports timed at `clk_i`. In the block
the flops at both ends of a port are leaves of one balanced clock tree, so
the constraints now time every data port of a glue part against the clock
at one of the part's own flops behind the gate, not at the ideal edge of
`clk_i`. With that, both parts and `tcn_motion_est_glue` pass with hold
slack above 37 ps at both corners, and no minimum delay was dropped.

15 of the 36 parts have not been laid out: `tcn_ingress_pyramid`, `tcn_merge_weight`, `tcn_dn_filter`, `tcn_merge_drain`, `tcn_fetch_window`, `tcn_me_reader`, `tcn_dn_window`, `tcn_me_search`, `tcn_job_queue`, `tcn_job_regs`, `tcn_ingress_defect`, `tcn_out_axi_wr`, `tcn_merge_window`, `tcn_merge_glue`, `tcn_dn_store`. At the rate of the runs
above, one run at a time, they need about a day and a half of the
machine. No layout of the whole block as one exists, and each part is
timed against the port budget of the constraints, not against its
neighbours.

## Gate-level simulation

`make gls` simulates the netlist of the last `make synth` in Icarus Verilog,
a four-state simulator, with the platform's RVT standard-cell models and the
testbench's own models of the RAM macros. `GLS_NETLIST` selects another
netlist, and the target fails when the netlist is missing. The testbench
plays a case from the reference model and requires every valid, ready,
`irq_o` and AXI handshake output to be known in every cycle after reset,
and the memory image, output image and statistics to match the model bit
for bit ([verification](dv/README.rst) lists its checks). `make gls-rtl`
runs the same testbench and case on the RTL in Verilator, where it passes
in about a minute. `GLS_CASE` selects the case:

| Case | Job | Cycles on the RTL |
|---|---|---|
| `dv/gls/gls_merge.json` (default) | a 64x64 two-exposure video pair at gains 1 and 2 with a clipped highlight and statistics on, without alignment | 7,670 |
| `dv/gls/gls_full.json` | a 96x64 two-exposure video pair with alignment, the denoiser, the curve and statistics on, the short frame moved by (6, -4) | 14,530 |

Flops without a reset start at random values, as in silicon, and flops with
a reset and the macro contents start unknown. `GLS_START=x` starts every
flop unknown. `GLS_ZERO` lists patterns of flop names that start at 0 in
either mode, which stands in for a reset on them until the next synthesis.
A run takes one core. These runs used the netlist of the Size section:

| Case | Start | Compile | Simulation | Result |
|---|---|---|---|---|
| `gls_merge` | random in flops without a reset | 47 s, 4.8 GB | 9 min 29 s, 1.7 GB | passes in 7,672 cycles |
| `gls_merge` | unknown in every flop | 53 s, 4.7 GB | 9 min 31 s, 1.7 GB | passes in 7,671 cycles |
| `gls_full` | unknown in every flop | 46 s, 4.7 GB | 22 min 31 s, 1.7 GB | passes in 14,531 cycles |
| `gls_full` | random in flops without a reset | 56 s, 4.8 GB | 23 min 45 s, 1.7 GB | passes in 14,532 cycles |

```
make gls
make gls GLS_START=x
make gls GLS_START=x GLS_CASE=dv/gls/gls_full.json
```

Gate-level simulation found two kinds of fault. A netlist failed both
starts with wrong and unknown output pixels from a mismatch between the
netlist and the RTL in the fetch window. The window replicates the frame
edges in `source_row` and `source_column`, which returned `coord_t'(y[0])`
or `coord_t'(x[0])` for a coordinate before the first row or column. A
bit-select is unsigned, so Icarus and Verilator zero-extend it and window
row -1 reads frame row 1. Inside a function, the synthesis front end
(`read_slang`) sign-extends it, so the netlist read row -1 instead and, in
the first window of the second frame, a store row that was never written.
The functions now mask the parity (`y & 1`), which `read_slang` synthesizes
as simulated.

The unknown start also stopped at gate-level pessimism. Registers without a
reset were loaded before use, but their synthesized load logic also reads
the old value on paths that cancel, so an unknown old value survived a load
that a 0 or a 1 would not. Each was found in turn by starting it at 0 with
`GLS_ZERO`, and each now has a reset.

| Register | Where the unknown value appeared |
|---|---|
| `u_tile_fetch.u_sched.row_addr_q` | bit 23 of the first merge read address |
| `u_out_write.u_rect.address_q` | bits 26, 38 and 39 of the first AW address |
| `u_tile_fetch.u_sched.row_id_q` | the upper write address bits of the fetch window's row store, then the merge output |

The motion estimator's reader also enabled the read of its kept-beats RAM
from `load_q.reuse`, which is never loaded in a job without alignment, so
the RAM was clocked with an unknown enable. The read is now enabled only
while the reader is out of its idle state.

CI does not run `make gls`, because it needs the netlist of `make synth`,
which runs outside CI, and one case takes 10 to 20 minutes.

## Tacna-LTM tone-mapping engine

Tacna-LTM reads one linear Bayer frame from memory, such as the merge
engine's 20-bit output, and writes a 12- or 14-bit Bayer frame whose dynamic
range is compressed by a smooth, edge-aware local gain. The gain is computed
in the log2 domain on a Gaussian pyramid of the quad luma and carried down
the pyramid level by level with an edge-aware upsampling, and the four pixels
of each Bayer quad get one gain. It is usable alone, with its own top
(`tcn_ltm_top`), file lists (`rtl/tcn_ltm_sim.f`, `rtl/tcn_ltm_syn.f`),
registers, interrupt and tests, and it shares the common library and test
models with the merge engine.

```
 APB <──> tcn_ltm_ctrl ──(job, curves, pass, halt, flush)──> every unit
 irq <──┘    ^ done, idle, errors

 AXI AR/R <──> tcn_ltm_rd ─(raw chunk pairs)─> tcn_ltm_luma ─(G0)─> tcn_ltm_pyramid ─(levels)──┐
                 │  │                             │ (quads)                                    │
                 │  └─(gain plane)──> tcn_ltm_apply <┘ ─(output)─────────────────────────────────┤
                 └─(G, E rows)──> tcn_ltm_recon ─(E and gain planes)─────────────────────────────┤
                                  tcn_ltm_luma ─(histogram record)───────────────────────────────┤
                                                                                               v
                                                                     tcn_ltm_wr ──> AXI AW/W/B
```

### Features

- Three-pass jobs (pyramid, reconstruction, apply) for stills and fused jobs
  for video, which apply the gain plane of an earlier frame while building
  this frame's pyramid, chosen per job in a four-deep validated queue with
  shadow registers.
- 20-bit input in 32-bit containers or up to 16 bits in 16-bit ones, 12- or
  14-bit output, input and output pedestals, luma weights per Bayer color
  in all four phases, 2 to 5 pyramid levels, gain clamps and an output shift.
- Quad luma and log2 from a generated table, a 64-bin histogram with a clip
  count written as one record, Gaussian levels from line buffers in RAM
  macros sized for 8192-pixel frames.
- A 33-point base curve, four 17-point detail curves and a 16-entry range
  table per curve bank, two banks locked while a job names them.
- An edge-aware upsampling of 3 x 3 taps two coarse samples apart, weighted
  by the range table and normalized with a correctly rounded quotient, used
  by the reconstruction and the apply, an exp2 table and the gain multiply in
  16x16 stages.
- AXI masters with 16 IDs, a reorder buffer and a share of IDs per read
  stream, staging per write client, fences between passes, error capture,
  abort and a drain that finishes every burst before the interrupt.
- A clock gate on every unit.

### Measured results

Figures come from the top-level cases of `make test`, bit-exact against the
reference model. The targets are the block's own.

| Figure | Target | Measured | Case |
|---|---|---|---|
| Fused pass, input pixels per cycle, 1024 x 576, N = 5, 80-cycle read latency, AW and W ready 70% | >= 1.8 | 1.991 | `rate_fused` |
| Pyramid and apply passes, same conditions | >= 1.8 | 2.971 and 1.991 | `rate_three_pass` |
| Cycles per input pixel, fused job | <= 0.66 | 0.590 | `rate_fused` |
| Cycles per input pixel, three-pass job | <= 1.22 | 0.927 | `rate_three_pass` |
| AXI bytes over ideal | <= 1.05 | 1.0059 (fused), 1.0037 (three-pass) | `rate_fused`, `rate_three_pass` |
| Final log gain against the float model, every quad | <= 1/128 stop | 0.00085 stop, 0.00136 stop at a one-quad column | `accuracy_n5`, `accuracy_range_edge` |
| Output within 1 LSB of float, given the design's log gain | >= 99.9%, never > 2 LSB | 100%, largest 0.967 LSB | `accuracy_n5` |
| Tone between regions 12 stops apart, N = 2 to 5 | 6 +/- 0.3 stops | 6.005 to 6.007 | `tone_halo_n2` to `tone_halo_n5` |
| Texture amplitude of 0.25 stop, away from the edge | within 10% | 0.2466 to 0.2500 | same |
| Halo, three-pass, N = 2, 3, 4, 5 | <= 0.5 stop | 0.186, 0.138, 0.159, 0.202 | same |
| Halo, fused, edge moved by 2 quads | <= 1 stop | 0.249 | `fused_motion_2` |
| Halo, fused, edge moved by 4 and 8 quads | none | 1.50 and 1.50 toward the dark side, 5.20 and 5.99 toward the bright side | `fused_motion_4`, `fused_motion_8` |
| Identity curves return the scaled input exactly | exact | exact | `identity_exact` |

Errors on R and B in every pass, aborts with reads outstanding and W beats
owed, a halt in the reconstruction pass, stray responses and resets in
mid-pass run bit-exact in their cases (see the test plan).

### Not done

The tone-mapping engine has no SymbiYosys proofs and no coverage figure yet,
and it has not been synthesized, measured for power, laid out or simulated at
gate level: `make formal`, `make coverage`, `make synth`, `make power`,
`make pnr` and `make gls` cover the merge engine only. The known issues list
these and the engine's weaknesses.

