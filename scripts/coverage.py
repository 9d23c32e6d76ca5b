#!/usr/bin/env python3
"""Merge the coverage data of every run and report line and branch coverage of rtl/."""
import argparse
import collections
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

KINDS = [
    ("item ending in return, never counted by Verilator", r"\breturn\b"),
    ("flush", r"flush"),
    ("halt or abort", r"halt|abort|drain"),
    ("error response", r"err|resp|fault|refus"),
    ("default item", r"\bdefault\b"),
    ("backpressure", r"ready"),
    ("clamp or saturation", r"<\s*0\)|>=?\s*(top|high|PointMax|coord_t|\$signed)"),
]


def read_points(path):
    points = collections.OrderedDict()
    for text in open(path, encoding="latin-1"):
        if not text.startswith("C '"):
            continue
        key, _, count = text.rstrip("\n").rpartition("' ")
        fields = dict(item.split("\x02", 1) for item in key[3:].split("\x01") if "\x02" in item)
        # The page names the parameterized module, so it is cut back to the
        # coverage type to merge every parameterization of one source line.
        page = fields["page"].split("/")[0]
        ident = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), page, fields.get("o", ""))
        points[ident] = points.get(ident, 0) + int(count)
    return points


def read_waivers(path):
    waivers = []
    if not os.path.exists(path):
        return waivers
    for number, text in enumerate(open(path), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = [part.strip() for part in text.split("|")]
        if len(parts) != 3 or ":" not in parts[0] or not parts[2]:
            sys.exit(f"{path}:{number}: expected 'file:line | source text | reason'")
        name, _, line = parts[0].rpartition(":")
        waivers.append((name, int(line), parts[1], parts[2], number))
    return waivers


def source_line(cache, name, line):
    if name not in cache:
        cache[name] = open(os.path.join(ROOT, name)).read().splitlines()
    lines = cache[name]
    return lines[line - 1].strip() if 0 < line <= len(lines) else ""


def kind_of(text):
    for kind, pattern in KINDS:
        if re.search(pattern, text, re.IGNORECASE):
            return kind
    return "other"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", default="build/cov")
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("--min", type=float, default=90.0)
    args = parser.parse_args()
    os.chdir(ROOT)

    # runs and their data
    runs, data = [], []
    for status in sorted(glob.glob(os.path.join(args.dir, "runs", "*"))):
        name = os.path.basename(status)
        group, _, test = name.partition("_")
        folder = "cases" if group == "top" else "unit"
        dat = os.path.join(args.dir, folder, test, "coverage.dat")
        state = open(status).read().strip()
        if os.path.exists(dat):
            data.append(dat)
        else:
            state += ", no coverage data"
        runs.append((f"{group}/{test}", state))
    if not data:
        sys.exit("no coverage data found, run the cov-run target first")

    # merge and annotate
    merged = os.path.join(args.dir, "merged.dat")
    annotated = os.path.join(args.dir, "annotated")
    subprocess.run(["verilator_coverage", "--write", merged] + data, check=True)
    subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-all", "--annotate-min", "1", merged],
                   check=True, stdout=subprocess.DEVNULL)

    # Points of a module instantiated more than once are summed over its
    # instances, so a line counts as covered when any instance reaches it.
    points = {k: v for k, v in read_points(merged).items() if k[0].startswith("rtl/")}
    rtl_names = {os.path.basename(k[0]) for k in points}
    for name in os.listdir(annotated):
        if name not in rtl_names:
            os.remove(os.path.join(annotated, name))

    # waivers
    cache = {}
    waived, stale = set(), []
    for name, line, text, reason, number in read_waivers(args.waivers):
        matched = [k for k in points if k[0] == name and k[1] == line]
        if text not in source_line(cache, name, line) or not matched:
            stale.append(f"{args.waivers}:{number}: {name}:{line} no longer reads '{text}'")
            continue
        waived.update(matched)

    # per file
    files = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "waived": 0})
    uncovered = []
    for key, count in points.items():
        entry = files[key[0]]
        if key in waived:
            entry["waived"] += 1
            continue
        kind = "branch" if key[3].startswith("v_branch") else "line"
        entry[kind][1] += 1
        if count:
            entry[kind][0] += 1
        else:
            uncovered.append(key)

    report = []
    report.append(f"{'file':44} {'lines':>17} {'branches':>17} {'both':>7} {'waived':>6}")
    total = {"line": [0, 0], "branch": [0, 0], "waived": 0}
    scores = []
    for name in sorted(files):
        entry = files[name]
        both = percent(entry["line"][0] + entry["branch"][0], entry["line"][1] + entry["branch"][1])
        scores.append((both, name))
        report.append(f"{name:44} {entry['line'][0]:5}/{entry['line'][1]:<5} {percent(*entry['line']):3.0f}%"
                      f" {entry['branch'][0]:5}/{entry['branch'][1]:<5} {percent(*entry['branch']):3.0f}%"
                      f" {both:6.1f}% {entry['waived']:6}")
        for kind in ("line", "branch"):
            total[kind][0] += entry[kind][0]
            total[kind][1] += entry[kind][1]
        total["waived"] += entry["waived"]
    line_percent = percent(*total["line"])
    branch_percent = percent(*total["branch"])
    report.append("")
    report.append(f"total lines    {total['line'][0]}/{total['line'][1]} = {line_percent:.1f}%")
    report.append(f"total branches {total['branch'][0]}/{total['branch'][1]} = {branch_percent:.1f}%")
    report.append(f"waived points  {total['waived']}")

    report.append("")
    report.append("least covered files")
    for both, name in sorted(scores)[:10]:
        report.append(f"  {both:5.1f}%  {name}")

    kinds = collections.Counter(kind_of(source_line(cache, k[0], k[1])) for k in uncovered)
    report.append("")
    report.append("uncovered points by kind of source line")
    for kind, count in kinds.most_common():
        report.append(f"  {count:5}  {kind}")

    report.append("")
    report.append("runs")
    for name, state in runs:
        report.append(f"  {state:5} {name}")
    for text in stale:
        report.append(f"stale waiver: {text}")

    # Uncovered points are listed by file and line for review beside the annotation.
    with open(os.path.join(args.dir, "uncovered.txt"), "w") as out:
        for key in sorted(uncovered):
            out.write(f"{key[0]}:{key[1]} {key[4]:9} {source_line(cache, key[0], key[1])}\n")
    with open(os.path.join(args.dir, "report.txt"), "w") as out:
        out.write("\n".join(report) + "\n")
    print("\n".join(report))
    print(f"annotated sources in {annotated}, uncovered points in {os.path.join(args.dir, 'uncovered.txt')}")

    if stale:
        return 1
    if line_percent < args.min or branch_percent < args.min:
        print(f"coverage below {args.min:.0f}% of lines and branches")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
