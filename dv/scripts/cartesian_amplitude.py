#!/usr/bin/env python3
# ============================================================================
# cartesian_amplitude.py : constant amplitude of the Cartesian outputs
# ============================================================================
"""Checks that every dumped Cartesian branch sample has the amplitude 8000
within 0.01 dB, and reports the angle of each I/Q pair against its phase word.

Usage: cartesian_amplitude.py OUT   (reads OUT/samples.txt)"""

import sys

import numpy as np

# keep the source tree free of bytecode caches
sys.dont_write_bytecode = True
from hds_samples import fail, read_samples  # noqa: E402

AMPLITUDE = 8000.0
BOUND_DB = 0.01


def main():
    if len(sys.argv) != 2:
        fail("usage: cartesian_amplitude.py OUT")
    samples = read_samples(sys.argv[1])

    failed = False
    for branch in (1, 2):
        i = samples[f"i{branch}"].astype(np.float64)
        q = samples[f"q{branch}"].astype(np.float64)
        magnitude = np.hypot(i, q)
        if np.any(magnitude == 0.0):
            fail(f"branch {branch}: zero Cartesian output (phase-only dump?)")
        level = 20.0 * np.log10(magnitude / AMPLITUDE)
        worst = int(np.argmax(np.abs(level)))
        angle = np.arctan2(q, i) * 65536.0 / (2.0 * np.pi)
        angle_error = angle - samples[f"phase{branch}"]
        angle_error -= 65536.0 * np.round(angle_error / 65536.0)
        print(f"branch {branch}: amplitude {level.min():+.4f} to {level.max():+.4f} dB "
              f"(bound {BOUND_DB:g} dB), angle against phase word max "
              f"{np.abs(angle_error).max():.2f} LSB")
        if abs(level[worst]) > BOUND_DB:
            failed = True
            print(f"  worst sample {worst}: I {int(i[worst])} Q {int(q[worst])}")

    if failed:
        fail("Cartesian amplitude outside the specification's bound")
    print("PASS: Cartesian amplitude")
    return 0


if __name__ == "__main__":
    sys.exit(main())
