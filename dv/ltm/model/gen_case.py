#!/usr/bin/env python3
import argparse
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import tcn_ltm_fixed as fixed  # noqa: E402
import tcn_ltm_model as model  # noqa: E402
import tcn_ltm_regs as regs  # noqa: E402
import tcn_ltm_scene as scene  # noqa: E402

# buffers above 4 GB for the output and gain planes, so the HI registers matter
IN_BASE = 0x00_1000_0000
OUT_BASE = 0x01_2000_0000
LEVEL_BASE = 0x00_4000_0000
E_BASE = 0x00_5000_0000
GAIN_BASE = 0x02_6000_0000
HIST_BASE = 0x00_7000_0000
FRAME_SPACING = 0x0100_0000
PLANE_SPACING = 0x0010_0000
HIST_SPACING = 0x1000

# Bases sit off a 4 KB page and rows carry padding, so chunks and plane rows cross pages at
# varying places.
DEFAULT_OFFSET = 0x5F0
DEFAULT_PAD = 48

CLIENT_NONE = 7
HALT_SETTLE = 100
HALT_CAUSES = regs.IRQ_AXI_ERROR | regs.IRQ_ABORTED
STATUS_IDLE = regs.STATUS_QUEUE_COUNT_MASK | regs.STATUS_BUSY | regs.STATUS_HALTED \
    | regs.STATUS_DRAINING

# a stray probe is taken within this many cycles of its anchor, and its count is read this long
# after the halt
PROBE_TIMEOUT = 2000
PROBE_SETTLE = 300
PROBE_ANCHORS = {"abort": "ABORT", "last": "LAST"}

# what RESET_ACCESS leaves behind: its probe write of DESC_JOB_ID and two strays
PROBE_JOB_ID = 0xA5C3
PROBE_STRAYS = 2

PASS_KINDS = {"pyramid": regs.PASS_PYRAMID, "recon": regs.PASS_RECON, "apply": regs.PASS_APPLY,
              "fused": regs.PASS_FUSED}
CHANNELS = ("R", "B")


SEQUENCES = {"three_pass": model.SEQ_THREE_PASS, "fused": model.SEQ_FUSED}


def number(value):
    if isinstance(value, str):
        return SEQUENCES[value] if value in SEQUENCES else int(value, 0)
    return int(value)


# curves

def base_points(spec):
    if spec in (None, "default"):
        return list(fixed.DEFAULT_BASE)
    if spec == "identity":
        return list(fixed.IDENTITY_BASE)
    if isinstance(spec, list):
        return [number(v) for v in spec]
    if "slopes" in spec:
        stops = [float(spec.get("at0", 0.0))]
        slopes = list(spec["slopes"])
        for i in range(regs.BASE_POINTS - 1):
            stops.append(stops[-1] + slopes[min(i * len(slopes) // 32, len(slopes) - 1)])
    else:
        stops = [float(spec.get("at0", 0.0)) + float(spec["slope"]) * i
                 for i in range(regs.BASE_POINTS)]
    return [int(np.clip(round(2048 * s), 0, 0xFFFF)) for s in stops]


def detail_points(spec):
    if spec in (None, "identity"):
        return list(fixed.IDENTITY_DETAIL)
    if isinstance(spec, list):
        return [number(v) for v in spec]
    slope, knee, after = float(spec["slope"]), int(spec.get("knee", 16)), \
        float(spec.get("after", 1.0))
    points, value = [], 0.0
    for j in range(1, regs.DETAIL_POINTS + 1):
        value += 512 * (slope if j <= knee else after)
        points.append(int(np.clip(round(value), 0, 0xFFFF)))
    return points


def range_points(spec):
    if spec in (None, "default"):
        return list(fixed.DEFAULT_RANGE)
    return [number(v) for v in spec]


def make_bank(spec):
    details = spec.get("detail", "identity")
    if not isinstance(details, list) or (details and not isinstance(details[0], (list, dict, str))):
        details = [details] * regs.DETAIL_CURVES
    return model.Bank(base=base_points(spec.get("base")),
                      detail=[detail_points(d) for d in details],
                      range_table=range_points(spec.get("range")))


# scenes, as log2 maps of the quad grid turned into raw frames

def log_map(spec, width, height, rng):
    kind = spec.get("kind", "random")
    quads = (height // 2, width // 2)
    texture = float(spec.get("texture", 0.0))
    period = int(spec.get("period", 4))
    if kind == "edge":
        level = scene.edge_scene(width, height, int(spec["edge"]), float(spec.get("bright", 18)),
                                 float(spec.get("dark", 6)), float(spec.get("texture", 0.25)),
                                 period)
    elif kind == "gradient":
        level = scene.gradient_scene(width, height, float(spec.get("low", 2)),
                                     float(spec.get("high", 19)), texture, period)
    elif kind == "regions":
        levels = spec.get("levels")
        if levels is None:
            rows, cols = spec.get("grid", [4, 8])
            levels = rng.uniform(spec.get("low", 3.0), spec.get("high", 19.0), (rows, cols))
        level = scene.regions_scene(width, height, levels, rng, texture, period)
    elif kind == "flat":
        level = np.full(quads, float(spec.get("level", 10.0)))
    elif kind == "runs":
        # columns cycle through levels, each held for its own run of quads
        columns = []
        for value, run in spec["runs"]:
            columns += [float(value)] * int(run)
        row = np.resize(np.array(columns), quads[1])
        level = np.repeat(row[None, :], quads[0], axis=0)
    elif kind == "random":
        block = int(spec.get("block", 4))
        coarse = rng.uniform(spec.get("low", 0.0), spec.get("high", 19.5),
                             (quads[0] // block + 1, quads[1] // block + 1))
        level = np.repeat(np.repeat(coarse, block, axis=0), block, axis=1)[:quads[0], :quads[1]]
        level = level + rng.uniform(-1.0, 1.0, quads) * texture
    else:
        raise KeyError(f"unknown scene kind {kind}")
    for x0, y0, x1, y1, value in spec.get("rects", []):
        level[y0:y1, x0:x1] = value
    return level


def make_raw(spec, desc, rng):
    level = log_map(spec, desc.width, desc.height, rng)
    noise = spec.get("noise")
    clip = int(spec.get("clip", 0xFFFF if desc.in_16 else model.RAW_MASK))
    color = scene.COLOR_RESPONSE if spec.get("color") == "response" else scene.NEUTRAL
    raw = scene.render(level, bayer=desc.bayer, pedestal=int(spec.get("pedestal", desc.p_in)),
                       color=color, noise=tuple(noise) if noise else None, clip=clip, rng=rng)
    raw = raw.astype(np.int64)

    # a signed offset below the pedestal keeps noise around black
    if "dark_noise" in spec:
        raw = raw + np.rint(rng.normal(0.0, float(spec["dark_noise"]), raw.shape)).astype(np.int64)
    raw = np.clip(raw, 0, clip)
    for x, y, value in spec.get("pixels", []):
        raw[y, x] = value
    return raw


class Job:
    def __init__(self, index, spec, case, rng):
        self.index = index
        self.spec = spec
        fields = dict(spec.get("desc", {}))
        desc = model.Descriptor(job_id=0x2A00 + index)
        for key in ("levels", "seq", "in_16", "width", "height", "bayer"):
            if key in fields:
                setattr(desc, key, number(fields[key]))
        place = case.get("layout", {})
        offset = number(place.get("offset", DEFAULT_OFFSET))
        pad = number(place.get("stride_pad", DEFAULT_PAD))
        desc.in_base = IN_BASE + index * FRAME_SPACING + offset
        desc.out_base = OUT_BASE + index * FRAME_SPACING + offset
        desc.level_base = LEVEL_BASE + index * PLANE_SPACING + offset
        desc.e_base = E_BASE + index * PLANE_SPACING + offset
        desc.hist_base = HIST_BASE + index * HIST_SPACING + (offset & 0xFF0)
        desc.in_stride = model.roundup16(desc.width * desc.pixel_bytes) + pad
        desc.out_stride = model.roundup16(2 * desc.width) + pad
        for key, value in fields.items():
            if not hasattr(desc, key):
                raise KeyError(f"unknown descriptor field {key}")
            setattr(desc, key, number(value))
        self.gain_out = spec.get("gain_out", f"job{index}")
        self.gain_in = spec.get("gain_in")
        self.desc = desc
        self.scene = spec.get("scene", {})
        self.raw = make_raw(self.scene, desc, rng)

    def container_bytes(self, rng):
        desc = self.desc
        rows = np.zeros((desc.height, desc.in_stride), np.uint8)
        if self.scene.get("pad_junk", True):
            rows[:] = rng.integers(0, 256, rows.shape, dtype=np.uint8)
        if desc.in_16:
            pixels = self.raw.astype("<u2")
        else:
            pixels = self.raw.astype(np.uint32)
            if self.scene.get("junk", False):
                pixels |= rng.integers(0, 1 << 12, pixels.shape).astype(np.uint32) << 20
            pixels = pixels.astype("<u4")
        rows[:, :desc.width * desc.pixel_bytes] = pixels.view(np.uint8).reshape(desc.height, -1)
        return rows


class CaseBuilder:
    def __init__(self, case, outdir):
        self.case = case
        self.outdir = Path(outdir)
        self.seed = int(case.get("seed", 1))
        self.rng = np.random.default_rng(self.seed)
        self.jobs = [Job(n, spec, case, np.random.default_rng([self.seed, n]))
                     for n, spec in enumerate(case["jobs"])]
        self.gain_buffers = {}
        for job in self.jobs:
            self.assign_gain_planes(job)
        self.bank_specs = {int(k): make_bank(v) for k, v in case.get("banks", {"0": {}}).items()}
        self.engine = model.Engine()
        self.staging = regs.staging_words({})
        self.irq_enable = 0
        self.apb = []
        self.done_cleared = 0
        self.push_marks = {}
        self.aborts = 0
        self.halts = 0
        self.resets = 0
        self.config_extra = []
        self.injected = []
        self.interrupted = []
        self.proto_pending = False
        self.max_cycles = case.get("config", {}).get("max_cycles", self.estimate_cycles())
        self.preload()

    def assign_gain_planes(self, job):
        def buffer(name):
            if name not in self.gain_buffers:
                self.gain_buffers[name] = GAIN_BASE + len(self.gain_buffers) * PLANE_SPACING \
                    + DEFAULT_OFFSET
            return self.gain_buffers[name]

        if "gain_out_base" not in job.spec.get("desc", {}):
            job.desc.gain_out_base = buffer(job.gain_out)
        if job.gain_in is not None and "gain_in_base" not in job.spec.get("desc", {}):
            job.desc.gain_in_base = buffer(job.gain_in)

    def estimate_cycles(self):
        config = self.case.get("config", {})
        slowest = min(config.get("aw_ready_pct", 100), config.get("w_ready_pct", 100),
                      config.get("ar_ready_pct", 100)) / 100.0
        work = 0
        for job in self.jobs:
            d = job.desc
            passes = 2 if d.fused else 3
            work += passes * d.width * d.height / slowest + 20 * d.height + 20_000
        return int(3 * work + 100_000)

    def preload(self):
        memory = self.engine.memory
        for base, size in self.case.get("junk", []):
            memory.preload(number(base), self.rng.integers(0, 256, number(size), dtype=np.uint8))
        for job in self.jobs:
            rows = job.container_bytes(np.random.default_rng([self.seed, job.index, 1]))
            for y in range(job.desc.height):
                memory.preload(job.desc.in_base + y * job.desc.in_stride, rows[y])
            if "previous_scene" in job.spec:
                self.preload_previous(job)
        self.initial = memory.copy()

    # The gain plane of an earlier frame that the design never sees, made by the model from a
    # fused job without an input plane, so a case can start a video sequence in its steady state.
    def preload_previous(self, job):
        desc = job.desc.copy()
        desc.seq, desc.gain_in = model.SEQ_FUSED, 0
        scratch = model.Memory()
        raw = make_raw(job.spec["previous_scene"], desc,
                       np.random.default_rng([self.seed, job.index, 2]))
        container = "<u2" if desc.in_16 else "<u4"
        for y in range(desc.height):
            scratch.preload(desc.in_base + y * desc.in_stride, raw[y].astype(container).view(np.uint8))
        bank = self.bank_specs[desc.curve_bank]
        words = model.run_job(scratch, desc, bank).gain_plane
        plane = model.planes(job.desc)["gain_in"]
        for y in range(plane.rows):
            self.engine.memory.preload(plane.base + y * plane.stride,
                                       words[y].astype("<u4").view(np.uint8))

    # apb

    def write(self, address, value, error=False):
        self.apb.append(f"{'WE' if error else 'W'} {address:03x} {value & 0xFFFFFFFF:08x}")

    def read(self, address, value, mask=0xFFFFFFFF):
        self.apb.append(f"R {address:03x} {value & mask:08x} {mask:08x}")

    def poll(self, address, mask, value):
        self.apb.append(f"POLL {address:03x} {mask:08x} {value & mask:08x} {self.max_cycles}")

    # Staging keeps its value after a push, so only the registers that differ are written.
    def stage(self, desc):
        words = desc.staging()
        for address in regs.STAGING:
            if words[address] != self.staging[address]:
                self.write(address, words[address])
                self.staging[address] = words[address]

    # timeline steps

    def push(self, step):
        job = self.jobs[step["push"]]
        desc = job.desc.copy()
        for key, value in step.get("set", {}).items():
            if not hasattr(desc, key):
                raise KeyError(f"unknown descriptor field {key}")
            setattr(desc, key, number(value))
        self.apb.append(f"# push job {job.index} id {desc.job_id:04x}")
        self.stage(desc)
        code = self.engine.push(desc)
        if "code" in step and step["code"] != code:
            raise ValueError(f"push of job {job.index} gives code {code}, the case expects "
                             f"{step['code']}")
        if code == model.PUSH_OK:
            self.push_marks[len(self.engine.accepted) - 1] = f"push_{len(self.engine.accepted) - 1}"
            self.apb.append(f"MARK push_{len(self.engine.accepted) - 1}")
        self.write(regs.CTRL, regs.CTRL_PUSH, error=code != model.PUSH_OK)
        self.read(regs.PUSH_RESULT, code, 0xF)
        if code != model.PUSH_OK:
            if step.get("irq"):
                self.write(regs.IRQ_ENABLE, HALT_CAUSES | regs.IRQ_PUSH_REFUSED)
                self.apb.append("WAIT_IRQ 4")
            self.read(regs.IRQ_STATUS, regs.IRQ_PUSH_REFUSED, regs.IRQ_PUSH_REFUSED)
            self.write(regs.IRQ_STATUS, regs.IRQ_PUSH_REFUSED)
            self.read(regs.IRQ_STATUS, 0, regs.IRQ_PUSH_REFUSED)
            if step.get("irq"):
                self.write(regs.IRQ_ENABLE, HALT_CAUSES)
        if "queue" in step:
            self.read(regs.STATUS, step["queue"], regs.STATUS_QUEUE_COUNT_MASK)

    def wait_done(self, count):
        result = self.engine.wait_done(count)
        self.poll(regs.JOBS_DONE, 0xFFFFFFFF, count - self.engine.done_base)
        self.read(regs.LAST_DONE, result.desc.job_id, 0xFFFF)
        if count > self.done_cleared:
            self.read(regs.IRQ_STATUS, regs.IRQ_JOB_DONE, regs.IRQ_JOB_DONE)

    # The JOB_DONE interrupt, once enabled, must be up within a few cycles, and falls when cleared.
    # The queue must be empty, so no completion can land in between.
    def irq_job_done(self):
        if self.engine.queue or self.engine.completed <= self.done_cleared:
            raise ValueError("irq_job_done needs a completion since the last clear and no job")
        self.write(regs.IRQ_ENABLE, HALT_CAUSES | regs.IRQ_JOB_DONE)
        self.apb.append("WAIT_IRQ 4")
        self.write(regs.IRQ_STATUS, regs.IRQ_JOB_DONE)
        self.read(regs.IRQ_STATUS, 0, regs.IRQ_ALL)
        self.write(regs.IRQ_ENABLE, HALT_CAUSES)
        self.read(regs.IRQ_ENABLE, HALT_CAUSES)
        self.done_cleared = self.engine.completed

    # STATUS follows the running job through its passes, and LEVEL through the reconstruction.
    def watch_passes(self, index):
        running = self.engine.queue[0].desc if self.engine.queue else None
        if running is None or running.job_id != self.jobs[index].desc.job_id \
                or len(self.engine.queue) != 1:
            raise ValueError("watch_passes needs the job alone in the queue")
        full = regs.PASS_FUSED if running.fused else regs.PASS_PYRAMID
        steps = [(full, None)] + [(regs.PASS_RECON, k) for k in range(running.levels - 1, 0, -1)]
        if not running.fused:
            steps.append((regs.PASS_APPLY, None))
        self.apb.append(f"# passes of job {index}")
        for kind, level in steps:
            mask = regs.STATUS_QUEUE_COUNT_MASK | regs.STATUS_BUSY | regs.STATUS_PASS_MASK
            value = 1 | regs.STATUS_BUSY | kind << regs.STATUS_PASS_SHIFT
            if level is not None:
                mask |= regs.STATUS_LEVEL_MASK
                value |= level << regs.STATUS_LEVEL_SHIFT
            self.poll(regs.STATUS, mask, value)

    def load_bank(self, bank, spec=None):
        contents = spec if spec is not None else self.bank_specs[bank]
        self.apb.append(f"# bank {bank}")
        for address, value in contents.words(bank):
            accepted = self.engine.curve_write(address, value)
            self.write(address, value, error=not accepted)

    def curve_word(self, step):
        bank, offset, value = (number(v) for v in step["curve_word"])
        address = regs.BANK_BASES[bank] + offset
        accepted = self.engine.curve_write(address, value)
        if "accepted" in step and bool(step["accepted"]) != accepted:
            raise ValueError(f"curve write at {address:03x}: the model gives {accepted}")
        self.write(address, value, error=not accepted)

    def curve_read(self, bank):
        self.apb.append(f"# read back bank {bank}")
        for address in regs.bank_words(bank):
            self.read(address, self.engine.curve_read(address))

    # An abort of an idle block halts it like any other, and later pushes are refused.
    def abort(self):
        halting = self.engine.abort()
        self.write(regs.CTRL, regs.CTRL_ABORT)
        if halting:
            self.engine.halt_cause = "abort"
            self.note_halt()
            self.aborts += 1
            self.apb.append(f"HALT_WAIT {self.max_cycles}")
            self.read(regs.IRQ_STATUS, regs.IRQ_ABORTED, regs.IRQ_ABORTED | regs.IRQ_AXI_ERROR)
            idle = regs.STATUS_QUEUE_COUNT_MASK | regs.STATUS_BUSY | regs.STATUS_HALTED \
                | regs.STATUS_DRAINING
            self.read(regs.STATUS, regs.STATUS_HALTED, idle)
            self.apb.append(f"DELAY {HALT_SETTLE}")
            self.read(regs.STATUS, regs.STATUS_HALTED, idle)

    def clear_abort(self):
        self.engine.clear_halt()
        self.write(regs.IRQ_STATUS, regs.IRQ_ABORTED)
        self.read(regs.IRQ_STATUS, 0, regs.IRQ_ABORTED)
        self.read(regs.STATUS, 0, regs.STATUS_HALTED | regs.STATUS_DRAINING)

    # errors, halts, resets and strays

    def running(self):
        if not self.engine.queue:
            raise ValueError("the step needs a running job")
        return self.engine.queue[0].desc

    # a halt or reset that cut the running job short, for the checker
    def note_halt(self, expect=None):
        stopped = self.engine.stopped
        if stopped and len(stopped) > len(self.interrupted):
            desc, reached, after = stopped[-1]
            self.interrupted.append({"job_id": desc.job_id, "desc": desc.fields(),
                                     "after": after, "reached": reached,
                                     "halt": self.halts, "expect": expect or {}})
        self.halts += 1

    def note_reset(self, expect=None):
        stopped = self.engine.stopped
        if stopped and len(stopped) > len(self.interrupted):
            desc, reached, after = stopped[-1]
            self.interrupted.append({"job_id": desc.job_id, "desc": desc.fields(),
                                     "after": after, "reached": reached,
                                     "reset": self.resets, "expect": expect or {}})
        self.resets += 1

    # Poll STATUS until the running job is in the pass, so what follows lands inside it.
    def enter_pass(self, step):
        desc = self.running()
        kind = PASS_KINDS[step["pass"]]
        level = int(step.get("level", 0))
        index = model.pass_index(desc, kind, level)
        mask = regs.STATUS_BUSY | regs.STATUS_PASS_MASK
        value = regs.STATUS_BUSY | kind << regs.STATUS_PASS_SHIFT
        if kind == regs.PASS_RECON:
            mask |= regs.STATUS_LEVEL_MASK
            value |= level << regs.STATUS_LEVEL_SHIFT
        self.poll(regs.STATUS, mask, value)
        if "reads" in step:
            self.apb.append(f"WAIT_READS {int(step['reads'])} {self.max_cycles}")
        if "owed" in step:
            self.apb.append(f"WAIT_OWED {int(step['owed'])} {self.max_cycles}")
        return index + 1

    # The address must be the first on its channel over the whole case to carry the error, so
    # no earlier job may touch it.
    def error_address(self, desc, name, write, row):
        plane = model.planes(desc)[name]
        address = plane.base + int(row) * plane.stride
        for other in self.engine.accepted:
            if other is desc:
                break
            for step in model.pass_sequence(other):
                for used in (step.writes if write else step.reads):
                    base, size = used.span
                    if base <= address < base + size:
                        raise ValueError(f"error address {address:x} is used by job "
                                         f"{other.job_id:04x} before")
        return address

    # Steps run while the block drains, and STATUS must still show DRAINING after them.
    def during_drain(self, actions):
        if not actions:
            return
        self.apb.append("# while draining")
        for action in actions:
            if "push" in action:
                self.push(action)
            elif "abort" in action:
                self.write(regs.CTRL, regs.CTRL_ABORT)
            elif "check_queue" in action:
                self.read(regs.STATUS, 0, regs.STATUS_QUEUE_COUNT_MASK)
            else:
                raise KeyError(f"unknown step while draining {action}")
        self.read(regs.STATUS, regs.STATUS_HALTED | regs.STATUS_DRAINING,
                  regs.STATUS_HALTED | regs.STATUS_DRAINING | regs.STATUS_BUSY)

    def halted_state(self, cause):
        self.apb.append(f"HALT_WAIT {self.max_cycles}")
        self.read(regs.IRQ_STATUS, cause, regs.IRQ_ABORTED | regs.IRQ_AXI_ERROR)
        self.read(regs.STATUS, regs.STATUS_HALTED, STATUS_IDLE)

    def error(self, step):
        desc = self.running()
        channel = step.get("channel", "R")
        if channel not in CHANNELS:
            raise KeyError(f"unknown channel {channel}")
        write = channel == "B"
        name = step["plane"]
        index, found = model.first_access(desc, name, write)
        source = model.error_source(found, name, write)
        address = self.error_address(desc, name, write, step.get("row", 0))
        resp = int(step.get("resp", 2))
        self.config_extra.append(f"error_at {channel} {address} {resp}")
        self.injected.append({"channel": channel, "address": address, "resp": resp,
                              "job_id": desc.job_id, "pass": found.name})
        self.apb.append(f"# {'SLVERR' if resp == 2 else 'DECERR'} on {channel} in the "
                        f"{found.name} pass of job {desc.job_id:04x}, {name} row {step.get('row', 0)}")
        self.engine.error_halt(index + 1)
        self.note_halt({"pass": found.name})
        if step.get("during"):
            self.poll(regs.STATUS, regs.STATUS_DRAINING, regs.STATUS_DRAINING)
            self.during_drain(step["during"])
        self.halted_state(regs.IRQ_AXI_ERROR)
        self.apb.append(f"CHECK_ERR {found.kind} {source} {desc.job_id}")
        self.apb.append("CHECK_AXI_ERRORS")
        self.read(regs.AXI_ERRORS, self.engine.axi_errors)

    def clear_error(self):
        self.engine.clear_halt()
        self.write(regs.IRQ_STATUS, regs.IRQ_AXI_ERROR)
        self.read(regs.IRQ_STATUS, 0, regs.IRQ_AXI_ERROR | regs.IRQ_ABORTED)
        self.read(regs.STATUS, 0, regs.STATUS_HALTED | regs.STATUS_DRAINING)
        self.read(regs.ERR_INFO, 0)
        self.read(regs.ERR_ADDR_LO, 0)
        self.read(regs.ERR_ADDR_HI, 0)
        self.apb.append("CHECK_AXI_ERRORS")

    # an abort inside a pass, once the given reads are outstanding or W beats are owed
    def abort_in(self, step):
        reached = self.enter_pass(step)
        desc = self.running()
        self.apb.append(f"# abort in the {step['pass']} pass of job {desc.job_id:04x}")
        self.engine.abort_running(reached)
        self.write(regs.CTRL, regs.CTRL_ABORT)
        expect = {"pass": model.pass_sequence(desc)[reached - 1].name}
        for key in ("reads", "owed"):
            if key in step:
                expect[key] = int(step[key])
        self.note_halt(expect)
        self.aborts += 1
        self.during_drain(step.get("during"))
        self.halted_state(regs.IRQ_ABORTED)
        self.apb.append(f"DELAY {HALT_SETTLE}")
        self.read(regs.STATUS, regs.STATUS_HALTED, STATUS_IDLE)

    # A reset inside a pass or while idle. Everything the block holds returns to zero, so the
    # steps after it load the banks again.
    def reset(self, step):
        reached = self.enter_pass(step) if "pass" in step else None
        expect = {}
        if reached is not None:
            desc = self.running()
            expect["pass"] = model.pass_sequence(desc)[reached - 1].name
            self.apb.append(f"# reset in the {step['pass']} pass of job {desc.job_id:04x}")
        for key in ("reads", "owed"):
            if key in step:
                expect[key] = int(step[key])
        self.engine.reset(reached)
        self.note_reset(expect)
        access = bool(step.get("access", False))
        self.apb.append(f"{'RESET_ACCESS' if access else 'RESET'} {int(step.get('cycles', 4))}")
        self.staging = regs.staging_words({})
        self.done_cleared = self.engine.completed
        self.proto_pending = False
        if access:
            self.staging[regs.DESC_JOB_ID] = PROBE_JOB_ID
            self.engine.proto_errors = PROBE_STRAYS
            self.proto_pending = True
        self.apb.append("# state after the reset")
        self.read(regs.STATUS, 0, 0xFFFFFFFF)
        self.read(regs.IRQ_STATUS, regs.IRQ_PROTOCOL_ERROR if access else 0, regs.IRQ_ALL)
        self.read(regs.IRQ_ENABLE, 0)
        for address in (regs.PUSH_RESULT, regs.JOBS_DONE, regs.LAST_DONE, regs.AXI_ERRORS,
                        regs.ERR_INFO, regs.ERR_ADDR_LO, regs.ERR_ADDR_HI):
            self.read(address, 0)
        self.read(regs.PROTO_ERRORS, self.engine.proto_errors)
        if step.get("full_readback", True):
            self.staging_readback()
            for bank in range(len(regs.BANK_BASES)):
                self.curve_read(bank)
        self.write(regs.IRQ_ENABLE, HALT_CAUSES)

    def stray(self, step):
        channel, ident, cycle = step["stray"]
        if channel not in CHANNELS:
            raise KeyError(f"unknown channel {channel}")
        self.config_extra.append(f"stray {channel} {int(ident)} {int(cycle)}")

    # One halt per offset, each with one stray taken that many cycles after the ABORT write's
    # access cycle or after the last response the halt waits for. With every cause enabled the
    # stray must be counted once and raise PROTOCOL_ERROR, whichever step of the halt it meets.
    def stray_sweep(self, step):
        spec = step["stray_sweep"]
        channel = spec["channel"]
        anchor = spec.get("from", "abort")
        if channel not in CHANNELS or anchor not in PROBE_ANCHORS:
            raise KeyError(f"bad stray sweep {spec}")
        if anchor == "last" and "job" not in spec:
            raise ValueError("a sweep from the last response needs a job in flight")
        first, last = (int(v) for v in spec["offsets"])
        self.write(regs.IRQ_ENABLE, regs.IRQ_ALL)
        for offset in range(first, last + 1):
            self.apb.append(f"# stray {channel} {offset} cycles after the {anchor} of a halt")
            expect = None
            if "job" in spec:
                self.push({"push": spec["job"]})
                reached = self.enter_pass(spec)
                reads, writes = (int(v) for v in spec.get("traffic", [1, 1]))
                self.apb.append(f"WAIT_TRAFFIC {reads} {writes} {self.max_cycles}")
                self.engine.abort_running(reached)
                desc = self.jobs[spec["job"]].desc
                expect = {"pass": model.pass_sequence(desc)[reached - 1].name, "reads": reads,
                          "writes": writes}
            else:
                self.engine.abort()
            self.engine.halt_cause = "abort"
            self.apb.append(f"STRAY_ARM {channel} {PROBE_ANCHORS[anchor]} {offset}")
            self.write(regs.CTRL, regs.CTRL_ABORT)
            self.note_halt(expect)
            self.aborts += 1
            self.apb.append(f"STRAY_CHECK {PROBE_TIMEOUT}")
            self.apb.append(f"HALT_WAIT {self.max_cycles}")
            self.apb.append("WAIT_IRQ 2")
            self.read(regs.IRQ_STATUS, regs.IRQ_ABORTED, HALT_CAUSES)
            self.write(regs.IRQ_STATUS, regs.IRQ_ABORTED)
            self.engine.clear_halt()
            self.read(regs.STATUS, 0, STATUS_IDLE)
            self.probe_count()
        self.write(regs.IRQ_ENABLE, HALT_CAUSES)

    # one stray on an idle block, long after the last halt
    def stray_idle(self, step):
        spec = step["stray_idle"]
        if spec["channel"] not in CHANNELS:
            raise KeyError(f"unknown channel {spec['channel']}")
        self.write(regs.IRQ_ENABLE, regs.IRQ_ALL)
        self.apb.append(f"DELAY {int(spec.get('delay', 4000))}")
        self.apb.append(f"# stray {spec['channel']} on the idle block")
        self.apb.append(f"STRAY_ARM {spec['channel']} NOW 1")
        self.apb.append(f"STRAY_CHECK {PROBE_TIMEOUT}")
        self.probe_count()
        self.write(regs.IRQ_ENABLE, HALT_CAUSES)

    # The count must have gone up by exactly the probe, so a lost stray fails its own check only,
    # and PROTOCOL_ERROR alone must hold irq_o.
    def probe_count(self):
        self.apb.append(f"DELAY {PROBE_SETTLE}")
        self.engine.proto_errors += 1
        self.apb.append("CHECK_PROTO_ERRORS")
        self.read(regs.AXI_ERRORS, self.engine.axi_errors)
        self.read(regs.IRQ_STATUS, regs.IRQ_PROTOCOL_ERROR, regs.IRQ_ALL)
        self.apb.append("WAIT_IRQ 2")
        self.write(regs.IRQ_STATUS, regs.IRQ_PROTOCOL_ERROR)
        self.read(regs.IRQ_STATUS, 0, regs.IRQ_ALL)
        self.apb.append("WAIT_IRQ_LOW 4")
        self.apb.append("STRAY_CLOSE")

    # PROTO_ERRORS after the strays sent so far, the cause they raise, and no halt from them
    def check_proto(self, step):
        count = int(step["check_proto"])
        self.engine.proto_errors = count
        self.proto_pending = self.proto_pending or count > 0
        self.apb.append("# responses with an ID not outstanding")
        self.read(regs.PROTO_ERRORS, count)
        self.read(regs.STATUS, 0, regs.STATUS_HALTED | regs.STATUS_DRAINING)
        self.read(regs.AXI_ERRORS, self.engine.axi_errors)
        self.read(regs.IRQ_STATUS, regs.IRQ_PROTOCOL_ERROR if self.proto_pending else 0,
                  regs.IRQ_PROTOCOL_ERROR | HALT_CAUSES)
        if step.get("irq"):
            self.write(regs.IRQ_ENABLE, HALT_CAUSES | regs.IRQ_PROTOCOL_ERROR)
            self.apb.append("WAIT_IRQ 4")
            self.write(regs.IRQ_ENABLE, HALT_CAUSES)
        if step.get("clear"):
            self.write(regs.IRQ_STATUS, regs.IRQ_PROTOCOL_ERROR)
            self.read(regs.IRQ_STATUS, 0, regs.IRQ_PROTOCOL_ERROR)
            self.proto_pending = False

    # Bytes that a halted job left partly written are undefined. Only the sample bytes of the
    # rows of its begun passes are excused, so row padding and later passes stay checked.
    def interrupted_lines(self):
        spans = set()
        for entry in self.interrupted:
            desc = model.Descriptor(**entry["desc"])
            for step in model.pass_sequence(desc)[:entry["reached"]]:
                for plane in step.writes:
                    for y in range(plane.rows):
                        spans.add((plane.base + y * plane.stride, plane.row_bytes))
        return [f"unchecked {base} {size}" for base, size in sorted(spans)]

    def interrupted_meta(self):
        out = []
        for entry in self.interrupted:
            desc = model.Descriptor(**entry["desc"])
            passes = model.pass_sequence(desc)
            out.append({key: entry[key] for key in entry if key != "desc"}
                       | {"passes": [{"name": p.name, "kind": p.kind,
                                      "reads": [plane_meta(q) for q in p.reads],
                                      "writes": [plane_meta(q) for q in p.writes]}
                                     for p in passes]})
        return out

    # Every refused write leaves the register as it was.
    def register_refusals(self, step):
        self.apb.append("# refused register accesses")
        for address in step.get("unmapped", []):
            self.write(number(address), 0xFFFFFFFF, error=True)
        if step.get("read_only"):
            for address in regs.READ_ONLY:
                self.write(address, 0xFFFFFFFF, error=True)
            self.read(regs.ID, regs.ID_VALUE)
            self.read(regs.VERSION, regs.VERSION_VALUE)
            self.read(regs.PUSH_RESULT, self.engine.push_code, 0xF)
            self.read(regs.JOBS_DONE, self.engine.completed)
            self.read(regs.AXI_ERRORS, 0)
            self.read(regs.ERR_INFO, 0)

    def staging_readback(self):
        self.apb.append("# staging read back")
        for address in regs.STAGING:
            self.read(address, self.staging[address], regs.staging_mask(address))

    # Jobs beyond the queue depth wait for the oldest one, so no push is refused.
    def default_timeline(self):
        steps = [{"load_bank": bank} for bank in sorted(self.bank_specs)]
        for n in range(len(self.jobs)):
            if n >= model.QUEUE_DEPTH:
                steps.append({"wait_done": n - model.QUEUE_DEPTH + 1})
            steps.append({"push": n})
        steps.append({"wait_done": len(self.jobs)})
        return steps

    def run_timeline(self):
        self.read(regs.ID, regs.ID_VALUE)
        self.read(regs.VERSION, regs.VERSION_VALUE)
        self.write(regs.IRQ_ENABLE, HALT_CAUSES)
        for step in self.case.get("timeline") or self.default_timeline():
            if "push" in step:
                self.push(step)
            elif "irq_job_done" in step:
                self.irq_job_done()
            elif "watch_passes" in step:
                self.watch_passes(step["watch_passes"])
            elif "wait_done" in step:
                self.wait_done(step["wait_done"])
            elif "load_bank" in step:
                self.load_bank(step["load_bank"],
                               make_bank(step["set"]) if "set" in step else None)
            elif "curve_word" in step:
                self.curve_word(step)
            elif "curve_read" in step:
                self.curve_read(step["curve_read"])
            elif "abort" in step:
                self.abort()
            elif "clear_abort" in step:
                self.clear_abort()
            elif "refuse" in step:
                self.register_refusals(step["refuse"])
            elif "staging_read" in step:
                self.staging_readback()
            elif "check_queue" in step:
                self.read(regs.STATUS, self.engine.queue_count(), regs.STATUS_QUEUE_COUNT_MASK)
            elif "delay" in step:
                self.apb.append(f"DELAY {step['delay']}")
            elif "mark" in step:
                self.apb.append(f"MARK {step['mark']}")
            elif "error" in step:
                self.error(step["error"])
            elif "clear_error" in step:
                self.clear_error()
            elif "abort_in" in step:
                self.abort_in(step["abort_in"])
            elif "reset" in step:
                self.reset(step["reset"])
            elif "stray" in step:
                self.stray(step)
            elif "check_proto" in step:
                self.check_proto(step)
            elif "stray_sweep" in step:
                self.stray_sweep(step)
            elif "stray_idle" in step:
                self.stray_idle(step)
            else:
                raise KeyError(f"unknown step {step}")
        if self.engine.queue:
            raise ValueError("every accepted job must be waited for in the timeline")
        self.final_checks()
        self.apb.append("END")

    def final_checks(self):
        self.apb.append("# final state")
        self.read(regs.JOBS_DONE, self.engine.completed - self.engine.done_base)
        self.read(regs.AXI_ERRORS, self.engine.axi_errors)
        self.read(regs.PROTO_ERRORS, self.engine.proto_errors)
        self.read(regs.ERR_INFO, 0)
        halted = regs.STATUS_HALTED if self.engine.halted else 0
        self.read(regs.STATUS, halted, regs.STATUS_QUEUE_COUNT_MASK | regs.STATUS_BUSY
                  | regs.STATUS_HALTED | regs.STATUS_DRAINING)
        causes = (regs.IRQ_JOB_DONE if self.engine.completed > self.done_cleared else 0) \
            | (regs.IRQ_ABORTED if self.engine.halted else 0) \
            | (regs.IRQ_PROTOCOL_ERROR if self.proto_pending else 0)
        self.read(regs.IRQ_STATUS, causes, regs.IRQ_ALL)

    # files

    def plane_lines(self):
        lines = []
        for desc in self.engine.accepted:
            full = regs.PASS_FUSED if desc.fused else regs.PASS_PYRAMID
            apply = regs.PASS_FUSED if desc.fused else regs.PASS_APPLY
            recon = regs.PASS_RECON
            codes = {"raw": (full, 0, CLIENT_NONE, CLIENT_NONE),
                     "out": (CLIENT_NONE, CLIENT_NONE, apply, 0),
                     "gain_out": ((apply, 1) if not desc.fused else (CLIENT_NONE, CLIENT_NONE))
                     + (recon, 2),
                     "gain_in": (full, 1, CLIENT_NONE, CLIENT_NONE),
                     "hist": (CLIENT_NONE, CLIENT_NONE, full, 3)}
            for name, plane in model.planes(desc).items():
                if name.startswith("g") and name[1:].isdigit():
                    k = int(name[1:])
                    code = (recon, 0 if k < desc.levels else 1, full, 1)
                elif name.startswith("e"):
                    code = (recon, 2, recon, 2)
                else:
                    code = codes[name]
                base, size = plane.span
                lines.append(f"plane {base} {size} {desc.job_id} {' '.join(map(str, code))}")
        return lines

    # the last job that writes a gain buffer owns its dump
    def dumps(self):
        lines, names = [], {}
        owner = {}
        for n, result in enumerate(self.engine.results):
            owner[result.desc.gain_out_base] = n
        for n, result in enumerate(self.engine.results):
            out = model.planes(result.desc)["out"]
            base, size = out.span
            lines.append(f"dump out_{n} {base} {size}")
            names[f"out_{n}"] = (base, size)
            gain = model.planes(result.desc)["gain_out"]
            if owner[gain.base] == n:
                base, size = gain.span
                lines.append(f"dump gain_{n} {base} {size}")
                names[f"gain_{n}"] = (base, size)
            if result.desc.hist:
                base, size = model.planes(result.desc)["hist"].span
                lines.append(f"dump hist_{n} {base} {size}")
                names[f"hist_{n}"] = (base, size)
        return lines, names

    def config_text(self, dump_lines):
        config = self.case.get("config", {})
        values = {
            "seed": self.seed,
            "rd_latency": config.get("rd_latency", 40),
            "wr_latency": config.get("wr_latency", 40),
            "reorder": config.get("reorder", 1),
            "ar_ready_pct": config.get("ar_ready_pct", 100),
            "aw_ready_pct": config.get("aw_ready_pct", 100),
            "w_ready_pct": config.get("w_ready_pct", 100),
            "max_cycles": self.max_cycles,
        }
        lines = [f"{key} {value}" for key, value in values.items()]
        lines += self.plane_lines()
        for base, size in self.case.get("unchecked", []):
            lines.append(f"unchecked {number(base)} {number(size)}")
        lines += self.config_extra
        lines += self.interrupted_lines()
        lines += dump_lines
        return "\n".join(lines) + "\n"

    def mem_init_text(self):
        lines = [f"{address:010x} {data.hex()}"
                 for address, data in self.initial.runs(written_only=False)]
        return "\n".join(lines) + "\n"

    def expect_text(self):
        memory = self.engine.memory
        lines = [f"# {memory.byte_count()} bytes"]
        lines += [f"{address:010x} {data.hex()}" for address, data in memory.runs()]
        return "\n".join(lines) + "\n"

    def metadata(self, dump_names):
        arrays = {}
        jobs = []
        for n, result in enumerate(self.engine.results):
            d = result.desc
            # a job pushed again under a new ID is found by its input frame
            source = next((job for job in self.jobs if job.desc.job_id == d.job_id), None) \
                or next(job for job in self.jobs if job.desc.in_base == d.in_base)
            arrays[f"raw_{n}"] = result.raw
            arrays[f"out_{n}"] = result.output
            arrays[f"g0_{n}"] = result.g0
            arrays[f"e0_{n}"] = result.e0
            arrays[f"gain_{n}"] = result.gain_plane
            arrays[f"hist_{n}"] = model.hist_record(result.hist, result.clipped)
            if result.gain_in is not None:
                arrays[f"gain_in_{n}"] = result.gain_in
            bank = result.bank
            jobs.append({
                "index": source.index,
                "desc": d.fields(),
                "bank": {"base": bank.base, "detail": bank.detail, "range": bank.range_table},
                "gain_in_job": self.gain_source(n),
                "scene": source.scene,
                "ideal_bytes": model.ideal_bytes(d),
                "passes": [{"name": p.name, "kind": p.kind, "level": p.level,
                            "ideal_bytes": model.pass_ideal_bytes(p),
                            "reads": [plane_meta(q) for q in p.reads],
                            "writes": [plane_meta(q) for q in p.writes]}
                           for p in result.passes],
                "push_mark": self.push_marks.get(n),
            })
        meta = {
            "name": self.case.get("name", self.outdir.name),
            "jobs": jobs,
            "checks": self.case.get("checks", {}),
            "dumps": dump_names,
            "expected_bytes": self.engine.memory.byte_count(),
            "arrays": "case_meta.npz",
        }
        if self.interrupted:
            meta["interrupted"] = self.interrupted_meta()
        if self.injected:
            meta["injected"] = self.injected
        return meta, arrays

    # the completed job whose gain plane a fused job read, None when it read none
    def gain_source(self, n):
        desc = self.engine.results[n].desc
        if not desc.reads_gain_in:
            return None
        for m in range(n - 1, -1, -1):
            if self.engine.results[m].desc.gain_out_base == desc.gain_in_base:
                return m
        return None

    def build(self):
        self.run_timeline()
        dump_lines, dump_names = self.dumps()
        self.outdir.mkdir(parents=True, exist_ok=True)
        (self.outdir / "apb.txt").write_text("\n".join(self.apb) + "\n")
        (self.outdir / "config.txt").write_text(self.config_text(dump_lines))
        (self.outdir / "mem_init.txt").write_text(self.mem_init_text())
        (self.outdir / "expect.txt").write_text(self.expect_text())
        meta, arrays = self.metadata(dump_names)
        np.savez_compressed(self.outdir / "case_meta.npz", **arrays)
        (self.outdir / "case_meta.json").write_text(json.dumps(meta, indent=1) + "\n")
        return meta


def plane_meta(plane):
    return {"name": plane.name, "base": plane.base, "stride": plane.stride,
            "row_bytes": plane.row_bytes, "rows": plane.rows, "chunked": plane.chunked,
            "chunk_beats": plane.chunk_beats}


def main():
    parser = argparse.ArgumentParser(description="build a tone-mapping case folder")
    parser.add_argument("case")
    parser.add_argument("outdir")
    args = parser.parse_args()
    case = json.loads(Path(args.case).read_text())
    case.setdefault("name", Path(args.case).stem)
    meta = CaseBuilder(case, args.outdir).build()
    print(f"{meta['name']}: {len(meta['jobs'])} jobs, {meta['expected_bytes']} bytes expected")


if __name__ == "__main__":
    main()
