#!/usr/bin/env python3
# ============================================================================
# dpd_targets.py : EVM and adjacent-channel error per table update
# ============================================================================
"""Checks the plant output of a predistorter target test against the limited
input, for each set of tables that the run published.

OUT/dpd_plant.txt is written by the test:

  # test NAME
  # snr_db S
  # index update out_re out_im fb_i fb_q
  <one line per valid presented sample, in presentation order>

index is the sample's position in the phase-word case (0 to 127,999), update
the number of published updates in the tables that corrected it (0 for the
tables before the first update), out_re, out_im the noise-free plant output
in input full-scale units, and fb_i, fb_q the feedback beat that the plant
returned for it (signed 16-bit LSB). S is the plant's noise setting, which
must match the test's. OUT/dpd_tables.txt, when a test needs it,
holds one line "update U T1[0..63] T2[0..63]" per published update, entries
as signed integers in 1/256 LSB.

The reference x is the limited input that gen_dpd_phases.py defines, rebuilt
from the OFDM case. The chain test dumps the separator's input beat of each
sample instead, as two more columns ref_re and ref_im in full-scale units
after fb_q, with a line "# amplitudes A1 A2" holding the separator's a1 and
a2 (UQ1.15); its index counts the separator's input beats, and x is that beat with its
envelope limited to [|a1 - a2|, a1 + a2]. A window is every sample corrected
by one update's tables, and it must be one contiguous stretch of the input. In each window
the output y is scaled by the complex gain g = sum(x* y) / sum(|x|^2) that
fits it best, and the error is y / g - x:

  EVM             sum |y/g - x|^2 / sum |x|^2
  adjacent error  error power in 10 to 30 MHz and in -30 to -10 MHz, the
                  larger of the two, over the power of x in -10 to 10 MHz
                  (80 MS/s, Hann-windowed 512-point periodograms, half
                  overlapped)
  lower limit     sum |y/g - x|^2 / sum |x|^2 over the samples on the
                  separator's lower limit (outphasing of a half turn)
  feedback SNR    sum |G y|^2 / sum |b - G y|^2, with b the beat and
                  G = 0.7 exp(j 1.1) at 32,768 LSB to full scale, so the
                  quantization counts as noise

The feedback SNR of the run, over every sample of the dump, must lie within
0.2 dB of the test's setting (50 dB unless the test says otherwise). The SNR
of each window and of the checked windows together is printed beside it; a
single window's figure also moves with that window's own signal power, by
about 0.1 dB.

Usage: dpd_targets.py OUT [--cases DIR]"""

import argparse
import importlib.util
import os
import sys

import numpy as np

SAMPLE_RATE = 80e6
CHANNEL = 20e6
SEGMENT = 512
MIN_WINDOW = 4 * SEGMENT
ENTRIES = 64
ENTRY_PER_DEGREE = 65536.0 * 256.0 / 360.0
HEADER = ("index", "update", "out_re", "out_im", "fb_i", "fb_q")
HEADER_REFERENCE = HEADER + ("ref_re", "ref_im")
FULL_SCALE = 32768.0
FEEDBACK_GAIN = 0.7 * np.exp(1j * 1.1) * FULL_SCALE
SNR_DB = 50.0
SNR_BOUND_DB = 0.2

# Per test: updates checked (first to last, each one), and limits in dB or
# degrees; None leaves a figure unchecked. snr is the feedback SNR that the
# run must hold, SNR_DB unless given.
TARGETS = {
    "converge":           dict(first=16, last=64, evm=-40.0, adjacent=-45.0),
    "converge_48db":      dict(first=16, last=64, evm=-40.0, adjacent=-45.0, snr=48.0),
    "mirror":             dict(first=16, last=64, evm=-30.0),
    "linear":             dict(first=1, last=8, evm=-60.0, entry_degrees=0.1),
    "lower_limit":        dict(first=16, last=16, evm=-40.0, adjacent=-45.0, lower=-10.0),
    "lower_limit_mirror": dict(first=16, last=16, evm=-30.0, lower=-10.0),
    "chain":              dict(first=32, last=32, evm=-38.0, adjacent=-45.0),
}


def fail(message):
    print(f"FAIL: {message}")
    sys.exit(1)


def load_generator(cases):
    path = os.path.join(cases, "gen_dpd_phases.py")
    if not os.path.isfile(path):
        fail(f"no phase-word generator {path}")
    spec = importlib.util.spec_from_file_location("gen_dpd_phases", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def read_plant(path):
    """Test name, amplitudes (or None), noise setting and the columns of the
    plant dump."""
    if not os.path.isfile(path):
        fail(f"no plant dump {path}")
    test = None
    amplitudes = None
    setting = None
    columns = None
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            if words[0] == "#":
                if len(words) == 3 and words[1] == "test":
                    test = words[2]
                elif len(words) == 4 and words[1] == "amplitudes":
                    try:
                        amplitudes = (int(words[2], 10), int(words[3], 10))
                    except ValueError:
                        fail(f"{path}:{number}: amplitudes that are not integers")
                elif len(words) == 3 and words[1] == "snr_db":
                    try:
                        setting = float(words[2])
                    except ValueError:
                        fail(f"{path}:{number}: a noise setting that is not a number")
                elif tuple(words[1:]) in (HEADER, HEADER_REFERENCE) and columns is None:
                    columns = len(words) - 1
                else:
                    fail(f"{path}:{number}: unknown header line")
                continue
            if columns is None:
                fail(f"{path}:{number}: a sample before the column header")
            if len(words) != columns:
                fail(f"{path}:{number}: expected {columns} fields, found {len(words)}")
            try:
                values = [int(words[0], 10), int(words[1], 10)]
                values += [float(words[2]), float(words[3])]
                values += [int(words[4], 10), int(words[5], 10)]
                values += [float(word) for word in words[6:]]
            except ValueError:
                fail(f"{path}:{number}: not the integers and reals of the header")
            if values[0] < 0 or values[1] < 0 or not all(np.isfinite(values[2:])):
                fail(f"{path}:{number}: a negative index or update, or a value not finite")
            if not all(-32768 <= value <= 32767 for value in values[4:6]):
                fail(f"{path}:{number}: a feedback beat beyond 16 bits")
            rows.append(values)
    if test is None:
        fail(f"{path}: no '# test NAME' line")
    if setting is None:
        fail(f"{path}: no '# snr_db S' line")
    if not rows:
        fail(f"{path}: no samples")
    if columns == len(HEADER_REFERENCE) and amplitudes is None:
        fail(f"{path}: reference columns without an '# amplitudes A1 A2' line")
    table = np.array(rows, dtype=np.float64)
    reference = None
    if columns == len(HEADER_REFERENCE):
        reference = table[:, 6] + 1j * table[:, 7]
    return test, amplitudes, setting, table[:, 0].astype(np.int64), \
        table[:, 1].astype(np.int64), table[:, 2] + 1j * table[:, 3], \
        table[:, 4] + 1j * table[:, 5], reference


def read_tables(path):
    """Entries per update, from the table dump."""
    if not os.path.isfile(path):
        fail(f"no table dump {path}")
    tables = {}
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words or words[0] == "#":
                continue
            if words[0] != "update" or len(words) != 2 + 2 * ENTRIES:
                fail(f"{path}:{number}: expected 'update U' and {2 * ENTRIES} entries")
            try:
                update = int(words[1], 10)
                entries = np.array([int(word, 10) for word in words[2:]], dtype=np.int64)
            except ValueError:
                fail(f"{path}:{number}: not integers")
            if update in tables:
                fail(f"{path}:{number}: update {update} twice")
            tables[update] = entries
    return tables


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


def decibels(numerator, denominator):
    return 10.0 * np.log10(max(numerator, 1e-300) / denominator)


def feedback_powers(output, feedback):
    """Power of G y and of the beat's departure from it, summed."""
    signal = FEEDBACK_GAIN * output
    return float(np.sum(np.abs(signal) ** 2)), float(np.sum(np.abs(feedback - signal) ** 2))


def snr_decibels(signal, noise):
    return np.inf if noise == 0.0 else decibels(signal, noise)


def window_figures(reference, output, on_lower):
    """EVM, adjacent-channel error and lower-limit error of one window."""
    energy = float(np.sum(np.abs(reference) ** 2))
    gain = np.vdot(reference, output) / energy
    if energy == 0.0 or gain == 0.0:
        return None
    error = output / gain - reference
    evm = decibels(float(np.sum(np.abs(error) ** 2)), energy)

    frequency, reference_spectrum = power_spectrum(reference)
    _, error_spectrum = power_spectrum(error)
    half = CHANNEL / 2
    channel = band_power(frequency, reference_spectrum, -half, half)
    lower_band = band_power(frequency, error_spectrum, -half - CHANNEL, -half)
    upper_band = band_power(frequency, error_spectrum, half, half + CHANNEL)
    adjacent = decibels(max(lower_band, upper_band), channel)

    lower = None
    if np.any(on_lower):
        lower = decibels(float(np.sum(np.abs(error[on_lower]) ** 2)),
                         float(np.sum(np.abs(reference[on_lower]) ** 2)))
    return evm, adjacent, lower, abs(gain)


def main():
    here = os.path.dirname(os.path.abspath(__file__))
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("out")
    parser.add_argument("--cases", default=os.path.join(here, "..", "..", "tests", "cases"))
    args = parser.parse_args()

    test, amplitudes, setting, index, update, output, feedback, beats = read_plant(
        os.path.join(args.out, "dpd_plant.txt"))
    if test not in TARGETS:
        fail(f"test {test} has no targets here")
    target = TARGETS[test]
    snr_target = target.get("snr", SNR_DB)

    if beats is None:
        generator = load_generator(args.cases)
        signal = generator.read_beats(os.path.join(args.cases, generator.INPUT))
        limited, _, _, on_lower_all = generator.limited_input(signal)
        if np.any(index >= limited.size):
            fail(f"a sample index beyond the {limited.size} samples of the input")
        reference = limited[index]
        on_lower = on_lower_all[index]
        period = limited.size
    else:
        lower = abs(amplitudes[0] - amplitudes[1]) / FULL_SCALE
        upper = (amplitudes[0] + amplitudes[1]) / FULL_SCALE
        envelope = np.abs(beats)
        limited_envelope = np.minimum(np.maximum(envelope, lower), upper)
        reference = limited_envelope * np.exp(1j * np.angle(beats))
        on_lower = envelope <= lower
        period = int(index.max()) + 2

    # Windows
    failed = []
    figures = {}
    for number in range(int(update.max()) + 1):
        members = np.flatnonzero(update == number)
        if members.size == 0:
            continue
        if np.any(np.diff(members) != 1):
            failed.append(f"update {number}: its samples are not one stretch of the run")
            continue
        steps = np.diff(index[members]) % period
        if np.any(steps != 1):
            failed.append(f"update {number}: the input is not contiguous in its window")
            continue
        if members.size < MIN_WINDOW:
            continue
        result = window_figures(reference[members], output[members], on_lower[members])
        if result is None:
            failed.append(f"update {number}: no signal in its window")
            continue
        figures[number] = (members.size,) + result + \
            feedback_powers(output[members], feedback[members])

    print(f"test {test}: {output.size} samples, updates 0 to {int(update.max())}")
    for number, (count, evm, adjacent, lower, gain, signal, noise) in sorted(figures.items()):
        text = (f"  update {number:3d}: {count:6d} samples, EVM {evm:7.2f} dB, "
                f"adjacent-channel error {adjacent:7.2f} dB")
        if lower is not None:
            text += f", lower limit {lower:7.2f} dB"
        print(text + f", gain {gain:.4f}, feedback SNR {snr_decibels(signal, noise):6.2f} dB")

    # Targets
    worst_evm = -np.inf
    worst_adjacent = -np.inf
    for number in range(target["first"], target["last"] + 1):
        if number not in figures:
            failed.append(f"update {number}: no window of {MIN_WINDOW} samples or more")
            continue
        _, evm, adjacent, lower, _, _, _ = figures[number]
        worst_evm = max(worst_evm, evm)
        worst_adjacent = max(worst_adjacent, adjacent)
        if evm > target["evm"]:
            failed.append(f"update {number}: EVM {evm:.2f} dB above {target['evm']:g} dB")
        if target.get("adjacent") is not None and adjacent > target["adjacent"]:
            failed.append(f"update {number}: adjacent-channel error {adjacent:.2f} dB above "
                          f"{target['adjacent']:g} dB")
        if target.get("lower") is not None:
            if lower is None:
                failed.append(f"update {number}: no sample on the lower limit")
            elif lower > target["lower"]:
                failed.append(f"update {number}: lower-limit error {lower:.2f} dB above "
                              f"{target['lower']:g} dB")

    if target.get("entry_degrees") is not None:
        tables = read_tables(os.path.join(args.out, "dpd_tables.txt"))
        limit = target["entry_degrees"] * ENTRY_PER_DEGREE
        largest = 0.0
        for number in range(target["first"], target["last"] + 1):
            if number not in tables:
                failed.append(f"update {number}: no tables in the dump")
                continue
            size = float(np.max(np.abs(tables[number])))
            largest = max(largest, size)
            if size > limit:
                failed.append(f"update {number}: an entry of {size / ENTRY_PER_DEGREE:.4f} "
                              f"degrees, beyond {target['entry_degrees']:g}")
        print(f"largest entry after updates {target['first']} to {target['last']}: "
              f"{largest / ENTRY_PER_DEGREE:.4f} degrees")

    # Feedback SNR of the run, and of the checked windows
    checked = [figures[number] for number in range(target["first"], target["last"] + 1)
               if number in figures]
    if checked:
        signal = sum(figure[5] for figure in checked)
        noise = sum(figure[6] for figure in checked)
        count = sum(figure[0] for figure in checked)
        print(f"feedback SNR of updates {target['first']} to {target['last']}: "
              f"{snr_decibels(signal, noise):.3f} dB over {count} samples")
    snr = snr_decibels(*feedback_powers(output, feedback))
    print(f"feedback SNR of the run: {snr:.3f} dB over {output.size} samples (target "
          f"{snr_target:g} dB within {SNR_BOUND_DB:g} dB)")
    if setting != snr_target:
        failed.append(f"the plant was set to {setting:g} dB, the test needs {snr_target:g} dB")
    if not abs(snr - snr_target) <= SNR_BOUND_DB:
        failed.append(f"feedback SNR {snr:.3f} dB, not within {SNR_BOUND_DB:g} dB of "
                      f"{snr_target:g} dB")

    if np.isfinite(worst_evm):
        print(f"worst of updates {target['first']} to {target['last']}: EVM {worst_evm:.2f} dB "
              f"(target {target['evm']:g}), adjacent-channel error {worst_adjacent:.2f} dB"
              + (f" (target {target['adjacent']:g})" if target.get("adjacent") else ""))
    if failed:
        for message in failed:
            print(f"  {message}")
        fail(f"{len(failed)} target checks missed in test {test}")
    print(f"PASS: predistorter targets of test {test}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
