#!/usr/bin/env python3
import argparse
import os
import re
import signal
import subprocess
import sys
import time
from pathlib import Path


def available_gb():
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            return int(line.split()[1]) / 2**20
    return float("inf")


def synth_cells(work, part):
    for report in sorted((Path(work) / part / "reports").glob("*/*/base/synth_stat.txt")):
        match = re.search(r"^\s*(\d+)\s+[\d.]+\s+cells$", report.read_text(), re.MULTILINE)
        if match:
            return int(match[1])
    return None


class Pool:
    def __init__(self, make, work, free_gb):
        self.make = make
        self.work = Path(work)
        self.free_gb = free_gb
        self.running = {}
        self.status = {}

    def start(self, part, target, cores):
        (self.work / part).mkdir(parents=True, exist_ok=True)
        log = open(self.work / part / f"{target}.log", "w")
        command = [self.make, "--no-print-directory", target, f"PART={part}", f"PNR_CORES={cores}"]
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        self.running[part] = (process, log, time.monotonic())
        print(f"started  {target} {part} ({cores} cores)", flush=True)

    def reap(self, target):
        for part, (process, log, begin) in list(self.running.items()):
            if process.poll() is None:
                continue
            log.close()
            del self.running[part]
            self.status[part] = process.returncode
            minutes = (time.monotonic() - begin) / 60
            result = "passed" if process.returncode == 0 else "failed"
            print(f"{result:8} {target} {part} after {minutes:.0f} min, see "
                  f"{self.work / part / f'{target}.log'}", flush=True)

    def room(self, jobs):
        # a part starts beside others only while memory is left for it
        return len(self.running) < jobs and (not self.running or available_gb() >= self.free_gb)

    def run(self, target, parts, jobs, cores, alone=(), alone_cores=None):
        waiting = list(parts)
        self.status = {}
        try:
            while waiting or self.running:
                self.reap(target)
                if waiting and not any(part in alone for part in self.running):
                    if waiting[0] in alone:
                        if not self.running:
                            self.start(waiting.pop(0), target, alone_cores or cores)
                    elif self.room(jobs):
                        self.start(waiting.pop(0), target, cores)
                time.sleep(2)
        except KeyboardInterrupt:
            for process, _, _ in self.running.values():
                os.killpg(process.pid, signal.SIGTERM)
            for process, _, _ in self.running.values():
                process.wait()
            raise
        return {part: self.status.get(part) for part in parts}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--cores", type=int, default=2)
    parser.add_argument("--alone-cells", type=int, default=40000)
    parser.add_argument("--free-gb", type=float, default=8.0)
    parser.add_argument("--make", default="make")
    parser.add_argument("--table", required=True, help="command that prints the table of parts")
    parser.add_argument("parts", nargs="+")
    args = parser.parse_args()

    parts = list(dict.fromkeys(args.parts))
    jobs = max(1, args.jobs)
    pool = Pool(args.make, args.work, args.free_gb)
    started = time.monotonic()

    # Synthesis takes one core, so it runs on every core of the layout jobs. Its cell counts
    # order the layout runs, largest first.
    synthesized = pool.run("pnr-synth", parts, jobs * args.cores, 1)
    cells = {part: synth_cells(args.work, part) or 0 for part in parts}
    layout = sorted((part for part in parts if synthesized[part] == 0),
                    key=lambda part: -cells[part])
    alone = {part for part in layout if cells[part] > args.alone_cells}
    for part in layout:
        note = ", alone" if part in alone else ""
        print(f"{part} {cells[part]} cells{note}", flush=True)

    # a part above the cell limit runs alone, on the cores of every job
    laid_out = pool.run("pnr", layout, jobs, args.cores, alone, args.cores * jobs)

    hours = (time.monotonic() - started) / 3600
    print(f"\n{len(parts)} parts in {hours:.1f} h\n", flush=True)
    table = subprocess.run(args.table.split() + parts)
    failed = [part for part in parts if synthesized[part] != 0 or laid_out.get(part) != 0]
    if failed:
        print(f"failed or not run: {' '.join(failed)}", file=sys.stderr)
    return 1 if failed or table.returncode else 0


if __name__ == "__main__":
    sys.exit(main())
