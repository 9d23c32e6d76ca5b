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
  alias. Candidates are compared by mean difference without clipped pixels.
  At G2 and G1 a block keeps its left neighbour's vector unless another
  candidate is better by a noise margin, so the vectors of a flat noisy
  scene seldom change along a row.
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

- Layout and timing after routing: the merge engine is laid out in 28
  parts and the tone-mapping engine in 16, and 384 MHz after routing is
  not shown for either. No part has a path from an input to an output,
  which the port budgets give no time. Six parts are laid out to the end
  on the RTL of this release and meet setup and hold at both corners with
  no DRC violation (the glue of both block tops, of the ingress and of the
  job controller, and the estimator's search and scheduler).
  `tcn_job_queue`, whose RTL changed, was killed in detailed routing when
  the build machine ran out of memory. The other parts have not been laid
  out since the changes that removed the paths across parts, and
  `make pnr` has not been run in full.
- AXI bytes: the eight-frame job of `align_independent8`, whose 256x256
  blocks each move on their own, moves 1.141 of the ideal bytes against at
  most 1.12.
- Alignment: four cases get vectors other than the scene's motion in a
  few tiles, bit-exact with the model. In `align_three_seeds`,
  `align_independent4` and `align_independent8` these tiles lie near the
  edges of blocks that move on their own, and in `align_bracket_clip` the
  tile is a clipped highlight. Each is a known failure that excuses that
  one figure at its measured value, and every other check of the case
  still decides `make test`.
- Accuracy: near a rounding tie of an alternate's weight the output can be
  one Q0.8 step of that weight from the float model, a step that grows with
  the frame's gain. One pixel of `throughput` is 4.069 LSB off and one of
  the 1:4:16 bracket `accuracy_bracket16` 36.224 LSB, against at most 4.
- Estimator tests: no case makes the G3 fallback, the quarter rule's
  threshold and a few other estimator rules decide a tile vector, so a
  fault in them passes every test.

No known issue is a data corruption, a hang or a lost interrupt.

## Documents

- [Interface specification](doc/interface.rst): ports, registers,
  descriptor, memory layout, arithmetic, errors and ordering.
- [Microarchitecture](doc/microarchitecture.rst): units and their channels.
- [Design review](doc/design_review.rst), [test plan](doc/test_plan.rst) and
  [known issues](doc/known_issues.rst).
- [Verification](dv/README.rst): case files and the testbench.
- [Implementation results](doc/implementation.rst): synthesis size, power,
  layout and gate-level simulation.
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
make pnr     # layout of every part of both blocks, two at a time, outside CI
make pnr-report  # one row for every layout part run so far
make gls     # four-state simulation of the synthesized netlist, outside CI
```

`make lint`, `make elab` and `make test` cover both blocks. `BLOCK=hdr` or
`BLOCK=ltm` gives lint and elaboration one block, and
`scripts/run_tests.py --block hdr` or `--block ltm` runs one block's tests.
`make formal`, `make synth` and `make pnr` cover both blocks, and
`make coverage`, `make power` and `make gls` cover the merge engine only.

CI runs `.ci/run` on a clean clone, which calls `make lint`, `make elab`
and `make formal` beside `make coverage test`, and then `make mutants`. It
must finish within 45 minutes on 8 cores and 75 minutes on 2. Given together,
`coverage` and `test` run every test once: the merge block's cases and unit
testbenches run from their coverage builds, and `make test` prints its
summary from the same runs. Builds go through ccache, which CI keeps in
`build/ccache`, so a mutant tree recompiles little more than its changed
module. Its last run on a clean clone of the RTL and tests of this release,
on eight cores beside synthesis and layout runs, passed `make lint`,
`make elab`, `make formal`, `make coverage`, every test and `make mutants`
in 12 minutes. The two-core time has not been measured on this release (37
minutes on an earlier version of the RTL).

## Measured results

Figures of the first group come from the top-level cases run by `make test`,
bit-exact against the reference model. The float model of the accuracy
figures is the requirement's merge in double precision: exact nine-tap means
of the difference and the reference, the variance `A m / 256 + B`, the
weight `clamp(1 - k d^2 / var)` rounded to the nearest Q0.8 step, the clip
rules of the interface specification, and `16 S / W`. The ideal of the AXI byte figures
counts each frame's raw rows written once and read once at 3 bytes per two
pixels, the pyramid levels written once and, with `ALIGN`, read once at 2
bytes per pixel, and the output and statistics written once.

| Figure | Target | Measured | Case |
|---|---|---|---|
| Merge input pixels per cycle, four frames, 1024x768, alignment off | >= 1.8 | 2.662 | `throughput` |
| Merge input pixels per cycle, four frames, 1024x768, aligned | >= 1.8 | 2.561 | `throughput_aligned` |
| Merge input pixels per cycle, four frames, 1024x768, denoiser and curve on | >= 1.8 | 2.661 | `throughput_denoise_curve` |
| Merge input pixels per cycle, two frames, 1024x768, denoiser on | >= 1.8 | 2.345 | `throughput_denoise` |
| AXI bytes over ideal, four frames, 1024x768 | <= 1.12 | 1.045 (off), 1.065 (aligned), 1.051 (denoiser and curve) | `throughput`, `throughput_aligned`, `throughput_denoise_curve` |
| AXI bytes over ideal, aligned eight-frame burst | <= 1.12 | 1.067 | `align_burst8` |
| AXI bytes over ideal, aligned 2- and 3-frame video | <= 1.12 | 1.046 | `align_video` |
| AXI bytes over ideal, aligned 2- and 3-frame video with the curve | <= 1.12 | 1.056 | `video_curve_bytes` |
| AXI bytes over ideal, four aligned 1024x768 frames of one level with noise of 8 DN | <= 1.12 | 1.071 | `align_flat_noise4` |
| AXI bytes over ideal, every G2 block with three distinct seeds | <= 1.12 | 1.092 | `align_three_seeds` |
| AXI bytes over ideal, 1024x512 with every 256x256 block moving on its own, four frames | <= 1.12 | 1.107 | `align_independent4` |
| AXI bytes over ideal, the same with eight frames | <= 1.12 | 1.141 (missed, see known issues) | `align_independent8` |
| Pixels within 1 LSB of the float model | >= 99.9% | 99.975% to 100%, and 99.9226% in `accuracy_bracket16` | `accuracy_static8`, `accuracy_poisson8`, `float_bound`, `psnr`, `throughput`, `throughput_aligned`, `video_pair`, `accuracy_bracket16` |
| Largest error against the float model | <= 4 LSB | 0.50 to 3.73 LSB, 4.069 LSB in `throughput` and 36.224 LSB in `accuracy_bracket16` (missed, see known issues) | same |
| PSNR gain of a static eight-frame burst | >= 8.5 dB | 8.82 dB | `psnr` |

| Figure | Target | Measured | Make target |
|---|---|---|---|
| RTL lines covered | >= 90% | 97.8% | `make coverage` |
| RTL branches covered | >= 90% | 98.0% | `make coverage` |
| Test plan cover points hit | all | 30 of 31, the pyramid builder's context stall waived with its reason | `make coverage` |
| Mutants killed or proved equivalent, at most 2 waived | 30 drawn | 32 rows, 31 drawn and 1 found outside the draws: 27 killed, 2 proved by eqy, 1 proved from reset by SymbiYosys, 2 waived | `make mutants` |
| Worst setup slack at 2.60 ns, slow corner, before placement, high-fanout nets buffered | >= 0 ps | 374.7 ps (merge engine), 523.1 ps (tone-mapping engine) | `make synth` |
| Worst setup and hold slack at 2.60 ns, WC and BC, after routing | >= 0 ps | not shown: 6 of 44 parts run to the end on this RTL, all met; `tcn_job_queue` killed for memory, the others not laid out since the changes (see known issues) | `make pnr` |
| Gate-level simulation of the netlist, two cases, random and unknown start | pass | pass in all four runs | `make gls` |
| Idle gap over active dynamic power | <= 10% | 1.01% | `make power` |
| Active dynamic power, four 128x64 two-exposure video jobs | none | 28.34 mW (0.286 mW in the gap) | `make power` |
| Energy per merged 128x64 frame, dynamic and leakage | none | 2.47 uJ (1.27 uJ dynamic) | `make power` |
| Energy per merged two-exposure 3840x2160 frame, scaled by pixel count | none | 2.50 mJ (1.28 mJ dynamic) | `make power` |

The synthesis and power figures are from before placement, with ideal
clocks. `make synth` times the netlist after `repair_design` has buffered
the nets above the library's slew and capacitance limits, as the layout flow
does after placement, and leaves the reset out with an ideal edge. The known
issues list what is short of its target.

## Implementation

`make synth` synthesizes both blocks for ASAP7 with the stock flow and
times each netlist at the slow corner before placement. `make power` takes
the merge engine's netlist into OpenSTA with the register activity of a
simulated `power_video` run and reports the power of the job windows and of
the idle gaps. `make pnr PART=<part>` lays out one of the 28 parts of the
merge engine or the 16 of the tone-mapping engine, and `make pnr` runs them
all, two at a time. `make gls` simulates the merge engine's synthesized
netlist in Icarus Verilog and compares its output with the reference model.
These flows run outside CI.
[Implementation results](doc/implementation.rst) gives their settings and
the full figures of each run.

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

`make mutants` runs the engine's 30 mutants: 27 are killed, 1 is proved
equivalent by eqy and 2 are waived with their reasons.

Errors on R and B in every pass, aborts with reads outstanding and W beats
owed, a halt in the reconstruction pass, stray responses and resets in
mid-pass run bit-exact in their cases (see the test plan).

### Not done

The tone-mapping engine's write master and the order of its plane and output
rows have no SymbiYosys proof yet. The engine has no coverage figure, and it
has not been measured for power or simulated at gate level, because
`make coverage`, `make power` and `make gls` cover the merge engine only. Of
its 16 layout parts only `tcn_ltm_top_glue` has been laid out since the
changes that removed the paths across parts, and it meets setup and hold at
both corners. The known issues list these and the engine's weaknesses.

