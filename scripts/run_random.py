#!/usr/bin/env python3
import argparse
import concurrent.futures
import json
import os
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.path.join(ROOT, "build")
SIM = os.path.join(BUILD, "top", "Vtb_top")


def run_seed(seed, timeout):
    out = os.path.join(BUILD, "random", f"seed_{seed}")
    subprocess.run(["rm", "-rf", out])
    os.makedirs(out)
    case = os.path.join(out, "case.json")
    steps = [
        ("draw", ["python3", "dv/model/random_case.py", str(seed), case]),
        ("model", ["python3", "dv/model/gen_case.py", case, out]),
        ("sim", [SIM, f"+case={out}", "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]),
        ("check", ["python3", "dv/model/check_case.py", out]),
    ]
    start = time.time()
    for name, cmd in steps:
        with open(os.path.join(out, f"{name}.log"), "w") as log:
            try:
                code = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                      timeout=timeout).returncode
            except subprocess.TimeoutExpired:
                code = "time-out"
        if code != 0:
            return seed, f"{name} {code}", time.time() - start
    return seed, "PASS", time.time() - start


def main():
    parser = argparse.ArgumentParser(description="draw, run and check random cases")
    parser.add_argument("first", type=int)
    parser.add_argument("count", type=int)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--keep", action="store_true", help="keep the files of passing seeds")
    args = parser.parse_args()

    failed = []
    summary = os.path.join(BUILD, "random", "summary.txt")
    os.makedirs(os.path.dirname(summary), exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool, \
            open(summary, "a") as log:
        seeds = range(args.first, args.first + args.count)
        for future in concurrent.futures.as_completed(
                [pool.submit(run_seed, seed, args.timeout) for seed in seeds]):
            seed, state, seconds = future.result()
            cycles = ""
            results = os.path.join(BUILD, "random", f"seed_{seed}", "results.txt")
            if os.path.exists(results):
                cycles = next((line.split()[1] for line in open(results)
                               if line.startswith("cycles ")), "")
            line = f"{seed} {state} {seconds:.0f} s {cycles} cycles"
            print(line, flush=True)
            log.write(line + "\n")
            log.flush()
            if state != "PASS":
                failed.append(seed)
            elif not args.keep:
                subprocess.run(["rm", "-rf", os.path.join(BUILD, "random", f"seed_{seed}")])
    print(f"{args.count - len(failed)} passed, {len(failed)} failed: {json.dumps(failed)}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
