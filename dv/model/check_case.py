#!/usr/bin/env python3
import argparse
import json
import math
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from tcn_align import record_vectors  # noqa: E402
from tcn_float import beyond_ties  # noqa: E402
from tcn_model import OUT_MAX  # noqa: E402

DRAIN_BOUND = 65
WITHIN_1_PERCENT = "99.9"
MAX_ERROR_LSB = 4

# a job completes in the third cycle after its last write response, and irq_o follows two later
DONE_IRQ_AFTER = 5

# prefix in results.txt, grouping field and miscount rule of the halts of STRAY_HALT and FRAME_HALT
PROBE_CHECKS = {
    "stray_halts": ("stray_halt", "channel",
                    lambda h: h["proto_errors"] != h["expected"] or not h["protocol_error"]),
    "frame_halts": ("frame_halt", "name",
                    lambda h: h["dropped"] != h["expected"]
                    or h["frame_dropped"] != int(h["expected"] > 0)),
}


def read_results(path):
    results = {}
    for line in path.read_text().splitlines():
        parts = line.split()
        if len(parts) < 2 or line.startswith("#"):
            continue
        key, value = parts[0], parts[1]
        results[key] = int(value) if value.lstrip("-").isdigit() else value
    return results


def read_output(path, width, height):
    words = [int(token, 16) for token in path.read_text().split()]
    if len(words) != width * height:
        raise ValueError(f"{path.name} has {len(words)} words, expected {width * height}")
    return np.array(words, dtype=np.int64).reshape(height, width) & 0xFFFFF


def psnr(image, truth):
    error = np.mean((image.astype(np.float64) - truth) ** 2)
    return 10.0 * np.log10(OUT_MAX ** 2 / max(error, 1e-12))


def reference_only(stored, pedestal, gain):
    scaled = (stored - pedestal) * gain
    return np.clip((scaled + 8) // 16, 0, OUT_MAX)


class Checker:
    def __init__(self, outdir, model_only):
        self.outdir = Path(outdir)
        self.model_only = model_only
        self.meta = json.loads((self.outdir / "case_meta.json").read_text())
        self.arrays = np.load(self.outdir / self.meta["arrays"])
        self.results = {}
        self.figures = []

    def report(self, name, value, limit, ok):
        print(f"{name:40s} {value:>14} limit {limit:<14} {'PASS' if ok else 'FAIL'}")
        self.figures.append({"name": name, "value": str(value), "limit": str(limit),
                             "pass": bool(ok)})

    def output(self, n):
        # the model image stands in where the testbench dumped none
        job = self.meta["jobs"][n]
        path = self.outdir / f"out_{n}.hex"
        if not self.model_only and path.exists():
            return read_output(path, job["width"], job["height"]), "dut"
        return self.arrays[f"out_{n}"], "model"

    def check_status(self):
        path = self.outdir / "results.txt"
        if not path.exists():
            self.report("results_file", "missing", "present", False)
            return
        self.results = read_results(path)
        self.report("status", self.results.get("status", "none"), "PASS",
                    self.results.get("status") == "PASS")
        mismatches = self.results.get("mismatches", -1)
        self.report("mismatches", mismatches, "0", mismatches == 0)

    def check_dut_image(self):
        for n in range(len(self.meta["jobs"])):
            path = self.outdir / f"out_{n}.hex"
            if not path.exists():
                continue
            job = self.meta["jobs"][n]
            image = read_output(path, job["width"], job["height"])
            differ = int(np.count_nonzero(image != self.arrays[f"out_{n}"]))
            self.report(f"job{n}.pixels_differing", differ, "0", differ == 0)

    def check_throughput(self, spec):
        n = spec.get("job", 0)
        job = self.meta["jobs"][n]
        start = self.results.get(f"merge_start_{n}")
        done = self.results.get(f"merge_done_{n}")
        if start is None or done is None or done <= start:
            self.report(f"job{n}.merge_rate", "unmeasured", spec["min"], False)
            return
        pixels = job["frames"] * job["width"] * job["height"]
        rate = pixels / (done - start)
        self.report(f"job{n}.merge_rate", f"{rate:.3f}", f">= {spec['min']}",
                    rate >= spec["min"])

    def check_axi_bytes(self, spec):
        ideal = sum(job["ideal_bytes"] for job in self.meta["jobs"])
        if "rd_bytes" not in self.results or "wr_bytes" not in self.results:
            self.report("axi_byte_ratio", "unmeasured", spec["max_ratio"], False)
            return
        ratio = (self.results["rd_bytes"] + self.results["wr_bytes"]) / ideal
        self.report("axi_byte_ratio", f"{ratio:.4f}", f"<= {spec['max_ratio']}",
                    ratio <= spec["max_ratio"])

    def error_figures(self, n, prefix, image, reference):
        error = np.abs(image.astype(np.float64) - reference)
        within = int(np.count_nonzero(error <= 1.0))
        percent = Fraction(100 * within, error.size)
        # rounded towards failure, so that a printed value meets its limit exactly when the figure does
        shown = within * 1_000_000 // error.size
        self.report(f"job{n}.{prefix}_within_1", f"{shown // 10000}.{shown % 10000:04d}",
                    f">= {WITHIN_1_PERCENT}", percent >= Fraction(WITHIN_1_PERCENT))
        largest = float(error.max())
        self.report(f"job{n}.{prefix}_max_error", f"{math.ceil(largest * 1000) / 1000:.3f}",
                    f"<= {MAX_ERROR_LSB}", largest <= MAX_ERROR_LSB)

    def check_float_bound(self, spec):
        for n in spec.get("jobs", [spec.get("job", 0)]):
            image, _ = self.output(n)
            self.error_figures(n, "float", image, self.arrays[f"requirement_{n}"])
            self.error_figures(n, "own_weights", image, self.arrays[f"float_{n}"])
            self.tie_figures(n, image)

    # every pixel the float model misses by more than half an LSB must sit at a near tie
    def tie_figures(self, n, image):
        if f"tie_pixels_{n}" not in self.arrays.files:
            self.report(f"job{n}.float_beyond_tie", "missing", "0", False)
            return
        owners = self.arrays[f"tie_pixels_{n}"]
        beyond, shift = beyond_ties(image, self.arrays[f"requirement_{n}"], owners,
                                    self.arrays[f"tie_outputs_{n}"])
        self.report(f"job{n}.float_beyond_tie", beyond, "0", beyond == 0)
        self.report(f"job{n}.float_tie_pixels", len(np.unique(owners)), "-", True)
        self.report(f"job{n}.float_tie_shift", f"{math.ceil(shift * 1000) / 1000:.3f}", "-", True)

    def check_psnr(self, spec):
        n = spec.get("job", 0)
        job = self.meta["jobs"][n]
        truth = self.arrays[f"truth_{n}"]
        merged = self.arrays[f"out_{n}"]
        alone = reference_only(self.arrays[f"ref_stored_{n}"], job["pedestal"], job["ref_gain"])
        gain = psnr(merged, truth) - psnr(alone, truth)
        self.report(f"job{n}.psnr_gain_db", f"{gain:.3f}",
                    f">= {spec['min_db']}", gain >= spec["min_db"])

    def expected_reference(self, n):
        job = self.meta["jobs"][n]
        return reference_only(self.arrays[f"ref_stored_{n}"], job["pedestal"], job["ref_gain"])

    def check_reference_regions(self, spec):
        n = spec.get("job", 0)
        image, source = self.output(n)
        expected = self.expected_reference(n)
        for x0, y0, x1, y1 in spec["rects"]:
            differ = int(np.count_nonzero(image[y0:y1, x0:x1] != expected[y0:y1, x0:x1]))
            self.report(f"job{n}.{source}_rect_{x0}_{y0}_{x1}_{y1}_differing", differ, "0",
                        differ == 0)

    def check_static_input(self, spec):
        for n in spec.get("jobs", [spec.get("job", 0)]):
            image, source = self.output(n)
            differ = int(np.count_nonzero(image != self.expected_reference(n)))
            self.report(f"job{n}.{source}_pixels_not_input", differ, "0", differ == 0)

    def check_halts(self, specs):
        for n, spec in enumerate(specs):
            name = f"halt{n}"
            if f"halt_{n}_irq" not in self.results:
                self.report(f"{name}.finished", "no", "yes", False)
                continue
            cause = self.results.get(f"halt_{n}_cause")
            self.report(f"{name}.cause", cause, spec["cause"], cause == spec["cause"])
            late = self.results.get(f"halt_{n}_late_requests", -1)
            self.report(f"{name}.late_requests", late, "0", late == 0)
            strobes = self.results.get(f"halt_{n}_late_strobes", -1)
            self.report(f"{name}.late_strobes", strobes, "0", strobes == 0)
            drain = self.results[f"halt_{n}_drain"]
            self.report(f"{name}.drain_cycles", drain, f"<= {DRAIN_BOUND}",
                        drain <= DRAIN_BOUND)
            for key, figure in (("min_reads", "reads"), ("min_writes", "writes"),
                                ("min_owed_beats", "owed_beats")):
                if key in spec:
                    value = self.results.get(f"halt_{n}_{figure}", -1)
                    self.report(f"{name}.{figure}", value,
                                f">= {spec[key]}", value >= spec[key])
            if "merging" in spec:
                value = self.results.get(f"halt_{n}_merging", -1)
                self.report(f"{name}.merging", value, int(spec["merging"]),
                            value == int(spec["merging"]))
        extra = sum(1 for key in self.results if key.endswith("_cause")) - len(specs)
        self.report("halts.undescribed", extra, "0", extra == 0)

    def check_resets(self, specs):
        for n, spec in enumerate(specs):
            for key, figure in (("min_reads", "reads"), ("min_writes", "writes"),
                                ("min_owed_beats", "owed_beats")):
                if key in spec:
                    value = self.results.get(f"reset_{n}_{figure}", -1)
                    self.report(f"reset{n}.{figure}", value,
                                f">= {spec[key]}", value >= spec[key])
            if "min_stream_beats" in spec:
                value = self.results.get(f"reset_{n}_stream_beats", -1)
                self.report(f"reset{n}.stream_beats", value,
                            f">= {spec['min_stream_beats']}", value >= spec["min_stream_beats"])
            if "merging" in spec:
                value = self.results.get(f"reset_{n}_merging", -1)
                self.report(f"reset{n}.merging", value, int(spec["merging"]),
                            value == int(spec["merging"]))

    # Halts of STRAY_HALT or FRAME_HALT, grouped, against the windows of offsets from the abort's
    # access cycle and from the halt's last outstanding response that each group must cover, and
    # the least distances of the latest stray or start of frame from the first rise of irq_o and
    # from the end of its halt
    def check_probe_halts(self, check, specs):
        prefix, key, miscounted = PROBE_CHECKS[check]
        halts = []
        n = 0
        while f"{prefix}_{n}_{key}" in self.results:
            halts.append({field[len(f"{prefix}_{n}_"):]: value
                          for field, value in self.results.items()
                          if field.startswith(f"{prefix}_{n}_")})
            n += 1
        for group, spec in specs.items():
            name = f"{check}.{group}"
            own = [h for h in halts if h[key] == group]
            self.report(f"{name}.halts", len(own), ">= 1", len(own) >= 1)
            for window in ("after_abort", "after_last"):
                if window not in spec:
                    continue
                first, last = spec[window]
                seen = {h[window] for h in own if window in h}
                missing = [k for k in range(first, last + 1) if k not in seen]
                shown = ",".join(str(k) for k in missing[:4]) + ("..." if len(missing) > 4 else "")
                self.report(f"{name}.{window}_missing", shown or "none", f"none of {first}..{last}",
                            not missing)
            for least, figure in (("past_irq", "after_irq"), ("past_end", "after_end")):
                if least in spec:
                    furthest = max((h[figure] for h in own), default=None)
                    self.report(f"{name}.{least}", furthest, f">= {spec[least]}",
                                furthest is not None and furthest >= spec[least])
            if "min_writes" in spec:
                fewest = min((h["writes"] for h in own), default=None)
                self.report(f"{name}.writes", fewest, f">= {spec['min_writes']}",
                            fewest is not None and fewest >= spec["min_writes"])
            if "last" in spec:
                other = sum(1 for h in own if h.get("last") != spec["last"])
                self.report(f"{name}.other_last_response", other, "0", other == 0)
            wrong = sum(1 for h in own if miscounted(h))
            self.report(f"{name}.miscounted", wrong, "0", wrong == 0)

    def check_on_start(self, spec):
        waits = [value for key, value in self.results.items()
                 if key.startswith("on_start_") and key.endswith("_wait")]
        self.report("on_start.streams", len(waits), f">= {spec.get('count', 1)}",
                    len(waits) >= spec.get("count", 1))
        for n, wait in enumerate(waits):
            self.report(f"stream{n}.on_start_wait", wait,
                        f"<= {spec['max_wait']}", wait <= spec["max_wait"])

    def check_done_timing(self, spec):
        watches = 0
        while f"done_{watches}_irq_after" in self.results:
            n = watches
            after = self.results[f"done_{n}_irq_after"]
            self.report(f"done{n}.irq_after", after, f"== {DONE_IRQ_AFTER}",
                        after == DONE_IRQ_AFTER)
            pinned = self.results.get(f"done_{n}_pinned_reads", 0)
            self.report(f"done{n}.pinned_reads", pinned, "== 2", pinned == 2)
            watches += 1
        self.report("done.watches", watches, f">= {spec.get('watches', 1)}",
                    watches >= spec.get("watches", 1))
        kinds = {value for key, value in self.results.items()
                 if key.startswith("done_") and key.endswith("_straddle") and value != "none"}
        self.report("done.straddle", ",".join(sorted(kinds)) or "none", "one kind",
                    len(kinds) <= 1)
        reads = 0
        while f"last_beat_{reads}_setup_after" in self.results:
            setup = self.results[f"last_beat_{reads}_setup_after"]
            self.report(f"last_beat{reads}.setup_after", setup, "== 1", setup == 1)
            reads += 1
        self.report("last_beat.reads", reads, f">= {spec.get('last_beat_reads', 0)}",
                    reads >= spec.get("last_beat_reads", 0))

    def check_denoise(self, spec):
        for n in spec.get("jobs", [spec.get("job", 0)]):
            image, source = self.output(n)
            change = np.abs(image - self.arrays[f"merged_{n}"])
            if "max_change" in spec:
                self.report(f"job{n}.{source}_denoise_max_change", int(change.max()),
                            f"<= {spec['max_change']}", change.max() <= spec["max_change"])
            if "min_changed" in spec:
                changed = float(np.count_nonzero(change) / change.size)
                self.report(f"job{n}.{source}_denoise_changed",
                            f"{changed:.4f}", f">= {spec['min_changed']}",
                            changed >= spec["min_changed"])

    def check_vectors(self, spec):
        # the records are the model's, and the memory compare holds the design's to them
        for n in spec.get("jobs", [spec.get("job", 0)]):
            if f"vec_truth_{n}" not in self.arrays.files:
                self.report(f"job{n}.vector_truth", "missing", "present", False)
                continue
            records = self.arrays[f"records_{n}"]
            truth = self.arrays[f"vec_truth_{n}"]
            mask = self.arrays[f"vec_mask_{n}"]
            compared = wrong = 0
            for slot in range(len(truth)):
                found = record_vectors(records, slot).reshape(truth[slot].shape)
                differ = (found != truth[slot]).any(axis=2) & mask[slot]
                compared += int(mask[slot].sum())
                wrong += int(differ.sum())
            self.report(f"job{n}.vector_tiles", compared,
                        f">= {spec.get('min_tiles', 1)}", compared >= spec.get("min_tiles", 1))
            self.report(f"job{n}.wrong_vectors", wrong, "0", wrong == 0)
            missing = sum(1 for slot, k, j in spec.get("tiles", []) if not mask[slot, k, j])
            if "tiles" in spec:
                self.report(f"job{n}.named_tiles_missing", missing, "0", missing == 0)

            # tiles the truth rule leaves out, such as those at the ceiling, against the case's motion
            for slot, k, j, dx, dy in spec.get("expected", []):
                found = record_vectors(records, slot).reshape(truth[slot].shape)[k, j]
                self.report(f"job{n}.slot{slot}_tile_{k}_{j}_vector", f"{found[0]},{found[1]}",
                            f"== {dx},{dy}", (int(found[0]), int(found[1])) == (dx, dy))

    def run(self):
        if self.model_only:
            print("model only: status, byte counts and cycle counts are not checked")
        else:
            self.check_status()
            self.check_dut_image()
        checks = self.meta.get("checks", {})
        for name, spec in checks.items():
            if name == "throughput":
                if not self.model_only:
                    self.check_throughput(spec)
            elif name == "axi_bytes":
                if not self.model_only:
                    self.check_axi_bytes(spec)
            elif name == "float_bound":
                self.check_float_bound(spec)
            elif name == "psnr_gain":
                self.check_psnr(spec)
            elif name == "reference_regions":
                self.check_reference_regions(spec)
            elif name == "static_input":
                self.check_static_input(spec)
            elif name == "vectors":
                self.check_vectors(spec)
            elif name == "denoise":
                self.check_denoise(spec)
            elif name == "halts":
                if not self.model_only:
                    self.check_halts(spec)
            elif name == "resets":
                if not self.model_only:
                    self.check_resets(spec)
            elif name == "on_start":
                if not self.model_only:
                    self.check_on_start(spec)
            elif name == "done_timing":
                if not self.model_only:
                    self.check_done_timing(spec)
            elif name in PROBE_CHECKS:
                if not self.model_only:
                    self.check_probe_halts(name, spec)
            else:
                self.report(f"unknown_check.{name}", "-", "-", False)
        failed = sum(1 for figure in self.figures if not figure["pass"])
        print(f"{len(self.figures) - failed} passed, {failed} failed")

        # written last, so that its presence means the checker ran to the end
        path = self.outdir / "figures.json"
        partial = path.with_suffix(".tmp")
        partial.write_text(json.dumps(self.figures, indent=1) + "\n")
        partial.replace(path)
        return failed == 0


def main():
    parser = argparse.ArgumentParser(description="check the measured targets of a simulated case")
    parser.add_argument("outdir")
    parser.add_argument("--model-only", action="store_true",
                        help="check only the figures taken from the model, before any simulation")
    args = parser.parse_args()
    sys.exit(0 if Checker(args.outdir, args.model_only).run() else 1)


if __name__ == "__main__":
    main()
