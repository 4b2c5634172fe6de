#!/usr/bin/env python3
# ============================================================================
# cfr_targets.py : peak-to-average ratio, EVM and adjacent-channel error
# ============================================================================
"""Checks the crest-factor reduction engine's output y against its input x,
both taken as one contiguous stream at 80 MS/s:

  peak-to-average ratio of y at 0.01 % of the CCDF of |y|^2   7.3 dB or less
  EVM of y against x                                         -28 dB or better
  error power (y - x) in each adjacent 20 MHz channel,
  relative to the channel power of x                         -70 dB or better

Usage: cfr_targets.py OUT   (reads OUT/cfr_io.txt)

cfr_io.txt holds the header "# in_i in_q out_i out_q real_i real_q" and one
line per accepted input beat, in acceptance order."""

import os
import sys

import numpy as np

HEADER = ("in_i", "in_q", "out_i", "out_q", "real_i", "real_q")
SAMPLE_RATE = 80e6
CHANNEL = 20e6
SEGMENT = 512
CCDF_POINT = 1e-4
PAPR_DB = 7.3
EVM_DB = -28.0
ADJACENT_DB = -70.0
MINIMUM = 10000


def fail(message):
    print(f"FAIL: {message}")
    sys.exit(1)


def read_io(out_dir, minimum):
    """Columns of cfr_io.txt by name, the first four as integers."""
    path = os.path.join(out_dir, "cfr_io.txt")
    if not os.path.isfile(path):
        fail(f"no engine dump {path}")
    rows = []
    with open(path, encoding="utf-8") as handle:
        first = handle.readline().split()
        if first[:1] != ["#"] or tuple(first[1:]) != HEADER:
            fail(f"{path}:1: expected the header '# {' '.join(HEADER)}'")
        for number, line in enumerate(handle, 2):
            words = line.split()
            if not words:
                continue
            if len(words) != len(HEADER):
                fail(f"{path}:{number}: expected {len(HEADER)} fields, found {len(words)}")
            try:
                values = [int(word, 10) for word in words[:4]]
                values += [float(word) for word in words[4:]]
            except ValueError:
                fail(f"{path}:{number}: not four decimal integers and two reals")
            if any(not -32768 <= value <= 32767 for value in values[:4]):
                fail(f"{path}:{number}: a sample outside 16 bits")
            if not all(np.isfinite(values[4:])):
                fail(f"{path}:{number}: a reference value that is not finite")
            rows.append(values)
    if len(rows) < minimum:
        fail(f"{path}: {len(rows)} beats, at least {minimum} needed")
    table = np.array(rows, dtype=np.float64)
    return {name: table[:, index] for index, name in enumerate(HEADER)}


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


def papr_db(signal):
    """Level exceeded by 0.01 % of |y|^2 over the mean of |y|^2."""
    power = np.abs(signal) ** 2
    mean = float(np.mean(power))
    if mean == 0.0:
        fail("the output has no power")
    return 10.0 * np.log10(float(np.quantile(power, 1.0 - CCDF_POINT)) / mean)


def main():
    if len(sys.argv) != 2:
        fail("usage: cfr_targets.py OUT")
    beats = read_io(sys.argv[1], MINIMUM)
    source = beats["in_i"] + 1j * beats["in_q"]
    output = beats["out_i"] + 1j * beats["out_q"]
    error = output - source

    signal_energy = float(np.sum(np.abs(source) ** 2))
    if signal_energy == 0.0:
        fail("the input has no energy")
    evm = 10.0 * np.log10(max(float(np.sum(np.abs(error) ** 2)), 1e-300) / signal_energy)
    papr_in = papr_db(source)
    papr_out = papr_db(output)

    frequency, signal_spectrum = power_spectrum(source)
    _, error_spectrum = power_spectrum(error)
    half = CHANNEL / 2
    channel = band_power(frequency, signal_spectrum, -half, half)
    if channel <= 0.0:
        fail("no channel power")
    lower = band_power(frequency, error_spectrum, -half - CHANNEL, -half)
    upper = band_power(frequency, error_spectrum, half, half + CHANNEL)
    lower_db = 10.0 * np.log10(max(lower, 1e-300) / channel)
    upper_db = 10.0 * np.log10(max(upper, 1e-300) / channel)

    print(f"beats {len(source)}: PAPR at 0.01 % {papr_out:.2f} dB (input {papr_in:.2f} dB, "
          f"limit {PAPR_DB:g} dB), EVM {evm:.2f} dB (limit {EVM_DB:g} dB), "
          f"adjacent-channel error lower {lower_db:.2f} dB upper {upper_db:.2f} dB "
          f"(limit {ADJACENT_DB:g} dB)")

    failed = []
    if papr_out > PAPR_DB:
        failed.append("PAPR")
    if evm > EVM_DB:
        failed.append("EVM")
    if max(lower_db, upper_db) > ADJACENT_DB:
        failed.append("adjacent-channel error")
    if failed:
        fail(" and ".join(failed) + " outside the target")
    print("PASS: CFR targets")
    return 0


if __name__ == "__main__":
    sys.exit(main())
