#!/usr/bin/env python3
"""Run the unit tests, the model self-tests and the top-level cases of both blocks; print a summary."""
import argparse
import concurrent.futures
import glob
import json
import os
import re
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
KNOWN = os.path.join(ROOT, "dv", "tests", "known_failures.txt")
CASES = os.path.join(ROOT, "dv", "tests", "cases")
BLOCKS = ["hdr", "ltm"]
BUILD_TIMEOUT = 1800


class Test:
    def __init__(self, name, command, timeout, after=None, status=None, weight=0, figures=None):
        self.name = name
        self.command = command
        self.timeout = timeout
        self.after = after
        self.status = status
        self.weight = weight
        self.figures = figures


# pixels a case simulates, to start the longest cases first
def case_weight(path):
    def pixels(item):
        if isinstance(item, dict):
            own = 0
            if isinstance(item.get("width"), int) and isinstance(item.get("height"), int):
                frames = item.get("frames", 1)
                own = item["width"] * item["height"] * (frames if isinstance(frames, int) else 1)
            return own + sum(pixels(value) for value in item.values())
        if isinstance(item, list):
            return sum(pixels(value) for value in item)
        return 0
    try:
        return pixels(json.load(open(path)))
    except (OSError, ValueError):
        return 0


# The testbench's own verdict never reaches the checker's figures, because the
# checker only runs after a passing simulation. Entries naming it are refused all the same.
UNEXCUSED = {"results_file", "status", "mismatches"}


class Entry:
    def __init__(self, figure, value, reason):
        self.figure = figure
        self.value = value
        self.reason = reason


def parse_known(lines, where="known failures", cases=CASES):
    known = {}
    for number, line in enumerate(lines, 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 3)
        if len(fields) < 4:
            raise ValueError(f"{where}:{number}: expected a test, a figure, its value and a reason")
        name, figure, value, reason = fields
        group, _, case = name.partition("/")
        if group != "top" or not os.path.exists(os.path.join(cases, case + ".json")):
            raise ValueError(f"{where}:{number}: {name} is not a merge case")
        if figure in UNEXCUSED:
            raise ValueError(f"{where}:{number}: {figure} is the testbench's own verdict")
        if figure in known.setdefault(name, {}):
            raise ValueError(f"{where}:{number}: {name} lists {figure} twice")
        known[name][figure] = Entry(figure, value, reason)
    return known


def known_failures():
    if not os.path.exists(KNOWN):
        return {}
    return parse_known(open(KNOWN).read().splitlines(), os.path.relpath(KNOWN, ROOT))


def read_figures(path):
    try:
        return json.load(open(path))
    except (OSError, ValueError):
        return None


def same_value(measured, listed):
    try:
        return float(measured) == float(listed)
    except ValueError:
        return measured == listed


# True when the measured value lies nearer the limit than the listed one, None
# when the figure has no order, such as a vector
def better(measured, listed, limit):
    operator, _, bound = limit.rpartition(" ")
    try:
        measured, listed, bound = float(measured), float(listed), float(bound)
    except ValueError:
        return None
    if operator == "<=":
        return measured < listed
    if operator == ">=":
        return measured > listed
    return abs(measured - bound) < abs(listed - bound)


# A listed case is known only when the checker ran to its end with exit code 1
# and every failing figure is a listed one at exactly its listed value. Any
# other value, better or worse, fails the case, so that the list stays true.
def verdict(code, figures, entries):
    if not entries:
        return ("PASS" if code == 0 else "FAIL"), []
    if figures is None:
        return "FAIL", ["no figures recorded: the simulation or the checker stopped first"]

    notes = []
    stale = False
    for entry in entries.values():
        measured = [f for f in figures if f["name"] == entry.figure]
        if not measured:
            notes.append(f"{entry.figure} not measured by this case, remove the entry")
            stale = True
            continue
        for figure in measured:
            if figure["pass"]:
                notes.append(f"{entry.figure} {figure['value']} passes its limit "
                             f"{figure['limit']} now, remove the entry")
                stale = True
            elif not same_value(figure["value"], entry.value):
                direction = {True: "better", False: "worse", None: "other"}[
                    better(figure["value"], entry.value, figure["limit"])]
                notes.append(f"{entry.figure} {figure['value']} is {direction} than the "
                             f"listed {entry.value}, update the entry")
                stale = True
            else:
                notes.append(f"{entry.figure} {figure['value']} as listed: {entry.reason}")
    others = [f for f in figures if not f["pass"] and f["name"] not in entries]
    for figure in others:
        notes.append(f"{figure['name']} {figure['value']} fails its limit {figure['limit']}")
    if stale or others or code != 1:
        if code not in (0, 1):
            notes.append(f"exit code {code}")
        return "FAIL", notes
    return "KNOWN", notes


# The command runs in its own process group, so that a time-out also stops the
# simulator under the shell. The processor time counts every process below it.
def run(cmd, log, timeout):
    start = time.time()
    with open(log, "w") as out:
        process = subprocess.Popen(cmd, shell=True, cwd=ROOT, stdout=out,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        expired = threading.Event()

        def stop():
            expired.set()
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
        timer = threading.Timer(timeout, stop)
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
        code = -1 if expired.is_set() else process.returncode
        if expired.is_set():
            out.write(f"\ntime-out after {timeout} s\n")
    return code, time.time() - start, usage.ru_utime + usage.ru_stime


def make(target, args):
    return f"make --no-print-directory {target} BUILD={args.build} JOBS={args.jobs} SEED={args.seed}"


# A merge unit testbench runs from its coverage build when coverage is asked for.
def unit_tests(args):
    tests = []
    for mk in sorted(glob.glob(os.path.join(ROOT, "dv", "unit", "*", "unit.mk"))):
        name = os.path.basename(os.path.dirname(mk))
        if args.coverage and os.path.exists(os.path.join(ROOT, "dv", "unit", name, "tb.f")):
            unit = os.path.join(args.coverage, "unit", name)
            command = (f"{make(f'cov-build-{name}', args)} && rm -f {unit}/coverage.dat && "
                       f"{unit}/Vtb_{name} +verilator+rand+reset+2 +verilator+seed+{args.seed} "
                       f"+seed={args.seed} +verilator+coverage+file+{unit}/coverage.dat")
            status = os.path.join(args.coverage, "runs", f"unit_{name}")
            tests.append(Test(f"unit/{name}", command, 900, status=status))
        else:
            tests.append(Test(f"unit/{name}", make(f"test-{name}", args), 900))
    if os.path.exists(os.path.join(ROOT, "dv", "model", "test_model.py")):
        tests.append(Test("model/self_test", "python3 dv/model/test_model.py", 600))
    if os.path.exists(os.path.join(ROOT, "dv", "model", "tcn_align.py")):
        tests.append(Test("model/align_self_test", "python3 dv/model/tcn_align.py", 600))
    tests.append(Test("harness/self_test", "python3 scripts/test_run_tests.py", 300))
    return tests


# a tone-mapping unit test is named by its UNIT_TB line, which carries the ltm_ prefix
def ltm_unit_tests(args):
    tests = []
    for mk in sorted(glob.glob(os.path.join(ROOT, "dv", "ltm", "unit", "*", "unit.mk"))):
        for name in re.findall(r"UNIT_TB\s*,\s*([\w-]+)\s*,", open(mk).read()):
            tests.append(Test(f"unit/{name}", make(f"test-{name}", args), 900))
    if os.path.exists(os.path.join(ROOT, "dv", "ltm", "model", "test_ltm_model.py")):
        tests.append(Test("model/ltm_self_test", "python3 dv/ltm/model/test_ltm_model.py", 600))
    return tests


def top_tests(args):
    if args.coverage:
        build = Test("top/build", make("cov-build-top", args), BUILD_TIMEOUT)
        sim = os.path.join(args.coverage, "top", "Vtb_top")
        cases = os.path.join(args.coverage, "cases")
    else:
        build = Test("top/build", make("build-top", args), BUILD_TIMEOUT)
        sim = os.path.join(args.build, "top", "Vtb_top")
        cases = os.path.join(args.build, "cases")
    build = None if args.no_build else build
    tests = [build] if build else []
    for case in sorted(glob.glob(os.path.join(ROOT, "dv", "tests", "cases", "*.json"))):
        name = os.path.splitext(os.path.basename(case))[0]
        out = os.path.join(cases, name)
        coverage = f" +verilator+coverage+file+{out}/coverage.dat" if args.coverage else ""
        command = (f"rm -rf {out} && mkdir -p {out} && "
                   f"python3 dv/model/gen_case.py {case} {out} && "
                   f"{sim} +case={out} +verilator+rand+reset+2 +verilator+seed+{args.seed}{coverage} && "
                   f"python3 dv/model/check_case.py {out}")
        status = os.path.join(args.coverage, "runs", f"top_{name}") if args.coverage else None
        tests.append(Test(f"top/{name}", command, 1800, after=build, status=status,
                          weight=case_weight(case), figures=os.path.join(out, "figures.json")))
    return tests


def ltm_top_tests(args):
    build = None if args.no_build else Test("top_ltm/build", make("build-ltm-top", args), BUILD_TIMEOUT)
    tests = [build] if build else []
    sim = os.path.join(args.build, "ltm_top", "Vtb_ltm_top")
    for case in sorted(glob.glob(os.path.join(ROOT, "dv", "ltm", "tests", "cases", "*.json"))):
        name = os.path.splitext(os.path.basename(case))[0]
        out = os.path.join(args.build, "ltm_cases", name)
        command = (f"rm -rf {out} && mkdir -p {out} && "
                   f"python3 dv/ltm/model/gen_case.py {case} {out} && "
                   f"{sim} +case={out} +verilator+rand+reset+2 +verilator+seed+{args.seed} && "
                   f"python3 dv/ltm/model/check_case.py {out}")
        tests.append(Test(f"top_ltm/{name}", command, 3600, after=build, weight=case_weight(case)))
    return tests


# A result is kept as code, seconds, processor seconds, log, state and notes.
def print_result(name, result):
    code, seconds, cpu, log, state, notes = result
    print(f"{state:5} {name} ({seconds:.0f} s, {cpu:.0f} s cpu)", flush=True)
    for note in notes:
        print(f"    {note}", flush=True)
    if state == "FAIL":
        tail = open(log).read().splitlines()[-15:] if os.path.exists(log) else ["no log"]
        print("\n".join("    " + line for line in tail), flush=True)


# A build counts through the cases behind it, which fail unrun when it fails.
def summarize(results):
    cpu = sum(r[2] for r in results.values()) / 60
    results = {n: r for n, r in results.items() if not n.endswith("/build")}
    passed = [n for n, r in results.items() if r[4] == "PASS"]
    known = [n for n, r in results.items() if r[4] == "KNOWN"]
    failed = [n for n, r in results.items() if r[4] not in ("PASS", "KNOWN")]
    for name in sorted(known):
        for note in results[name][5]:
            print(f"known failure: {name}: {note}")
    print(f"processor time {cpu:.1f} min, builds included")
    print(f"{len(known)} known, counted neither as passed nor as failed")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


# A build is a test of its own, and the cases behind it are queued only once
# it has passed, so a broken build fails every case instead of hiding them.
def run_all(tests, args, known):
    results = {}
    lock = threading.Lock()
    done = threading.Condition(lock)
    pending = [0]

    def finish(test, code, seconds, cpu, log, figures=None):
        state, notes = verdict(code, figures, known.get(test.name, {}))
        if test.status:
            os.makedirs(os.path.dirname(test.status), exist_ok=True)
            open(test.status, "w").write(state + "\n")
        with lock:
            results[test.name] = (code, seconds, cpu, log, state, notes)
            print_result(test.name, results[test.name])

    def log_path(test):
        return os.path.join(args.build, "logs", test.name.replace("/", "_") + ".log")

    def execute(test):
        try:
            # a stale file would otherwise vouch for a run that never reached the checker
            if test.figures and os.path.exists(test.figures):
                os.remove(test.figures)
            code, seconds, cpu = run(test.command, log_path(test), test.timeout)
            figures = read_figures(test.figures) if test.figures else None
            finish(test, code, seconds, cpu, log_path(test), figures)
            for waiting in sorted([t for t in tests if t.after is test], key=lambda t: -t.weight):
                if code == 0:
                    submit(waiting)
                    continue
                open(log_path(waiting), "w").write(f"not run: {test.name} failed\n")
                finish(waiting, 1, 0.0, 0.0, log_path(waiting))
                with lock:
                    pending[0] -= 1
        except Exception as error:
            print(f"{test.name}: {error}", flush=True)
        finally:
            with lock:
                pending[0] -= 1
                done.notify_all()

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        def submit(test):
            pool.submit(execute, test)

        with lock:
            pending[0] = len(tests)
        # builds first, because every case behind one waits for it
        for test in sorted([t for t in tests if t.after is None],
                           key=lambda t: not t.name.endswith("/build")):
            submit(test)
        with lock:
            while pending[0] > 0:
                done.wait()
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", choices=["unit", "top"], default=None)
    parser.add_argument("--block", choices=BLOCKS, default=None)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", default=os.path.join(ROOT, "build"))
    parser.add_argument("--no-build", action="store_true")
    parser.add_argument("--coverage", metavar="DIR",
                        help="run the merge cases and unit testbenches from their coverage builds in DIR")
    parser.add_argument("--covered-only", action="store_true",
                        help="run only the tests that --coverage instruments")
    parser.add_argument("--record", metavar="FILE",
                        help="keep the results in FILE and leave the verdict to a later --report")
    parser.add_argument("--report", metavar="FILE",
                        help="print the summary of the results kept in FILE without running anything")
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    if args.coverage:
        args.coverage = os.path.abspath(args.coverage)
    try:
        known = known_failures()
    except ValueError as error:
        print(error)
        print("0 passed, 1 failed")
        return 1

    if args.report:
        if not os.path.exists(args.report):
            print(f"no results in {args.report}")
            print("0 passed, 1 failed")
            return 1
        results = json.load(open(args.report))
        for name in sorted(results):
            print_result(name, results[name])
        return summarize(results)

    os.makedirs(os.path.join(args.build, "logs"), exist_ok=True)
    blocks = [args.block] if args.block else BLOCKS
    tests = []
    if args.only != "top":
        if "hdr" in blocks:
            tests += unit_tests(args)
        if "ltm" in blocks:
            tests += ltm_unit_tests(args)
    if args.only != "unit":
        if "hdr" in blocks:
            tests += top_tests(args)
        if "ltm" in blocks:
            tests += ltm_top_tests(args)
    if args.covered_only:
        tests = [t for t in tests if t.status or (t.name == "top/build" and args.coverage)]
    if args.names:
        # a name with its group, such as top/refusals, is matched exactly
        tests = [t for t in tests if t.name.endswith("/build")
                 or any(n == t.name if "/" in n else n in t.name for n in args.names)]
        builds = {t.after.name for t in tests if t.after}
        tests = [t for t in tests if not t.name.endswith("/build") or t.name in builds]
    if not [t for t in tests if not t.name.endswith("/build")]:
        print("no test found")
        print("0 passed, 1 failed")
        return 1

    results = run_all(tests, args, known)
    if len(results) != len(tests):
        print(f"{len(tests) - len(results)} tests did not report")
        results.update({t.name: (1, 0.0, 0.0, "", "FAIL", ["no result"])
                        for t in tests if t.name not in results})
    if args.record:
        json.dump(results, open(args.record, "w"), indent=1, sort_keys=True)
        return 0
    return summarize(results)


if __name__ == "__main__":
    sys.exit(main())
