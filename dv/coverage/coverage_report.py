#!/usr/bin/env python3
# ============================================================================
# coverage_report.py : line, branch and cover point figures of the RTL
# ============================================================================
"""Reads the merged Verilator coverage data and reports line and branch
coverage of every RTL source file (rtl/*.sv, not the bound checkers) by unit,
after the exclusion list, and the hits of every cover point of the test plan.

Each point of Verilator's line coverage covers a block of statement lines. A
source line is counted as a line of the RTL when a point lists it or starts
on it, and as covered when one such point was hit. Every arm of an if, a case
or a conditional operator is a branch, the implicit else included. The same
source line is counted once however many instances, parameter sets, builds
or benches elaborate it, and it is covered when any of them reached it.

The run fails when the line or branch total of the RTL is below the limit, when
a cover point of the test plan has no hit, and when a check cannot be made:
missing or unreadable data, an exclusion without a reason or matching nothing,
an exclusion on code that was reached, or a planned cover point missing from
the data.

The crest-factor reduction engine (rtl/hds_cfr_*.sv) and the adaptive
predistorter (rtl/hds_dpd_*.sv) are reported after the separator, each from the
merged data of its own benches, with its own totals, limits, exclusions and
cover points (named cfr_* or hds_cfr_*, and dpd_* or hds_dpd_*). The
separator's figures take the separator's data and files alone, the shared files
included, so no design changes another's figures."""

import argparse
import collections
import glob
import os
import re
import sys

# Units of the design, by file name
UNITS = ["hds_in", "hds_polar", "hds_arg", "hds_asin", "hds_combine", "hds_cal", "hds_regs"]
LIMIT_PERCENT = 90.0

# Units of the engine and the files that each holds
ENGINE_PREFIX = "hds_cfr_"
ENGINE_UNITS = {
    "hds_cfr_detect": ["hds_cfr_detect", "hds_cfr_vector", "hds_cfr_rotate"],
    "hds_cfr_cancel": ["hds_cfr_cancel", "hds_cfr_cpg", "hds_cfr_sum"],
    "hds_cfr_stage": ["hds_cfr_stage", "hds_cfr_delay"],
    "hds_cfr_regs": ["hds_cfr_regs"],
    "hds_cfr_top": ["hds_cfr_top"],
}

# Units of the predistorter: each unit with the sub-modules named after it
PREDISTORTER_PREFIX = "hds_dpd_"
PREDISTORTER_UNITS = ["hds_dpd_top", "hds_dpd_apply", "hds_dpd_capture", "hds_dpd_accum",
                      "hds_dpd_update", "hds_dpd_regs"]


class Failure(Exception):
    pass


# ============================================================================
# Coverage data
# ============================================================================
def parse_ranges(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            raise Failure(f"unreadable line list '{text}'")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_data(path):
    """Returns the points of the data file as dictionaries with a 'count'."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="strict") as handle:
        for number, raw in enumerate(handle, 1):
            raw = raw.rstrip("\n")
            if number == 1 and raw.startswith("# SystemC::Coverage"):
                continue
            match = pattern.match(raw)
            if not match:
                raise Failure(f"{path}:{number}: unreadable line")
            fields = {}
            for item in filter(None, match.group(1).split("\x01")):
                key, separator, value = item.partition("\x02")
                if not separator:
                    raise Failure(f"{path}:{number}: unreadable field '{item}'")
                fields[key] = value
            if "t" not in fields or "f" not in fields:
                raise Failure(f"{path}:{number}: point without type or file")
            fields["count"] = int(match.group(2))
            points.append(fields)
    if not points:
        raise Failure(f"{path}: no coverage points")
    return points


def unit_of(path, units=UNITS):
    """The unit of a file: the listed unit whose name is the file's stem or
    starts it, followed by an underscore."""
    stem = os.path.splitext(os.path.basename(path))[0]
    for unit in units:
        if stem == unit or stem.startswith(unit + "_"):
            return unit
    return stem


def engine_unit_of(path):
    stem = os.path.splitext(os.path.basename(path))[0]
    for unit, stems in ENGINE_UNITS.items():
        if stem in stems:
            return unit
    return stem



def family_of_file(path):
    name = os.path.basename(path)
    if name.startswith(ENGINE_PREFIX):
        return "engine"
    if name.startswith(PREDISTORTER_PREFIX):
        return "predistorter"
    return "separator"


def family_of_point(name):
    if name.startswith("cfr_") or name.startswith(ENGINE_PREFIX):
        return "engine"
    if name.startswith("dpd_") or name.startswith(PREDISTORTER_PREFIX):
        return "predistorter"
    return "separator"


class Design:
    """What one report section measures: files, units, exclusions and points."""

    def __init__(self, title, units, unit_function, family, prefix):
        self.title = title
        self.units = units
        self.unit_of = unit_function
        self.family = family
        self.prefix = prefix

    def owns_file(self, path):
        return family_of_file(path) == self.family

    def owns_point(self, name):
        return family_of_point(name) == self.family


SEPARATOR = Design("Line and branch coverage of the RTL (rtl/*.sv), after exclusions",
                   UNITS, unit_of, family="separator", prefix="")
ENGINE = Design("Line and branch coverage of the crest-factor reduction engine "
                "(rtl/hds_cfr_*.sv), after exclusions",
                list(ENGINE_UNITS), engine_unit_of, family="engine", prefix="engine: ")
PREDISTORTER = Design("Line and branch coverage of the adaptive predistorter "
                      "(rtl/hds_dpd_*.sv), after exclusions",
                      PREDISTORTER_UNITS, lambda path: unit_of(path, PREDISTORTER_UNITS),
                      family="predistorter",
                      prefix="predistorter: ")


# ============================================================================
# Lines and branches of one source file
# ============================================================================
class SourceFile:
    def __init__(self, path):
        self.path = path
        with open(path, encoding="utf-8") as handle:
            self.text = handle.read().splitlines()
        self.line_hits = collections.defaultdict(int)
        # Branch arm: (line, column, kind) -> [first line, hits]
        self.arms = {}
        self.excluded_lines = {}
        self.excluded_arms = {}

    def add(self, point):
        line = int(point["l"])
        column = int(point.get("n", "0"))
        kind = point.get("o", "")
        body = parse_ranges(point.get("S", ""))
        for number in body | {line}:
            if not 1 <= number <= len(self.text):
                raise Failure(f"{self.path}:{number}: point past the end of the file")
            self.line_hits[number] += point["count"]
        if kind != "block":
            key = (line, column, kind)
            first = min(body) if body else line
            arm = self.arms.setdefault(key, [first, 0])
            arm[1] += point["count"]

    def exclude(self, first, last, kind, arm_kind, reason):
        """Removes lines or branch arms from the figures; returns what it matched."""
        matched = []
        if kind in ("line", "block"):
            for number in range(first, last + 1):
                if number in self.line_hits and number not in self.excluded_lines:
                    matched.append(("line", number, self.line_hits[number]))
                    self.excluded_lines[number] = reason
        if kind in ("branch", "block"):
            for key, (start, hits) in self.arms.items():
                if first <= start <= last and key not in self.excluded_arms:
                    if arm_kind and key[2] != arm_kind:
                        continue
                    matched.append(("branch", start, hits))
                    self.excluded_arms[key] = reason
        return matched

    def figures(self):
        lines = [n for n in self.line_hits if n not in self.excluded_lines]
        arms = [k for k in self.arms if k not in self.excluded_arms]
        return (sum(1 for n in lines if self.line_hits[n] > 0), len(lines),
                sum(1 for k in arms if self.arms[k][1] > 0), len(arms))

    def missed_lines(self):
        return sorted(n for n, hits in self.line_hits.items()
                      if hits == 0 and n not in self.excluded_lines)

    def missed_arms(self):
        return sorted((self.arms[k][0], k[2], k[0]) for k, (start, hits) in self.arms.items()
                      if hits == 0 and k not in self.excluded_arms)


def spans(numbers):
    """Groups sorted line numbers into 'a-b' spans."""
    result = []
    for number in numbers:
        if result and number == result[-1][1] + 1:
            result[-1][1] = number
        else:
            result.append([number, number])
    return [f"{a}" if a == b else f"{a}-{b}" for a, b in result]


# ============================================================================
# Exclusions
# ============================================================================
def apply_exclusions(path, sources, root, design=SEPARATOR):
    """Reads file, lines, kind, reason rows separated by tabs, and applies the
    rows on the files of the design."""
    failures = []
    listed = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            words = line.split("\t")
            if not design.owns_file(words[0].strip()):
                continue
            where = f"{path}:{number}"
            if len(words) != 4 or not words[3].strip():
                failures.append(f"{where}: needs file, lines, kind and a reason, tab-separated")
                continue
            name, lines, kind, reason = (word.strip() for word in words)
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", lines)
            kind, _, arm_kind = kind.partition(":")
            if not match or kind not in ("line", "branch", "block"):
                failures.append(f"{where}: unreadable lines '{lines}' or kind '{kind}'")
                continue
            first, last = int(match.group(1)), int(match.group(2) or match.group(1))
            source = sources.get(name)
            if source is None:
                failures.append(f"{where}: {name} has no coverage data")
                continue
            matched = source.exclude(first, last, kind, arm_kind, reason)
            if not matched:
                failures.append(f"{where}: matches no line or branch of {name}")
            reached = [m for m in matched if m[2] > 0]
            for what, at, hits in reached:
                failures.append(f"{where}: excluded {what} at {name}:{at} was reached "
                                f"{hits} times")
            listed.append((name, lines, kind + (f":{arm_kind}" if arm_kind else ""), reason,
                           len(matched)))
    return failures, listed


# ============================================================================
# Cover points of the test plan
# ============================================================================
def cover_name(point):
    """Names a covergroup bin group.point.bin, and a cover property module.name."""
    if point["t"] == "covergroup":
        name = point.get("h", "")
        return re.sub(r"^__vlAnonCG_", "", name)
    module = os.path.splitext(os.path.basename(point["f"]))[0]
    return f"{module}.{point.get('o', '')}"


def read_plan(path):
    plan = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            words = line.split("\t")
            if len(words) != 3 or words[0] not in ("covergroup", "cover"):
                raise Failure(f"{path}:{number}: needs kind (covergroup or cover), name and "
                              "a description, tab-separated")
            plan.append((words[0], words[1].strip(), words[2].strip()))
    if not plan:
        raise Failure(f"{path}: no cover points")
    return plan


# ============================================================================
# Report
# ============================================================================
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(design, data_path, args, plan_rows):
    """Returns the lines of one design's section and its failures."""
    failures = []
    out = []

    def say(text=""):
        out.append(text)

    try:
        points = read_data(data_path)
        rtl_files = sorted(os.path.relpath(p, args.root)
                           for p in glob.glob(os.path.join(args.root, "rtl", "*.sv"))
                           if design.owns_file(p))
        if not rtl_files:
            raise Failure("no RTL files under rtl/")

        # Lines and branches
        sources = {}
        for point in points:
            if point["t"] not in ("line", "branch"):
                continue
            name = os.path.normpath(point["f"])
            if name not in rtl_files:
                continue
            if "l" not in point:
                raise Failure(f"point without a line in {name}")
            if name not in sources:
                sources[name] = SourceFile(os.path.join(args.root, name))
            sources[name].add(point)
        for name in rtl_files:
            with open(os.path.join(args.root, name), encoding="utf-8") as handle:
                procedural = re.search(r"\balways(_ff|_comb|_latch)?\b",
                                       handle.read())
            if procedural and name not in sources:
                failures.append(f"{name}: holds procedural code but has no coverage data")
        exclusion_failures, listed = apply_exclusions(args.exclusions, sources, args.root,
                                                      design)
        failures += exclusion_failures

        # Figures by unit and file
        say(design.title)
        say()
        header = f"{'Unit / file':32} {'Lines':>15} {'%':>6} {'Branches':>15} {'%':>6}"
        say(header)
        say("-" * len(header))
        by_unit = collections.defaultdict(list)
        for name in sorted(sources):
            by_unit[design.unit_of(name)].append(name)
        total = [0, 0, 0, 0]
        for unit in design.units + sorted(u for u in by_unit if u not in design.units):
            names = by_unit.get(unit, [])
            figures = [0, 0, 0, 0]
            rows = []
            for name in names:
                lh, lt, bh, bt = sources[name].figures()
                figures = [a + b for a, b in zip(figures, (lh, lt, bh, bt))]
                rows.append(f"  {os.path.basename(name):30} {lh:7}/{lt:<7} "
                            f"{percent(lh, lt):6.1f} {bh:7}/{bt:<7} {percent(bh, bt):6.1f}")
            if not names:
                failures.append(f"unit {unit} has no coverage data")
                continue
            total = [a + b for a, b in zip(total, figures)]
            lh, lt, bh, bt = figures
            say(f"{unit:32} {lh:7}/{lt:<7} {percent(lh, lt):6.1f} {bh:7}/{bt:<7} "
                f"{percent(bh, bt):6.1f}")
            if len(names) > 1:
                out.extend(rows)
        say("-" * len(header))
        lh, lt, bh, bt = total
        line_percent, branch_percent = percent(lh, lt), percent(bh, bt)
        say(f"{'Total':32} {lh:7}/{lt:<7} {line_percent:6.1f} {bh:7}/{bt:<7} "
            f"{branch_percent:6.1f}")
        say()
        if lt == 0 or bt == 0:
            failures.append("no RTL lines or branches were measured")
        if line_percent < LIMIT_PERCENT:
            failures.append(f"line coverage {line_percent:.1f}% is below {LIMIT_PERCENT:.0f}%")
        if branch_percent < LIMIT_PERCENT:
            failures.append(f"branch coverage {branch_percent:.1f}% is below "
                            f"{LIMIT_PERCENT:.0f}%")

        # Exclusions
        say(f"Exclusions ({len(listed)})")
        for name, lines, kind, reason, count in listed:
            say(f"  {name}:{lines} {kind} ({count} lines and arms): {reason}")
        say()

        # Cover points
        plan = [row for row in plan_rows if design.owns_point(row[1])]
        if not plan:
            raise Failure(f"{args.plan}: no cover points")
        hits = collections.defaultdict(int)
        kinds = {}
        for point in points:
            if point["t"] in ("covergroup", "user"):
                name = cover_name(point)
                hits[name] += point["count"]
                kinds[name] = "covergroup" if point["t"] == "covergroup" else "cover"
        say("Cover points of the test plan")
        planned = set()
        for kind, name, description in plan:
            planned.add(name)
            if name not in hits or kinds[name] != kind:
                failures.append(f"cover point {name} is not in the coverage data")
                say(f"  {'absent':>9}  {name}  ({description})")
                continue
            if hits[name] == 0:
                failures.append(f"cover point {name} has no hit ({description})")
            say(f"  {hits[name]:9}  {name}  ({description})")
        others = sorted(n for n in hits if n not in planned)
        if others:
            say()
            say("Cover points outside the test plan")
            for name in others:
                say(f"  {hits[name]:9}  {name}")
        say()

        # What was missed
        say("Lines and branches not reached")
        for name in sorted(sources):
            source = sources[name]
            missed_lines = source.missed_lines()
            missed_arms = source.missed_arms()
            if not missed_lines and not missed_arms:
                continue
            say(f"  {name}")
            for span in spans(missed_lines):
                first = int(span.split("-")[0])
                say(f"    line {span:12} {source.text[first - 1].strip()[:70]}")
            for start, kind, line in missed_arms:
                say(f"    branch {kind:9} at {start:<5} "
                    f"{source.text[line - 1].strip()[:60]}")
    except (Failure, OSError, UnicodeDecodeError, ValueError) as error:
        failures.append(f"check could not run: {error}")

    return out, [design.prefix + failure for failure in failures]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="merged coverage data")
    parser.add_argument("--cfr-data", required=True,
                        help="merged coverage data of the engine's bench")
    parser.add_argument("--dpd-data", required=True,
                        help="merged coverage data of the predistorter's benches")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True, help="cover points of the test plan")
    parser.add_argument("--report", required=True, help="written: the full report")
    parser.add_argument("--root", default=".", help="repository folder")
    args = parser.parse_args()

    failures = []
    sections = []
    try:
        plan_rows = read_plan(args.plan)
    except (Failure, OSError, UnicodeDecodeError) as error:
        failures.append(f"check could not run: {error}")
        plan_rows = []
    for design, data_path in ((SEPARATOR, args.data), (ENGINE, args.cfr_data),
                              (PREDISTORTER, args.dpd_data)):
        out, design_failures = report(design, data_path, args, plan_rows)
        sections.append(out)
        failures += design_failures

    out = []
    for section in sections:
        out.extend(section)
        out.append("")
    if failures:
        out.append("COVERAGE FAIL")
        out.extend(f"  {failure}" for failure in failures)
    else:
        out.append("COVERAGE PASS")
    text = "\n".join(out) + "\n"
    try:
        with open(args.report, "w", encoding="utf-8") as handle:
            handle.write(text)
    except OSError as error:
        print(f"cannot write {args.report}: {error}", file=sys.stderr)
        return 1

    # The console gets the figures and the verdict, the report file all of it
    for section in sections:
        summary = "\n".join(section).split("Lines and branches not reached")[0]
        print(summary.rstrip())
        print()
    print("COVERAGE FAIL" if failures else "COVERAGE PASS")
    for failure in failures:
        print(f"  {failure}")
    print(f"full report: {args.report}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
