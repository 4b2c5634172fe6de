#!/usr/bin/env python3
# ============================================================================
# run_tests.py : runs the regression list and summarizes it
# ============================================================================
"""Runs every line of the test list through `make sim`, then the line's check
script on the run's output folder. A failing test that the known-issues list
names is reported as known and does not fail the regression."""

import argparse
import concurrent.futures
import os
import subprocess
import sys
import time

from regression import log_results, read_list

# Benches that Verilator builds once before the runs, with their make target
PREBUILT = {"vtop": "verilate", "vcfr": "verilate-cfr", "vdpd": "verilate-dpd"}


def run_one(words, build_dir, prebuilt):
    bench, build, test, seed = words[:4]
    check = words[4] if len(words) == 5 else None
    name = f"{bench}-{build}-{test}-{seed}"
    out = os.path.abspath(os.path.join(build_dir, "run", name))
    os.makedirs(out, exist_ok=True)
    start = time.time()
    if bench in PREBUILT and not prebuilt.get((bench, build), False):
        return name, False, 0.0, out
    command = ["make", "-s", "sim", f"BENCH={bench}", f"BUILD={build}", f"TEST={test}",
               f"SEED={seed}", f"OUT={out}", f"BUILD_DIR={os.path.abspath(build_dir)}"]
    # Tests named random_init start the design from a random two-state value
    if test.startswith("random_init"):
        command.append("RANDOM_STATE=1")
    with open(os.path.join(out, "sim.log"), "w", encoding="utf-8") as log:
        result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, check=False)
    ok = result.returncode == 0 and log_results(os.path.join(out, "sim.log")) == ["PASS"]
    if ok and check:
        with open(os.path.join(out, "check.log"), "w", encoding="utf-8") as log:
            result = subprocess.run([sys.executable, check, out], stdout=log,
                                    stderr=subprocess.STDOUT, check=False)
        ok = result.returncode == 0
    return name, ok, time.time() - start, out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--build-dir", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()

    tests = read_list(args.list, with_reason=False)
    known = dict(read_list(args.known, with_reason=True))
    if not tests:
        sys.exit("no tests in the list")

    # Benches that the simulator does not compile on each run are built once first
    prebuilt = {}
    for bench, build in sorted({tuple(words[:2]) for words in tests if words[0] in PREBUILT}):
        os.makedirs(args.build_dir, exist_ok=True)
        result = subprocess.run(["make", "-s", PREBUILT[bench], f"BUILD={build}",
                                 f"BUILD_DIR={args.build_dir}"], check=False)
        prebuilt[(bench, build)] = result.returncode == 0
        if not prebuilt[(bench, build)]:
            print(f"build of the Verilator bench {bench} failed for {build}")

    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, words, args.build_dir, prebuilt) for words in tests]
        for future, words in zip(futures, tests):
            name, ok, seconds, out = future.result()
            key = tuple(words[:4])
            if ok:
                passed += 1
                note = "  (on the known-issues list, now passes)" if key in known else ""
                print(f"PASS   {name}  {seconds:6.1f} s{note}")
            elif key in known:
                known_failed += 1
                print(f"KNOWN  {name}  {seconds:6.1f} s  {known[key]}  ({out})")
            else:
                failed += 1
                print(f"FAIL   {name}  {seconds:6.1f} s  ({out})")

    print(f"known issues failing: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
