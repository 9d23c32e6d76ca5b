# Tacna-HDR

Tacna-HDR is a multi-frame raw merge engine for a camera subsystem. It takes
bursts of two to eight 12-bit Bayer frames from an AXI4-Stream port, stores
them in memory with a gray pyramid, aligns them by coarse-to-fine block
matching, and merges them tile by tile with noise-adaptive per-pixel weights
into one 20-bit linear frame. An edge-preserving denoiser and a 14-bit output
curve can follow. The result and per-tile statistics are written over AXI4.
Software drives the block through APB registers and a four-entry job queue.
The RTL is hand-written SystemVerilog for one clock near 384 MHz on ASAP7.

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
- A 257-point output curve in two banks, 20-bit or 14-bit output, and
  per-tile statistics records over a write master with sixteen outstanding
  IDs.
- Error capture for SLVERR and DECERR, abort, and a halt that drains every
  outstanding burst before the interrupt.
- A clock gate on every unit, and on each register bank of the job
  controller and each curve bank, opened only while it has work or is
  written.

What is missing or short of its target is listed in
[known issues](doc/known_issues.rst).

## Documents

- [Interface specification](doc/interface.rst): ports, registers,
  descriptor, memory layout, arithmetic, errors and ordering.
- [Microarchitecture](doc/microarchitecture.rst): units and their channels.
- [Design review](doc/design_review.rst), [test plan](doc/test_plan.rst) and
  [known issues](doc/known_issues.rst).
- [Verification](dv/README.rst): case files and the testbench.
- Register header for software: `sw/tcn_hdr_regs.h`.

## Building and testing

The flow needs Verilator 5, slang, Yosys with read_slang, eqy, Python 3 with
NumPy, and OpenROAD-flow-scripts with the ASAP7 platform in `$FLOW_HOME`.

```
make lint    # Verilator -Wall and slang on the simulation and synthesis builds
make elab    # Yosys: no latch, combinational loop, undriven or multiply driven net
make test    # unit testbenches, model self-test and top-level cases
make formal  # SymbiYosys proofs of the queue, shadow, abort, tile-order and bus rules
make coverage # line and branch coverage of the RTL, and the test plan's cover points
make mutants # deliberate one-line faults against the tests that should catch them
make synth   # stock-flow synthesis for ASAP7 and slow-corner timing, outside CI
make power   # power of the synthesized netlist from simulated activity, outside CI
```

CI runs `.ci/run`, which calls `make lint elab formal coverage test` and
then `make mutants`.

## Measured results

Figures come from the top-level cases run by `make test`, bit-exact against
the reference model.

| Figure | Target | Measured | Case |
|---|---|---|---|
| Merge input pixels per cycle, four frames, 1024x768, alignment off | >= 1.8 | 2.662 | `throughput` |
| Merge input pixels per cycle, four frames, 1024x768, aligned | >= 1.8 | 1.997 | `throughput_aligned` |
| AXI bytes over ideal, four frames, 1024x768 | <= 1.12 | 1.045 (off), 1.080 (aligned) | `throughput`, `throughput_aligned` |
| AXI bytes over ideal, aligned eight-frame burst | <= 1.12 | 1.073 | `align_burst8` |
| AXI bytes over ideal, aligned 2- and 3-frame video | <= 1.12 | 1.050 | `align_video` |
| Pixels within 1 LSB of the float model | >= 99.9% | 100% | `float_bound`, `psnr`, `throughput` |
| Largest error against the float model | <= 4 LSB | 0.5 LSB | same |
| PSNR gain of a static eight-frame burst | >= 8.5 dB | 8.84 dB | `psnr` |
| RTL lines covered | >= 90% | 98.6% | `make coverage` |
| RTL branches covered | >= 90% | 97.8% | `make coverage` |
| Test plan cover points hit | all | 30 of 31 (the pyramid builder's context stall is not reached) | `make coverage` |
| Idle gap over active dynamic power, four aligned two-exposure 128x64 video jobs, curve on, denoiser off | <= 10% | 75.0% (1,455 of 281,399 flops without VCD activity) | `make power` |
| Active dynamic power, same jobs | none | 63.9 mW | `make power` |
| Energy per merged 128x64 frame, dynamic and leakage | none | 5.47 uJ | `make power` |
| Energy per merged two-exposure 3840x2160 frame, scaled by pixel count | none | 5.53 mJ | `make power` |
| Worst setup slack at 2.60 ns, slow corner, before placement | >= 0 ps | -4,224 ps (30,414 endpoints, all in the denoiser) | `make synth` |

Timing is missed: see [known issues](doc/known_issues.rst) for the paths and
the size of the synthesized design.

## Power

`make power` measures the power of the synthesized netlist with register
activity from simulation. It reuses the netlist of the last `make synth` and
runs synthesis only when there is none, so `make synth` must be run again
after an RTL change. The `power_video` case runs four aligned two-exposure
128x64 video jobs with the curve on and the denoiser off, each followed by an
idle gap longer than the job. A simulator built with `--trace` in
`build/power/sim` plays it with `+vcd=FILE`, and the case is checked against
the model as in `make test`.

`syn/power_vcd.py` cuts the VCD into two activity files. The active file
holds the four job windows, from the push to `JOB_DONE`, and the gap file
the three idle gaps, each laid end to end between the `MARK` cycles of the
case. A pin whose value differs across a seam makes one transition there,
and the script reports how many there are. The testbench memory drives random R and B payloads while their valid
is low, which an interconnect would not do, so each AXI or AXI4-Stream
payload input keeps its value while its valid is low. OpenSTA reads the netlist, the slow-corner libraries with the macro
libraries, and the SDC, then runs `read_vcd` and `report_power` once per
file. The target fails when the gap's dynamic power is above 10% of the
active figure, and also when any flop output or input port has no activity
from the VCD.

The flat netlist names a flop after the RTL bit it drives, with a dot
between levels and a Yosys suffix, so bit 3 of `x_q` in `u_merge/u_window`
becomes `u_merge.u_window.x_q[3]$_DFF_P_`. The script strips the suffix,
finds that bit among the signals dumped under `tb_top.u_dut`, and writes
one 1-bit variable per pin named by its OpenSTA path (for example
`u_merge.u_window.x_q[3]$_DFF_P_/QN`) under the scope `power`. A QN pin
carries the inverted value. The other rules are:

- An unpacked array that is not a memory is packed by synthesis into one
  vector with element 0 at the most significant end. Bit `b` of element `e`
  of an `N`-element array of `W`-bit words is bit `(N-1-e)*W + b`, with
  `e` counted row by row.
- A flop that synthesis leaves unnamed has the same data, clock and reset
  nets as a named flop and takes its activity.
- In the RAM wrappers the `g_flops` level is dropped, since the simulation
  model has none. `hold_q` and `read_q` of the macro path take `rdata_o`
  and the read enable, which they follow one cycle late. The row registers
  take the address bits above the macro's own, and the one-port wrapper's
  `read_q` takes `req_i`, which also counts writes. Both are upper bounds.

Clock gates are not registers for OpenSTA, which derives the gated clock
from the clock and the activity of the enable. Tie cells are set to zero
activity because OpenSTA would otherwise give them the default input
activity. RAM macros have no sequential model in their liberty files, and
OpenSTA ignores activity on their outputs, so their read data counts as idle
in both windows. This lowers the active figure only, and can only raise the
gap's share.

Yosys recodes state machines one-hot, which leaves the state register with
more bits than the RTL signal, so a register with a bit index beyond the RTL
width is decoded from the RTL state. The bit that resets to 1 stands for the
state the machine rests in at the start of the first window, and the other
bits for the remaining codes in rising order. That order is a guess, but the
resting state that the gaps see is exact. Synthesis also creates a few flops
with no name and no named twin. These take their activity from OpenSTA's
propagation through their data logic and are listed in
`build/power/derived.txt`.

The idle gap misses its target. Of its 48.0 mW, 42.6 mW is in the ingress
pyramid, whose RAM macros are clocked in every idle cycle and whose liberty
files charge each clock edge whatever the enables, and 5.3 mW is in the job
queue and registers of the job controller, which have no clock gate. The
other units sit behind their clock gates and draw under 0.02 mW each. The
measured run left 1,455 flops without VCD activity. Of these, 316 are in the
merge's issue and weight arrays, which synthesis keeps as one wide memory
word with padding, and have no mapping yet.

Energy per merged frame is the active total power, dynamic and leakage,
times the mean job window. The 3840x2160 figure scales it by the pixel
count, taking the energy per pixel as constant at the same throughput, so
the fixed cost of each job is scaled with the pixels.
