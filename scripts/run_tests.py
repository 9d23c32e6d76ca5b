#!/usr/bin/env python3
"""Run the unit tests, the model self-test and the top-level cases; print a summary."""
import argparse
import concurrent.futures
import glob
import os
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.path.join(ROOT, "build")
KNOWN = os.path.join(ROOT, "dv", "tests", "known_failures.txt")


def known_failures():
    known = {}
    if os.path.exists(KNOWN):
        for line in open(KNOWN):
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def run(cmd, log, timeout):
    start = time.time()
    with open(log, "w") as out:
        try:
            code = subprocess.run(cmd, shell=True, cwd=ROOT, stdout=out,
                                  stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            out.write(f"\ntime-out after {timeout} s\n")
            code = -1
    return code, time.time() - start


def unit_tests():
    tests = []
    for mk in sorted(glob.glob(os.path.join(ROOT, "dv", "unit", "*", "unit.mk"))):
        name = os.path.basename(os.path.dirname(mk))
        tests.append((f"unit/{name}", f"make --no-print-directory test-{name}", 900))
    if os.path.exists(os.path.join(ROOT, "dv", "model", "test_model.py")):
        tests.append(("model/self_test", "python3 dv/model/test_model.py", 600))
    if os.path.exists(os.path.join(ROOT, "dv", "model", "tcn_align.py")):
        tests.append(("model/align_self_test", "python3 dv/model/tcn_align.py", 600))
    return tests


def top_tests(seed):
    tests = []
    sim = os.path.join(BUILD, "top", "Vtb_top")
    for case in sorted(glob.glob(os.path.join(ROOT, "dv", "tests", "cases", "*.json"))):
        name = os.path.splitext(os.path.basename(case))[0]
        out = os.path.join(BUILD, "cases", name)
        cmd = (f"rm -rf {out} && mkdir -p {out} && "
               f"python3 dv/model/gen_case.py {case} {out} && "
               f"{sim} +case={out} +verilator+rand+reset+2 +verilator+seed+{seed} && "
               f"python3 dv/model/check_case.py {out}")
        tests.append((f"top/{name}", cmd, 1800))
    return tests


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", choices=["unit", "top"], default=None)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--no-build", action="store_true")
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()

    os.makedirs(os.path.join(BUILD, "logs"), exist_ok=True)
    tests = []
    if args.only != "top":
        tests += unit_tests()
    if args.only != "unit":
        code = 0
        if not args.no_build:
            code, _ = run(f"make --no-print-directory build-top JOBS={args.jobs}",
                          os.path.join(BUILD, "logs", "build-top.log"), 1800)
        if code != 0:
            tests.append(("top/build", "false", 10))
        else:
            tests += top_tests(args.seed)
    if args.names:
        tests = [t for t in tests if any(n in t[0] for n in args.names)]
    if not tests:
        print("no test found")
        print("0 passed, 1 failed")
        return 1

    known = known_failures()
    results = {}
    # unit builds use several threads each, so run them with fewer workers
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {}
        for name, cmd, timeout in tests:
            log = os.path.join(BUILD, "logs", name.replace("/", "_") + ".log")
            futures[pool.submit(run, cmd, log, timeout)] = (name, log)
        for future in concurrent.futures.as_completed(futures):
            name, log = futures[future]
            code, seconds = future.result()
            results[name] = (code, seconds, log)
            state = "PASS" if code == 0 else ("KNOWN" if name in known else "FAIL")
            print(f"{state:5} {name} ({seconds:.0f} s)", flush=True)
            if state == "FAIL":
                tail = open(log).read().splitlines()[-15:]
                print("\n".join("    " + line for line in tail), flush=True)

    passed = sum(1 for c, _, _ in results.values() if c == 0)
    known_failed = [n for n, (c, _, _) in results.items() if c != 0 and n in known]
    failed = [n for n, (c, _, _) in results.items() if c != 0 and n not in known]
    for name in sorted(known_failed):
        print(f"known failure: {name}: {known[name]}")
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
