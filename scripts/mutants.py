#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants/mutants.tsv, or run them against their tests.

The mutants are deliberate test bugs. Each is applied to a copy of the tree and
never to the product.
"""
import argparse
import collections
import concurrent.futures
import csv
import fnmatch
import glob
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time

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
    "ltm_ctrl": "unit/ltm_ctrl",
    "ltm_rd": "unit/ltm_axi",
    "ltm_wr": "unit/ltm_axi",
    "ltm_luma": "unit/ltm_luma_pyramid",
    "ltm_pyramid": "unit/ltm_luma_pyramid",
    "ltm_recon": "unit/ltm_recon",
    "ltm_apply": "unit/ltm_apply",
}

# The tone-mapping units share rtl/ltm, so each is a file pattern there.
UNIT_SOURCES = {
    "ltm_ctrl": ["rtl/ltm/tcn_ltm_ctrl*.sv"],
    "ltm_rd": ["rtl/ltm/tcn_ltm_rd*.sv"],
    "ltm_wr": ["rtl/ltm/tcn_ltm_wr*.sv"],
    "ltm_luma": ["rtl/ltm/tcn_ltm_luma*.sv"],
    "ltm_pyramid": ["rtl/ltm/tcn_ltm_pyramid*.sv"],
    "ltm_recon": ["rtl/ltm/tcn_ltm_recon*.sv", "rtl/ltm/tcn_ltm_upsample*.sv",
                  "rtl/ltm/tcn_ltm_divide*.sv"],
    "ltm_apply": ["rtl/ltm/tcn_ltm_apply*.sv"],
}

# most rows each block may draw, and may waive
BLOCK_LIMIT = 30
WAIVER_LIMIT = 2


def block(unit):
    return "ltm" if unit.startswith("ltm_") else "hdr"


def candidate_lines(unit, source=None):
    lines = []
    patterns = [source] if source else UNIT_SOURCES.get(unit, [os.path.join("rtl", unit, "*.sv")])
    paths = sorted({p for pattern in patterns for p in glob.glob(os.path.join(ROOT, pattern))})
    for path in paths:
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


def shuf(items, seed, work):
    """Order items with coreutils shuf, seeded so that a draw can be repeated."""
    source = os.path.join(work, f"seed-{seed}")
    os.makedirs(work, exist_ok=True)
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
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def unit_of(path):
    rel = os.path.relpath(path, ROOT) if os.path.isabs(path) else path
    for unit, patterns in UNIT_SOURCES.items():
        if any(fnmatch.fnmatch(rel, pattern) for pattern in patterns):
            return unit
    return rel.split("/")[1]


def draw(args):
    rows = read_table()
    taken = {(r["file"], int(r["line"])) for r in rows}
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    # A unit, or one file of a unit given by its path, is drawn on its own.
    # With --across the lines of every named unit form one pool.
    groups = [args.units] if args.across else [[target] for target in args.units]
    for group in groups:
        pool = []
        for target in group:
            source = target if target.endswith(".sv") else None
            pool += [c for c in candidate_lines(unit_of(source) if source else target, source)
                     if (c[0], c[1]) not in taken]
        control = shuf([c for c in pool if c[3] == "control"], args.seed + next_id, args.work)
        data = shuf([c for c in pool if c[3] == "data"], args.seed + next_id + 1, args.work)
        added = 0
        while added < args.count and (control or data):
            source = control if (added % 2 == 0 and control) or not data else data
            rel, number, text, kind = source.pop(0)
            new = mutate(text, args.seed + next_id)
            if new is None or new == text:
                continue
            unit = unit_of(rel)
            rows.append({"id": str(next_id), "unit": unit, "file": rel, "line": str(number),
                         "kind": kind, "old": text.strip(), "new": new.strip(),
                         "test": UNIT_TESTS[unit], "waiver": ""})
            next_id += 1
            added += 1
    # a row taken back into the table may leave a block above the limit, so only a
    # block that this draw adds to is held to it
    for name in {block(r["unit"]) for r in rows[len(read_table()):]}:
        if sum(1 for r in rows if block(r["unit"]) == name) > BLOCK_LIMIT:
            sys.exit(f"the table would exceed {BLOCK_LIMIT} mutants in the {name} block")
    write_table(rows)
    print(f"{len(rows)} mutants in {os.path.relpath(TABLE, ROOT)}")


def test_commands(test, tree, build="build"):
    """Build and test commands of a test, run in tree with its build folder."""
    kind, name = test.split("/", 1)
    make = f"make --no-print-directory -C {tree} JOBS=2 BUILD={build}"
    if kind == "unit":
        return f"{make} build-{name}", f"{make} test-{name}"
    target, block = ("build-ltm-top", "ltm") if kind == "top_ltm" else ("build-top", "hdr")
    return (f"{make} {target}",
            f"cd {tree} && python3 scripts/run_tests.py --build {build} --block {block} --only top "
            f"--jobs 1 --no-build {test}")


def testbench(test):
    kind, name = test.split("/", 1)
    return name if kind == "unit" else kind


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


# A time-out returns code None. The command runs in its own process group so
# that a time-out also stops the simulator and compiler under the shell.
def shell(command, timeout):
    process = subprocess.Popen(command, shell=True, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        return None, output
    return process.returncode, output


def apply_mutant(row, work):
    """A copy of the tree with the row's fault, or None when its line is gone."""
    tree = os.path.join(work, f"m{row['id']}")
    copy_tree(tree)
    path = os.path.join(tree, row["file"])
    lines = open(path).read().split("\n") if os.path.exists(path) else []
    # the drawn line is found by its text, nearest to where it was drawn
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None
    number = min(matches, key=lambda i: abs(i + 1 - int(row["line"])))
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    return tree


def run_one(row, work):
    tree = apply_mutant(row, work)
    if tree is None:
        return row, "line gone", ""
    build, test = test_commands(row["test"], tree)
    code, log = shell(build, 1800)
    if code is None:
        return row, "build time-out", log[-2000:]
    if code != 0:
        return row, "build error", log[-2000:]
    code, log = shell(test, 1800)
    if code is None:
        return row, "time-out", log[-2000:]
    if code != 0:
        return row, "killed", ""
    if strategy(row) == "eqy":
        if prove_equivalent(row, tree):
            return row, "proved equivalent", ""
        return row, "survived", "eqy did not prove the mutant equivalent"
    if strategy(row) == "sby":
        outcome, detail = prove_from_reset(row["waiver"].split()[1], row["unit"], tree)
        if outcome == "proved":
            return row, "proved equivalent", ""
        return row, "survived", f"sby did not prove the mutant equivalent from reset: {detail}"
    return row, "survived", log[-2000:]


def strategy(row):
    """The proof named by a waiver field (eqy or sby), or an empty string."""
    words = row["waiver"].split()
    return words[0] if words and words[0] in ("eqy", "sby") else ""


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
    if block(unit) == "ltm":
        files.append(os.path.join(tree, "rtl/lib/tcn_fifo_ram.sv"))
    listing = os.path.join("rtl", "ltm", "ltm.f") if block(unit) == "ltm" else \
        os.path.join("rtl", unit, f"{unit}.f")
    for line in open(os.path.join(tree, listing)):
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
    code, output = shell(f"cd {work} && TMPDIR=/tmp eqy -f mutant.eqy", 1200)
    return code == 0 and "PASS" in output


# In the first cycle every flop without an initial value shows an input named
# after the flop instead of its state. The miter ties the inputs of same-named
# flops together, so both copies start from one arbitrary state.
SHARED_START = r"""
module \$dff (CLK, D, Q);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;
  input CLK;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;
  wire first;
  wire [WIDTH-1:0] state;
  wire [WIDTH-1:0] \_TECHMAP_REPLACE_.init ;
  \$initstate first_cycle (.Y(first));
  \$dff #(.WIDTH(WIDTH), .CLK_POLARITY(CLK_POLARITY)) _TECHMAP_REPLACE_ (.CLK(CLK), .D(D), .Q(state));
  assign Q = first ? \_TECHMAP_REPLACE_.init : state;
endmodule
"""

RESET_FIRST = """
module tcn_seqeq_reset (input logic clk_i, input logic rst_ni);
  logic first = 1'b1;
  always_ff @(posedge clk_i) first <= 1'b0;
  always_comb if (first) assume (!rst_ni);
endmodule
bind {module} tcn_seqeq_reset u_seqeq_reset (.*);
"""


# The design's own assertions are dropped, since only the outputs are compared.
# Every undefined value becomes a free input of its own copy before any pass
# could pick a value for it. The clock gate's latch input while the clock is
# high is the exception: it is never sampled, so the enable that replaces the
# gate takes the open latch's value there. The script stops when a gate is left
# or a flop cannot be named after the wire it drives.
def copy_script(module, unit, root, work, name):
    """Yosys commands that read one copy of module as a flat netlist of plain flops."""
    sources = rtl_files(root, unit) + sorted(glob.glob(os.path.join(root, "rtl/lib/sim/*.sv")))
    return f"""
read_slang --top {module} {' '.join(sources)} {work}/reset.sv
prep -top {module}
flatten
chformal -assert -remove
simplemap t:$logic_and
formalff -declockgate
opt_expr -mux_undef a:src=*tcn_clock_gate.sv*
memory_map -keepdc
opt_clean
select -assert-none t:$dlatch t:$_DLATCH_*
dffunmap
rename -wire t:$dff t:$adff t:$aldff t:$dffsr
async2sync
select -assert-none t:$dff n:$* %i
setundef -anyseq
select -assert-none w:*.init
techmap -max_iter 1 -map {work}/start.v t:$dff a:init %ci1:+[Q] %d
opt_clean
rename {module} {name}
design -stash {name}
"""


# A bounded search runs first, because pdr is slow to find even a short
# difference in a large design. The unbounded proof gets what remains of the
# time limit. Before pdr, signal correspondence merges the flops that are equal
# in both copies in every reachable state, which pdr alone does not manage for
# thousands of them.
def prove_from_reset(module, unit, tree, limit=600):
    """Prove with sby that module in tree matches the product's from reset.

    Returns the outcome (proved, counterexample, time-out or error) and a detail.
    """
    work = os.path.join(tree, "sby")
    os.makedirs(work, exist_ok=True)
    open(os.path.join(work, "start.v"), "w").write(SHARED_START)
    open(os.path.join(work, "reset.sv"), "w").write(RESET_FIRST.format(module=module))
    script = ("[script]" + copy_script(module, unit, ROOT, work, "gold")
              + copy_script(module, unit, tree, work, "gate")
              + "design -copy-from gold -as gold gold\n"
                "design -copy-from gate -as gate gate\n"
                "expose -shared -input w:*.init\n"
                "miter -equiv -flatten -make_assert gold gate miter\n"
                "hierarchy -top miter\n")
    start = time.time()
    for stage, mode, engine in (("bmc", "bmc\ndepth 10", "abc bmc3"),
                                ("prove", "prove", "abc &get -n; &scorr; &put; pdr")):
        budget = limit // 5 if stage == "bmc" else int(limit - (time.time() - start))
        with open(os.path.join(work, f"{stage}.sby"), "w") as handle:
            handle.write(f"[options]\nmode {mode}\ntimeout {budget}\n\n[engines]\n{engine}\n\n{script}")
        code, output = shell(f"cd {work} && TMPDIR=/tmp sby -f {stage}.sby", budget + 60)
        aiger = os.path.join(work, stage, "model", "design_aiger.aig")
        flops = open(aiger, "rb").readline().split()[3].decode() if os.path.exists(aiger) else "no"
        size = f"{time.time() - start:.0f} s, {flops} flops in both copies"
        failed = re.search(r"failed assertion \S+ at *(?:step (\d+))?", output or "")
        if code == 2 and failed:
            return "counterexample", (f"outputs differ in cycle {failed.group(1) or 0}, trace "
                                      f"{os.path.join(work, stage, 'engine_0', 'trace.vcd')}, {size}")
        if stage == "prove" and code == 0 and "DONE (PASS" in output:
            return "proved", size
        if code is None or "DONE (TIMEOUT" in output:
            continue
        if not (stage == "bmc" and code == 0):
            return "error", (output.strip().splitlines() or ["no output"])[-1]
    return "time-out", size


def suite_passes(path):
    """Tests that passed in a suite run newer than every source, or none."""
    if not path or not os.path.exists(path):
        return set()
    newest = max(os.path.getmtime(os.path.join(folder, name))
                 for top in ("rtl", "dv", "scripts")
                 for folder, _, names in os.walk(os.path.join(ROOT, top)) for name in names)
    if os.path.getmtime(path) < newest:
        return set()
    return {name for name, result in json.load(open(path)).items() if result[0] == 0}


# A test whose own run fails on the product makes its mutants count as not
# killed. The product's testbenches are built first, which also fills the
# compiler cache for the mutant builds. A test that passed in a current suite
# run is not run again.
def baselines(tests, work, jobs, passed):
    base = os.path.join(work, "base")
    benches = {}
    for test in sorted(tests):
        benches.setdefault(testbench(test), []).append(test)

    def check(bench):
        build, _ = test_commands(benches[bench][0], ROOT, base)
        code, log = shell(build, 1800)
        if code != 0:
            return {test: False for test in benches[bench]}
        return {test: test in passed or shell(test_commands(test, ROOT, base)[1], 1800)[0] == 0
                for test in benches[bench]}

    ready = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for result in pool.map(check, sorted(benches)):
            ready.update(result)
    return ready


def selected(rows, ids):
    if not ids:
        return rows
    first, _, last = ids.partition("-")
    return [r for r in rows if int(first) <= int(r["id"]) <= int(last or first)]


# Killed mutants that change a flush value (17), a reset value (52) and the
# halt state (3), each with the module compared. The proof must refute every
# one of them with a counterexample.
SELF_CHECK = [("17", "tcn_out_rect"), ("3", "tcn_job_ctrl"), ("52", "tcn_ltm_divide")]


def prove(args):
    """Prove the rows with an sby waiver without their tests, or run the self-check."""
    rows = {r["id"]: r for r in read_table()}
    if args.check:
        targets, expected = SELF_CHECK, "counterexample"
    else:
        targets = [(r["id"], r["waiver"].split()[1]) for r in selected(rows.values(), args.ids)
                   if strategy(r) == "sby"]
        expected = "proved"

    def one(target):
        row, module = rows[target[0]], target[1]
        tree = apply_mutant(row, args.work)
        if tree is None:
            return row, module, "line gone", ""
        return (row, module) + prove_from_reset(module, row["unit"], tree)

    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, module, outcome, detail in pool.map(one, targets):
            print(f"mutant {row['id']:>2} {module} {outcome}: {detail}", flush=True)
            failures += outcome != expected
    print(f"{len(targets) - failures} of {len(targets)} {expected}")
    return 1 if failures or not targets else 0


def run(args):
    table = read_table()
    rows = selected(table, args.ids)
    if not rows:
        print("no mutants drawn")
        return 1
    ready = baselines({r["test"] for r in rows}, args.work, args.jobs, suite_passes(args.suite))
    for test in sorted(test for test, passed in ready.items() if not passed):
        print(f"not run: {test} does not pass on the product, so its mutants count as failed")
    active = [r for r in rows if ready[r["test"]]]
    tally = {}
    for row in rows:
        tally.setdefault(block(row["unit"]), collections.Counter())["rows"] += 1
        if not ready[row["test"]]:
            tally[block(row["unit"])]["not killed or not run"] += 1
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, log in pool.map(lambda row: run_one(row, args.work), active):
            waived = outcome == "survived" and row["waiver"] and not strategy(row)
            state = "waived" if waived else outcome
            print(f"mutant {row['id']:>2} {row['unit']:11} {row['file']}:{row['line']} {state}",
                  flush=True)
            if outcome == "proved equivalent":
                state = f"proved by {strategy(row)}"
            elif outcome != "killed" and not waived:
                state = "not killed or not run"
                if log.strip():
                    print("    " + log.strip().splitlines()[-1], flush=True)
            tally[block(row["unit"])][state] += 1

    # the waiver limit holds for each block's whole table
    for name in sorted({block(r["unit"]) for r in table}):
        waivers = [r["id"] for r in table
                   if block(r["unit"]) == name and r["waiver"] and not strategy(r)]
        if len(waivers) > WAIVER_LIMIT:
            print(f"block {name}: rows {', '.join(waivers)} are waived, more than {WAIVER_LIMIT}")

    kinds = ["killed", "proved by eqy", "proved by sby", "waived", "not killed or not run"]
    total = collections.Counter()
    for name in sorted(tally):
        total.update(tally[name])
        print(f"block {name}: {tally[name]['rows']} rows, "
              + ", ".join(f"{tally[name][kind]} {kind}" for kind in kinds))
    print(f"all: {total['rows']} rows, " + ", ".join(f"{total[kind]} {kind}" for kind in kinds))
    return 1 if total["not killed or not run"] else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("units", nargs="+")
    draw_parser.add_argument("--count", type=int, default=4)
    draw_parser.add_argument("--seed", type=int, default=7)
    draw_parser.add_argument("--across", action="store_true",
                             help="draw --count rows from one pool of the named units' lines")
    draw_parser.add_argument("--work", default=WORK)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--work", default=WORK, help="folder of the mutant trees")
    run_parser.add_argument("--ids", help="one id or a range of ids, such as 31-60")
    run_parser.add_argument("--suite", metavar="FILE",
                            help="results of a suite run, whose passing tests need no baseline run")
    prove_parser = sub.add_parser("prove", help="prove the rows with an sby waiver from reset, "
                                  "without running their tests")
    prove_parser.add_argument("--jobs", type=int, default=2)
    prove_parser.add_argument("--work", default=WORK, help="folder of the mutant trees")
    prove_parser.add_argument("--ids", help="one id or a range of ids, such as 31-60")
    prove_parser.add_argument("--check", action="store_true",
                              help="instead run the self-check, whose killed mutants must each "
                              "be refuted with a counterexample")
    args = parser.parse_args()
    args.work = os.path.abspath(args.work)
    if args.command == "draw":
        draw(args)
        return 0
    return prove(args) if args.command == "prove" else run(args)


if __name__ == "__main__":
    sys.exit(main())
