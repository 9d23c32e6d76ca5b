#!/usr/bin/env python3
"""Merge the coverage data of every run, report line and branch coverage of rtl/ and the cover points."""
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


CODE_PAGES = ("v_line", "v_branch")
USER_PAGE = "v_user"
COVER_LABEL = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b", re.MULTILINE)


def read_points(path):
    """Code points keyed by source position and cover points keyed by label, each with its count."""
    points, covers = collections.OrderedDict(), collections.OrderedDict()
    with open(path, encoding="latin-1") as data:
        lines = data.read().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ValueError(f"{path}: not a coverage database")
    for number, text in enumerate(lines[1:], 2):
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed line")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        count = int(match.group(2))
        if not {"f", "l", "page"} <= fields.keys():
            raise ValueError(f"{path}:{number}: point without file, line or page")
        # The page names the parameterized module, so it is cut back to the
        # coverage type to merge every parameterization of one source line.
        page = fields["page"].split("/")[0]
        if page == USER_PAGE:
            if not fields.get("o"):
                raise ValueError(f"{path}:{number}: cover point without a label")
            covers[fields["o"]] = covers.get(fields["o"], 0) + count
            continue
        if page not in CODE_PAGES:
            raise ValueError(f"{path}:{number}: unknown coverage type {page}")
        ident = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), page, fields.get("o", ""))
        points[ident] = points.get(ident, 0) + count
    return points, covers


def read_cover_names(path):
    """Labels of the cover properties in the cover module, in source order."""
    names = COVER_LABEL.findall(open(path).read())
    if not names:
        sys.exit(f"{path}: no labelled cover property found")
    return names


def read_cover_waivers(path):
    waivers = {}
    if not os.path.exists(path):
        return waivers
    for number, text in enumerate(open(path), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        name, _, reason = (part.strip() for part in text.partition("|"))
        if not re.fullmatch(r"\w+", name) or not reason:
            sys.exit(f"{path}:{number}: expected 'cover point | reason'")
        waivers[name] = (reason, number)
    return waivers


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
    parser.add_argument("--cover-source", default="dv/checkers/tcn_cover.sv")
    parser.add_argument("--cover-waivers", default="dv/cover_waivers.txt")
    args = parser.parse_args()
    os.chdir(ROOT)

    # runs and their data
    # A run without coverage data fails the report, because its share of the
    # points would otherwise go missing without notice.
    runs, data, missing = [], [], []
    hits = collections.defaultdict(list)
    for status in sorted(glob.glob(os.path.join(args.dir, "runs", "*"))):
        name = os.path.basename(status)
        group, _, test = name.partition("_")
        folder = "cases" if group == "top" else "unit"
        dat = os.path.join(args.dir, folder, test, "coverage.dat")
        state = open(status).read().strip()
        if os.path.exists(dat):
            data.append(dat)
            try:
                _, run_covers = read_points(dat)
            except ValueError as error:
                sys.exit(str(error))
            for label, count in run_covers.items():
                if count:
                    hits[label].append(f"{group}/{test}")
        else:
            state += ", no coverage data"
            missing.append(f"{group}/{test}")
        runs.append((f"{group}/{test}", state))
    if not data:
        sys.exit("no coverage data found, run the suite target first")

    # merge and annotate
    merged = os.path.join(args.dir, "merged.dat")
    annotated = os.path.join(args.dir, "annotated")
    subprocess.run(["verilator_coverage", "--write", merged] + data, check=True)
    subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-all", "--annotate-min", "1", merged],
                   check=True, stdout=subprocess.DEVNULL)

    # Points of a module instantiated more than once are summed over its
    # instances, so a line counts as covered when any instance reaches it.
    try:
        all_points, covers = read_points(merged)
    except ValueError as error:
        sys.exit(str(error))
    points = {k: v for k, v in all_points.items() if k[0].startswith("rtl/")}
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

    # cover points
    names = read_cover_names(args.cover_source)
    cover_waivers = read_cover_waivers(args.cover_waivers)
    cover_failures = []
    report.append("")
    report.append(f"{'cover point':32} {'count':>8}  runs that hit it")
    for name in names:
        count = covers.get(name)
        where = hits.get(name, [])
        shown = ", ".join(where[:3]) + (f" and {len(where) - 3} more" if len(where) > 3 else "")
        if count is None:
            report.append(f"{name:32} {'absent':>8}  not in the coverage data")
            cover_failures.append(f"{name} is not in the coverage data")
        elif name in cover_waivers:
            reason, number = cover_waivers[name]
            report.append(f"{name:32} {count:8}  waived: {reason}")
            if count:
                cover_failures.append(f"{args.cover_waivers}:{number}: {name} is hit, remove its waiver")
        else:
            report.append(f"{name:32} {count:8}  {shown if count else 'NOT HIT'}")
            if not count:
                cover_failures.append(f"{name} is not hit")
    for name, (reason, number) in cover_waivers.items():
        if name not in names:
            cover_failures.append(f"{args.cover_waivers}:{number}: no cover point named {name}")
    hit = sum(1 for name in names if covers.get(name))
    report.append(f"cover points hit {hit}/{len(names)}, waived {len(set(names) & set(cover_waivers))}")

    report.append("")
    report.append("runs")
    for name, state in runs:
        report.append(f"  {state:5} {name}")
    for text in stale:
        report.append(f"stale waiver: {text}")
    for text in cover_failures:
        report.append(f"cover point failure: {text}")
    for name in missing:
        report.append(f"no coverage data: {name}")

    # Uncovered points are listed by file and line for review beside the annotation.
    with open(os.path.join(args.dir, "uncovered.txt"), "w") as out:
        for key in sorted(uncovered):
            out.write(f"{key[0]}:{key[1]} {key[4]:9} {source_line(cache, key[0], key[1])}\n")
    with open(os.path.join(args.dir, "report.txt"), "w") as out:
        out.write("\n".join(report) + "\n")
    print("\n".join(report))
    print(f"annotated sources in {annotated}, uncovered points in {os.path.join(args.dir, 'uncovered.txt')}")

    if stale or cover_failures or missing:
        return 1
    if line_percent < args.min or branch_percent < args.min:
        print(f"coverage below {args.min:.0f}% of lines and branches")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
