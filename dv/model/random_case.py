#!/usr/bin/env python3
import argparse
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import tcn_model as model  # noqa: E402

# frames times pixels over the whole case, which keeps a run well under a minute
PIXEL_BUDGET = 160_000
JOB_PIXELS = 100_000
SCENE_MARGIN = 32
LINE_TIMEOUT = (20_000, 40_000)
STREAM_FAULTS = ("short_line", "long_line", "few_lines", "many_lines", "sof_in_line", "stop")
HALTS = ("abort", "read_error", "estimator_error", "output_error", "stats_error", "ingest_error")


class Draw:
    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)

    def int(self, low, high):
        return int(self.rng.integers(low, high + 1))

    def even(self, low, high):
        return 2 * self.int(low // 2, high // 2)

    def chance(self, p):
        return bool(self.rng.random() < p)

    def pick(self, items):
        return items[self.int(0, len(items) - 1)]


def job_cost(spec):
    d = spec["desc"]
    return d["frames"] * d["width"] * d["height"]


# Sizes are mostly not a multiple of 32, so the last tile column and row are partial.
def draw_size(draw, small):
    high_w, high_h = (128, 96) if small else (224, 160)
    width = draw.even(64, high_w)
    height = draw.even(64, high_h)
    if draw.chance(0.2):
        width = 32 * draw.int(2, high_w // 32)
    if draw.chance(0.2):
        height = 32 * draw.int(2, high_h // 32) + draw.pick([0, 2])
    return width, height


def draw_job(draw, small=False):
    mode = draw.pick(["video", "burst", "bracket"])
    width, height = draw_size(draw, small)
    frames = draw.int(2, 3 if mode == "video" else (4 if small else 8))
    if frames > 4 and draw.chance(0.5):
        width, height = draw_size(draw, True)
    frames = max(2, min(frames, JOB_PIXELS // (width * height)))
    gains = [256] * frames if mode == "burst" else [draw.int(128, 1536) for _ in range(frames)]
    level = draw.int(16, 160)
    black = [[level + draw.int(0, 24) for _ in range(4)] for _ in range(frames)]
    desc = {
        "mode": mode, "frames": frames, "width": width, "height": height,
        "ref_index": draw.int(0, frames - 1), "bayer": draw.int(0, 3),
        "gain": gains, "black": black, "pedestal": draw.int(0, min(map(min, black))),
        "clip": draw.int(3000, 4095), "k": draw.int(4, 96),
        "stats": int(draw.chance(0.5)),
    }

    if draw.chance(0.4):
        desc.update(align=1, margin=draw.int(0, 96))
    elif draw.chance(0.2):
        desc["pyramid"] = 1
    if draw.chance(0.15):
        desc["ceiling"] = draw.int(256, 0xFFFF)
    if draw.chance(0.3):
        desc.update(defect=1, threshold=draw.int(0, 600))
    if draw.chance(0.35):
        strength = sorted((draw.int(0, 255) for _ in range(16)), reverse=True)
        desc.update(denoise=1, h=draw.int(0, 255), dn_strength=strength)
    if draw.chance(0.35):
        desc.update(curve=1, curve_bank=draw.int(0, 1))
    if draw.chance(0.2):
        desc.update(exp_match=1, exp_index=[int(i) for i in draw.rng.permutation(8)[:frames]])

    low = draw.int(20, 800)
    scene = {
        "texture": draw.pick(["smooth", "layered", "ramp", "flat"]),
        "level": [low, draw.int(low, 3600)],
        "noise": None if draw.chance(0.15) else {
            "photon_gain": round(float(draw.rng.uniform(0.2, 2.0)), 2),
            "read_noise": round(float(draw.rng.uniform(0.5, 8.0)), 2)},
    }
    if draw.chance(0.3):
        scene["highlights"] = [[draw.int(0, width), draw.int(0, height), draw.int(3, 16), 9000]]
    if draw.chance(0.2):
        x0, y0 = draw.even(0, width - 16), draw.even(0, height - 16)
        scene["reject_rect"] = [x0, y0, x0 + draw.even(8, 48), y0 + draw.even(8, 48),
                                draw.int(200, 800)]
    if desc.get("defect") or draw.chance(0.1):
        scene.update(hot_pixels=draw.int(0, 6), cold_pixels=draw.int(0, 6))

    # scene motion, mostly for aligned jobs
    if draw.chance(0.8 if desc.get("align") else 0.3):
        scene["margin"] = SCENE_MARGIN
        scene["captures"] = []
        for f in range(frames):
            capture = {"frame": f}
            if f != desc["ref_index"] and draw.chance(0.7):
                capture["shift"] = [draw.even(-24, 24), draw.even(-24, 24)]
            if draw.chance(0.2):
                x0, y0 = draw.even(0, width - 32), draw.even(0, height - 32)
                capture["region_shifts"] = [[x0, y0, x0 + draw.even(16, 64), y0 + draw.even(16, 64),
                                             draw.even(-16, 16), draw.even(-16, 16)]]
            scene["captures"].append(capture)
    return {"desc": desc, "scene": scene}


# Lines and lengths favour the first and last ones.
def draw_fault(draw, desc, followed):
    width, height = desc["width"], desc["height"]
    kinds = [k for k in STREAM_FAULTS if followed or k not in ("few_lines", "sof_in_line")]
    kind = draw.pick(kinds)
    line = draw.pick([0, 1, height - 2, height - 1, draw.int(0, height - 1)])
    beats = draw.pick([1, width // 2 - 1, draw.int(1, width // 2 - 1)])
    if kind == "short_line" or kind == "sof_in_line":
        return {"type": kind, "line": line, "beats": beats}
    if kind == "long_line":
        return {"type": kind, "line": line, "extra": draw.int(1, 8)}
    if kind == "few_lines":
        return {"type": kind, "lines": draw.pick([1, height - 1, draw.int(1, height - 1)])}
    if kind == "many_lines":
        return {"type": kind, "extra": draw.int(1, 4)}
    desc.setdefault("line_timeout", draw.int(*LINE_TIMEOUT))
    return {"type": kind, "line": max(1, line), "gap": desc["line_timeout"] + draw.int(100, 2000)}


# Frames of the given jobs in order, with gaps, stream faults and exposure-match detours.
def draw_stream(draw, jobs, indices, fault_rate):
    items = []
    for position, index in enumerate(indices):
        desc = jobs[index]["desc"]
        frames = list(range(desc["frames"]))
        if desc.get("exp_match"):
            if draw.chance(0.4):
                frames = [1] + frames
            if draw.chance(0.4):
                frames = frames[:draw.int(1, desc["frames"] - 1)] + frames
        for n, capture in enumerate(frames):
            item = {"job": index, "capture": capture, "frame_gap": draw.int(1, 64)}
            followed = n + 1 < len(frames) or position + 1 < len(indices)
            if draw.chance(fault_rate):
                item["faults"] = [draw_fault(draw, desc, followed)]
            items.append(item)
    return items


def bus_config(draw):
    config = {
        "rd_latency": draw.pick([draw.int(1, 40), draw.int(40, 200), draw.int(200, 600)]),
        "wr_latency": draw.pick([draw.int(1, 40), draw.int(40, 200), draw.int(200, 600)]),
        "reorder": draw.int(0, 1),
    }
    for key in ("ar_ready_pct", "aw_ready_pct", "w_ready_pct"):
        config[key] = draw.pick([100, draw.int(50, 100), draw.int(10, 100)])
    if draw.chance(0.15):
        config["strays"] = [[draw.pick(["R", "B"]), draw.int(0, 15), draw.int(500, 4000)]]
    return config


# Refused pushes: a broken descriptor field, with the code validation must give.
def broken_field(draw, desc):
    frames = desc["frames"]
    choices = [
        ({"frames": 9}, model.PUSH_MODE),
        ({"frames": min(frames, 7), "ref_index": min(frames, 7)}, model.PUSH_REF_INDEX),
        ({"width": desc["width"] + 1}, model.PUSH_SIZE),
        ({"height": 62}, model.PUSH_SIZE),
        ({"gain": [0] * frames}, model.PUSH_GAIN),
        ({"out_stride": model.up64(4 * desc["width"]) + 32}, model.PUSH_ALIGNMENT),
        ({"frame_pitch": 256}, model.PUSH_PITCH),
        ({"pedestal": 4095}, model.PUSH_PEDESTAL),
    ]
    if desc["mode"] == "video":
        choices.append(({"frames": 4}, model.PUSH_MODE))
    return draw.pick(choices)


class CaseDraw:
    def __init__(self, seed):
        self.draw = Draw(seed)
        self.jobs = []
        self.timeline = []
        self.halts = []
        self.errors = []
        self.done = 0
        self.fault_rate = 0.0

    def add_job(self, small=False):
        self.jobs.append(draw_job(self.draw, small))
        return len(self.jobs) - 1

    # Each completion is awaited while the stream plays, so LAST_DONE is read for every job.
    def run_jobs(self, indices):
        self.timeline.append({"stream": draw_stream(self.draw, self.jobs, indices,
                                                    self.fault_rate), "wait": False})
        for _ in indices:
            self.done += 1
            self.timeline.append({"wait_done": self.done})
        self.timeline.append({"stream_wait": True})

    # Several jobs queued back to back and streamed without a pause.
    def job_phase(self, budget):
        draw = self.draw
        indices = [self.add_job()]
        cost = job_cost(self.jobs[-1])
        for _ in range(draw.int(0, 3)):
            spec = draw_job(draw)
            if cost + job_cost(spec) > budget:
                break
            self.jobs.append(spec)
            indices.append(len(self.jobs) - 1)
            cost += job_cost(spec)

        if draw.chance(0.2):
            fields, code = broken_field(draw, self.jobs[indices[0]]["desc"])
            self.timeline.append({"push": indices[0], "set": fields, "code": code})
        for index in indices:
            self.timeline.append({"push": index, "code": 0})
        self.timeline.append({"check_queue": True})
        if len(indices) == model.QUEUE_DEPTH:
            self.timeline.append({"push": self.add_job(small=True),
                                  "code": model.PUSH_QUEUE_FULL})
        self.run_jobs(indices)
        return cost

    # One small job that halts, perhaps with a second queued behind it that never receives
    # frames, then a clean job. Every fault lands after the job's last beat and before its
    # completion, which fixes the jobs that the halt drops.
    def halt_phase(self):
        draw = self.draw
        victim = self.add_job(small=True)
        desc = self.jobs[victim]["desc"]
        usable = {"stats_error": desc["stats"], "estimator_error": desc.get("align")}
        kind = "abort" if draw.chance(0.4) else \
            draw.pick([k for k in HALTS[1:] if usable.get(k, True)])

        self.timeline.append({"push": victim, "code": 0})
        if draw.chance(0.4):
            self.timeline.append({"push": self.add_job(small=True), "code": 0})
        self.timeline.append({"check_queue": True})
        self.timeline.append({"stream": draw_stream(draw, self.jobs, [victim], self.fault_rate)})

        retry = self.add_job(small=True)
        if kind == "abort":
            halt = {"cause": "abort"}
            if draw.chance(0.5):
                self.timeline.append({"wait_reads": 1})
                halt["merging"] = True
            if draw.chance(0.5):
                self.timeline.append({"delay": draw.int(1, 300)})
            self.timeline.append({"abort": True})
            self.timeline.append({"push": retry, "code": model.PUSH_HALTED})
            self.timeline.append({"clear_abort": True})
        else:
            self.errors.append(error_place(draw, kind, victim, desc))
            halt = {"cause": "error"}
            self.timeline.append({"error_halt": True})
            self.timeline.append({"push": retry, "code": model.PUSH_HALTED})
            self.timeline.append({"clear_error": True})
        self.halts.append(halt)

        self.timeline.append({"push": retry, "code": 0})
        self.run_jobs([retry])
        return sum(job_cost(j) for j in self.jobs[victim:])

    def case(self, seed):
        draw = self.draw
        config = bus_config(draw)
        case = {"description": f"Random jobs, bus timing and faults drawn from seed {seed}.",
                "seed": seed, "config": config}
        if draw.chance(0.5):
            case["junk_bits"] = True
        case["beat_gap_pct"] = draw.pick([0, 0, draw.int(1, 10)])
        case["line_gap"] = draw.pick([0, 0, draw.int(1, 8)])
        self.fault_rate = draw.pick([0.0, 0.1, 0.3])

        for bank in range(model.CURVE_BANKS):
            self.timeline.append({"curve": bank, "points": draw.pick(["random", "identity"]),
                                  "expect": "ok"})
        halt_phase = draw.int(0, 2) if draw.chance(0.5) else None
        budget = PIXEL_BUDGET
        for phase in range(4):
            if budget <= 0:
                break
            budget -= self.halt_phase() if phase == halt_phase else self.job_phase(budget)
            self.timeline.append({"irq_check": True})
            if draw.chance(0.3):
                self.timeline.append({"curve": draw.int(0, 1), "points": "random",
                                      "expect": "ok"})

        if self.errors:
            config["errors_at"] = self.errors
        case["jobs"] = self.jobs
        case["timeline"] = self.timeline
        case["checks"] = {"halts": self.halts}
        return case


def error_place(draw, kind, victim, desc):
    resp = draw.int(2, 3)
    if kind == "read_error":
        return ["R", {"job": victim, "buffer": "in", "frame": desc["ref_index"],
                      "row": draw.int(0, desc["height"] - 1)}, resp]
    if kind == "estimator_error":
        level = draw.int(1, 3)
        rows = -(-desc["height"] // (2 if level == 1 else 8 if level == 2 else 32))
        return ["R", {"job": victim, "buffer": f"g{level}", "frame": desc["ref_index"],
                      "row": draw.int(0, rows - 1)}, resp]
    if kind == "output_error":
        return ["B", {"job": victim, "buffer": "out",
                      "row": draw.int(0, desc["height"] - 1)}, resp]
    if kind == "stats_error":
        tiles = -(-desc["width"] // 32) * -(-desc["height"] // 32)
        return ["B", {"job": victim, "buffer": "stats", "tile": draw.int(0, tiles - 1)}, resp]
    # the last raw row written, so that no frame arrives after the halt
    return ["B", {"job": victim, "buffer": "in", "frame": desc["frames"] - 1,
                  "row": desc["height"] - 1}, resp]


def random_case(seed):
    return CaseDraw(seed).case(seed)


# One line per job part and per step, so that a case reads and reduces by hand.
def case_text(case):
    lines = []
    for key, value in case.items():
        if key == "jobs":
            parts = [f'  {{"desc": {json.dumps(job["desc"])},\n   "scene": {json.dumps(job["scene"])}}}'
                     for job in value]
        elif key == "timeline":
            parts = [f"  {json.dumps(step)}" for step in value]
        else:
            lines.append(f"{json.dumps(key)}: {json.dumps(value)}")
            continue
        lines.append(f"{json.dumps(key)}: [\n" + ",\n".join(parts) + "\n]")
    return "{\n" + ",\n".join(lines) + "\n}\n"


def main():
    parser = argparse.ArgumentParser(description="draw a random top-level case from a seed")
    parser.add_argument("seed", type=int)
    parser.add_argument("output", nargs="?", help="case file to write, standard output without")
    args = parser.parse_args()
    text = case_text(random_case(args.seed))
    if args.output:
        Path(args.output).write_text(text)
    else:
        sys.stdout.write(text)


if __name__ == "__main__":
    main()
