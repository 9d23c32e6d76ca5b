#!/usr/bin/env python3
import argparse
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import tcn_align  # noqa: E402
import tcn_float  # noqa: E402
import tcn_model as model  # noqa: E402
import tcn_scene as scene  # noqa: E402
from tcn_regs import registers  # noqa: E402

MODES = {"video": model.MODE_VIDEO, "burst": model.MODE_BURST, "bracket": model.MODE_BRACKET}
FRAME_FIELDS = ("gain", "exp_index", "black", "noise_a", "noise_b")
DEFAULT_NOISE = {"photon_gain": 0.5, "read_noise": 2.0}
NOISELESS_B = 16
LEAD_GAP = 32
FRAME_GAP = 16

IN_BASE = 0x1000_0000
OUT_BASE = 0x4000_0000
STATS_BASE = 0x7000_0000
JOB_SPACING = 0x0400_0000
HALT_SETTLE = 100
SWEEP_RESET = 8
SWEEP_TIMEOUT = 5000
READY_HOLD = 300
READY_MIN_HELD = 250
IRQ_CAUSES = ("JOB_DONE", "INGEST_DONE", "FRAME_ERROR", "SEQUENCE_ERROR", "AXI_ERROR", "ABORTED",
              "PUSH_REFUSED", "PROTOCOL_ERROR", "FRAME_DROPPED")
RESET_PROBE_BEAT = 0x0ABC_0123
LAST_BEAT_LEAD = 256

# ERR_INFO client codes of each buffer, read and write; 7 where the buffer is never used that way
CLIENT_NONE = 7
BUFFER_CLIENTS = {"in": (3, 0), "out": (CLIENT_NONE, 1), "stats": (CLIENT_NONE, 2)}
PYRAMID_CLIENTS = (4, 0)


def number(value):
    return int(value, 0) if isinstance(value, str) else int(value)


def up256(n):
    return (n + 255) // 256 * 256


def per_frame(value, frames, channels=False):
    if not isinstance(value, list):
        value = [value] * 4 if channels else value
    if channels:
        if not isinstance(value[0], list):
            value = [value] * frames
        value = [list(v) for v in value]
    elif not isinstance(value, list):
        value = [value] * frames
    return list(value)


def start_beats(items):
    return sum(int(np.count_nonzero(item.tuser & 1)) for item in items
               if isinstance(item, model.Beats))


def buffers(desc):
    lay = model.layout(desc.width, desc.height, model.writes_pyramid(desc))
    cols, rows = model.tile_grid(desc)
    spans = {"in": (desc.in_base, desc.frames * max(desc.frame_pitch, lay.region)),
             "out": (desc.out_base, desc.height * desc.out_stride)}
    if desc.stats:
        spans["stats"] = (desc.stats_base, 32 * cols * rows)
    return spans


def buffer_address(desc, spec):
    if not isinstance(spec, dict):
        return number(spec)
    kind = spec.get("buffer", "in")
    lay = model.layout(desc.width, desc.height, model.writes_pyramid(desc))
    levels = {"in": (0, lay.rs), "g1": (lay.o1, lay.s1), "g2": (lay.o2, lay.s2),
              "g3": (lay.o3, lay.s3)}
    if kind in levels:
        offset, stride = levels[kind]
        return desc.in_base + spec.get("frame", 0) * desc.frame_pitch + offset \
            + spec.get("row", 0) * stride
    if kind == "out":
        return desc.out_base + spec.get("row", 0) * desc.out_stride
    if kind == "stats":
        return desc.stats_base + 32 * spec.get("tile", 0)
    raise KeyError(f"unknown buffer {kind}")


def apply_fields(desc, fields):
    frames = fields.get("frames", desc.frames)
    for key, value in fields.items():
        if key == "mode":
            desc.mode = MODES[value] if isinstance(value, str) else int(value)
        elif key in FRAME_FIELDS:
            channels = key in ("black", "noise_a", "noise_b")
            values = per_frame(value, max(frames, 1), channels)
            for f, entry in enumerate(values[:8]):
                setting = [number(v) for v in entry] if channels else number(entry)
                setattr(desc.frame[f], key, setting)
        elif key == "dn_strength":
            desc.dn_strength = [number(v) for v in value]
        elif hasattr(desc, key) and key != "frame":
            setattr(desc, key, number(value))
        else:
            raise KeyError(f"unknown descriptor field {key}")


class Job:
    def __init__(self, index, spec, case_seed):
        self.index = index
        self.spec = spec
        self.rng = np.random.default_rng([case_seed, index])
        fields = dict(spec.get("desc", {}))
        desc = model.Descriptor()
        desc.job_id = 0x100 + index
        desc.pedestal = 64
        desc.clip = 4000
        frames = fields.get("frames", 2)
        base = {
            "frames": frames,
            "mode": fields.get("mode", "burst"),
            "gain": fields.get("gain", 256),
            "black": fields.get("black", 64),
        }
        apply_fields(desc, base)
        for fs in desc.frame[frames:]:
            fs.gain = 0
            fs.black = [0, 0, 0, 0]
        apply_fields(desc, {k: v for k, v in fields.items() if k not in base})

        self.scene_spec = spec.get("scene", {})
        noise = self.scene_spec.get("noise", DEFAULT_NOISE)
        self.noise = noise or {}
        for f in range(desc.frames):
            if "noise_a" not in fields or "noise_b" not in fields:
                if noise:
                    a, b = scene.noise_model(desc.frame[f].gain, noise.get("photon_gain"),
                                             noise.get("read_noise", 0.0))
                else:
                    a, b = 0, NOISELESS_B
                if "noise_a" not in fields:
                    desc.frame[f].noise_a = [a] * 4
                if "noise_b" not in fields:
                    desc.frame[f].noise_b = [b] * 4

        lay = model.layout(desc.width, desc.height, model.writes_pyramid(desc))
        if "in_base" not in fields:
            desc.in_base = IN_BASE + index * JOB_SPACING
        if "out_base" not in fields:
            desc.out_base = OUT_BASE + index * JOB_SPACING
        if "stats_base" not in fields:
            desc.stats_base = STATS_BASE + index * (JOB_SPACING >> 4)
        if "frame_pitch" not in fields:
            desc.frame_pitch = up256(lay.region)
        if "out_stride" not in fields:
            desc.out_stride = model.up64((2 if desc.curve else 4) * desc.width)
        if "ceiling" not in fields:
            desc.ceiling = max(0, min(0xFFFF, desc.software_ceiling()))
        self.desc = desc
        self.make_captures()

    def make_captures(self):
        desc = self.desc
        spec = self.scene_spec
        self.scene = scene.make_scene(spec, desc.width, desc.height, desc.bayer, self.rng)

        entries = spec.get("captures") or [{"frame": f} for f in range(desc.frames)]
        self.captures = []
        self.capture_frames = []
        for n, entry in enumerate(entries):
            frame = entry.get("frame", min(n, desc.frames - 1))
            gain = desc.frame[frame].gain
            capture = scene.Capture(
                exposure=float(entry.get("exposure", 256.0 / gain if gain else 1.0)),
                exp_index=int(entry.get("exp_index", desc.frame[frame].exp_index)),
                shift=tuple(entry.get("shift", (0, 0))),
                region_shifts=[tuple(r) for r in entry.get("region_shifts", [])],
                offset_rects=[tuple(r) for r in entry.get("offset_rects", [])])
            reject = spec.get("reject_rect")
            if reject and frame != desc.ref_index:
                capture.offset_rects.append(tuple(reject))
            self.captures.append(capture)
            self.capture_frames.append(frame)

        hot = spec.get("hot_pixels", 0)
        cold = spec.get("cold_pixels", 0)
        _, defects = scene.inject_defects(np.zeros((desc.height, desc.width), np.int64),
                                          self.rng, hot, cold)
        defects += [tuple(d) for d in spec.get("defects", [])]
        self.defects = defects

        self.signals = []
        self.raw = []
        for capture, frame in zip(self.captures, self.capture_frames):
            signal = scene.capture_signal(self.scene, capture)
            raw = scene.expose(signal, desc.frame[frame].black, self.rng,
                               self.noise.get("photon_gain"), self.noise.get("read_noise", 0.0),
                               self.noise.get("shot", "poisson"))
            for x, y, value in defects:
                raw[y, x] = value
            self.signals.append(signal)
            self.raw.append(raw)


class StreamWriter:
    def __init__(self, rng, junk, beat_gap_pct=0):
        self.rng = rng
        self.junk = junk
        self.beat_gap_pct = beat_gap_pct
        self.items = []

    def gap(self, cycles):
        if cycles > 0:
            self.items.append(model.Gap(int(cycles)))

    def beats(self, pixels, sof_exposure=None, last=True):
        pixels = np.asarray(pixels, dtype=np.int64).reshape(-1, 2)
        count = len(pixels)
        if count == 0:
            return
        tdata = (pixels[:, 0] & 0xFFF) | (pixels[:, 1] & 0xFFF) << 16
        tuser = np.zeros(count, dtype=np.int64)
        if self.junk:
            tdata |= self.rng.integers(0, 16, count) << 12 | self.rng.integers(0, 16, count) << 28
            tuser |= self.rng.integers(0, 8, count) << 1
        if sof_exposure is not None:
            tuser[0] = 1 | sof_exposure << 1
        tlast = np.zeros(count, dtype=np.int64)
        tlast[-1] = 1 if last else 0

        cuts = [0, count]
        if self.beat_gap_pct:
            inside = np.flatnonzero(self.rng.random(count - 1) < self.beat_gap_pct / 100.0) + 1
            cuts = [0] + inside.tolist() + [count]
        for n, (start, stop) in enumerate(zip(cuts[:-1], cuts[1:])):
            if n:
                self.gap(int(self.rng.integers(1, 5)))
            self.items.append(model.Beats(tdata[start:stop].astype(np.uint32),
                                          tuser[start:stop].astype(np.uint8),
                                          tlast[start:stop].astype(np.uint8)))

    def frame(self, raw, exposure, faults, line_gap):
        height, width = raw.shape
        per_line = width // 2
        rows = [raw[y] for y in range(height)]
        lengths = [per_line] * height
        lasts = [True] * height
        stop_gap = 0
        for fault in faults:
            kind = fault["type"]
            if kind == "short_line":
                lengths[fault["line"]] = fault["beats"]
            elif kind == "long_line":
                line = fault["line"]
                extra = self.rng.integers(0, 4096, 2 * fault["extra"])
                rows[line] = np.concatenate([rows[line], extra])
                lengths[line] = per_line + fault["extra"]
            elif kind == "few_lines":
                rows, lengths, lasts = rows[:fault["lines"]], lengths[:fault["lines"]], \
                    lasts[:fault["lines"]]
            elif kind == "many_lines":
                for _ in range(fault["extra"]):
                    rows.append(self.rng.integers(0, 4096, width))
                    lengths.append(per_line)
                    lasts.append(True)
            elif kind == "sof_in_line":
                line = fault["line"]
                rows, lengths, lasts = rows[:line + 1], lengths[:line + 1], lasts[:line + 1]
                lengths[line] = fault["beats"]
                lasts[line] = False
            elif kind == "stop":
                line = fault["line"]
                rows, lengths, lasts = rows[:line], lengths[:line], lasts[:line]
                stop_gap = fault["gap"]
            else:
                raise KeyError(f"unknown fault {kind}")

        for y, (row, length, last) in enumerate(zip(rows, lengths, lasts)):
            if y and line_gap:
                self.gap(line_gap)
            self.beats(row[:2 * length], exposure if y == 0 else None, last)
        self.gap(stop_gap)

    def text(self):
        lines = []
        for item in self.items:
            if isinstance(item, model.Gap):
                lines.append(f"GAP {item.cycles}")
                continue
            lines.extend(f"{d:08x} {u:x} {t:x}" for d, u, t in
                         zip(item.tdata.tolist(), item.tuser.tolist(), item.tlast.tolist()))
        return "\n".join(lines) + "\n"


class CaseBuilder:
    def __init__(self, case, outdir):
        self.case = case
        self.outdir = Path(outdir)
        self.seed = int(case.get("seed", 1))
        self.rng = np.random.default_rng(self.seed)
        self.regs = registers()
        self.jobs = [Job(n, spec, self.seed) for n, spec in enumerate(case["jobs"])]
        self.model = model.CaseModel()
        self.apb = []
        self.streams = []
        self.accepted_jobs = []
        self.tags = []
        self.halt_causes = 0
        self.resets = 0
        self.probe_strays = False
        self.swept_strays = False
        self.starts_streamed = 0
        self.held_stream = None
        self.done_cleared_at = 0
        self.irq_base = None
        self.max_cycles = self.case.get("config", {}).get("max_cycles", self.estimate_cycles())

    def estimate_cycles(self):
        config = self.case.get("config", {})
        slowest = min(config.get("aw_ready_pct", 60), config.get("w_ready_pct", 60),
                      config.get("ar_ready_pct", 60), 60) / 100.0
        work = 0
        for job in self.jobs:
            d = job.desc
            pixels = d.width * d.height
            work += len(job.captures) * (pixels // 2 + d.height * 8) + d.line_timeout * 2
            work += int(d.frames * pixels / slowest) + d.frames * 4000
        return 4 * work + 100_000

    # apb

    def write(self, address, value, error=False):
        self.apb.append(f"{'WE' if error else 'W'} {address:03x} {value & 0xFFFFFFFF:08x}")

    def read(self, address, value, mask=0xFFFFFFFF):
        self.apb.append(f"R {address:03x} {value & mask:08x} {mask:08x}")

    def poll(self, address, mask, value):
        self.apb.append(f"POLL {address:03x} {mask:08x} {value:08x} {self.max_cycles}")

    # timeline steps

    def push(self, step):
        job = self.jobs[step["push"]]
        desc = job.desc.copy()
        apply_fields(desc, step.get("set", {}))
        outcome = self.model.push(desc)
        if "code" in step and step["code"] != outcome.code:
            raise ValueError(f"push of job {job.index} gives code {outcome.code}, "
                             f"case expects {step['code']}")
        if self.held_stream is not None:
            self.model.stream(self.held_stream)
            self.held_stream = None
        r = self.regs
        self.apb.append(f"# push job {job.index} id {desc.job_id:04x}")
        for address, value in desc.register_writes(r):
            self.write(address, value)
        self.write(r.CTRL, r.CTRL_PUSH, error=outcome.code != model.PUSH_OK)
        for sub in step.get("then", []):
            self.after_push(sub, desc)
        self.read(r.PUSH_RESULT, outcome.code, 0xF)
        if outcome.code != model.PUSH_OK:
            self.read(r.IRQ_STATUS, r.IRQ_PUSH_REFUSED, r.IRQ_PUSH_REFUSED)
            self.write(r.IRQ_STATUS, r.IRQ_PUSH_REFUSED)
        else:
            self.accepted_jobs.append(job)
            self.tags.append((outcome.desc, outcome.tag))

    # With a descriptor to compare against, the registers that change are written first.
    def stage(self, index, order="forward", against=None):
        job = self.jobs[index]
        self.apb.append(f"# stage job {job.index} id {job.desc.job_id:04x}")
        writes = job.desc.register_writes(self.regs)
        if order == "reverse":
            writes = writes[::-1]
        elif order == "shuffle":
            writes = [writes[n] for n in self.rng.permutation(len(writes))]
        if against is not None:
            before = dict(against.register_writes(self.regs))
            writes.sort(key=lambda write: before.get(write[0]) == write[1])
        for address, value in writes:
            self.write(address, value)
        return job

    # Accesses that follow a push's CTRL write at once, ahead of its result readback.
    def after_push(self, sub, pushed):
        if "curve_until" in sub:
            self.curve_until(sub)
        elif "stage" in sub:
            self.stage(sub["stage"], sub.get("order", "forward"), pushed)
        elif "delay" in sub:
            self.apb.append(f"DELAY {sub['delay']}")
        else:
            raise KeyError(f"unknown step after a push {sub}")

    # A push that lands while the halt drains, with the descriptor staged beforehand.
    def push_while_draining(self, index):
        r = self.regs
        outcome = self.model.push(self.jobs[index].desc.copy())
        if outcome.code != model.PUSH_HALTED:
            raise ValueError(f"a push during a halt gives code {outcome.code}")
        self.write(r.CTRL, r.CTRL_PUSH, error=True)
        self.read(r.PUSH_RESULT, model.PUSH_HALTED, 0xF)
        self.read(r.STATUS, r.STATUS_HALTED | r.STATUS_DRAINING,
                  r.STATUS_HALTED | r.STATUS_DRAINING | r.STATUS_QUEUE_COUNT_MASK)
        self.read(r.IRQ_STATUS, r.IRQ_PUSH_REFUSED, r.IRQ_PUSH_REFUSED)
        self.write(r.IRQ_STATUS, r.IRQ_PUSH_REFUSED)

    def halt_finished(self, cause):
        r = self.regs
        idle = r.STATUS_QUEUE_COUNT_MASK | r.STATUS_INGEST_BUSY | r.STATUS_MERGE_BUSY \
            | r.STATUS_HALTED | r.STATUS_DRAINING
        self.apb.append(f"HALT_WAIT {self.max_cycles}")
        self.read(r.IRQ_STATUS, cause, r.IRQ_AXI_ERROR | r.IRQ_ABORTED)
        self.read(r.STATUS, r.STATUS_HALTED, idle)
        if cause == r.IRQ_AXI_ERROR:
            self.apb.append("CHECK_ERR")
            self.apb.append("CHECK_AXI_ERRORS")
        self.apb.append(f"DELAY {HALT_SETTLE}")
        self.read(r.STATUS, r.STATUS_HALTED, idle)
        self.halt_causes |= cause

    def stream(self, step):
        writer = StreamWriter(self.rng, step.get("junk", self.case.get("junk_bits", False)),
                              step.get("beat_gap_pct", self.case.get("beat_gap_pct", 0)))
        writer.gap(step.get("lead_gap", LEAD_GAP))
        pushes = []
        for n, item in enumerate(step["stream"]):
            if "gap" in item:
                writer.gap(item["gap"])
                continue
            if "push" in item:
                pushes.append((len(writer.items), item))
                continue
            if "junk_lines" in item:
                width = self.jobs[0].desc.width
                for _ in range(item["junk_lines"]):
                    writer.beats(self.rng.integers(0, 4096, width), None, True)
                continue
            job = self.jobs[item["job"]]
            capture = item["capture"]
            exposure = item.get("exp", job.captures[capture].exp_index)
            if n:
                writer.gap(item.get("frame_gap", FRAME_GAP))
            writer.frame(job.raw[capture], exposure, item.get("faults", []),
                         item.get("line_gap", self.case.get("line_gap", 0)))
        index = len(self.streams)
        self.streams.append(writer)

        # the model takes a held stream as following the next push
        if "on_ingest_start" in step:
            if step.get("wait", True) or pushes or self.held_stream is not None:
                raise ValueError("a stream held for an ingest start neither waits nor pushes")
            self.held_stream = writer.items
            self.starts_streamed += start_beats(writer.items)
            self.apb.append(f"STREAM_ON_START {step['on_ingest_start']} {index}")
            return

        # A push inside the stream lands while the block holds off the frame that follows,
        # which the case arranges by padding a short frame, so the model can place the push.
        self.apb.append(f"STREAM {index}")
        played = 0
        for position, item in pushes:
            self.model.stream(writer.items[played:position])
            self.starts_streamed += start_beats(writer.items[played:position])
            self.apb.append(f"WAIT_STREAM_HELD {self.starts_streamed + 1} {self.max_cycles}")
            self.push(item)
            self.apb.append("CHECK_STREAM_HELD")
            played = position
        self.model.stream(writer.items[played:])
        self.starts_streamed += start_beats(writer.items[played:])
        if step.get("wait", True):
            self.apb.append("STREAM_WAIT")

    def last_done(self, result):
        r = self.regs
        flags = (r.LAST_DONE_FRAME_ERROR if result.frame_error else 0) | \
            (r.LAST_DONE_SEQUENCE_ERROR if result.sequence_error else 0)
        return result.desc.job_id | flags

    def wait_done(self, count):
        r = self.regs
        self.model.wait_done(count)
        self.poll(r.JOBS_DONE, 0xFFFFFFFF, count)
        self.read(r.LAST_DONE, self.last_done(self.model.results[-1]), 0x3FFFF)

    # STATUS while the frames of the only job in the block stream, and in the cycle after their
    # last beat, when the ingest stage has let the job go and its merge cannot have started.
    def last_beat_status(self):
        r = self.regs
        ingest = self.model.ingest
        if self.model.queue_count() != 1 or len(ingest.done) != 1 or ingest.job is not None:
            raise ValueError("last_beat_status needs one job in the block, with every frame in "
                             "the stream just started")
        beats = sum(len(item.tdata) for item in self.streams[-1].items
                    if isinstance(item, model.Beats))
        if beats < LAST_BEAT_LEAD:
            raise ValueError(f"last_beat_status needs a stream of {LAST_BEAT_LEAD} beats or more")
        mask = r.STATUS_QUEUE_COUNT_MASK | r.STATUS_INGEST_BUSY | r.STATUS_MERGE_BUSY \
            | r.STATUS_HALTED | r.STATUS_DRAINING
        count = self.model.queue_count()
        self.read(r.STATUS, count | r.STATUS_INGEST_BUSY, mask)
        self.apb.append(f"READ_AFTER_LAST_BEAT {r.STATUS:03x} {count:08x} {mask:08x} "
                        f"{self.max_cycles}")

    # The completion of the only job in the block, with JOB_DONE enabled besides the halt causes,
    # so that the next rise of irq_o is the completion. Every register of the completion is read
    # around the job's last write response, and the named one twice.
    def done_watch(self, step):
        r = self.regs
        if self.model.halted or self.model.queue_count() != 1 or len(self.model.ingest.done) != 1:
            raise ValueError("done_watch needs one job in the block, with every frame streamed")
        count = self.model.completed
        previous = self.last_done(self.model.results[-1]) if count else 0
        self.model.wait_done(count + 1)
        done = self.last_done(self.model.results[-1])
        busy = r.STATUS_QUEUE_COUNT_MASK | r.STATUS_INGEST_BUSY | r.STATUS_MERGE_BUSY \
            | r.STATUS_HALTED | r.STATUS_DRAINING
        causes = r.IRQ_JOB_DONE | r.IRQ_INGEST_DONE

        self.apb.append(f"# completion of job id {self.model.results[-1].desc.job_id:04x}")
        self.read(r.IRQ_STATUS, 0, r.IRQ_JOB_DONE)
        self.write(r.IRQ_ENABLE, r.IRQ_JOB_DONE | r.IRQ_AXI_ERROR | r.IRQ_ABORTED)
        for address, mask, before, after in (
                (r.STATUS, busy, 1 | r.STATUS_MERGE_BUSY, 0),
                (r.JOBS_DONE, 0xFFFFFFFF, count, count + 1),
                (r.LAST_DONE, 0x3FFFF, previous, done),
                (r.IRQ_STATUS, r.IRQ_JOB_DONE, 0, r.IRQ_JOB_DONE)):
            self.apb.append(f"DONE_READ {address:03x} {mask:08x} {before:08x} {after:08x}")
        self.apb.append(f"DONE_WATCH {r[step['done_watch']]:03x} {step.get('offset', 1)} "
                        f"{self.max_cycles}")
        self.write(r.IRQ_STATUS, causes)
        self.read(r.IRQ_STATUS, 0, causes)
        self.enable_halt_irq()
        self.done_cleared_at = self.model.completed

    # With check_done the completion causes are cleared just before the abort, so that a halted
    # job which raised either of them, or moved a completion register, is seen.
    def abort(self, step):
        r = self.regs
        if "push_during" in step:
            self.stage(step["push_during"])
        if step.get("check_done"):
            self.write(r.IRQ_STATUS, r.IRQ_JOB_DONE | r.IRQ_INGEST_DONE)
            self.done_cleared_at = self.model.completed
        self.model.abort()
        self.write(r.CTRL, r.CTRL_ABORT)
        self.read(r.STATUS, r.STATUS_HALTED, r.STATUS_HALTED | r.STATUS_QUEUE_COUNT_MASK)
        if "curve_during" in step:
            self.curve(step["curve_during"])
        if "push_during" in step:
            self.push_while_draining(step["push_during"])
        self.halt_finished(r.IRQ_ABORTED)
        if step.get("check_done"):
            self.check_completions()

    # The model counts a job as ingested once its last frame is in, which holds only when the
    # write responses of that frame have had time to return before the check.
    def check_completions(self):
        r = self.regs
        self.read(r.IRQ_STATUS, 0, r.IRQ_JOB_DONE | r.IRQ_INGEST_DONE)
        self.read(r.JOBS_DONE, self.model.completed)
        if self.model.results:
            self.read(r.LAST_DONE, self.last_done(self.model.results[-1]), 0x3FFFF)
        self.read(r.LAST_INGESTED, self.model.ingest.last_ingested, 0xFFFF)

    def error_halt(self, step):
        r = self.regs
        if "push_during" in step:
            self.stage(step["push_during"])
        self.poll(r.STATUS, r.STATUS_HALTED, r.STATUS_HALTED)
        self.model.halt()
        if step.get("abort_during"):
            self.write(r.CTRL, r.CTRL_ABORT)
        self.read(r.STATUS, r.STATUS_HALTED, r.STATUS_HALTED | r.STATUS_QUEUE_COUNT_MASK)
        if "push_during" in step:
            self.push_while_draining(step["push_during"])
        self.halt_finished(r.IRQ_AXI_ERROR)

    # curve banks

    def curve_points(self, spec):
        if spec == "identity":
            return [min(64 * i, model.CURVE_MAX) for i in range(model.CURVE_POINTS)]
        if spec == "random":
            points = self.rng.integers(0, model.CURVE_MAX + 1, model.CURVE_POINTS)
            points[:2] = [model.CURVE_MAX, 0]
            points[-2:] = [0, model.CURVE_MAX]
            return points.tolist()
        if len(spec) != model.CURVE_POINTS:
            raise ValueError(f"a curve has {model.CURVE_POINTS} points")
        return [number(p) for p in spec]

    def curve_access(self, bank, word, value, expect):
        r = self.regs
        if self.model.curve_bank_settling(bank):
            raise ValueError(f"bank {bank} is written while a job using it may complete; "
                             f"wait for the job first")
        accepted = self.model.curve_write(bank, word, value)
        if expect is not None and expect != ("ok" if accepted else "refused"):
            raise ValueError(f"write to bank {bank} word {word} is "
                             f"{'accepted' if accepted else 'refused'}, case expects {expect}")
        self.write(r.CURVE_WORD(bank, word), value, error=not accepted)
        return accepted

    # Junk in the unlisted bits and in the missing odd point of word 128 must be dropped.
    def curve(self, step):
        bank = step["curve"]
        points = self.curve_points(step.get("points", "identity"))
        self.apb.append(f"# curve bank {bank}")
        for word in range(model.CURVE_WORDS):
            even = points[2 * word]
            odd = points[2 * word + 1] if 2 * word + 1 < model.CURVE_POINTS else \
                int(self.rng.integers(0, 1 << 14))
            junk = int(self.rng.integers(0, 4)) << 14 | int(self.rng.integers(0, 4)) << 30
            self.curve_access(bank, word, even | odd << 16 | junk, step.get("expect"))
        if step.get("readback", True):
            for word in range(model.CURVE_WORDS):
                self.read(self.regs.CURVE_WORD(bank, word), self.model.curve_read(bank, word))

    # Writes to a held bank, repeated across a stage start. Each is refused, so the model's bank
    # does not change. The settling rule of curve_access is not applied: the writes stop a few
    # accesses after the named start, long before a job that has just started its merge completes.
    def curve_until(self, step):
        bank, word, value = (number(v) for v in step["curve_until"])
        if not self.model.curve_bank_busy(bank):
            raise ValueError(f"bank {bank} is named by no queued job")
        address = self.regs.CURVE_WORD(bank, word)
        self.apb.append(f"WE_UNTIL {step['at']} {step['count']} {address:03x} "
                        f"{value & 0xFFFFFFFF:08x} {self.max_cycles}")

    def curve_read(self, bank):
        for word in range(model.CURVE_WORDS):
            self.read(self.regs.CURVE_WORD(bank, word), self.model.curve_read(bank, word))

    def curve_word(self, step):
        bank, word, value = (number(v) for v in step["curve_word"])
        self.curve_access(bank, word, value, step.get("expect"))
        if word < model.CURVE_WORDS:
            self.read(self.regs.CURVE_WORD(bank, word), self.model.curve_read(bank, word))

    # A job's frames streamed with tvalid high throughout while AW and W are held low, so that
    # the ingress write buffer fills and holds off a beat of the named frame. The abort then
    # lands on that held beat, and s_axis_tready_o is watched from the cycle after its access
    # cycle until ABORTED is cleared. The writes stay held for part of the halt, so its drain
    # goes on, and the rest of the stream is played before the cause is cleared, so every start
    # of frame after the abort comes while halted and is dropped with no job to take it.
    def ready_halt(self, step):
        r = self.regs
        job = self.jobs[step["ready_halt"]]
        frame = step.get("frame", 0)
        hold = step.get("hold", READY_HOLD)
        if not 0 <= frame < len(job.captures):
            raise ValueError(f"ready_halt frame {frame} is not streamed")
        self.push({"push": job.index, "code": model.PUSH_OK})

        writer = StreamWriter(self.rng, self.case.get("junk_bits", False))
        cut = None
        for capture in range(len(job.captures)):
            if capture == frame + 1:
                cut = len(writer.items)
            writer.frame(job.raw[capture], job.captures[capture].exp_index, [], 0)
        before = writer.items if cut is None else writer.items[:cut]
        after = [] if cut is None else writer.items[cut:]
        index = len(self.streams)
        self.streams.append(writer)

        self.apb.append(f"# ready through the abort of job {job.index} in frame {frame}")
        if not step.get("hold_after"):
            self.apb.append("HOLD_WRITES 1")
        self.apb.append(f"STREAM {index}")
        if step.get("hold_after"):
            self.apb.append(f"DELAY {step['hold_after']}")
            self.apb.append("HOLD_WRITES 1")
        beats = sum(len(item.tdata) for item in writer.items if isinstance(item, model.Beats))
        timeout = step.get("hold_after", 0) + beats + SWEEP_TIMEOUT
        self.apb.append(f"WAIT_STREAM_HELD {self.starts_streamed + frame + 1} {timeout}")
        self.starts_streamed += start_beats(writer.items)
        self.apb.append(f"READY_WATCH {step.get('min_held', READY_MIN_HELD)}")

        self.model.stream(before)
        self.model.abort()
        self.model.stream(after)
        self.write(r.CTRL, r.CTRL_ABORT)
        self.read(r.STATUS, r.STATUS_HALTED | r.STATUS_DRAINING,
                  r.STATUS_HALTED | r.STATUS_DRAINING | r.STATUS_QUEUE_COUNT_MASK)
        self.apb.append(f"DELAY {hold}")
        self.read(r.STATUS, r.STATUS_HALTED | r.STATUS_DRAINING,
                  r.STATUS_HALTED | r.STATUS_DRAINING | r.STATUS_QUEUE_COUNT_MASK)
        self.apb.append("HOLD_WRITES 0")
        self.halt_finished(r.IRQ_ABORTED)
        self.apb.append("STREAM_WAIT")
        self.read(r.STATUS, r.STATUS_HALTED, r.STATUS_HALTED | r.STATUS_DRAINING)
        self.clear_abort()

    def clear_abort(self):
        r = self.regs
        self.model.clear_halt()
        self.write(r.IRQ_STATUS, r.IRQ_ABORTED)
        self.read(r.STATUS, 0, r.STATUS_HALTED | r.STATUS_DRAINING)
        self.halt_causes &= ~r.IRQ_ABORTED

    def clear_error(self):
        r = self.regs
        self.model.clear_halt()
        self.write(r.IRQ_STATUS, r.IRQ_AXI_ERROR)
        self.read(r.STATUS, 0, r.STATUS_HALTED | r.STATUS_DRAINING)
        self.read(r.IRQ_STATUS, 0, r.IRQ_AXI_ERROR)
        self.read(r.ERR_INFO, 0)
        self.read(r.ERR_ADDR_LO, 0)
        self.read(r.ERR_ADDR_HI, 0)
        self.halt_causes &= ~r.IRQ_AXI_ERROR

    def enable_halt_irq(self):
        r = self.regs
        self.write(r.IRQ_ENABLE, r.IRQ_AXI_ERROR | r.IRQ_ABORTED)

    def reset(self, step):
        self.model.reset()
        self.resets += 1
        self.halt_causes = 0
        self.done_cleared_at = 0
        self.irq_base = None
        self.probe_strays = False
        self.apb.append(f"RESET {step['reset']}")
        self.enable_halt_irq()

    # One start-of-frame beat waits through the reset, so the block drops it as a frame.
    def reset_access(self, step):
        self.model.reset()
        self.resets += 1
        self.halt_causes = 0
        self.done_cleared_at = 0
        self.irq_base = None
        self.probe_strays = True
        writer = StreamWriter(self.rng, False)
        writer.items.append(model.Beats(np.array([RESET_PROBE_BEAT], np.uint32),
                                        np.array([1], np.uint8), np.array([1], np.uint8)))
        self.model.stream(writer.items)
        self.starts_streamed += 1
        index = len(self.streams)
        self.streams.append(writer)
        self.apb.append(f"RESET_ACCESS {step['reset_access']} {index}")
        self.apb.append("STREAM_WAIT")
        r = self.regs
        self.read(r.PROTO_ERRORS, 2)
        self.read(r.FRAMES_DROPPED, self.model.ingest.frames_dropped)
        causes = r.IRQ_PROTOCOL_ERROR | r.IRQ_FRAME_DROPPED
        self.read(r.IRQ_STATUS, causes, 0x1FF)
        self.enable_halt_irq()

    # One halt per offset of the step, each after a reset with every cause enabled. PROBE writes
    # what comes before the abort and the abort's own command, and tells the model of both.
    def sweep(self, step, label, probe):
        r = self.regs
        first, last = step["offsets"]
        every_cause = 0
        for cause in IRQ_CAUSES:
            every_cause |= r["IRQ_" + cause]
        for offset in range(first, last + 1):
            self.apb.append(f"# {label}+{offset}")
            self.reset({"reset": SWEEP_RESET})
            self.write(r.IRQ_ENABLE, every_cause)
            probe(offset)
            self.model.clear_halt()
            self.irq_base = self.event_counts()
            self.read(r.STATUS, 0, r.STATUS_QUEUE_COUNT_MASK | r.STATUS_INGEST_BUSY
                      | r.STATUS_MERGE_BUSY | r.STATUS_HALTED | r.STATUS_DRAINING)
            self.enable_halt_irq()

    # The step's job pushed and the frames streamed, then the step's waits, which place the abort
    # against the job's traffic.
    def sweep_job(self, step, frames, ingest_done, waits):
        r = self.regs
        job = self.jobs[step["job"]]
        self.push({"push": job.index, "code": model.PUSH_OK})
        self.stream({"stream": [dict(frame, job=job.index) for frame in frames]})
        if ingest_done:
            self.poll(r.IRQ_STATUS, r.IRQ_INGEST_DONE, r.IRQ_INGEST_DONE)
            self.write(r.IRQ_STATUS, r.IRQ_INGEST_DONE)
        for kind, count in step.get("waits", waits):
            command = {"reads": "WAIT_READS", "writes": "WAIT_WRITES"}[kind]
            self.apb.append(f"{command} {count} {self.max_cycles}")
        return job

    # One stray per halt, taken at the offset from the abort or from the halt's last outstanding
    # response. With a job, every frame of the job is ingested before the abort.
    def stray_sweep(self, step):
        r = self.regs
        channel = step["stray_sweep"]
        anchor = step.get("from", "abort")
        if channel not in ("R", "B") or anchor not in ("abort", "drain"):
            raise ValueError(f"bad stray sweep {step}")
        self.swept_strays = True

        def probe(offset):
            self.read(r.PROTO_ERRORS, 0)
            if "job" in step:
                job = self.jobs[step["job"]]
                self.sweep_job(step, [{"capture": c} for c in range(len(job.captures))], True,
                               [["reads", 1]])
                if step.get("delay"):
                    self.apb.append(f"DELAY {step['delay']}")
            self.model.abort()
            self.apb.append(f"STRAY_HALT {channel} {step.get('id', 0)} {anchor} {offset} "
                            f"{step.get('min_reads', 0)} {step.get('min_writes', 0)} "
                            f"{SWEEP_TIMEOUT}")

        self.sweep(step, f"stray {channel} at {anchor}", probe)

    # One start of frame per halt, taken at the offset from the abort's access cycle. With a job,
    # its frames before the halt are streamed, so that the halt hits its ingest. A beat taken in
    # the access cycle comes before the halt, and the model plays the frame on that side of it.
    def frame_sweep(self, step):
        r = self.regs
        name = step["frame_sweep"]

        def probe(offset):
            width = 64
            exposure = 0
            if "job" in step:
                frames = step.get("frames", [{"capture": 0}])
                job = self.sweep_job(step, frames, False, [])
                self.read(r.STATUS, self.model.queue_count() | r.STATUS_INGEST_BUSY,
                          r.STATUS_QUEUE_COUNT_MASK | r.STATUS_INGEST_BUSY | r.STATUS_HALTED)
                width = job.desc.width
                exposure = job.captures[len(frames) % len(job.captures)].exp_index
            self.read(r.FRAMES_DROPPED, self.model.ingest.frames_dropped)

            writer = StreamWriter(self.rng, False)
            writer.beats(self.rng.integers(0, 4096, width), exposure, True)
            index = len(self.streams)
            self.streams.append(writer)
            self.starts_streamed += 1
            ingest = self.model.ingest
            if offset == 0 and ingest.job is not None and ingest.job.receiving:
                raise ValueError("a start of frame inside a frame in the abort's access cycle "
                                 "is not modelled")
            before = ingest.frames_dropped
            if offset == 0:
                self.model.stream(writer.items)
            self.model.abort()
            if offset != 0:
                self.model.stream(writer.items)
            expected = self.model.ingest.frames_dropped - before
            self.apb.append(f"FRAME_HALT {name} {offset} {index} {expected} "
                            f"{step.get('min_writes', 0)} {SWEEP_TIMEOUT}")

        self.sweep(step, f"{name} start of frame at abort", probe)

    def default_timeline(self):
        steps = [{"push": n} for n in range(len(self.jobs))]
        items = [{"job": job.index, "capture": c} for job in self.jobs
                 for c in range(len(job.captures))]
        steps.append({"stream": items})
        steps.append({"wait_done": len(self.jobs)})
        return steps

    def run_timeline(self):
        r = self.regs
        self.read(r.ID, r.ID_VALUE)
        self.read(r.VERSION, r.VERSION_VALUE)
        self.enable_halt_irq()
        for step in self.case.get("timeline") or self.default_timeline():
            if "stray_sweep" in step:
                self.stray_sweep(step)
            elif "frame_sweep" in step:
                self.frame_sweep(step)
            elif "ready_halt" in step:
                self.ready_halt(step)
            elif "push" in step:
                self.push(step)
            elif "stream" in step:
                self.stream(step)
            elif "wait_done" in step:
                self.wait_done(step["wait_done"])
            elif "abort" in step:
                self.abort(step)
            elif "error_halt" in step:
                self.error_halt(step)
            elif "clear_abort" in step:
                self.clear_abort()
            elif "clear_error" in step:
                self.clear_error()
            elif "wait_reads" in step:
                self.apb.append(f"WAIT_READS {step['wait_reads']} {self.max_cycles}")
            elif "wait_owed" in step:
                self.apb.append(f"WAIT_OWED {step['wait_owed']} {self.max_cycles}")
            elif "reset_access" in step:
                self.reset_access(step)
            elif "reset" in step:
                self.reset(step)
            elif "delay" in step:
                self.apb.append(f"DELAY {step['delay']}")
            elif "check_queue" in step:
                self.read(r.STATUS, self.model.queue_count(), r.STATUS_QUEUE_COUNT_MASK)
            elif "write_latency" in step:
                self.apb.append(f"WRITE_LATENCY {step['write_latency']}")
            elif "last_beat_status" in step:
                self.last_beat_status()
            elif "done_watch" in step:
                self.done_watch(step)
            elif "mark" in step:
                self.apb.append(f"MARK {step['mark']}")
            elif "curve" in step:
                self.curve(step)
            elif "curve_word" in step:
                self.curve_word(step)
            elif "curve_until" in step:
                self.curve_until(step)
            elif "curve_read" in step:
                self.curve_read(step["curve_read"])
            elif "stream_wait" in step:
                self.apb.append("STREAM_WAIT")
            elif "irq_check" in step:
                self.irq_check()
            else:
                raise KeyError(f"unknown step {step}")

        if self.held_stream is not None:
            raise ValueError("a stream held for an ingest start has no push after it")
        accepted = len(self.model.accepted)
        if len(self.model.results) + len(self.model.dropped) != accepted:
            raise ValueError("every accepted job must be waited for or halted in the timeline")
        self.final_checks()
        self.apb.append("END")

    def event_counts(self):
        ingest = self.model.ingest
        return {"completed": self.model.completed, "dropped": len(self.model.dropped),
                "frame_errors": ingest.frame_errors, "seq_errors": ingest.seq_errors,
                "frames_dropped": ingest.frames_dropped}

    # Causes raised since the last irq_check, or since reset. A job dropped by a halt may or may
    # not have finished its ingest, so INGEST_DONE is left out unless a job completed.
    def expected_causes(self):
        r = self.regs
        config = self.case.get("config", {})
        strays = bool(config.get("strays")) or self.probe_strays
        now = self.event_counts()
        base = self.irq_base or dict.fromkeys(now, 0)
        causes = self.halt_causes
        mask = 0x1FF & ~r.IRQ_PUSH_REFUSED
        if strays:
            causes |= r.IRQ_PROTOCOL_ERROR
            if (self.resets and config.get("strays")) or self.irq_base is not None:
                mask &= ~r.IRQ_PROTOCOL_ERROR
        if now["completed"] > max(base["completed"], self.done_cleared_at):
            causes |= r.IRQ_JOB_DONE | r.IRQ_INGEST_DONE
        elif self.irq_base is not None and now["dropped"] > base["dropped"]:
            mask &= ~r.IRQ_INGEST_DONE
        if now["frame_errors"] > base["frame_errors"]:
            causes |= r.IRQ_FRAME_ERROR
        if now["seq_errors"] > base["seq_errors"]:
            causes |= r.IRQ_SEQUENCE_ERROR
        if now["frames_dropped"] > base["frames_dropped"]:
            causes |= r.IRQ_FRAME_DROPPED
        return causes, mask

    # With no job in the block, irq_o must follow the expected causes once they are enabled.
    # They are then cleared, so the next check sees only new ones. A stray response can come
    # at any time, so its cause is neither checked nor cleared here.
    def irq_check(self):
        r = self.regs
        if self.model.queue_count() or self.halt_causes:
            raise ValueError("irq_check needs an empty queue and no halt")
        causes, mask = self.expected_causes()
        self.apb.append("# interrupt causes")
        if causes:
            self.write(r.IRQ_ENABLE, causes)
            self.apb.append("WAIT_IRQ 4")
        self.read(r.IRQ_STATUS, causes, mask)
        self.write(r.IRQ_STATUS, mask)
        self.read(r.IRQ_STATUS, 0, mask)
        self.enable_halt_irq()
        self.irq_base = self.event_counts()

    def final_checks(self):
        r = self.regs
        config = self.case.get("config", {})
        ingest = self.model.ingest
        results = self.model.results
        completed = self.model.completed
        strays = bool(config.get("strays")) or self.probe_strays
        self.read(r.JOBS_DONE, completed)
        self.read(r.FRAMES_DROPPED, ingest.frames_dropped)
        self.read(r.SEQ_ERRORS, ingest.seq_errors)
        self.read(r.FRAME_ERRORS, ingest.frame_errors)
        if config.get("errors") or config.get("errors_at") or config.get("errors_full"):
            self.apb.append("CHECK_AXI_ERRORS")
        else:
            self.read(r.AXI_ERRORS, 0)
        if not strays and not self.swept_strays:
            self.read(r.PROTO_ERRORS, 0)
        if completed:
            self.read(r.LAST_INGESTED, results[-1].desc.job_id, 0xFFFF)
        halted = r.STATUS_HALTED if self.model.halted else 0
        self.read(r.STATUS, halted, r.STATUS_QUEUE_COUNT_MASK | r.STATUS_INGEST_BUSY
                  | r.STATUS_MERGE_BUSY | r.STATUS_HALTED | r.STATUS_DRAINING)

        self.read(r.IRQ_STATUS, *self.expected_causes())

    # files

    def config_text(self):
        config = self.case.get("config", {})
        values = {
            "seed": self.seed,
            "rd_latency": config.get("rd_latency", 80),
            "wr_latency": config.get("wr_latency", 80),
            "reorder": config.get("reorder", 1),
            "ar_ready_pct": config.get("ar_ready_pct", int(self.rng.integers(60, 101))),
            "aw_ready_pct": config.get("aw_ready_pct", int(self.rng.integers(60, 101))),
            "w_ready_pct": config.get("w_ready_pct", int(self.rng.integers(60, 101))),
            "max_cycles": self.max_cycles,
        }
        if config.get("pair_errors"):
            values["pair_errors"] = 1
        lines = [f"{key} {value}" for key, value in values.items()]
        for channel, burst, resp in config.get("errors", []):
            lines.append(f"error {channel} {burst} {resp}")
        for channel, burst, resp in config.get("errors_full", []):
            lines.append(f"error_full {channel} {burst} {resp}")
        for channel, where, resp in config.get("errors_at", []):
            desc = self.jobs[where["job"]].desc if isinstance(where, dict) else None
            lines.append(f"error_at {channel} {buffer_address(desc, where)} {resp}")
        for channel, ident, cycle in config.get("strays", []):
            lines.append(f"stray {channel} {ident} {cycle}")
        for desc, tag in self.tags:
            for kind, (base, size) in buffers(desc).items():
                read_client, write_client = BUFFER_CLIENTS[kind]
                lines.append(f"region {base} {size} {desc.job_id} {tag} {read_client} "
                             f"{write_client}")
            # the estimator reads the pyramid, and the testbench takes the last region that holds
            # an address
            if model.writes_pyramid(desc):
                lay = model.layout(desc.width, desc.height, True)
                for f in range(desc.frames):
                    lines.append(f"region {desc.in_base + f * desc.frame_pitch + lay.o1} "
                                 f"{lay.region - lay.o1} {desc.job_id} {tag} "
                                 f"{PYRAMID_CLIENTS[0]} {PYRAMID_CLIENTS[1]}")
        for base, size in self.unchecked_ranges():
            lines.append(f"unchecked {base} {size}")
        if self.case.get("dump_out", True):
            for n, result in enumerate(self.model.results):
                d = result.desc
                # the dump reads 32-bit pixels, so curve jobs are checked by their bytes only
                if not d.curve:
                    lines.append(f"dump_out {n} {d.out_base} {d.width} {d.height} "
                                 f"{d.out_stride}")
        return "\n".join(lines) + "\n"

    # Bytes of a halted job are undefined, so its buffers are left out of the written-bytes check.
    def unchecked_ranges(self):
        ranges = [span for desc in self.model.dropped for span in buffers(desc).values()]
        for entry in self.case.get("unchecked", []):
            if isinstance(entry, dict):
                ranges.extend(buffers(self.jobs[entry["job"]].desc).values())
            else:
                ranges.append((number(entry[0]), number(entry[1])))
        return ranges

    def expect_text(self):
        lines = [f"# {self.model.memory.byte_count()} bytes"]
        lines.extend(f"{address:010x} {data.hex()}" for address, data in self.model.memory.runs())
        return "\n".join(lines) + "\n"

    def ideal_bytes(self, desc):
        lay = model.layout(desc.width, desc.height, model.writes_pyramid(desc))
        raw = desc.frames * (3 * desc.width // 2) * desc.height
        levels = 0
        if model.writes_pyramid(desc):
            levels = desc.frames * 2 * (lay.w1 * lay.h1 + lay.w2 * lay.h2 + lay.w3 * lay.h3)
        cols, rows = model.tile_grid(desc)
        stats = 32 * cols * rows if desc.stats else 0
        pixel_bytes = 2 if desc.curve else 4
        level_reads = levels if desc.align else 0
        return 2 * raw + levels + level_reads + pixel_bytes * desc.width * desc.height + stats

    def metadata(self):
        arrays = {}
        jobs = []
        for n, result in enumerate(self.model.results):
            d = result.desc
            merged = result.merge
            arrays[f"out_{n}"] = result.image
            arrays[f"merged_{n}"] = merged.output
            arrays[f"float_{n}"] = tcn_float.float_merge(d, result.stored, merged.weights,
                                                         merged.fallback, result.vectors)
            requirement, owners, outputs = tcn_float.requirement_ties(d, result.stored,
                                                                      result.vectors)
            arrays[f"requirement_{n}"] = requirement
            arrays[f"tie_pixels_{n}"] = owners
            arrays[f"tie_outputs_{n}"] = outputs
            reference = result.stored[d.ref_index]
            arrays[f"ref_stored_{n}"] = reference
            job = next(j for j in self.accepted_jobs if j.desc.job_id == d.job_id)
            if d.ref_index < len(job.signals):
                truth = 16.0 * job.signals[d.ref_index] * d.frame[d.ref_index].gain / 256.0
                arrays[f"truth_{n}"] = np.clip(truth, 0, model.OUT_MAX)
            arrays[f"records_{n}"] = result.records
            vector_check = self.case.get("checks", {}).get("vectors")
            if d.align and vector_check and len(job.captures) == d.frames:
                truth, mask = tcn_align.true_vectors(d, job.captures, job.signals,
                                                     vector_check.get("min_texture", 40))
                arrays[f"vec_truth_{n}"] = truth
                arrays[f"vec_mask_{n}"] = mask
            jobs.append({
                "job_id": d.job_id,
                "frames": d.frames,
                "width": d.width,
                "height": d.height,
                "ref_index": d.ref_index,
                "ref_gain": d.frame[d.ref_index].gain,
                "pedestal": d.pedestal,
                "clip": d.clip,
                "out_base": d.out_base,
                "out_stride": d.out_stride,
                "ideal_bytes": self.ideal_bytes(d),
            })
        meta = {
            "name": self.case.get("name", self.outdir.name),
            "jobs": jobs,
            "checks": self.case.get("checks", {}),
            "expected_bytes": self.model.memory.byte_count(),
            "arrays": "case_meta.npz",
        }
        return meta, arrays

    def build(self):
        self.run_timeline()
        self.outdir.mkdir(parents=True, exist_ok=True)
        (self.outdir / "apb.txt").write_text("\n".join(self.apb) + "\n")
        for n, writer in enumerate(self.streams):
            (self.outdir / f"stream_{n}.txt").write_text(writer.text())
        (self.outdir / "config.txt").write_text(self.config_text())
        (self.outdir / "expect.txt").write_text(self.expect_text())
        meta, arrays = self.metadata()
        np.savez_compressed(self.outdir / "case_meta.npz", **arrays)
        (self.outdir / "case_meta.json").write_text(json.dumps(meta, indent=2) + "\n")
        return meta


def main():
    parser = argparse.ArgumentParser(description="build a top-level case")
    parser.add_argument("case")
    parser.add_argument("outdir")
    args = parser.parse_args()
    case = json.loads(Path(args.case).read_text())
    case.setdefault("name", Path(args.case).stem)
    meta = CaseBuilder(case, args.outdir).build()
    print(f"{meta['name']}: {len(meta['jobs'])} jobs, {meta['expected_bytes']} bytes expected")


if __name__ == "__main__":
    main()
