#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants/mutants.tsv, or run them against their tests.

The mutants are deliberate test bugs. Each is applied to a copy of the tree and
never to the product.
"""
import argparse
import concurrent.futures
import csv
import glob
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WORK = os.path.join(ROOT, "build", "mutants")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"]

# fixed operator list, tried in this order on the drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=\s*'0;", "<= '1;"),
    (r"\+ 1'b1", "- 1'b1"),
    (r"- 1'b1", "+ 1'b1"),
    (r"\s>=\s", " > "),
    (r"\s<\s", " <= "),
    (r"\s>\s", " >= "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"\s\+\s", " - "),
    (r"\s-\s", " + "),
    (r"<<", ">>"),
    (r">>", "<<"),
    (r"\s&\s", " | "),
    (r"\s\|\s", " & "),
    (r"!(?=[a-z_(])", ""),
    (r"~(?=[a-z_(])", ""),
]

CONTROL = re.compile(r"valid|ready|state|count|ptr|last|start|done|busy|flush|halt|"
                     r"pending|full|empty|grant|select|enable|_en\b|first|idle|id_")

# test that catches each unit's mutants
UNIT_TESTS = {
    "tile_fetch": "unit/tile_fetch",
    "merge": "unit/merge",
    "job_ctrl": "top/video_pair",
    "ingress": "top/video_pair",
    "out_write": "top/video_pair",
    "motion_est": "unit/motion_est",
    "denoise": "top/denoise_bayer_phases",
}


def candidate_lines(unit, source=None):
    lines = []
    pattern = source if source else os.path.join("rtl", unit, "*.sv")
    for path in sorted(glob.glob(os.path.join(ROOT, pattern))):
        rel = os.path.relpath(path, ROOT)
        in_block_comment = False
        for number, text in enumerate(open(path), start=1):
            stripped = text.strip()
            if in_block_comment:
                in_block_comment = "*/" not in stripped
                continue
            if stripped.startswith("/*"):
                in_block_comment = "*/" not in stripped
                continue
            if (not stripped or stripped.startswith("//") or stripped.startswith("assert")
                    or stripped.startswith("import") or stripped.startswith("module")
                    or stripped.startswith("localparam") or stripped.startswith("parameter")):
                continue
            if any(re.search(pattern, text.split("//")[0]) for pattern, _ in OPERATORS):
                kind = "control" if CONTROL.search(text) else "data"
                lines.append((rel, number, text.rstrip("\n"), kind))
    return lines


def shuf(items, seed):
    """Order items with coreutils shuf, seeded so that a draw can be repeated."""
    source = os.path.join(WORK, f"seed-{seed}")
    os.makedirs(WORK, exist_ok=True)
    with open(source, "wb") as out:
        out.write((str(seed) * 4096).encode())
    text = "\n".join(str(i) for i in range(len(items))) + "\n"
    order = subprocess.run(["shuf", f"--random-source={source}"], input=text,
                           capture_output=True, text=True, check=True).stdout.split()
    return [items[int(i)] for i in order]


def mutate(text, seed):
    code, sep, comment = text.partition("//")
    start = seed % len(OPERATORS)
    for k in range(len(OPERATORS)):
        pattern, replacement = OPERATORS[(start + k) % len(OPERATORS)]
        if re.search(pattern, code):
            return re.sub(pattern, replacement, code, count=1) + sep + comment
    return None


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        rows = [r for r in csv.DictReader((l for l in handle if not l.startswith("#")),
                                          delimiter="\t")]
    return rows


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        handle.write("# deliberate test bugs: each row is applied to a copy of the tree, "
                     "never to the product\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table()
    taken = {(r["file"], int(r["line"])) for r in rows}
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    # a unit, or one file of a unit given by its path
    for target in args.units:
        source = target if target.endswith(".sv") else None
        unit = source.split("/")[1] if source else target
        pool = [c for c in candidate_lines(unit, source) if (c[0], c[1]) not in taken]
        control = shuf([c for c in pool if c[3] == "control"], args.seed + next_id)
        data = shuf([c for c in pool if c[3] == "data"], args.seed + next_id + 1)
        picked = []
        while len(picked) < args.count and (control or data):
            source = control if (len(picked) % 2 == 0 and control) or not data else data
            picked.append(source.pop(0))
        for rel, number, text, kind in picked:
            new = mutate(text, args.seed + next_id)
            if new is None or new == text:
                continue
            rows.append({"id": str(next_id), "unit": unit, "file": rel, "line": str(number),
                         "kind": kind, "old": text.strip(), "new": new.strip(),
                         "test": UNIT_TESTS[unit], "waiver": ""})
            next_id += 1
    if len(rows) > 30:
        sys.exit("the table would exceed 30 mutants")
    write_table(rows)
    print(f"{len(rows)} mutants in {os.path.relpath(TABLE, ROOT)}")


def test_commands(test, tree):
    kind, name = test.split("/", 1)
    make = f"make --no-print-directory -C {tree} JOBS=2"
    if kind == "unit":
        return f"{make} build-{name}", f"{make} test-{name}"
    return (f"{make} build-top",
            f"cd {tree} && python3 scripts/run_tests.py --only top --jobs 1 --no-build {name}")


def copy_tree(destination):
    if os.path.exists(destination):
        shutil.rmtree(destination)
    os.makedirs(destination)
    for item in ["rtl", "dv", "sw", "scripts", "syn", "Makefile"]:
        source = os.path.join(ROOT, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(destination, item))
        elif os.path.exists(source):
            shutil.copy(source, destination)


def run_one(row):
    tree = os.path.join(WORK, f"m{row['id']}")
    copy_tree(tree)
    path = os.path.join(tree, row["file"])
    lines = open(path).read().split("\n") if os.path.exists(path) else []
    # the drawn line is found by its text, nearest to where it was drawn
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return row, "line gone", ""
    number = min(matches, key=lambda i: abs(i + 1 - int(row["line"])))
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    build, test = test_commands(row["test"], tree)
    result = subprocess.run(build, shell=True, capture_output=True, text=True, timeout=1800)
    if result.returncode != 0:
        return row, "build error", (result.stdout + result.stderr)[-2000:]
    result = subprocess.run(test, shell=True, capture_output=True, text=True, timeout=1800)
    log = result.stdout + result.stderr
    if result.returncode != 0:
        return row, "killed", ""
    if row["waiver"].startswith("eqy "):
        if prove_equivalent(row, tree):
            return row, "proved equivalent", ""
        return row, "survived", "eqy did not prove the mutant equivalent"
    return row, "survived", log[-2000:]


STUBS = """
module tcn_sram_1p #(parameter int unsigned DEPTH = 256, parameter int unsigned WIDTH = 32,
  parameter bit MACRO = 1'b0, localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1) (
  input logic clk_i, input logic req_i, input logic we_i, input logic [AddrW-1:0] addr_i,
  input logic [WIDTH-1:0] wdata_i, output logic [WIDTH-1:0] rdata_o);
endmodule
module tcn_sram_1r1w #(parameter int unsigned DEPTH = 256, parameter int unsigned WIDTH = 32,
  parameter int unsigned LANES = 1, parameter bit READ_HOLD = 1'b1, parameter bit MACRO = 1'b0,
  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1) (input logic clk_i,
  input logic we_i, input logic [LANES-1:0] wlane_i, input logic [AddrW-1:0] waddr_i,
  input logic [WIDTH-1:0] wdata_i, input logic re_i, input logic [AddrW-1:0] raddr_i,
  output logic [WIDTH-1:0] rdata_o);
endmodule
module tcn_clock_gate (input logic clk_i, input logic en_i, input logic test_en_i,
  output logic clk_o);
endmodule
"""


def rtl_files(tree, unit):
    """The package, the common library and the unit's own sources, without RAM models."""
    files = [os.path.join(tree, "rtl/pkg/tcn_pkg.sv"), os.path.join(tree, "rtl/lib/tcn_fifo.sv"),
             os.path.join(tree, "rtl/lib/tcn_recip_table.sv")]
    for line in open(os.path.join(tree, "rtl", unit, f"{unit}.f")):
        line = line.strip()
        if line and not line.startswith("-") and "/pkg/tcn_pkg.sv" not in line:
            files.append(os.path.join(tree, line))
    return files


def prove_equivalent(row, tree):
    """Prove with eqy that the mutated module matches the original one."""
    module = row["waiver"].split()[1]
    work = os.path.join(tree, "eqy")
    os.makedirs(work, exist_ok=True)
    stubs = os.path.join(work, "stubs.sv")
    open(stubs, "w").write(STUBS)

    def section(root):
        sources = " ".join([stubs] + rtl_files(root, row["unit"]))
        return (f"read_slang {sources} --top {module} --empty-blackboxes\n"
                f"prep -top {module}\nmemory_map\nopt_clean\n")
    config = os.path.join(work, "mutant.eqy")
    with open(config, "w") as handle:
        handle.write("[gold]\n" + section(ROOT) + "\n[gate]\n" + section(tree)
                     + "\n[strategy sat]\nuse sat\ndepth 5\n")
    try:
        result = subprocess.run(f"cd {work} && eqy -f mutant.eqy", shell=True,
                                capture_output=True, text=True, timeout=600,
                                env=dict(os.environ, TMPDIR="/tmp"))
    except subprocess.TimeoutExpired:
        return False
    return "PASS" in result.stdout and result.returncode == 0


def baseline_passes(test):
    kind, name = test.split("/", 1)
    if kind == "unit":
        command = f"make --no-print-directory test-{name}"
    else:
        command = f"python3 scripts/run_tests.py --only top --jobs 1 {name}"
    return subprocess.run(command, shell=True, cwd=ROOT, capture_output=True).returncode == 0


def run(args):
    rows = read_table()
    if not rows:
        print("no mutants drawn")
        return 1
    ready = {}
    for test in sorted({r["test"] for r in rows}):
        ready[test] = baseline_passes(test)
        if not ready[test]:
            print(f"not run: {test} does not pass on the product, so its mutants count as failed")
    active = [r for r in rows if ready[r["test"]]]
    failures = len(rows) - len(active)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, log in pool.map(run_one, active):
            waived = (outcome == "survived" and row["waiver"]
                      and not row["waiver"].startswith("eqy "))
            state = "waived" if waived else outcome
            print(f"mutant {row['id']:>2} {row['unit']:10} {row['file']}:{row['line']} {state}")
            if outcome in ("survived", "build error", "line gone") and not waived:
                failures += 1
                if log:
                    print("    " + log.strip().splitlines()[-1])
    print(f"{len(rows) - failures} killed, proved or waived, {failures} not killed or not run")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("units", nargs="+")
    draw_parser.add_argument("--count", type=int, default=4)
    draw_parser.add_argument("--seed", type=int, default=7)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
