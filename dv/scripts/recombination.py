#!/usr/bin/env python3
# ============================================================================
# recombination.py : recombined EVM and adjacent-channel error
# ============================================================================
"""Recombines the two branch phases with the plant's branch gains,
y = G1 exp(j 2 pi phase1 / 65536) + G2 exp(j 2 pi phase2 / 65536), and
compares y with the post-gain input whose envelope is limited to
[|a1 - a2|, a1 + a2], both in full-scale units. A bank that matches the plant
has G_k = (a_k / 32768) exp(-j 2 pi offset_k / 65536).

Checks the EVM (at most -60 dB) and the error power in each adjacent 20 MHz
channel at 80 MS/s relative to the channel power of the input (at most
-70 dB). The samples are taken as one contiguous stream.

Usage: recombination.py OUT   (reads OUT/samples.txt and OUT/plant.txt)"""

import os
import sys

import numpy as np

# keep the source tree free of bytecode caches
sys.dont_write_bytecode = True
from hds_samples import fail, limited_input, read_samples  # noqa: E402

SAMPLE_RATE = 80e6
CHANNEL = 20e6
SEGMENT = 512
EVM_DB = -60.0
ADJACENT_DB = -70.0


def read_plant(out_dir):
    path = os.path.join(out_dir, "plant.txt")
    if not os.path.isfile(path):
        fail(f"no plant file {path}")
    with open(path, encoding="utf-8") as handle:
        lines = [line for line in handle if line.strip()]
    if len(lines) != 1:
        fail(f"{path}: expected one line, found {len(lines)}")
    try:
        values = [float(word) for word in lines[0].split()]
    except ValueError:
        fail(f"{path}: not four real numbers")
    if len(values) != 4:
        fail(f"{path}: expected g1_re g1_im g2_re g2_im, found {len(values)} values")
    return complex(values[0], values[1]), complex(values[2], values[3])


def power_spectrum(signal):
    """Averaged periodogram, Hann window, half-overlapped segments."""
    window = np.hanning(SEGMENT)
    step = SEGMENT // 2
    starts = range(0, len(signal) - SEGMENT + 1, step)
    spectrum = np.zeros(SEGMENT)
    for start in starts:
        spectrum += np.abs(np.fft.fft(signal[start:start + SEGMENT] * window)) ** 2
    frequency = np.fft.fftfreq(SEGMENT, 1.0 / SAMPLE_RATE)
    return frequency, spectrum / len(starts)


def band_power(frequency, spectrum, low, high):
    return float(spectrum[(frequency >= low) & (frequency < high)].sum())


def main():
    if len(sys.argv) != 2:
        fail("usage: recombination.py OUT")
    samples = read_samples(sys.argv[1], minimum=4 * SEGMENT)
    gain1, gain2 = read_plant(sys.argv[1])

    reference = limited_input(samples)
    scale = 2.0 * np.pi / 65536.0
    output = (gain1 * np.exp(1j * scale * samples["phase1"]) +
              gain2 * np.exp(1j * scale * samples["phase2"]))
    error = output - reference

    signal_energy = float(np.sum(np.abs(reference) ** 2))
    if signal_energy == 0.0:
        fail("the input has no energy")
    evm = 10.0 * np.log10(max(float(np.sum(np.abs(error) ** 2)), 1e-300) / signal_energy)

    frequency, signal_spectrum = power_spectrum(reference)
    _, error_spectrum = power_spectrum(error)
    half = CHANNEL / 2
    channel = band_power(frequency, signal_spectrum, -half, half)
    lower = band_power(frequency, error_spectrum, -half - CHANNEL, -half)
    upper = band_power(frequency, error_spectrum, half, half + CHANNEL)
    if channel <= 0.0:
        fail("no channel power")
    lower_db = 10.0 * np.log10(max(lower, 1e-300) / channel)
    upper_db = 10.0 * np.log10(max(upper, 1e-300) / channel)

    print(f"samples {len(reference)}")
    print(f"EVM {evm:.2f} dB (limit {EVM_DB:g} dB)")
    print(f"adjacent-channel error: lower {lower_db:.2f} dB, upper {upper_db:.2f} dB "
          f"(limit {ADJACENT_DB:g} dB)")

    failed = []
    if evm > EVM_DB:
        failed.append("EVM")
    if max(lower_db, upper_db) > ADJACENT_DB:
        failed.append("adjacent-channel error")
    if failed:
        fail(" and ".join(failed) + " above the specification's bound")
    print("PASS: recombination")
    return 0


if __name__ == "__main__":
    sys.exit(main())
