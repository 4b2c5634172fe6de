#!/usr/bin/env python3
# ============================================================================
# cfr_accuracy.py : engine output against the double-precision model
# ============================================================================
"""Checks the engine's output against the double-precision model's output for
the same input and peak positions: at most 4 LSB and at most 1 LSB RMS on
each rail.

Usage: cfr_accuracy.py OUT   (reads OUT/cfr_io.txt, as cfr_targets.py does)"""

import sys

import numpy as np

# keep the source tree free of bytecode caches
sys.dont_write_bytecode = True
from cfr_targets import fail, read_io  # noqa: E402

MAX_LSB = 4.0
RMS_LSB = 1.0
MINIMUM = 1


def main():
    if len(sys.argv) != 2:
        fail("usage: cfr_accuracy.py OUT")
    beats = read_io(sys.argv[1], MINIMUM)

    results = []
    failed = False
    for rail in ("i", "q"):
        error = beats[f"out_{rail}"] - beats[f"real_{rail}"]
        worst = int(np.argmax(np.abs(error)))
        peak = float(np.abs(error[worst]))
        rms = float(np.sqrt(np.mean(error ** 2)))
        results.append(f"{rail.upper()} max {peak:.3f} LSB rms {rms:.3f} LSB")
        if peak > MAX_LSB or rms > RMS_LSB:
            failed = True
            results[-1] += (f" (worst beat {worst}: in {int(beats['in_' + rail][worst])} "
                            f"out {int(beats['out_' + rail][worst])} "
                            f"reference {beats['real_' + rail][worst]:.3f})")

    print(f"beats {len(beats['out_i'])}: " + ", ".join(results) +
          f" (limits {MAX_LSB:g} and {RMS_LSB:g})")
    if failed:
        fail("output against the double-precision model outside the bound")
    print("PASS: CFR accuracy")
    return 0


if __name__ == "__main__":
    sys.exit(main())
