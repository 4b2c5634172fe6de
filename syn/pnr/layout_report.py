#!/usr/bin/env python3
# ============================================================================
# layout_report.py : layout figures and pass check from the flow's reports
# ============================================================================
"""Layout figures and pass check from the flow's final reports."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")
CLOCK_PORT = "clk"
UNROUTED_LISTED = 100


class ReportError(Exception):
    pass


# ----------------------------------------------------------------------------
# Layout report
# ----------------------------------------------------------------------------
PATH_LINE = re.compile(r"^(\S+) \((\S+)\)\s+(\S+) \((\S+)\)\s+(-?\d+\.\d+)$")
FIGURE_LINE = re.compile(r"^(cells|area_um2|core_area_um2|utilization_percent|unrouted_nets) (\S+)$")


def parse_slack(text):
    """Slack as a float, and whether it is below zero. A printed -0.0000 is
    a slack rounded up to zero from below and counts as negative."""
    value = float(text)
    return value, text.startswith("-")


def read_layout(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    sections = {}
    name = None
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.rstrip()
        where = f"{path}:{number}"
        if line.startswith("== "):
            name = line[3:]
            if name in sections:
                raise ReportError(f"{where}: section '{name}' repeated")
            sections[name] = []
            continue
        if name is None:
            raise ReportError(f"{where}: line before the first section: {line!r}")
        if name == "end":
            raise ReportError(f"{where}: line after the end: {line!r}")
        if line == "":
            continue
        sections[name].append((where, line))

    required = ["layout", "end"]
    required += [f"{kind} {corner} {check}" for corner in CORNERS for check in CHECKS
                 for kind in ("worst", "failing")]
    for section in required:
        if section not in sections:
            raise ReportError(f"{path}: missing section '{section}'")
    extra = set(sections) - set(required)
    if extra:
        raise ReportError(f"{path}: unknown sections {sorted(extra)}")

    figures = {}
    unrouted = []
    for where, line in sections["layout"]:
        match = FIGURE_LINE.match(line)
        if match:
            key, value = match.groups()
            figures[key] = int(value) if key in ("cells", "unrouted_nets") else float(value)
        elif line.startswith("unrouted "):
            unrouted.append(line.split(" ", 1)[1])
        else:
            raise ReportError(f"{where}: cannot parse {line!r}")
    for key in ("cells", "area_um2", "core_area_um2", "utilization_percent", "unrouted_nets"):
        if key not in figures:
            raise ReportError(f"{path}: section 'layout' lacks {key}")
    if len(unrouted) != min(figures["unrouted_nets"], UNROUTED_LISTED):
        raise ReportError(f"{path}: {figures['unrouted_nets']} unrouted nets, {len(unrouted)} listed")

    timing = {}
    for corner in CORNERS:
        for check in CHECKS:
            worst = read_paths(sections[f"worst {corner} {check}"], allow_none=False)
            failing = read_paths(sections[f"failing {corner} {check}"], allow_none=True)
            worst = min(worst, key=lambda p: p["slack"])
            if any(entry["slack"] < worst["slack"] for entry in failing):
                raise ReportError(f"{path}: a failing {check} path at the {corner} corner"
                                  " is worse than the worst one")
            timing[(corner, check)] = (worst, failing)
    return figures, unrouted, timing


def read_paths(lines, allow_none):
    paths = []
    none_found = False
    for where, line in lines:
        if line == "No paths found.":
            none_found = True
            continue
        if line.startswith("Startpoint") and line.split() == ["Startpoint", "Endpoint", "Slack"]:
            continue
        if set(line) == {"-"}:
            continue
        match = PATH_LINE.match(line)
        if not match:
            raise ReportError(f"{where}: cannot parse {line!r}")
        start, _, end, _, slack_text = match.groups()
        slack, negative = parse_slack(slack_text)
        paths.append({"start": start, "end": end, "slack": slack, "negative": negative,
                      "text": slack_text})
    if none_found and paths:
        raise ReportError(f"{lines[0][0]}: paths and 'No paths found.' together")
    if not paths and not none_found:
        where = lines[0][0] if lines else "report"
        raise ReportError(f"{where}: section holds neither paths nor 'No paths found.'")
    if not paths and not allow_none:
        raise ReportError(f"{lines[0][0]}: no path timed")
    return paths


# ----------------------------------------------------------------------------
# Routing violations
# ----------------------------------------------------------------------------
# Detailed routing writes one entry for each violation left, so a clean
# layout leaves the report empty. A missing report fails.
DRC_DETAIL = re.compile(r"^\s+(srcs:|bbox\s*=|congestion information:|comment:)")


def read_drc(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    count = 0
    kinds = {}
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.rstrip()
        if line == "":
            continue
        if line.startswith("violation type:"):
            count += 1
            kind = line.split(":", 1)[1].strip()
            kinds[kind] = kinds.get(kind, 0) + 1
        elif DRC_DETAIL.match(raw):
            continue
        else:
            raise ReportError(f"{path}:{number}: cannot parse {line!r}")
    return count, kinds


# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
PORT_DECLARATION = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(\[\d+:\d+\]\s*)?(\\?\S+?)\s*;")
DELAY_COMMAND = re.compile(r"^set_(input|output)_delay\s+(.*)$")
GET_PORTS = re.compile(r"\[get_ports (?:\{([^}]*)\}|([^\s\]]+))\]")


def read_ports(path, top):
    if not path.is_file():
        raise ReportError(f"missing netlist {path}")
    ports = {"input": [], "output": []}
    inside = False
    for line in path.read_text().splitlines():
        if line.startswith("module "):
            inside = re.match(r"module\s+(\S+?)\s*\(", line).group(1) == top
            continue
        if inside and line.startswith("endmodule"):
            break
        if not inside:
            continue
        match = PORT_DECLARATION.match(line)
        if match:
            direction, width, name = match.groups()
            if width:
                high, low = (int(v) for v in re.findall(r"\d+", width))
                step = 1 if high >= low else -1
                ports[direction] += [f"{name}[{i}]" for i in range(low, high + step, step)]
            else:
                ports[direction].append(name.lstrip("\\"))
    if not ports["input"] or not ports["output"]:
        raise ReportError(f"{path}: no ports of module {top}")
    return ports


def expand_ports(text, known):
    names = []
    for word in text.split():
        word = word.replace("\\", "")
        if word in known:
            names.append(word)
        elif re.fullmatch(r"[^\[\]]+", word) and any(p.startswith(word + "[") for p in known):
            names += [p for p in known if p.startswith(word + "[")]
        else:
            raise ReportError(f"constraint names an unknown port {word!r}")
    return names


def read_port_delays(path, ports):
    if not path.is_file():
        raise ReportError(f"missing constraints {path}")
    known = set(ports["input"]) | set(ports["output"])
    delays = {(direction, bound): set() for direction in ("input", "output")
              for bound in ("min", "max")}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = DELAY_COMMAND.match(line.strip())
        if not match:
            continue
        direction, rest = match.groups()
        targets = ["".join(groups) for groups in GET_PORTS.findall(rest)]
        if len(targets) != 1:
            raise ReportError(f"{path}:{number}: cannot parse {line.strip()!r}")
        bounds = [bound for bound in ("min", "max") if f"-{bound}" in rest.split()]
        if not bounds:
            bounds = ["min", "max"]
        for bound in bounds:
            delays[(direction, bound)].update(expand_ports(targets[0], known))
    missing = []
    for direction in ("input", "output"):
        for port in ports[direction]:
            if port == CLOCK_PORT:
                continue
            for bound in ("min", "max"):
                if port not in delays[(direction, bound)]:
                    missing.append(f"{port} ({direction} {bound})")
    return missing


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def unit_of(pin):
    if "/" not in pin:
        return "ports"
    return pin.split("/", 1)[0]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, type=Path,
                        help="work folder of the flow (WORK_HOME)")
    parser.add_argument("--platform", default="ihp-sg13g2")
    parser.add_argument("--design", default="hds_top")
    parser.add_argument("--variant", default="base")
    parser.add_argument("--paths", type=int, default=5,
                        help="failing paths printed for each unit, corner and check")
    options = parser.parse_args()

    tail = Path(options.platform) / options.design / options.variant
    reports = options.work / "reports" / tail
    results = options.work / "results" / tail

    try:
        figures, unrouted, timing = read_layout(reports / "6_layout.rpt")
        drc_count, drc_kinds = read_drc(reports / "5_route_drc.rpt")
        ports = read_ports(results / "6_final.v", options.design)
        missing_delays = read_port_delays(results / "6_final.sdc", ports)
    except (ReportError, OSError, ValueError) as error:
        print(f"layout report: {error}", file=sys.stderr)
        return 1

    lines = [
        f"cells                 {figures['cells']}",
        f"area (um2)            {figures['area_um2']:.0f}",
        f"core area (um2)       {figures['core_area_um2']:.0f}",
        f"utilization (%)       {figures['utilization_percent']:.1f}",
    ]
    for corner in CORNERS:
        for check in CHECKS:
            worst, failing = timing[(corner, check)]
            negative = sum(1 for path in failing if path["negative"])
            lines.append(f"worst {check:5} slack, {corner:4} (ns)  {worst['text']:>9}"
                         f"   failing endpoints {negative}")
    lines.append(f"router DRC violations {drc_count}")
    lines.append(f"unrouted nets         {figures['unrouted_nets']}")
    lines.append(f"ports without a min or max delay {len(missing_delays)}")
    text = "\n".join(lines)
    print(text)
    (options.work / "layout_figures.txt").write_text(text + "\n")

    misses = []
    for corner in CORNERS:
        for check in CHECKS:
            worst, listed = timing[(corner, check)]
            failing = [path for path in listed if path["negative"]]
            if worst["negative"] and not failing:
                misses.append(f"worst {check} slack at the {corner} corner is {worst['text']} ns,"
                              " but no failing path is listed")
            if not failing:
                continue
            misses.append(f"{len(failing)} endpoints miss {check} at the {corner} corner")
            by_unit = {}
            for path in failing:
                by_unit.setdefault(unit_of(path["end"]), []).append(path)
            print(f"\nFailing {check} paths at the {corner} corner, by unit of the endpoint")
            for unit in sorted(by_unit):
                paths = sorted(by_unit[unit], key=lambda p: p["slack"])
                print(f"  {unit}: {len(paths)} endpoints, worst {paths[0]['text']} ns")
                for path in paths[:options.paths]:
                    print(f"    {path['text']:>9}  {path['start']} -> {path['end']}")
    if drc_count:
        kinds = ", ".join(f"{kind} {count}" for kind, count in sorted(drc_kinds.items()))
        misses.append(f"{drc_count} routing violations ({kinds})")
    if figures["unrouted_nets"]:
        misses.append(f"{figures['unrouted_nets']} unrouted nets, such as {unrouted[:3]}")
    if missing_delays:
        misses.append(f"{len(missing_delays)} port delays missing, such as {missing_delays[:3]}")

    if misses:
        print("\nlayout: FAIL", file=sys.stderr)
        for miss in misses:
            print(f"  {miss}", file=sys.stderr)
        return 1
    print("\nlayout: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
