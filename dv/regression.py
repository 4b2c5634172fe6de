# ============================================================================
# regression.py : reads the test lists and the benches' result lines
# ============================================================================
"""Shared by the regression, coverage and mutant runners."""

import sys


def read_list(path, with_reason):
    """Lines of a test list as word lists (bench build test seed [check]), or,
    with_reason, of a known-issues list as ((bench, build, test, seed), reason)."""
    entries = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if with_reason:
                if len(words) < 5:
                    sys.exit(f"{path}:{number}: needs bench build test seed reason")
                entries.append((tuple(words[:4]), " ".join(words[4:])))
            else:
                if len(words) not in (4, 5):
                    sys.exit(f"{path}:{number}: needs bench build test seed [check]")
                entries.append(words)
    return entries


def log_results(path):
    """Words after HDS_RESULT in a bench's log; a passing run has exactly ["PASS"]."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        return [line.split()[1] for line in handle
                if line.startswith("HDS_RESULT ") and len(line.split()) > 1]
