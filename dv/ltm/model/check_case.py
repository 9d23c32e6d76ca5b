#!/usr/bin/env python3
import argparse
import json
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import tcn_ltm_fixed as fixed  # noqa: E402
import tcn_ltm_float as flt  # noqa: E402
import tcn_ltm_model as model  # noqa: E402
import tcn_ltm_regs as regs  # noqa: E402

# far windows of the tone figures, in quads
FAR_GAP = 128
FAR_MARGIN = 8

# relative error of the interpolated exp2 mantissa, with margin
MANTISSA_TOLERANCE = 1e-4

# a sweep of stray probes over a halt runs at least this many cycles past the rise of irq_o
PROBE_BEYOND = 8
PROBE_KEYS = ("channel", "anchor", "offset", "anchor_cycle", "taken", "halt", "counted", "sent")


def read_results(path):
    results = {}
    for line in path.read_text().splitlines():
        parts = line.split()
        if len(parts) < 2 or line.startswith("#"):
            continue
        key, value = parts[0], parts[1]
        results[key] = int(value) if value.lstrip("-").isdigit() else value
    return results


def read_dump(path):
    return np.frombuffer(bytes.fromhex("".join(path.read_text().split())), dtype=np.uint8)


def dump_rows(data, plane, dtype):
    rows = [data[y * plane.stride:y * plane.stride + plane.row_bytes] for y in range(plane.rows)]
    return np.stack(rows).view(dtype)


@dataclass
class Event:
    kind: str
    cycle: int
    address: int = 0
    length: int = 0
    ident: int = 0
    resp: int = 0


def read_axi_log(path):
    events = []
    for line in path.read_text().splitlines():
        parts = line.split()
        if not parts or parts[0].startswith("#"):
            continue
        if parts[0] in ("AR", "AW"):
            events.append(Event(parts[0], int(parts[1]), int(parts[2], 16), int(parts[3]),
                                int(parts[4]) if len(parts) > 4 else 0))
        elif parts[0] in ("RL", "B"):
            events.append(Event(parts[0], int(parts[1]), ident=int(parts[2]),
                                resp=int(parts[3])))
        else:
            raise ValueError(f"axi_log.txt: unknown line {line}")
    return events


def make_plane(entry):
    return model.Plane(entry["name"], entry["base"], entry["stride"], entry["row_bytes"],
                       entry["rows"], entry["chunked"], entry["chunk_beats"])


# AXI traffic of one pass of one job

@dataclass
class Window:
    job: int
    name: str
    kind: int
    reads: list
    writes: list
    ideal_bytes: int
    start: int = None
    end: int = None
    ar: int = 0
    aw: int = 0
    b: int = 0
    read_bytes: int = 0
    write_bytes: int = 0
    reads_outside: int = 0
    writes_outside: int = 0
    writes_repeated: int = 0
    read_order: int = 0
    write_order: int = 0
    needed: set = field(default_factory=set)
    covered: set = field(default_factory=set)
    read_seen: dict = field(default_factory=dict)
    last_key: dict = field(default_factory=dict)

    def __post_init__(self):
        for plane in self.writes:
            self.needed.update(plane.beats().tolist())

    @property
    def complete(self):
        return self.aw > 0 and self.b == self.aw and len(self.covered) == len(self.needed)

    @property
    def full_resolution(self):
        return self.kind != regs.PASS_RECON

    # the burst's plane and the order keys of its first and last beat
    def place(self, planes, first, last):
        for plane in planes:
            start = plane.locate(first)
            if start is not None:
                return plane, start, plane.locate(last)
        return None, None, None

    def add(self, event):
        if self.start is None:
            self.start = event.cycle
        first = event.address // model.BEAT_BYTES
        beats = range(first, first + event.length + 1)
        size = (event.length + 1) * model.BEAT_BYTES
        planes = self.reads if event.kind == "AR" else self.writes
        plane, start, stop = self.place(planes, first, first + event.length)
        contiguous = plane is not None and stop is not None and stop - start == event.length
        if event.kind == "AR":
            self.ar += 1
            self.read_bytes += size
            if not contiguous:
                self.reads_outside += 1
                return
            if start <= self.last_key.get(plane.name, -1):
                self.read_order += 1
            self.last_key[plane.name] = stop
            self.read_seen.setdefault(plane.name, set()).update(beats)
        else:
            self.aw += 1
            self.write_bytes += size
            if not contiguous:
                self.writes_outside += 1
            elif start <= self.last_key.get(plane.name, -1):
                self.write_order += 1
            if contiguous:
                self.last_key[plane.name] = stop
            for beat in beats:
                if beat not in self.needed:
                    continue
                if beat in self.covered:
                    self.writes_repeated += 1
                else:
                    self.covered.add(beat)

    def reads_missing(self):
        missing = 0
        for plane in self.reads:
            seen = self.read_seen.get(plane.name, set())
            missing += len(set(plane.beats().tolist()) - seen)
        return missing


# A pass ends with the B response that completes its writes, and the fence holds every request
# of the next pass until then, so the log splits at that point.
def split_passes(events, windows):
    index = 0
    extra = 0
    for event in events:
        if event.kind in ("AR", "AW"):
            while index < len(windows) and windows[index].complete:
                index += 1
            if index == len(windows):
                extra += 1
                continue
            windows[index].add(event)
        elif event.kind == "B":
            if index < len(windows):
                windows[index].b += 1
                windows[index].end = event.cycle
            else:
                extra += 1
    return extra


# Traffic of a job that a halt or reset cut short runs from the completion of the jobs before it
# to the end of the halt or the start of the reset. It is set aside before the passes are split.
def cut_short_spans(meta, results, windows):
    spans = []
    for entry in meta.get("interrupted", []):
        key = f"halt_{entry['halt']}_end" if "halt" in entry else f"reset_{entry['reset']}_start"
        first = next((i for i, w in enumerate(windows) if w.job >= entry["after"]), len(windows))
        spans.append((first, results.get(key), entry))
    return spans


def split_passes_cut_short(events, windows, spans):
    taken = [[] for _ in spans]
    kept = []
    index = 0
    extra = 0
    for event in events:
        owner = None
        for k, (first, end, _) in enumerate(spans):
            if end is not None and event.cycle <= end \
                    and all(w.complete for w in windows[:first]):
                owner = k
                break
        if owner is not None:
            taken[owner].append(event)
            continue
        kept.append(event)
        if event.kind in ("AR", "AW"):
            while index < len(windows) and windows[index].complete:
                index += 1
            if index == len(windows):
                extra += 1
                continue
            windows[index].add(event)
        elif event.kind == "B":
            if index < len(windows):
                windows[index].b += 1
                windows[index].end = event.cycle
            else:
                extra += 1
    return extra, taken


def job_windows(meta):
    windows = []
    for n, job in enumerate(meta["jobs"]):
        for step in job["passes"]:
            windows.append(Window(n, step["name"], step["kind"],
                                  [make_plane(p) for p in step["reads"]],
                                  [make_plane(p) for p in step["writes"]], step["ideal_bytes"]))
    return windows


# figures of the edge scene, as the specification defines them

def output_levels(out, desc):
    weights = {"r": desc["weight_r"], "gr": desc["weight_gr"], "gb": desc["weight_gb"],
               "b": desc["weight_b"]}
    total = np.zeros((out.shape[0] // 2, out.shape[1] // 2))
    for c in range(4):
        y, x = divmod(c, 2)
        name = fixed.BAYER_COLORS[desc["bayer"]][c]
        total += weights[name] * (out[y::2, x::2].astype(np.float64) - desc["p_out"])
    return np.log2(np.maximum(total, 1.0) / 256.0)


def edge_figures(out, desc, edge):
    level = output_levels(out, desc)
    rows, cols = level.shape
    profile = level.mean(axis=0)
    x = np.arange(cols)
    bright_far = (x >= FAR_MARGIN) & (x < edge - FAR_GAP)
    dark_far = (x >= edge + FAR_GAP) & (x < cols - FAR_MARGIN)
    bright = profile[bright_far].mean()
    dark = profile[dark_far].mean()
    halo = max(np.abs(profile[x < edge] - bright).max(), np.abs(profile[x >= edge] - dark).max())
    yy, xx = np.mgrid[0:rows, 0:cols]
    positive = ((xx // 2) + (yy // 2)) % 2 == 0

    def amplitude(window):
        inside = window[None, :].repeat(rows, axis=0)
        return 0.5 * (level[inside & positive].mean() - level[inside & ~positive].mean())

    return {"tone": bright - dark, "halo": halo, "texture_bright": amplitude(bright_far),
            "texture_dark": amplitude(dark_far)}


# gains that the output of each pixel allows, from o = floor(x + 1/2) + P_out
def gain_bounds(raw, out, desc):
    signal = raw.astype(np.float64) - desc["p_in"]
    level = out.astype(np.float64) - desc["p_out"]
    scale = 2.0 ** desc["shift"]
    top = (1 << (14 if desc["out_14"] else 12)) - 1
    usable = (signal > 0) & (out > 0) & (out < top)
    with np.errstate(divide="ignore", invalid="ignore"):
        low = np.where(usable, (level - 0.5) * scale / signal, 0.0)
        high = np.where(usable, (level + 0.5) * scale / signal, np.inf)
    return low, high, usable


class Checker:
    def __init__(self, outdir, model_only=False):
        self.outdir = Path(outdir)
        self.model_only = model_only
        self.meta = json.loads((self.outdir / "case_meta.json").read_text())
        self.arrays = np.load(self.outdir / self.meta["arrays"])
        self.results = {}
        self.windows = None
        self.passed = 0
        self.failed = 0

    def report(self, figure, value, limit, ok):
        print(f"{figure:48s} {value:>14} limit {limit:<16} {'PASS' if ok else 'FAIL'}")
        if ok:
            self.passed += 1
        else:
            self.failed += 1

    def note(self, figure, value):
        print(f"{figure:48s} {value:>14}")

    def desc(self, n):
        return self.meta["jobs"][n]["desc"]

    def plane(self, n, name):
        return model.planes(model.Descriptor(**self.desc(n)))[name]

    # the design's image where the testbench dumped it, the model's otherwise
    def output(self, n):
        path = self.outdir / f"out_{n}.hex"
        if self.model_only or not path.exists():
            return self.arrays[f"out_{n}"].astype(np.int64), "model"
        return dump_rows(read_dump(path), self.plane(n, "out"), "<u2").astype(np.int64), "dut"

    def gain_plane(self, n):
        path = self.outdir / f"gain_{n}.hex"
        if self.model_only or not path.exists():
            return self.arrays[f"gain_{n}"], "model"
        return dump_rows(read_dump(path), self.plane(n, "gain_out"), "<u4"), "dut"

    def job_and_bank(self, n):
        d = model.Descriptor(**self.desc(n))
        bank = self.meta["jobs"][n]["bank"]
        return d.arithmetic_job(), fixed.Bank(base=bank["base"], detail=bank["detail"],
                                              range_table=bank["range"])

    # The final log gain of the design is taken from the gain plane it applied: its own in a
    # three-pass job, and the one it read in a fused job, as dumped after the job that wrote it.
    def design_e0(self, n):
        job, bank = self.job_and_bank(n)
        g0 = self.arrays[f"g0_{n}"]
        if self.desc(n)["seq"] != model.SEQ_FUSED:
            words, source = self.gain_plane(n)
        elif f"gain_in_{n}" not in self.arrays.files:
            return fixed.final_gain(g0, None, None, job, bank), "model"
        else:
            writer = self.meta["jobs"][n]["gain_in_job"]
            words, source = self.arrays[f"gain_in_{n}"], "model"
            if writer is not None and f"gain_{writer}" in self.meta["dumps"]:
                words, source = self.gain_plane(writer)
        e1, g1 = fixed.unpack_gain_plane(words)
        return fixed.final_gain(g0, e1, g1, job, bank), source

    # status and images

    def check_status(self):
        path = self.outdir / "results.txt"
        if not path.exists():
            self.report("results.txt", "missing", "present", False)
            return
        self.results = read_results(path)
        self.report("status", self.results.get("status", "none"), "PASS",
                    self.results.get("status") == "PASS")
        mismatches = self.results.get("mismatches", -1)
        self.report("bytes against expect.txt", mismatches, "0", mismatches == 0)

    def check_dumps(self):
        for name in self.meta["dumps"]:
            path = self.outdir / f"{name}.hex"
            if not path.exists():
                self.report(f"{name}.hex", "missing", "present", False)
                continue
            kind, n = name.rsplit("_", 1)
            n = int(n)
            data = read_dump(path)
            if kind == "out":
                seen = dump_rows(data, self.plane(n, "out"), "<u2")
                expected = self.arrays[f"out_{n}"]
            elif kind == "gain":
                seen = dump_rows(data, self.plane(n, "gain_out"), "<u4")
                expected = self.arrays[f"gain_{n}"]
            else:
                seen = data.view("<u4")
                expected = self.arrays[f"hist_{n}"]
            differ = int(np.count_nonzero(seen.astype(np.int64) != expected.astype(np.int64)))
            self.report(f"job {n} {kind} words differing from the model", differ, "0",
                        differ == 0)

    # traffic

    def traffic(self):
        if self.windows is not None:
            return self.windows
        path = self.outdir / "axi_log.txt"
        if not path.exists():
            self.report("axi_log.txt", "missing", "present", False)
            self.windows = []
            return self.windows
        windows = job_windows(self.meta)
        if self.meta.get("interrupted"):
            spans = cut_short_spans(self.meta, self.results, windows)
            extra, self.cut_short = split_passes_cut_short(read_axi_log(path), windows, spans)
        else:
            extra = split_passes(read_axi_log(path), windows)
        self.report("requests after the last pass", extra, "0", extra == 0)
        self.windows = windows
        return windows

    def check_traffic(self):
        windows = self.traffic()
        for w in windows:
            name = f"job {w.job} {w.name}"
            if not w.complete:
                self.report(f"{name} writes complete", "no", "yes", False)
                continue
            problems = {"reads outside its planes": w.reads_outside,
                        "beats of its planes not read": w.reads_missing(),
                        "reads out of raster or chunk order": w.read_order,
                        "writes outside its planes": w.writes_outside,
                        "beats written twice": w.writes_repeated,
                        "writes out of order": w.write_order}
            bad = {k: v for k, v in problems.items() if v}
            self.report(f"{name} traffic rule breaks", sum(bad.values()), "0", not bad)
            for key, value in bad.items():
                self.note(f"  {key}", value)
            if w.full_resolution:
                pixels = self.desc(w.job)["width"] * self.desc(w.job)["height"]
                self.note(f"{name} input pixels per cycle", f"{pixels / (w.end - w.start):.3f}")
            self.note(f"{name} AXI bytes over its ideal",
                      f"{(w.read_bytes + w.write_bytes) / w.ideal_bytes:.4f}")

    def job_span(self, n):
        windows = [w for w in self.traffic() if w.job == n]
        if not windows or any(w.end is None or w.start is None for w in windows):
            return None
        end = windows[-1].end
        start = windows[0].start
        mark = self.meta["jobs"][n].get("push_mark")
        if mark in self.results:
            start = min(start, self.results[mark])
        earlier = [w.end for w in self.traffic() if w.job < n and w.end is not None]
        if earlier:
            start = max(start, max(earlier))
        return start, end

    def check_rate(self, spec):
        for n in spec.get("jobs", [0]):
            for w in (w for w in self.traffic() if w.job == n and w.full_resolution):
                if w.start is None or w.end is None:
                    self.report(f"job {n} {w.name} input pixels per cycle", "unmeasured",
                                spec["min"], False)
                    continue
                pixels = self.desc(n)["width"] * self.desc(n)["height"]
                rate = pixels / (w.end - w.start)
                self.report(f"job {n} {w.name} input pixels per cycle", f"{rate:.3f}",
                            f">= {spec['min']}", rate >= spec["min"])

    def check_job_cycles(self, spec):
        for n in spec.get("jobs", [0]):
            desc = self.desc(n)
            limit = spec["fused"] if desc["seq"] == model.SEQ_FUSED else spec["three_pass"]
            span = self.job_span(n)
            if span is None:
                self.report(f"job {n} cycles per input pixel", "unmeasured", limit, False)
                continue
            value = (span[1] - span[0]) / (desc["width"] * desc["height"])
            self.report(f"job {n} cycles per input pixel", f"{value:.4f}", f"<= {limit}",
                        value <= limit)

    def check_axi_bytes(self, spec):
        for n in spec.get("jobs", [0]):
            windows = [w for w in self.traffic() if w.job == n]
            ideal = self.meta["jobs"][n]["ideal_bytes"]
            moved = sum(w.read_bytes + w.write_bytes for w in windows)
            ratio = moved / ideal
            self.report(f"job {n} AXI bytes over ideal", f"{ratio:.4f}",
                        f"<= {spec['max_ratio']}", ratio <= spec["max_ratio"])

    # arithmetic targets

    def check_accuracy(self, spec):
        n = spec.get("job", 0)
        job, bank = self.job_and_bank(n)
        raw = self.arrays[f"raw_{n}"]
        e0, source = self.design_e0(n)
        desc = self.desc(n)
        if desc["seq"] == model.SEQ_FUSED:
            previous = self.meta["jobs"][n]["gain_in_job"]
            if previous is None:
                reference = None
            else:
                before = flt.fused(self.arrays[f"raw_{previous}"], job, bank, None)
                reference = flt.fused(raw, job, bank, before).gain_log
        else:
            reference = flt.three_pass(raw, job, bank).gain_log
        if reference is not None:
            error = float(np.abs(e0 / 2048.0 - reference).max())
            limit = spec.get("log_gain", 1.0 / 128)
            self.report(f"job {n} {source} log gain against float (stops)", f"{error:.5f}",
                        f"<= {limit:.5f}", error <= limit)

        out, source = self.output(n)
        gain = np.repeat(np.repeat(2.0 ** (e0 / 2048.0), 2, axis=0), 2, axis=1)
        ideal = (raw - desc["p_in"]) * gain * 2.0 ** -desc["shift"] + desc["p_out"]
        ideal = np.clip(ideal, 0.0, float((1 << (14 if desc["out_14"] else 12)) - 1))
        error = np.abs(out - ideal)
        within = float(np.mean(error <= 1.0))
        self.report(f"job {n} {source} output within 1 LSB of float", f"{within:.6f}",
                    f">= {spec.get('within_1', 0.999)}", within >= spec.get("within_1", 0.999))
        self.report(f"job {n} {source} largest output error (LSB)", f"{error.max():.3f}",
                    f"<= {spec.get('max_lsb', 2)}", error.max() <= spec.get("max_lsb", 2))

    def edge_of(self, n):
        return int(self.meta["jobs"][n]["scene"]["edge"])

    def check_tone(self, spec):
        halos = []
        for n in spec.get("jobs", [0]):
            out, source = self.output(n)
            figures = edge_figures(out, self.desc(n), self.edge_of(n))
            halos.append(figures["halo"])
            name = f"job {n} {source}"
            if "tone" in spec:
                low, high = spec["tone"]
                self.report(f"{name} tone (stops)", f"{figures['tone']:.4f}",
                            f"{low} to {high}", low <= figures["tone"] <= high)
            else:
                self.note(f"{name} tone (stops)", f"{figures['tone']:.4f}")
            for side in ("bright", "dark"):
                value = figures[f"texture_{side}"]
                if "texture" in spec:
                    low, high = spec["texture"]
                    self.report(f"{name} texture {side} (stops)", f"{value:.4f}",
                                f"{low} to {high}", low <= value <= high)
                else:
                    self.note(f"{name} texture {side} (stops)", f"{value:.4f}")
            if "halo" in spec:
                self.report(f"{name} halo (stops)", f"{figures['halo']:.4f}",
                            f"<= {spec['halo']}", figures["halo"] <= spec["halo"])
            else:
                self.note(f"{name} halo (stops)", f"{figures['halo']:.4f}")
        self.note("largest halo over the jobs (stops)", f"{max(halos):.4f}")

    def check_identity(self, spec):
        for n in spec.get("jobs", [0]):
            desc = self.desc(n)
            raw = self.arrays[f"raw_{n}"]
            shift = desc["shift"]
            half = (1 << (shift - 1)) if shift else 0
            top = (1 << (14 if desc["out_14"] else 12)) - 1
            expected = np.clip(((raw - desc["p_in"] + half) >> shift) + desc["p_out"], 0, top)
            out, source = self.output(n)
            differ = int(np.count_nonzero(out != expected))
            self.report(f"job {n} {source} pixels != scaled input", differ, "0", differ == 0)

    def check_flat(self, spec):
        for n in spec.get("jobs", [0]):
            words, source = self.gain_plane(n)
            e1, _ = fixed.unpack_gain_plane(words)
            self.report(f"job {n} {source} distinct E(1) in the gain plane",
                        int(np.unique(e1).size), "1", np.unique(e1).size == 1)
            out, source = self.output(n)
            raw = self.arrays[f"raw_{n}"]
            distinct = [np.unique(out[y::2, x::2]).size for y in (0, 1) for x in (0, 1)
                        if np.unique(raw[y::2, x::2]).size == 1]
            self.report(f"job {n} {source} flat positions with several outputs",
                        sum(d > 1 for d in distinct), "0", distinct and max(distinct) == 1)

    # one given log gain everywhere, through the exp2 table of the reference arithmetic
    def check_constant_gain(self, spec):
        for n in spec.get("jobs", [0]):
            job, _ = self.job_and_bank(n)
            raw = self.arrays[f"raw_{n}"]
            e0 = np.full((raw.shape[0] // 2, raw.shape[1] // 2), int(spec["e0"]), np.int64)
            expected = fixed.scale_output(raw, job, e0)
            out, source = self.output(n)
            differ = int(np.count_nonzero(out != expected))
            self.report(f"job {n} {source} pixels not at log gain {spec['e0']}", differ, "0",
                        differ == 0)

    def check_clamps(self, spec):
        for n in spec.get("jobs", [0]):
            desc = self.desc(n)
            e0, source = self.design_e0(n)
            for name, bound in (("gain_min", desc["gain_min"]), ("gain_max", desc["gain_max"])):
                share = float(np.mean(e0 == bound))
                self.report(f"job {n} {source} quads at {name}", f"{share:.4f}",
                            f">= {spec.get('min_share', 0.05)}",
                            share >= spec.get("min_share", 0.05))
            out, source = self.output(n)
            low, high, usable = gain_bounds(self.arrays[f"raw_{n}"], out, desc)
            floor = 2.0 ** (desc["gain_min"] / 2048.0) * (1 - MANTISSA_TOLERANCE)
            ceiling = 2.0 ** (desc["gain_max"] / 2048.0) * (1 + MANTISSA_TOLERANCE)
            outside = int(np.count_nonzero(usable & ((high < floor) | (low > ceiling))))
            self.report(f"job {n} {source} pixels with a gain outside the clamps", outside, "0",
                        outside == 0)

    # A quad has one gain when the gain ranges that its four outputs allow meet.
    def check_quad_gain(self, spec):
        for n in spec.get("jobs", [0]):
            out, source = self.output(n)
            low, high, usable = gain_bounds(self.arrays[f"raw_{n}"], out, self.desc(n))
            lows = np.max([low[y::2, x::2] for y in (0, 1) for x in (0, 1)], axis=0)
            highs = np.min([high[y::2, x::2] for y in (0, 1) for x in (0, 1)], axis=0)
            counted = np.sum([usable[y::2, x::2] for y in (0, 1) for x in (0, 1)], axis=0)
            tested = counted >= 2
            split = int(np.count_nonzero(tested & (lows >= highs)))
            self.report(f"job {n} {source} quads tested for one gain", int(tested.sum()),
                        f">= {spec.get('min_quads', 1)}",
                        tested.sum() >= spec.get("min_quads", 1))
            self.report(f"job {n} {source} quads whose pixels need two gains", split, "0",
                        split == 0)

    def check_hist(self, spec):
        for n in spec.get("jobs", [0]):
            path = self.outdir / f"hist_{n}.hex"
            source = "dut"
            if self.model_only or not path.exists():
                record, source = self.arrays[f"hist_{n}"].astype(np.int64), "model"
            else:
                record = read_dump(path).view("<u4").astype(np.int64)
            desc = self.desc(n)
            quads = (desc["width"] // 2) * (desc["height"] // 2)
            self.report(f"job {n} {source} histogram total", int(record[:64].sum()), quads,
                        record[:64].sum() == quads)
            self.report(f"job {n} {source} record words 65 to 67", int(record[65:].sum()), "0",
                        not record[65:].any())
            for bin_index, count in spec.get("bins", {}).get(str(n), {}).items():
                self.report(f"job {n} {source} bin {bin_index}", int(record[int(bin_index)]),
                            count, record[int(bin_index)] == count)
            if "clip" in spec and str(n) in spec["clip"]:
                self.report(f"job {n} {source} clip count", int(record[64]), spec["clip"][str(n)],
                            record[64] == spec["clip"][str(n)])

    # A job cut short issues requests only to the planes of the passes it began, and reaches the
    # pass where the halt or reset was aimed.
    def check_cut_short(self):
        self.traffic()
        for entry, events in zip(self.meta["interrupted"], getattr(self, "cut_short", [])):
            name = f"job {entry['job_id']:04x} cut short"
            passes = entry["passes"][:entry["reached"]]
            reads = [make_plane(q) for p in passes for q in p["reads"]]
            writes = [make_plane(q) for p in passes for q in p["writes"]]
            outside = 0
            for event in events:
                if event.kind not in ("AR", "AW"):
                    continue
                planes = reads if event.kind == "AR" else writes
                first = event.address // model.BEAT_BYTES
                if not any(q.locate(first) is not None and q.locate(first + event.length)
                           is not None for q in planes):
                    outside += 1
            self.report(f"{name}: requests outside its begun passes", outside, "0", outside == 0)
            last = passes[-1]
            earlier_reads = {q["name"] for p in passes[:-1] for q in p["reads"]}
            earlier_writes = {q["name"] for p in passes[:-1] for q in p["writes"]}
            own = [make_plane(q) for q in last["reads"] if q["name"] not in earlier_reads]
            own_writes = [make_plane(q) for q in last["writes"] if q["name"] not in earlier_writes]
            reached = sum(1 for e in events if e.kind in ("AR", "AW") and any(
                q.locate(e.address // model.BEAT_BYTES) is not None
                for q in (own if e.kind == "AR" else own_writes)))
            self.report(f"{name}: requests of the {last['name']} pass", reached, ">= 1",
                        reached >= 1)
            expect = entry.get("expect", {})
            if "halt" in entry:
                key = f"halt_{entry['halt']}"
                # a stray's PROTOCOL_ERROR may hold irq_o, and then the drain is not measured
                if self.results.get(f"{key}_irq_shared") == 1:
                    self.note(f"{name}: irq_o shared with a stray", 1)
                else:
                    self.report(f"{name}: halt ended by irq_o", self.results.get(f"{key}_by_irq"),
                                "1", self.results.get(f"{key}_by_irq") == 1)
                    self.note(f"{name}: halt drain cycles", self.results.get(f"{key}_drain"))
            else:
                key = f"reset_{entry['reset']}"
                traffic = self.results.get(f"{key}_reads", 0) + self.results.get(f"{key}_writes", 0)
                self.report(f"{name}: bursts outstanding at the reset", traffic, ">= 1",
                            traffic >= 1)
            # one burst can complete in the cycles of the APB write that follows the wait
            if "reads" in expect:
                seen = self.results.get(f"{key}_reads", 0)
                self.report(f"{name}: reads outstanding", seen, f">= {expect['reads'] - 1}",
                            seen >= expect["reads"] - 1)
            if "owed" in expect:
                seen = self.results.get(f"{key}_owed_beats", 0)
                self.report(f"{name}: W beats owed", seen, ">= 1", seen >= 1)
            if "writes" in expect:
                seen = self.results.get(f"{key}_writes", 0)
                self.report(f"{name}: writes outstanding", seen, ">= 1", seen >= 1)

    # configured stray cycles inside a job's span, or after every job
    def check_strays(self, spec):
        for n, cycles in spec.get("during", {}).items():
            span = self.job_span(int(n))
            for cycle in cycles:
                ok = span is not None and span[0] < cycle < span[1]
                self.report(f"stray at {cycle} during job {n}", str(span), "inside", ok)
        spans = [self.job_span(n) for n in range(len(self.meta["jobs"]))]
        for cycle in spec.get("idle", []):
            inside = sum(1 for span in spans if span is None or span[0] <= cycle <= span[1])
            self.report(f"stray at {cycle} while idle: jobs running", inside, "0", inside == 0)
        self.report("strays sent", self.results.get("strays", 0), spec.get("count", 0),
                    self.results.get("strays", 0) == spec.get("count", 0))

    def probes(self):
        count = 0
        while f"probe_{count}_channel" in self.results:
            count += 1
        return [{key: self.results.get(f"probe_{n}_{key}") for key in PROBE_KEYS}
                for n in range(count)]

    # One sweep of stray probes: every offset ran once, in its cycle, and was counted once. A
    # sweep over a halt reaches past the rise of irq_o for the halt's cause, and one over a job's
    # drain reports where its strays fell against the last response.
    def check_probes(self, spec):
        first, last = (int(v) for v in spec["offsets"])
        where = "on the idle block" if spec["from"] == "now" else f"from the {spec['from']}"
        name = f"{spec['channel']} strays {where}"
        chosen = [p for p in self.probes()
                  if p["channel"] == spec["channel"] and p["anchor"] == spec["from"]]
        offsets = sorted(p["offset"] for p in chosen)
        self.report(f"{name}: offsets {first} to {last}", len(offsets), last - first + 1,
                    offsets == list(range(first, last + 1)))
        misplaced = [p["offset"] for p in chosen if p["taken"] != p["anchor_cycle"] + p["offset"]]
        self.report(f"{name}: taken off their cycle", len(misplaced), "0", not misplaced)
        lost = [p["offset"] for p in chosen if p["counted"] != 1 or p["sent"] != 1]
        self.report(f"{name}: not counted once", " ".join(map(str, lost)) or 0, "0", not lost)
        if spec["from"] == "now":
            return

        halts = [f"halt_{p['halt']}" for p in chosen]
        rises = [self.results[f"{h}_end"] - p["anchor_cycle"] for h, p in zip(halts, chosen)
                 if self.results.get(f"{h}_by_irq") == 1]
        if not rises:
            self.report(f"{name}: rise of irq_o for the halt measured", 0, ">= 1", False)
        else:
            self.report(f"{name}: last offset, irq_o rose at {max(rises)}", last,
                        f">= {max(rises) + PROBE_BEYOND}", last >= max(rises) + PROBE_BEYOND)
        if spec["from"] == "last":
            foreseen = sum(1 for h, p in zip(halts, chosen)
                           if self.results.get(f"{h}_last_response") != p["anchor_cycle"])
            self.report(f"{name}: last response not where foreseen", foreseen, "0", foreseen == 0)
        traffic = [self.results.get(f"{h}_last_response", 0) != 0 for h in halts]
        if spec["from"] == "abort" and any(traffic):
            spread = sorted({p["taken"] - self.results[f"{h}_last_response"]
                             for h, p, busy in zip(halts, chosen, traffic) if busy})
            # a stray on the channel of the last response cannot share its cycle
            missed = [d for d in range(-4, 5) if d != 0 and d not in spread]
            self.note(f"{name}: cycles after the last response", f"{spread[0]} to {spread[-1]}")
            self.report(f"{name}: cycles missed within 4 of the last response",
                        " ".join(map(str, missed)) or 0, "0", not missed)

    def run(self):
        if self.model_only:
            print("model only: status, traffic and dumps are not checked")
        else:
            self.check_status()
            self.check_dumps()
            self.check_traffic()
            if self.meta.get("interrupted"):
                self.check_cut_short()
        handlers = {
            "rate": (self.check_rate, True),
            "job_cycles": (self.check_job_cycles, True),
            "axi_bytes": (self.check_axi_bytes, True),
            "accuracy": (self.check_accuracy, False),
            "tone": (self.check_tone, False),
            "identity": (self.check_identity, False),
            "flat": (self.check_flat, False),
            "constant_gain": (self.check_constant_gain, False),
            "clamps": (self.check_clamps, False),
            "quad_gain": (self.check_quad_gain, False),
            "hist": (self.check_hist, False),
            "strays": (self.check_strays, True),
            "probes": (self.check_probes, True),
        }
        for name, spec in self.meta.get("checks", {}).items():
            specs = spec if isinstance(spec, list) else [spec]
            if name not in handlers:
                self.report(f"unknown check {name}", "-", "-", False)
                continue
            handler, needs_traffic = handlers[name]
            if needs_traffic and self.model_only:
                continue
            for entry in specs:
                handler(entry)
        print(f"{self.passed} passed, {self.failed} failed")
        return self.failed == 0


def main():
    parser = argparse.ArgumentParser(description="check the measured targets of a simulated case")
    parser.add_argument("outdir")
    parser.add_argument("--model-only", action="store_true",
                        help="check only the figures taken from the model, before any simulation")
    args = parser.parse_args()
    sys.exit(0 if Checker(args.outdir, args.model_only).run() else 1)


if __name__ == "__main__":
    main()
