#!/usr/bin/env python3
# ============================================================================
# run_mutants.py : runs each mutant of the table against its test
# ============================================================================
"""Applies each row of the mutant table to a copy of rtl/ and runs its test.

A row's copy holds the whole of rtl/ with the one line changed, and its file
lists point into the copy. The runner passes the copied lists to `make sim` by
overriding RTL_F_<build> and SVA_F_<build> on the command line, or CFR_RTL_F
and CFR_SVA_F for the benches of the crest-factor reduction engine, so the
tests, models and tool commands are those of the repository. Before the
simulation the copy is elaborated with slang from the top of its design, and
a copy that does not elaborate is reported as not building. A Verilator bench
is built from the copy before its run. The unchanged design runs each test once first,
and a row whose test fails there cannot be judged.

A row is killed when its test fails: a simulation that ends with HDS_RESULT
FAIL (the cycle watchdog included) or with a non-zero exit, or a failing check
script. A build error, a wall-clock time-out or a run that ends without a
result is no kill. A survivor passes only when the waiver file names it as
proved equivalent or waived, and at most two rows are waived. A row whose
drawn test misses its fault while another test sees it is run against that
test, named with a reason in the test change file.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
from regression import log_results, read_list  # noqa: E402

WINDOW = 300  # lines that a recorded line may have moved
MAX_WAIVED = 2
PASSING = {"killed", "equivalent", "waived"}
TABLE_COLUMNS = ["id", "unit", "class", "file", "line", "operator", "test", "old", "new"]

# Top, Makefile settings and overridden file lists of each design. Every bench
# not named in BENCH_DESIGN tests the separator, and only the top bench builds
# other than its default one.
DESIGNS = {
    "separator": {"top": "hds_top", "rtl": "RTL_F_{build}", "sva": "SVA_F_{build}",
                  "params": "PARAMS_{build}", "lists": ("RTL_F_", "SVA_F_"),
                  "builds": ("top",)},
    "engine": {"top": "hds_cfr_top", "rtl": "CFR_RTL_F", "sva": "CFR_SVA_F",
               "params": "CFR_PARAMS_{build}", "lists": ("CFR_RTL_F", "CFR_SVA_F"),
               "builds": ("cfr", "vcfr")},
    "predistorter": {"top": "hds_dpd_top", "rtl": "DPD_RTL_F", "sva": "DPD_SVA_F",
                     "params": "DPD_PARAMS_{build}", "lists": ("DPD_RTL_F", "DPD_SVA_F"),
                     "builds": ("dpd", "vdpd", "dpdaccum", "dpdupdate")},
}
BENCH_DESIGN = {"cfr": "engine", "vcfr": "engine", "dpd": "predistorter",
                "vdpd": "predistorter", "dpdaccum": "predistorter", "dpdupdate": "predistorter"}

# Benches built by Verilator before their run, with their make target
PREBUILT = {"vtop": "verilate", "vcfr": "verilate-cfr", "vdpd": "verilate-dpd"}


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
def read_table(path):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != len(TABLE_COLUMNS):
                sys.exit(f"{path}:{number}: needs {len(TABLE_COLUMNS)} tab-separated fields")
            rows.append(dict(zip(TABLE_COLUMNS, fields)))
    return rows


def read_waivers(path):
    waivers = {}
    if not path or not os.path.exists(path):
        return waivers
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != 3 or fields[1] not in ("equivalent", "waived") or not fields[2]:
                sys.exit(f"{path}:{number}: needs id, equivalent or waived, and a reason")
            waivers[fields[0]] = (fields[1], fields[2])
    if sum(kind == "waived" for kind, _ in waivers.values()) > MAX_WAIVED:
        sys.exit(f"{path}: more than {MAX_WAIVED} rows are waived")
    return waivers


def read_retests(path):
    """Rows whose drawn test missed the fault, with the test that sees it."""
    retests = {}
    if not path or not os.path.exists(path):
        return retests
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != 3 or len(fields[1].split()) != 4 or not fields[2]:
                sys.exit(f"{path}:{number}: needs id, bench build test seed, and a reason")
            retests[fields[0]] = fields[1]
    return retests


def read_tests(path):
    if not os.path.exists(path):
        sys.exit(f"no regression list {path}")
    return {" ".join(words[:4]): words[4] if len(words) == 5 else None
            for words in read_list(path, with_reason=False)}


def make_settings(root):
    """File lists and parameters of each build, as the Makefile sets them."""
    rule = ("mutant-settings: ; @echo $(foreach v,$(sort $(filter RTL_F_% SVA_F_% PARAMS_% "
            "CFR_RTL_F CFR_SVA_F CFR_PARAMS_% DPD_RTL_F DPD_SVA_F DPD_PARAMS_%,$(.VARIABLES))),"
            "$(v)=$(subst $() ,:,$($(v))))")
    result = subprocess.run(["make", "-s", "--no-print-directory", f"--eval={rule}",
                             "mutant-settings"], cwd=root, capture_output=True, text=True,
                            check=False)
    if result.returncode != 0:
        sys.exit(f"cannot read the Makefile's build settings:\n{result.stderr}")
    settings = {}
    for word in result.stdout.split():
        name, _, value = word.partition("=")
        settings[name] = [item for item in value.split(":") if item]
    return settings


# ----------------------------------------------------------------------------
# Mutated copy
# ----------------------------------------------------------------------------
def normalize(text):
    return " ".join(text.split())


def find_line(lines, row):
    """Index of the row's line, or None when it is gone or not unique."""
    wanted = normalize(row["old"])
    matches = [index for index, line in enumerate(lines) if normalize(line) == wanted]
    if len(matches) != 1 or abs(matches[0] + 1 - int(row["line"])) > WINDOW:
        return None
    return matches[0]


def line_present(root, row):
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return False
    with open(path, encoding="utf-8") as handle:
        return find_line(handle.read().split("\n"), row) is not None


def make_copy(root, row, folder):
    """Copies rtl/ into folder, points its file lists into the copy and
    changes the row's line. Returns False when the line is gone."""
    copy = os.path.join(folder, "rtl")
    if os.path.exists(copy):
        shutil.rmtree(copy)
    shutil.copytree(os.path.join(root, "rtl"), copy)
    prefix = os.path.abspath(folder) + "/"
    for name in os.listdir(copy):
        if name.endswith(".f"):
            path = os.path.join(copy, name)
            with open(path, encoding="utf-8") as handle:
                text = handle.read()
            with open(path, "w", encoding="utf-8") as handle:
                handle.write(re.sub(r"(?<![\w./])rtl/", prefix + "rtl/", text))
    path = os.path.join(folder, row["file"])
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index = find_line(lines, row)
    if index is None:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return True


def design_build(test):
    """Design and build that a regression line runs."""
    bench, build = test.split()[:2]
    design = BENCH_DESIGN.get(bench, "separator")
    if bench not in DESIGNS[design]["builds"]:
        build = "default"
    return design, build


def elaborates(root, folder, build, settings, log, design="separator"):
    """slang elaborates the copy's build without error."""
    names = DESIGNS[design]
    lists = settings[names["rtl"].format(build=build)] + settings[names["sva"].format(build=build)]
    command = ["slang", "--top", names["top"], "-q"]
    for item in lists:
        command += ["-f", os.path.join(folder, item) if folder else item]
    for parameter in settings.get(names["params"].format(build=build), []):
        command += ["-G", parameter]
    with open(log, "w", encoding="utf-8") as handle:
        result = subprocess.run(command, cwd=root, stdout=handle, stderr=subprocess.STDOUT,
                                check=False)
    return result.returncode == 0


# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
def run_test(root, test, check, folder, overrides, timeout):
    """Runs one regression line. Returns (verdict, seconds), the verdict one
    of pass, fail, timeout, no-result and no-build."""
    bench, build, name, seed = test.split()
    out = os.path.abspath(os.path.join(folder, "out"))
    os.makedirs(out, exist_ok=True)
    settings = [f"{key}={value}" for key, value in overrides.items()]
    start = time.time()

    # A Verilator bench is built from the copy first, and a failed build is no kill
    if bench in PREBUILT:
        command = ["make", "-s", PREBUILT[bench], f"BUILD={build}",
                   f"BUILD_DIR={os.path.abspath(folder)}"] + settings
        with open(os.path.join(folder, "build.log"), "w", encoding="utf-8") as handle:
            try:
                result = subprocess.run(command, cwd=root, stdout=handle,
                                        stderr=subprocess.STDOUT, check=False, timeout=3600)
            except subprocess.TimeoutExpired:
                return "no-build", time.time() - start
        if result.returncode != 0:
            return "no-build", time.time() - start

    command = ["make", "-s", "sim", f"BENCH={bench}", f"BUILD={build}", f"TEST={name}",
               f"SEED={seed}", f"OUT={out}", f"BUILD_DIR={os.path.abspath(folder)}"]
    command += settings
    # Tests named random_init start the design from a random two-state value
    if name.startswith("random_init"):
        command.append("RANDOM_STATE=1")
    log = os.path.join(folder, "sim.log")
    with open(log, "w", encoding="utf-8") as handle:
        try:
            process = subprocess.Popen(command, cwd=root, stdout=handle,
                                       stderr=subprocess.STDOUT, start_new_session=True)
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            process.wait()
            return "timeout", time.time() - start
    results = log_results(log)
    if not results:
        return "no-result", time.time() - start
    if results != ["PASS"] or code != 0:
        return "fail", time.time() - start
    if check:
        with open(os.path.join(folder, "check.log"), "w", encoding="utf-8") as handle:
            result = subprocess.run([sys.executable, check, out], cwd=root, stdout=handle,
                                    stderr=subprocess.STDOUT, check=False, timeout=timeout)
        if result.returncode != 0:
            return "fail", time.time() - start
    return "pass", time.time() - start


def run_mutant(root, row, folder, settings, tests, baseline, keep):
    """Returns (state, seconds) for one row."""
    os.makedirs(folder, exist_ok=True)
    if not make_copy(root, row, folder):
        return "line-gone", 0.0
    design, build = design_build(row["test"])
    try:
        if not elaborates(root, folder, build, settings, os.path.join(folder, "elab.log"),
                          design):
            return "no-build", 0.0
        overrides = {}
        for key in DESIGNS[design]["lists"]:
            for name in settings:
                if name.startswith(key):
                    overrides[name] = " ".join(os.path.join(os.path.abspath(folder), item)
                                               for item in settings[name])
        timeout = max(60.0, 10.0 * baseline)
        verdict, seconds = run_test(root, row["test"], tests[row["test"]], folder, overrides,
                                    timeout)
    finally:
        if not keep:
            shutil.rmtree(os.path.join(folder, "rtl"), ignore_errors=True)
    states = {"fail": "killed", "pass": "survived", "timeout": "timeout",
              "no-result": "no-result", "no-build": "no-build"}
    return states[verdict], seconds


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n", 1)[0])
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--retests", default="dv/mutants/retests.tsv")
    parser.add_argument("--list", default="dv/tests.list", help="regression list")
    parser.add_argument("--units", default="all",
                        help="units whose rows run, separated by spaces, or all")
    parser.add_argument("--ids", default="", help="only these rows, separated by commas")
    parser.add_argument("--build-dir", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--keep", action="store_true", help="keep the mutated copies")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    all_rows = read_table(os.path.join(root, args.table))
    retests = read_retests(os.path.join(root, args.retests))
    for row in all_rows:
        row["test"] = retests.pop(row["id"], row["test"])
    if retests:
        sys.exit(f"test change for unknown rows {', '.join(sorted(retests))}")
    rows = all_rows
    waivers = read_waivers(os.path.join(root, args.waivers))
    tests = read_tests(os.path.join(root, args.list))
    settings = make_settings(root)
    units = args.units.split()
    if units != ["all"]:
        known = {row["unit"] for row in rows}
        for unit in units:
            if unit not in known:
                sys.exit(f"no rows for unit {unit}")
        rows = [row for row in rows if row["unit"] in units]
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        sys.exit("no rows to run")
    for name in waivers:
        if name not in {row["id"] for row in all_rows}:
            sys.exit(f"waiver for unknown row {name}")
    build_dir = os.path.abspath(args.build_dir)
    os.makedirs(build_dir, exist_ok=True)

    # The unchanged design must elaborate and pass every test used
    builds = sorted({design_build(row["test"]) for row in rows})
    for design, build in builds:
        name = f"elab-{build}.log" if design == "separator" else f"elab-{design}-{build}.log"
        if not elaborates(root, "", build, settings, os.path.join(build_dir, name), design):
            sys.exit(f"the unchanged {design} does not elaborate ({build} build)")
    used = sorted({row["test"] for row in rows if row["test"] in tests})
    baseline = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {test: pool.submit(run_test, root, test, tests[test],
                                     os.path.join(build_dir, "baseline", test.replace(" ", "-")),
                                     {}, 3600) for test in used}
        for test, future in futures.items():
            baseline[test] = future.result()
    for test in used:
        verdict, seconds = baseline[test]
        print(f"baseline  {test:36} {verdict:9} {seconds:6.1f} s")

    # Mutants
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for row in rows:
            if row["test"] not in tests:
                results[row["id"]] = ("no-test", 0.0)
            elif baseline[row["test"]][0] != "pass":
                results[row["id"]] = ("no-baseline", 0.0)
            else:
                futures[row["id"]] = pool.submit(run_mutant, root, row,
                                                 os.path.join(build_dir, row["id"]), settings,
                                                 tests, baseline[row["test"]][1], args.keep)
        for name, future in futures.items():
            results[name] = future.result()

    for row in rows:
        state, seconds = results[row["id"]]
        if state == "survived" and row["id"] in waivers:
            results[row["id"]] = (waivers[row["id"]][0], seconds)

    # Summary
    print()
    print(f"{'id':4} {'unit':12} {'class':8} {'operator':13} {'test':36} {'state':12} seconds")
    with open(os.path.join(build_dir, "results.tsv"), "w", encoding="utf-8") as handle:
        for row in rows:
            state, seconds = results[row["id"]]
            print(f"{row['id']:4} {row['unit']:12} {row['class']:8} {row['operator']:13} "
                  f"{row['test']:36} {state:12} {seconds:7.1f}")
            handle.write("\t".join([row["id"], row["unit"], row["test"], state,
                                    f"{seconds:.1f}"]) + "\n")
    print()
    for unit in sorted({row["unit"] for row in rows}):
        states = [results[row["id"]][0] for row in rows if row["unit"] == unit]
        counts = ", ".join(f"{states.count(state)} {state}" for state in sorted(set(states)))
        print(f"{unit:12} {len(states):2} rows: {counts}")
    for row in rows:
        state = results[row["id"]][0]
        if state in ("equivalent", "waived"):
            print(f"{row['id']} {state}: {waivers[row['id']][1]}")
    passed = sum(results[row["id"]][0] in PASSING for row in rows)
    failed = len(rows) - passed
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
