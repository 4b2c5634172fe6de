#!/usr/bin/env python3
# ============================================================================
# draw_mutants.py : draws mutant lines and picks their faults
# ============================================================================
"""Draws RTL lines with shuf and picks a one-line fault for each.

The candidate lines are the single-line statements and conditions of the
units' module files, outside reset branches. The separator and the
crest-factor reduction engine are drawn apart, each from the pool of its own
files, and the units of one draw belong to one design. Each is classed as control or
data by its identifiers. One shuf of the whole pool, with a byte stream made
from the seed as its random source, orders the lines; the walk down that order
takes two control and two data lines per unit, then one more of each class
from any unit. The fault of a line is picked from OPERATORS by a generator
seeded with the seed and the line.

A first draw writes the table. A later draw (--add) appends rows for lines not
yet in it and never changes a row that is there.
"""

import argparse
import fnmatch
import hashlib
import os
import random
import re
import subprocess
import sys
import tempfile

import run_mutants

# ----------------------------------------------------------------------------
# Units and their tests
# ----------------------------------------------------------------------------
# Module files of each unit. The packages hold types, constants and constant
# tables, and the RAM wrapper holds the macro mapping and a simulation model,
# so none of them is drawn.
UNIT_FILES = {
    "hds_in": ["hds_in.sv"],
    "hds_polar": ["hds_polar*.sv"],
    "hds_arg": ["hds_arg*.sv"],
    "hds_asin": ["hds_asin*.sv"],
    "hds_combine": ["hds_combine*.sv"],
    "hds_cal": ["hds_cal*.sv"],
    "hds_regs": ["hds_regs*.sv"],
}

# Test of a row, as the first four words of its regression line. A file entry
# takes precedence over its unit's entry.
TESTS = {
    ("hds_in", "control"): "top default underflow 1",
    ("hds_in", "data"): "top default corners 1",
    ("hds_polar", "control"): "top default phase_limits 1",
    ("hds_polar", "data"): "top default phase_matched 1",
    ("hds_arg", "control"): "arg default directed 1",
    ("hds_arg", "data"): "arg default random 1",
    ("hds_asin", "control"): "asin default directed 1",
    ("hds_asin", "data"): "asin default random 1",
    ("hds_combine", "control"): "top default invariants 1",
    ("hds_combine", "data"): "top default phase_mismatch 1",
    ("hds_cal", "control"): "cal default disable_mid 1",
    ("hds_cal", "data"): "cal default sums 1",
    ("hds_cal_align.sv", "control"): "cal default delay_ends 1",
    ("hds_cal_align.sv", "data"): "cal default delay_ends 1",
    ("hds_cal_correlator.sv", "control"): "cal default sums 1",
    ("hds_cal_correlator.sv", "data"): "cal default sums 1",
    ("hds_cal_solver.sv", "control"): "cal default refuse 1",
    ("hds_cal_solver.sv", "data"): "cal default update_k5 1",
    ("hds_cal_divider.sv", "control"): "cal default update_k5 1",
    ("hds_cal_divider.sv", "data"): "cal default update_k5 1",
    ("hds_cal_cordic.sv", "control"): "cal default update_k5 1",
    ("hds_cal_cordic.sv", "data"): "cal default update_k5 1",
    ("hds_cal_update.sv", "control"): "cal default update_k7 1",
    ("hds_cal_update.sv", "data"): "cal default update_k5 1",
    ("hds_regs", "control"): "top default reg_access 1",
    ("hds_regs", "data"): "top default reg_access 1",
    ("hds_regs_bank.sv", "control"): "top default swap_random 1",
    ("hds_regs_bank.sv", "data"): "top default swap_random 1",
    ("hds_regs_closure.sv", "control"): "top default swap_traffic 1",
    ("hds_regs_closure.sv", "data"): "top default swap_traffic 1",
    ("hds_regs_prep.sv", "control"): "top default swap_random 1",
    ("hds_regs_prep.sv", "data"): "top default swap_random 1",
}

# Module files of each unit of the crest-factor reduction engine, a design of
# its own with its own pool of lines
ENGINE_UNIT_FILES = {
    "hds_cfr_detect": ["hds_cfr_detect.sv", "hds_cfr_vector.sv", "hds_cfr_rotate.sv"],
    "hds_cfr_cancel": ["hds_cfr_cancel.sv", "hds_cfr_cpg.sv", "hds_cfr_sum.sv"],
    "hds_cfr_stage": ["hds_cfr_stage.sv", "hds_cfr_delay.sv"],
    "hds_cfr_regs": ["hds_cfr_regs.sv"],
    "hds_cfr_top": ["hds_cfr_top.sv"],
}

# Module files of each unit of the adaptive predistorter, a third design with
# its own pool. Its packages hold only types and constants.
PREDISTORTER_UNIT_FILES = {
    "hds_dpd_top": ["hds_dpd_top.sv"],
    "hds_dpd_apply": ["hds_dpd_apply.sv"],
    "hds_dpd_capture": ["hds_dpd_capture*.sv"],
    "hds_dpd_accum": ["hds_dpd_accum.sv"],
    "hds_dpd_update": ["hds_dpd_update.sv", "hds_dpd_update_pass.sv", "hds_dpd_update_float.sv",
                       "hds_dpd_update_divider.sv"],
    "hds_dpd_regs": ["hds_dpd_regs*.sv"],
}

DESIGN_UNITS = {"separator": UNIT_FILES, "engine": ENGINE_UNIT_FILES,
                "predistorter": PREDISTORTER_UNIT_FILES}

TESTS.update({
    ("hds_cfr_detect", "control"): "cfr default random 1",
    ("hds_cfr_detect", "data"): "cfr default accuracy 1",
    ("hds_cfr_cancel", "control"): "cfr default random 1",
    ("hds_cfr_cancel", "data"): "cfr default accuracy 1",
    ("hds_cfr_cancel.sv", "control"): "cfr default cpg_exhaust 1",
    ("hds_cfr_cancel.sv", "data"): "cfr default cpg_exhaust 1",
    ("hds_cfr_stage", "control"): "cfr default random 1",
    ("hds_cfr_stage", "data"): "cfr default full_scale_peak 1",
    ("hds_cfr_delay.sv", "control"): "cfr default reset_traffic 1",
    ("hds_cfr_delay.sv", "data"): "cfr default accuracy 1",
    ("hds_cfr_regs", "control"): "cfr default registers 1",
    ("hds_cfr_regs", "data"): "cfr default registers 1",
    ("hds_cfr_top", "control"): "cfr default random 1",
    ("hds_cfr_top", "data"): "cfr default random 1",
})

TESTS.update({
    ("hds_dpd_top", "control"): "dpd default reset_traffic 1",
    ("hds_dpd_top", "data"): "dpd default random 1",
    ("hds_dpd_apply", "control"): "dpd default bypass 1",
    ("hds_dpd_apply", "data"): "dpd default interpolation 1",
    ("hds_dpd_capture", "control"): "dpd default random 1",
    ("hds_dpd_capture", "data"): "dpd default offsets 1",
    ("hds_dpd_capture_line.sv", "control"): "dpd default delay_ends 1",
    ("hds_dpd_capture_line.sv", "data"): "dpd default delay_ends 1",
    ("hds_dpd_accum", "control"): "dpdaccum default random 1",
    ("hds_dpd_accum", "data"): "dpdaccum default random 1",
    ("hds_dpd_update", "control"): "dpdupdate default restart 1",
    ("hds_dpd_update", "data"): "dpdupdate default random 1",
    ("hds_dpd_regs", "control"): "dpd default registers 1",
    ("hds_dpd_regs", "data"): "dpd default registers 1",
})

BASE_QUOTA = 2  # lines of each class per unit
EXTRA_QUOTA = 1  # further lines of each class, from any unit

# ----------------------------------------------------------------------------
# Control lines
# ----------------------------------------------------------------------------
# A line is control when an identifier word names a handshake, flag, pointer,
# counter, enable or state, or when an identifier has an enumerated type.
CONTROL_WORDS = {
    "valid", "live", "ready", "enable", "en", "ptr", "pointer", "tag", "side",
    "busy", "done", "start", "started", "sticky", "strobe", "req", "request",
    "ack", "swap", "empty", "pending", "arm", "armed", "disarm", "last",
    "idle", "underflow", "overrun", "accept", "accepted", "refuse",
    "refused", "reason", "hold", "stall", "load", "mode", "closed", "restart",
    "abort", "fill", "count", "counter", "flag", "flags", "irq", "status",
    "sel", "select", "running", "ending", "jump", "fail", "pc", "limited",
    "saturated", "control",
}
# Data despite a control word: the rotator's start vector and the polar
# normalization stage
DATA_NAMES = {"start_d", "count_s2"}
APB_CONTROL = {"psel", "penable", "pwrite", "pready", "pslverr"}

# The engine adds the words of its epochs, peak decisions, CPG allocation,
# bank closure, register access and events. Its peak and pulse records carry
# the correction scalar beside their control fields, so those names alone do
# not make a line control.
ENGINE_CONTROL_WORDS = CONTROL_WORDS | {
    "epoch", "peak", "test", "counts", "above", "record", "take", "free", "land", "hit",
    "tapped", "closure", "reload", "missed", "overflow", "skipped", "started", "rise",
    "write", "address", "addr", "paddr", "pready", "pslverr", "lane", "access", "transfer",
    "error",
}
ENGINE_DATA_NAMES = {"detect_cancel_peak", "detect_cpg_peak", "peak_corr_q", "hold_data_q",
                     "last_x_s", "line_write_data", "write_data", "pulse_value", "stage_value"}

# The predistorter adds the words of its blocks, pairing, touched mask,
# forwarding, pass sequencing and bank. Its sums and entries are data.
PREDISTORTER_CONTROL_WORDS = ENGINE_CONTROL_WORDS | {
    "open", "opened", "full", "collect", "touched", "fresh", "near", "middle", "far", "forward",
    "decide", "decided", "measuring", "measure", "state", "finish", "finished",
    "published", "discarded", "active", "stop", "flush", "issue", "pending", "clamped",
    "refused", "reason", "wait", "close", "reload", "held", "edge",
}
PREDISTORTER_DATA_NAMES = {"contribution_in", "contribution_s1", "contribution_s2", "ram_word_s2",
                           "word_s3", "word_s4", "word_s5"}

DESIGN_WORDS = {"separator": (CONTROL_WORDS, DATA_NAMES),
                "engine": (ENGINE_CONTROL_WORDS, ENGINE_DATA_NAMES),
                "predistorter": (PREDISTORTER_CONTROL_WORDS, PREDISTORTER_DATA_NAMES)}

IDENTIFIER = re.compile(r"[A-Za-z_][A-Za-z0-9_]*")
ENUM_DECLARATION = re.compile(r"^\s*\w+_e\s+(\w+)\s*;")


def enum_names(lines):
    names = set()
    for line in lines:
        match = ENUM_DECLARATION.match(line)
        if match:
            names.add(match.group(1))
    return names


def line_class(code, enums, design="separator"):
    control_words, data_names = DESIGN_WORDS[design]
    for name in IDENTIFIER.findall(code):
        if name in data_names:
            continue
        if name in enums or name in APB_CONTROL:
            return "control"
        if name[0].islower() and any(word in control_words for word in name.split("_")):
            return "control"
    return "data"


# ----------------------------------------------------------------------------
# Candidate lines
# ----------------------------------------------------------------------------
DECLARATION = re.compile(r"^(logic|bit|int|integer|localparam|parameter|typedef|input|output|"
                         r"inout|genvar|wire|reg|import|module|function|task)\b")
ASSIGNMENT = re.compile(
    r"^(?P<head>(?:(?:[\w']+|default)\s*:\s*)?(?:assign\s+)?"
    r"[A-Za-z_]\w*(?:\[[^\]]*\]|\.[A-Za-z_]\w*)*\s*(?:<=|=)(?!=)\s*)(?P<rhs>.+);$")
RETURN = re.compile(r"^(?P<head>return\s+)(?P<rhs>.+);$")
CONDITION_START = re.compile(r"^(?:end\s+else\s+|else\s+)?if\s*\(")
SKIPPED = re.compile(r"\$(error|fatal|display|warning|info)|'x\b|\bassert\b|\bcover\b")


def strip_comment(text):
    position = text.find("//")
    return text if position < 0 else text[:position].rstrip()


def closing_paren(text, start):
    depth = 0
    for position in range(start, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                return position
    return -1


def parse_statement(code):
    """Returns (kind, head, expression, tail) or None. The fault goes into
    the expression; head and tail are kept as they are."""
    if DECLARATION.match(code) or SKIPPED.search(code):
        return None
    match = CONDITION_START.match(code)
    if match:
        open_at = match.end() - 1
        close_at = closing_paren(code, open_at)
        if close_at < 0:
            return None
        tail = code[close_at:]
        if not re.fullmatch(r"\)\s*(begin(\s*:\s*\w+)?)?", tail):
            return None
        condition = code[open_at + 1:close_at]
        if re.fullmatch(r"\s*!\s*rst_n\s*", condition) or re.search(r":\s*g_\w+$", tail):
            return None
        return ("condition", code[:open_at + 1], condition, tail)
    for pattern in (ASSIGNMENT, RETURN):
        match = pattern.match(code)
        if match:
            rhs = match.group("rhs")
            if rhs.lstrip().startswith("'{"):
                return None
            return ("assignment", match.group("head"), rhs, ";")
    return None


def candidate_lines(path):
    """Yields (line number, text, statement) for each line that can be drawn."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    blocks = []  # one flag per open begin: True inside a reset branch
    in_synthesis = False
    pending_reset = False
    previous = ";"
    results = []
    for number, raw in enumerate(lines, 1):
        code = strip_comment(raw).strip()
        continued = bool(re.search(r"[-(,{+*&|^?:=<>~!/%]$", previous))
        if code:
            previous = code
        if code.startswith("`ifdef SYNTHESIS"):
            in_synthesis = True
            continue
        if code.startswith("`else") or code.startswith("`endif"):
            in_synthesis = False
            continue
        in_reset = any(blocks)
        statement = parse_statement(code) if code and not (in_synthesis or continued) else None
        if statement and not in_reset:
            following = next((strip_comment(text).strip() for text in lines[number:]
                              if strip_comment(text).strip()), "")
            if not SKIPPED.search(following):
                results.append((number, raw.strip(), statement))
        # block tracking
        reset_here = bool(re.match(r"^(?:end\s+else\s+)?if\s*\(\s*!\s*rst_n\s*\)", code))
        for token in re.findall(r"\b(begin|end)\b", code):
            if token == "end":
                if blocks:
                    blocks.pop()
            else:
                blocks.append(reset_here or pending_reset)
        pending_reset = reset_here and "begin" not in code
    # the runner finds a line by its text, so the text must be unique
    counts = {}
    for line in lines:
        key = normalize(line)
        counts[key] = counts.get(key, 0) + 1
    return [row for row in results if counts[normalize(row[1])] == 1]


def normalize(text):
    return " ".join(text.split())


# ----------------------------------------------------------------------------
# Operators
# ----------------------------------------------------------------------------
# Each operator returns every changed expression it can make.
OPERATORS = ["arith_swap", "cond_invert", "const_step", "compare_swap", "term_drop",
             "bit_tie", "logic_swap"]


def depth_map(text):
    """Paren and bracket depth before each character."""
    parens = []
    brackets = []
    paren = bracket = 0
    for char in text:
        if char == ")":
            paren -= 1
        if char == "]":
            bracket -= 1
        parens.append(paren)
        brackets.append(bracket)
        if char == "(":
            paren += 1
        if char == "[":
            bracket += 1
    return parens, brackets


def binary_sites(text, operators):
    """Binary operator sites outside brackets: (start, end, operator)."""
    _, brackets = depth_map(text)
    pattern = "|".join(re.escape(op) for op in sorted(operators, key=len, reverse=True))
    sites = []
    for match in re.finditer(pattern, text):
        start, end = match.span()
        if brackets[start] != 0:
            continue
        before = text[:start].rstrip()
        after = text[end:].lstrip()
        if not before or not after:
            continue
        if before[-1] not in "])'_" and not before[-1].isalnum():
            continue
        previous = text[start - 1] if start > 0 else ""
        following = text[end] if end < len(text) else ""
        if previous in "<>=!&|+-*^~" or following in "<>=&|+-*:^":
            continue
        sites.append((start, end, match.group(0)))
    return sites


def arith_swap(expression, kind):
    del kind
    swap = {"+": "-", "-": "+"}
    return [expression[:start] + swap[op] + expression[end:]
            for start, end, op in binary_sites(expression, ["+", "-"])]


def top_level_ternary(expression):
    parens, brackets = depth_map(expression)
    for position, char in enumerate(expression):
        if char == "?" and parens[position] == 0 and brackets[position] == 0:
            return position
    return -1


def is_boolean(expression):
    parens, brackets = depth_map(expression)
    for match in re.finditer(r"&&|\|\||==|!=|<=|>=|(?<![<>])[<>](?![<>=])", expression):
        if parens[match.start()] == 0 and brackets[match.start()] == 0:
            return True
    return bool(re.match(r"\s*!\s*[\w(]", expression)) and "?" not in expression


OPERAND = r"[A-Za-z_]\w*(?:\[[^\]]*\]|\.[A-Za-z_]\w*)*"


def invert(expression):
    stripped = expression.strip()
    negated = re.fullmatch(r"!\s*(" + OPERAND + ")", stripped)
    if negated:
        return negated.group(1)
    if re.fullmatch(OPERAND, stripped):
        return "!" + stripped
    return f"!({stripped})"


def cond_invert(expression, kind):
    if kind == "condition":
        return [invert(expression)]
    question = top_level_ternary(expression)
    if question >= 0:
        condition = expression[:question].strip()
        return [invert(condition) + " " + expression[question:].lstrip()]
    if is_boolean(expression):
        return [invert(expression)]
    return []


SIZED = re.compile(r"(?<![\w'])(\d+)'([sS]?)([dDhHbB])([0-9a-fA-F_]+)")
UNSIZED = re.compile(r"(?<![\w'.$])(\d+)(?![\w'{.])")
FILL = re.compile(r"(?<![\w'])'([01])(?![\w])")


def const_step(expression, kind, rng):
    del kind
    _, brackets = depth_map(expression)
    changes = []
    for match in SIZED.finditer(expression):
        if brackets[match.start()] != 0:
            continue
        width = int(match.group(1))
        base = {"d": 10, "h": 16, "b": 2}[match.group(3).lower()]
        value = int(match.group(4).replace("_", ""), base)
        limit = (1 << width) - 1
        if value == 0:
            step = 1
        elif value == limit:
            step = -1
        else:
            step = rng.choice([1, -1])
        new_value = value + step
        digits = {10: str(new_value), 16: format(new_value, "x"),
                  2: format(new_value, "b")}[base]
        replacement = f"{width}'{match.group(2)}{match.group(3)}{digits}"
        changes.append(expression[:match.start()] + replacement + expression[match.end():])
    for match in UNSIZED.finditer(expression):
        if brackets[match.start()] != 0:
            continue
        if SIZED.match(expression, match.start()):
            continue
        value = int(match.group(1))
        new_value = value + (1 if value == 0 else rng.choice([1, -1]))
        changes.append(expression[:match.start()] + str(new_value) + expression[match.end():])
    for match in FILL.finditer(expression):
        if brackets[match.start()] != 0:
            continue
        flipped = "1" if match.group(1) == "0" else "0"
        changes.append(expression[:match.start()] + "'" + flipped + expression[match.end():])
    return changes


def compare_swap(expression, kind):
    del kind
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">", "==": "!=", "!=": "=="}
    _, brackets = depth_map(expression)
    changes = []
    for match in re.finditer(r"<=|>=|==|!=|(?<![<>])<(?![<=])|(?<![<>=-])>(?![>=])", expression):
        if brackets[match.start()] != 0:
            continue
        changes.append(expression[:match.start()] + swap[match.group(0)] +
                       expression[match.end():])
    return changes


def split_terms(expression):
    """Top-level terms of the loosest binary operator present, with the
    operator in front of each term after the first."""
    parens, brackets = depth_map(expression)
    for group in (["||"], ["&&"], ["|"], ["^"], ["&"], ["+", "-"]):
        sites = [site for site in binary_sites(expression, group)
                 if parens[site[0]] == 0]
        if sites:
            terms = []
            previous = 0
            operator = ""
            for start, end, op in sites:
                terms.append((operator, expression[previous:start].strip()))
                previous = end
                operator = op
            terms.append((operator, expression[previous:].strip()))
            return group, terms
    return None, []


def term_drop(expression, kind):
    """One term of the loosest operator left out. In a selection the terms
    are those of its condition."""
    target = expression
    suffix = ""
    if kind == "assignment":
        question = top_level_ternary(expression)
        if question >= 0:
            target = expression[:question]
            suffix = " " + expression[question:].lstrip()
    group, terms = split_terms(target)
    if len(terms) < 2:
        return []
    changes = []
    arithmetic = group == ["+", "-"]
    for index in range(len(terms)):
        # a leading minus would change the sign, not leave a term out
        if arithmetic and index == 0:
            continue
        kept = [term for position, term in enumerate(terms) if position != index]
        text = kept[0][1] + "".join(f" {op} {term}" for op, term in kept[1:])
        changes.append(text + suffix)
    return changes


def bit_tie(expression, kind, enums):
    """A condition or one-bit value stuck at 0 or 1, else bit 0 of the value."""
    stripped = expression.strip()
    if kind == "condition":
        return ["1'b0", "1'b1"]
    if re.fullmatch(r"[A-Z]\w*|'[01]|\d+'[sS]?[bdh][0-9a-fA-F_]+", stripped):
        return []
    if "_e'(" in stripped or any(name in enums for name in IDENTIFIER.findall(stripped)):
        return []
    if is_boolean(stripped):
        return ["1'b0", "1'b1"]
    return [f"({stripped}) & ~1'b1", f"({stripped}) | 1'b1"]


def logic_swap(expression, kind):
    del kind
    swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}
    return [expression[:start] + swap[op] + expression[end:]
            for start, end, op in binary_sites(expression, ["&&", "||", "&", "|"])]


def faults(statement, rng, enums):
    """Every (operator, new expression) for a statement."""
    kind, head, expression, _ = statement
    result = []
    for name in OPERATORS:
        if name == "const_step":
            changes = const_step(expression, kind, rng)
        elif name == "bit_tie":
            targets = set(IDENTIFIER.findall(head))
            changes = [] if targets & enums else bit_tie(expression, kind, enums)
        else:
            changes = globals()[name](expression, kind)
        for change in changes:
            if normalize(change) != normalize(expression):
                result.append((name, change))
    return result


def pick_fault(seed, path, number, statement, enums):
    rng = random.Random(f"{seed}:{path}:{number}")
    options = faults(statement, rng, enums)
    if not options:
        return None
    names = sorted({name for name, _ in options}, key=OPERATORS.index)
    # tying a bit is the fallback, taken only where no other operator applies
    if len(names) > 1 and "bit_tie" in names:
        names.remove("bit_tie")
    name = rng.choice(names)
    change = rng.choice([change for option, change in options if option == name])
    _, head, _, tail = statement
    return name, head + change + tail


# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------
def random_source(seed, size=1 << 20):
    """Reproducible bytes for shuf's --random-source."""
    blocks = []
    counter = 0
    while len(blocks) * 32 < size:
        blocks.append(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
        counter += 1
    return b"".join(blocks)


def unit_of(name, design="separator"):
    for unit, patterns in DESIGN_UNITS[design].items():
        if any(fnmatch.fnmatch(name, pattern) for pattern in patterns):
            return unit
    return None


def design_of(units):
    """The one design that holds every unit of a draw."""
    designs = {design for unit in units for design, unit_files in DESIGN_UNITS.items()
               if unit in unit_files}
    missing = [unit for unit in units if not any(unit in files for files in DESIGN_UNITS.values())]
    if missing:
        sys.exit(f"unknown units {', '.join(missing)}")
    if len(designs) != 1:
        sys.exit("the units of one draw must belong to one design")
    return designs.pop()


def pool(root, design="separator"):
    rows = []
    for name in sorted(os.listdir(os.path.join(root, "rtl"))):
        unit = unit_of(name, design)
        if unit is None or not name.endswith(".sv") or name.endswith("_pkg.sv"):
            continue
        path = os.path.join(root, "rtl", name)
        with open(path, encoding="utf-8") as handle:
            enums = enum_names(handle.read().split("\n"))
        for number, text, statement in candidate_lines(path):
            if not faults(statement, random.Random(0), enums):
                continue
            code = strip_comment(text)
            rows.append({"unit": unit, "file": f"rtl/{name}", "line": number, "old": text,
                         "class": line_class(code, enums, design), "statement": statement,
                         "enums": enums})
    return rows


def shuffle(keys, seed):
    with tempfile.TemporaryDirectory() as folder:
        source = os.path.join(folder, "random")
        with open(source, "wb") as handle:
            handle.write(random_source(seed))
        result = subprocess.run(["shuf", f"--random-source={source}"],
                                input="\n".join(keys) + "\n", capture_output=True,
                                text=True, check=True)
    return result.stdout.split("\n")[:-1]


def test_of(row):
    name = os.path.basename(row["file"])
    return TESTS.get((name, row["class"])) or TESTS[(row["unit"], row["class"])]


def builds(root, row, settings, design):
    """The fault elaborates in the default build of its design."""
    with tempfile.TemporaryDirectory() as folder:
        if not run_mutants.make_copy(root, row, folder):
            return False
        return run_mutants.elaborates(root, folder, "default", settings,
                                      os.path.join(folder, "elab.log"), design)


def draw(root, candidates, seed, taken, units, base_quota, extra_quota):
    settings = run_mutants.make_settings(root)
    design = design_of(units)
    by_key = {f"{row['file']}:{row['line']}": row for row in candidates}
    order = shuffle(sorted(by_key), seed)
    counts = {}
    extra_used = {"control": 0, "data": 0}
    chosen = []
    for key in order:
        row = by_key[key]
        if row["unit"] not in units or (row["file"], normalize(row["old"])) in taken:
            continue
        fault = pick_fault(seed, row["file"], row["line"], row["statement"], row["enums"])
        if fault is None:
            continue
        slot = (row["unit"], row["class"])
        have = counts.get(slot, 0)
        if have < base_quota:
            pass
        elif have < base_quota + 1 and extra_used[row["class"]] < extra_quota:
            extra_used[row["class"]] += 1
        else:
            continue
        row = dict(row, operator=fault[0], new=fault[1], test=test_of(row), line=str(row["line"]))
        if not builds(root, row, settings, design):
            print(f"skipped, does not elaborate: {row['file']}:{row['line']}  {row['new']}")
            if have >= base_quota:
                extra_used[row["class"]] -= 1
            continue
        counts[slot] = have + 1
        chosen.append(row)
    wanted = len(units) * 2 * base_quota + 2 * extra_quota
    if len(chosen) != wanted:
        sys.exit(f"drew {len(chosen)} lines, wanted {wanted}: a unit has too few candidates")
    return chosen


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
COLUMNS = ["id", "unit", "class", "file", "line", "operator", "test", "old", "new"]

HEADER = """\
# Mutant table of Honeydew-SCS
#
# Every row is a deliberate test bug: a one-line fault planted on purpose to
# measure whether the tests see it. No row is ever applied to rtl/. The runner
# (dv/mutants/run_mutants.py) applies one row at a time to a copy of the RTL
# and runs the row's test, a line of the regression list.
#
# Generated by dv/mutants/draw_mutants.py, which draws the lines with shuf and
# picks each fault from a fixed list of operators. Half of the first draw's
# rows are control lines. Later draws only add rows, and a row leaves the
# table only when it does not build or its line is gone.
# Columns are separated by tabs. old and new are whole lines without their
# indentation; the runner finds the line by the text of old.
"""


def read_table(path):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            line = raw.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != len(COLUMNS):
                sys.exit(f"{path}: row with {len(fields)} fields: {line}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_rows(path, rows, first_id, draw_note, new_table):
    mode = "w" if new_table else "a"
    with open(path, mode, encoding="utf-8") as handle:
        if new_table:
            handle.write(HEADER)
        handle.write("#\n" + "".join(f"# {line}\n" for line in draw_note))
        if new_table:
            handle.write("\t".join(COLUMNS) + "\n")
        for offset, row in enumerate(rows):
            for column in ("old", "new"):
                if "\t" in row[column]:
                    sys.exit(f"tab in {row['file']}:{row['line']}")
            values = [f"M{first_id + offset:02d}", row["unit"], row["class"], row["file"],
                      str(row["line"]), row["operator"], row["test"], row["old"],
                      row["new"]]
            handle.write("\t".join(values) + "\n")


def used_ids(path):
    """Numbers of every row ever in the table, those that left included."""
    with open(path, encoding="utf-8") as handle:
        return [int(number) for number in re.findall(r"^#? ?M(\d+)\b", handle.read(), re.M)]


def drop_rows(path, names, reason):
    """Takes rows out, leaving a comment that records each of them."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    kept = []
    dropped = []
    for line in lines:
        name = line.split("\t", 1)[0]
        if name in names and not line.startswith("#"):
            dropped.append(f"# {name} left the table, {reason}: {line.split(chr(9))[3]}  "
                           f"{line.split(chr(9))[7]}")
        else:
            kept.append(line)
    missing = set(names) - {line.split()[1] for line in dropped}
    if missing:
        sys.exit(f"no rows {', '.join(sorted(missing))}")
    while kept and not kept[-1]:
        kept.pop()
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(kept + ["#"] + dropped) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n", 1)[0])
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", default="honeydew-mutants-1")
    parser.add_argument("--add", action="store_true",
                        help="append a further draw to an existing table")
    parser.add_argument("--units", default=" ".join(UNIT_FILES),
                        help="units of an added draw, all of one design")
    parser.add_argument("--per-class", type=int, default=BASE_QUOTA,
                        help="lines of each class per unit in an added draw")
    parser.add_argument("--list-pool", action="store_true",
                        help="print the candidate lines and stop")
    parser.add_argument("--drop", default="",
                        help="rows that leave the table, separated by commas")
    parser.add_argument("--why", choices=["line gone", "does not build"],
                        help="reason for --drop")
    args = parser.parse_args()

    if args.drop:
        if not args.why:
            sys.exit("--drop needs --why")
        drop_rows(os.path.join(args.root, args.table), args.drop.split(","), args.why)
        return 0

    candidates = pool(args.root, design_of(args.units.split()))
    if args.list_pool:
        for row in candidates:
            print(f"{row['unit']:12} {row['class']:8} {row['file']}:{row['line']}  {row['old']}")
        return 0

    table = os.path.join(args.root, args.table)
    if os.path.exists(table) and not args.add:
        sys.exit(f"{args.table} exists: a later draw only adds rows (--add with a new seed)")
    if args.add and not os.path.exists(table):
        sys.exit(f"{args.table} does not exist")
    existing = []
    if args.add:
        existing = read_table(table)
        with open(table, encoding="utf-8") as handle:
            if f"seed {args.seed}:" in handle.read():
                sys.exit(f"seed {args.seed} was already drawn")
    taken = {(row["file"], normalize(row["old"])) for row in existing}
    units = args.units.split()
    if args.add:
        chosen = draw(args.root, candidates, args.seed, taken, units, args.per_class, 0)
    else:
        chosen = draw(args.root, candidates, args.seed, taken, units, BASE_QUOTA, EXTRA_QUOTA)

    digest = hashlib.sha256("\n".join(f"{row['file']}:{row['line']}:{row['old']}"
                                      for row in candidates).encode()).hexdigest()
    control = sum(row["class"] == "control" for row in candidates)
    note = [f"Draw with seed {args.seed}: {len(chosen)} rows from {len(candidates)} candidate "
            f"lines ({control} control, {len(candidates) - control} data),",
            f"pool digest sha256 {digest[:16]}."]
    first_id = 1 + max(used_ids(table), default=0)
    write_rows(table, chosen, first_id, note, not args.add)
    print(f"{len(chosen)} rows written to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
