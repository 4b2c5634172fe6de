#!/usr/bin/env python3
# ============================================================================
# phase_accuracy.py : branch phase error against double precision
# ============================================================================
"""Recomputes both branch phases of every dumped sample in double precision
from tdata and the bank fields, and checks the output phase words against
them: at most 4 LSB and at most 1 LSB RMS of 16-bit turns per branch.

Usage: phase_accuracy.py OUT   (reads OUT/samples.txt)"""

import sys

import numpy as np

# keep the source tree free of bytecode caches
sys.dont_write_bytecode = True
from hds_samples import fail, post_gain, read_samples  # noqa: E402

MAX_LSB = 4.0
RMS_LSB = 1.0


def reference_phases(samples):
    i, q = post_gain(samples)
    amp1 = samples["a1"].astype(np.float64)
    amp2 = samples["a2"].astype(np.float64)

    # envelope limits on the exact r^2
    energy = (i * i + q * q).astype(np.float64)
    upper = (amp1 + amp2) ** 2
    lower = (amp1 - amp2) ** 2
    energy = np.clip(energy, lower, upper)
    envelope = np.sqrt(energy)

    theta = np.where((i == 0) & (q == 0), 0.0, np.arctan2(q, i))

    # alpha = pi/2 - asin(x), and pi/2 at zero envelope with matched branches
    safe = np.where(envelope > 0.0, envelope, 1.0)
    diff = amp1 ** 2 - amp2 ** 2
    cos1 = np.clip((energy + diff) / (2.0 * safe * amp1), -1.0, 1.0)
    cos2 = np.clip((energy - diff) / (2.0 * safe * amp2), -1.0, 1.0)
    alpha1 = np.where(envelope > 0.0, np.pi / 2 - np.arcsin(cos1), np.pi / 2)
    alpha2 = np.where(envelope > 0.0, np.pi / 2 - np.arcsin(cos2), np.pi / 2)

    scale = 65536.0 / (2.0 * np.pi)
    phase1 = (theta + alpha1) * scale + samples["offset1"]
    phase2 = (theta - alpha2) * scale + samples["offset2"]
    flags = {
        "upper": (i * i + q * q) >= upper,
        "lower": (i * i + q * q) <= lower,
        "negative": (cos1 < 0.0) | (cos2 < 0.0),
    }
    return phase1, phase2, flags


def wrapped_error(word, reference):
    error = word.astype(np.float64) - reference
    return error - 65536.0 * np.round(error / 65536.0)


def main():
    if len(sys.argv) != 2:
        fail("usage: phase_accuracy.py OUT")
    samples = read_samples(sys.argv[1])
    phase1, phase2, flags = reference_phases(samples)

    count = len(samples["tdata"])
    print(f"samples {count}: upper limit {int(flags['upper'].sum())}, "
          f"lower limit {int(flags['lower'].sum())}, "
          f"negative cosine {int(flags['negative'].sum())}")

    failed = False
    for branch, reference in ((1, phase1), (2, phase2)):
        error = wrapped_error(samples[f"phase{branch}"], reference)
        worst = int(np.argmax(np.abs(error)))
        peak = float(np.abs(error[worst]))
        rms = float(np.sqrt(np.mean(error ** 2)))
        print(f"branch {branch}: max {peak:.3f} LSB, rms {rms:.3f} LSB "
              f"(limits {MAX_LSB:g} and {RMS_LSB:g})")
        if peak > MAX_LSB or rms > RMS_LSB:
            failed = True
            print(f"  worst sample {worst}: tdata 0x{int(samples['tdata'][worst]):08x} "
                  f"gain {int(samples['gain'][worst])} a1 {int(samples['a1'][worst])} "
                  f"a2 {int(samples['a2'][worst])} phase {int(samples[f'phase{branch}'][worst])} "
                  f"reference {reference[worst] % 65536.0:.3f}")

    if failed:
        fail("branch phase error above the specification's bound")
    print("PASS: phase accuracy")
    return 0


if __name__ == "__main__":
    sys.exit(main())
