#!/usr/bin/env python3
# ============================================================================
# run_coverage.py : runs the regression on the coverage builds
# ============================================================================
"""Runs the lines of the test list on the Verilator builds made for coverage,
each writing its own coverage data, and lists the data of the passing runs for
the merge. The top and vtop lines both run on the Verilator top-level build, so
a test named on both is run once, and the cfr and vcfr lines likewise on the
engine's build, and the dpd and vdpd lines on the predistorter's. The engine's
data and the predistorter's go to lists of their own. Check scripts are not
run, because they read the dumps and add nothing to coverage. The chain
benches have no coverage build: each design's code is measured by its own
benches, so their lines are listed as not run."""

import argparse
import collections
import concurrent.futures
import os
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
from regression import log_results, read_list  # noqa: E402

# Bench of the list: binary folder and name
BINARIES = {
    "top": ("top-{build}", "Vhds_tb"),
    "vtop": ("top-{build}", "Vhds_tb"),
    "arg": ("arg", "Vhds_arg_tb"),
    "asin": ("asin", "Vhds_asin_tb"),
    "cal": ("cal", "Vhds_cal_tb"),
    "cfr": ("cfr-{build}", "Vhds_cfr_tb"),
    "vcfr": ("cfr-{build}", "Vhds_cfr_tb"),
    "dpd": ("dpd-{build}", "Vhds_dpd_tb"),
    "vdpd": ("dpd-{build}", "Vhds_dpd_tb"),
    "dpdaccum": ("dpdaccum", "Vhds_dpd_accum_tb"),
    "dpdupdate": ("dpdupdate", "Vhds_dpd_update_tb"),
}

# Benches whose data is merged into the engine's and the predistorter's figures
ENGINE_BENCHES = {"cfr"}
PREDISTORTER_BENCHES = {"dpd", "dpdaccum", "dpdupdate"}

# Benches of the list that run on no coverage build, with the reason
NOT_RUN = {
    "chain": "the chain bench has no coverage build",
    "dpdchain": "the chain bench has no coverage build",
}

# Benches of the simulator and their Verilator builds, run once for both
SAME_BUILD = {"vtop": "top", "vcfr": "cfr", "vdpd": "dpd"}


def read_tests(path):
    """The list's lines as (bench, build, test, seed), for benches with a build,
    and the count of lines of benches that are not run."""
    entries = []
    skipped = collections.Counter()
    for words in read_list(path, with_reason=False):
        if words[0] in NOT_RUN:
            skipped[words[0]] += 1
            continue
        if words[0] not in BINARIES:
            sys.exit(f"{path}: unknown bench {words[0]}")
        entries.append(tuple(words[:4]))
    return entries, skipped


def run_key(words):
    bench, build, test, seed = words
    return (SAME_BUILD.get(bench, bench), build, test, seed)


def run_one(key, build_dir, run_dir, timeout):
    bench, build, test, seed = key
    folder, binary = BINARIES[bench]
    binary = os.path.join(build_dir, folder.format(build=build), binary)
    out = os.path.abspath(os.path.join(run_dir, "-".join(key)))
    os.makedirs(out, exist_ok=True)
    data = os.path.join(out, "coverage.dat")
    if os.path.exists(data):
        os.remove(data)
    command = [binary, f"+HDS_TEST={test}", f"+HDS_OUT={out}", f"+verilator+seed+{seed}",
               "+verilator+error+limit+1000000", f"+verilator+coverage+file+{data}"]
    # Tests named random_init start the design from a random two-state value
    if test.startswith("random_init"):
        command.append("+verilator+rand+reset+2")
    start = time.time()
    note = ""
    with open(os.path.join(out, "sim.log"), "w", encoding="utf-8") as log:
        try:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=timeout, check=False)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code, note = -1, f"timed out after {timeout} s"
        except OSError as error:
            code, note = -1, str(error)
    ok = code == 0 and log_results(os.path.join(out, "sim.log")) == ["PASS"]
    if ok and not os.path.exists(data):
        ok, note = False, "wrote no coverage data"
    return ok, time.time() - start, out, data, note


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--build-dir", required=True, help="folder of the coverage builds")
    parser.add_argument("--run-dir", required=True)
    parser.add_argument("--data-list", required=True, help="written: data files to merge")
    parser.add_argument("--cfr-data-list", required=True,
                        help="written: data files of the engine's runs to merge")
    parser.add_argument("--dpd-data-list", required=True,
                        help="written: data files of the predistorter's runs to merge")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    known = {run_key(key): reason for key, reason in read_list(args.known, with_reason=True)}
    keys = []
    entries, skipped = read_tests(args.list)
    for words in entries:
        key = run_key(words)
        if key not in keys:
            keys.append(key)
    if not keys:
        sys.exit("no tests in the list")

    start = time.time()
    passed = failed = known_failed = 0
    data_files = []
    engine_files = []
    predistorter_files = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {key: pool.submit(run_one, key, args.build_dir, args.run_dir, args.timeout)
                   for key in keys}
        for key in keys:
            ok, seconds, out, data, note = futures[key].result()
            name = "-".join(key)
            if ok:
                passed += 1
                if key[0] in ENGINE_BENCHES:
                    engine_files.append(data)
                elif key[0] in PREDISTORTER_BENCHES:
                    predistorter_files.append(data)
                else:
                    data_files.append(data)
                print(f"PASS   {name}  {seconds:6.1f} s")
            elif key in known:
                known_failed += 1
                print(f"KNOWN  {name}  {seconds:6.1f} s  {known[key]}  ({out})")
            else:
                failed += 1
                print(f"FAIL   {name}  {seconds:6.1f} s  {note}  ({out})")

    for bench, count in sorted(skipped.items()):
        print(f"NOT RUN  {count} {bench} lines: {NOT_RUN[bench]}")
    for path, files in ((args.data_list, data_files), (args.cfr_data_list, engine_files),
                        (args.dpd_data_list, predistorter_files)):
        with open(path, "w", encoding="utf-8") as handle:
            handle.write("".join(f"{name}\n" for name in files))
    print(f"coverage runs: {passed} passed, {failed} failed, {known_failed} known issues, "
          f"{time.time() - start:.0f} s")
    return 1 if failed or not data_files or not engine_files or not predistorter_files else 0


if __name__ == "__main__":
    sys.exit(main())
