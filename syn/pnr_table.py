#!/usr/bin/env python3
import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
COLUMNS = ("part", "cells", "macros", "area (um2)", "util (%)", "setup WC", "setup BC",
           "hold WC", "hold BC", "DRC", "power (mW)", "time (h:mm)", "memory (GB)")


class ReportError(Exception):
    pass


def read_fields(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    fields = {}
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"(\w+) (\S+)", line.strip())
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        fields[match[1]] = match[2]
    return fields


def number(fields, key, source):
    if key not in fields:
        raise ReportError(f"{source}: no {key}")
    try:
        value = float(fields[key])
    except ValueError:
        value = math.nan
    if not math.isfinite(value):
        raise ReportError(f"{source}: {key} is '{fields[key]}'")
    return value


def drc_count(log):
    if not log.is_file():
        raise ReportError(f"missing {log}")
    counts = re.findall(r"Number of violations = (\d+)", log.read_text())
    if not counts:
        raise ReportError(f"{log}: no violation count")
    return int(counts[-1])


def run_cost(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    text = path.read_text()
    wall = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (?:(\d+):)?(\d+):(\d+)", text)
    memory = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    status = re.search(r"Exit status: (\d+)", text)
    if not (wall and memory and status):
        raise ReportError(f"{path}: cannot parse the run time")
    if status[1] != "0":
        raise ReportError(f"{path}: flow exited with {status[1]}")
    minutes = int(wall[1] or 0) * 60 + int(wall[2])
    return f"{minutes // 60}:{minutes % 60:02d}", int(memory[1]) / 2**20


def part_row(work, part):
    base = Path(work) / part
    report = base / "pnr.rpt"
    fields = read_fields(report)
    misses = []

    if fields.get("part") != part:
        raise ReportError(f"{report}: not a report of {part}")
    for key in ("grid_VDD", "grid_VSS"):
        if fields.get(key) != "ok":
            misses.append(f"{key} {fields.get(key, 'missing')}")
    if number(fields, "unplaced_macros", report) != 0:
        misses.append("unplaced macros")
    if number(fields, "unrouted_nets", report) != 0:
        misses.append(f"{number(fields, 'unrouted_nets', report):.0f} unrouted nets")

    slacks = {}
    skipped = []
    for check in ("setup", "hold", "reset_setup", "reset_hold"):
        for corner in CORNERS:
            key = f"{check}_{corner}"
            # a part without sequential cells has no recovery or removal check
            if (check.startswith("reset") and fields.get(key) == "none"
                    and "sequential_cells" in fields
                    and number(fields, "sequential_cells", report) == 0):
                skipped.append(key)
                continue
            slacks[key] = number(fields, key, report)
            if slacks[key] < 0:
                misses.append(f"{key} {slacks[key]:.1f} ps")

    design = part.removesuffix("_glue")
    drc = drc_count(base / "logs/asap7" / design / "base/5_2_route.log")
    if drc != 0:
        misses.append(f"{drc} DRC violations")

    wall, memory = run_cost(base / "time.txt")
    area = number(fields, "cell_area", report) + number(fields, "macro_area", report)
    row = (part, f"{number(fields, 'cells', report):.0f}", f"{number(fields, 'macros', report):.0f}",
           f"{area:.0f}", f"{number(fields, 'utilization', report):.1f}",
           *(f"{slacks[f'{check}_{corner}']:.1f}" for check in ("setup", "hold") for corner in CORNERS),
           str(drc), f"{1e3 * number(fields, 'power', report):.2f}", wall, f"{memory:.1f}")
    notes = [f"{' '.join(skipped)} not applicable, no sequential cells"] if skipped else []
    return row, misses, notes


def main():
    work = sys.argv[1]
    parts = sys.argv[2:] or sorted(path.parent.name for path in Path(work).glob("*/time.txt"))
    if not parts:
        print(f"no layout runs in {work}", file=sys.stderr)
        return 1

    rows = [COLUMNS]
    failed = False
    notes = []
    for part in parts:
        try:
            row, misses, part_notes = part_row(work, part)
            notes += [f"{part}: {note}" for note in part_notes]
        except ReportError as error:
            row, misses = (part,) + ("-",) * (len(COLUMNS) - 1), [str(error)]
        rows.append(row)
        for miss in misses:
            print(f"{part}: {miss}", file=sys.stderr)
        failed |= bool(misses)

    widths = [max(len(row[column]) for row in rows) for column in range(len(COLUMNS))]
    for row in rows:
        print("  ".join(cell.rjust(width) for cell, width in zip(row, widths)))
    for note in notes:
        print(note)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
