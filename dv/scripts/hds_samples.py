# ============================================================================
# hds_samples.py : reads sample dumps and forms the limited input
# ============================================================================
"""Shared reader for the sample dump of the top-level testbench. Columns of
samples.txt: tdata gain a1 a2 offset1 offset2 phase1 phase2 i1 q1 i2 q2."""

import os
import sys

import numpy as np

COLUMNS = ("tdata", "gain", "a1", "a2", "offset1", "offset2",
           "phase1", "phase2", "i1", "q1", "i2", "q2")


def fail(message):
    print(f"FAIL: {message}")
    sys.exit(1)


def read_samples(out_dir, minimum=1):
    path = os.path.join(out_dir, "samples.txt")
    if not os.path.isfile(path):
        fail(f"no sample dump {path}")
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            if len(words) != len(COLUMNS):
                fail(f"{path}:{number}: expected {len(COLUMNS)} fields, found {len(words)}")
            try:
                rows.append([int(word, 10) for word in words])
            except ValueError:
                fail(f"{path}:{number}: not a decimal integer line")
    if len(rows) < minimum:
        fail(f"{path}: {len(rows)} samples, at least {minimum} needed")
    table = np.array(rows, dtype=np.int64)
    samples = {name: table[:, index] for index, name in enumerate(COLUMNS)}
    for name in ("tdata",):
        samples[name] = samples[name] & 0xFFFFFFFF
    for name in ("gain", "a1", "a2", "offset1", "offset2", "phase1", "phase2"):
        samples[name] = samples[name] & 0xFFFF
    if np.any(samples["a1"] == 0) or np.any(samples["a2"] == 0):
        fail(f"{path}: a branch amplitude of zero")
    return samples


def post_gain(samples):
    """Post-gain I and Q: round to nearest, ties up, limit to +-32767."""
    word = samples["tdata"]
    gain = samples["gain"]
    result = []
    for raw in (word & 0xFFFF, (word >> 16) & 0xFFFF):
        value = np.where(raw >= 0x8000, raw - 0x10000, raw)
        product = value * gain
        rounded = np.floor_divide(product + (1 << 13), 1 << 14)
        result.append(np.clip(rounded, -32767, 32767))
    return result[0], result[1]


def limited_input(samples):
    """Post-gain sample with its envelope limited to [|a1 - a2|, a1 + a2],
    in full-scale units. A zero sample has phase zero."""
    i, q = post_gain(samples)
    amp1 = samples["a1"].astype(np.float64)
    amp2 = samples["a2"].astype(np.float64)
    energy = (i * i + q * q).astype(np.float64)
    energy = np.clip(energy, (amp1 - amp2) ** 2, (amp1 + amp2) ** 2)
    theta = np.where((i == 0) & (q == 0), 0.0, np.arctan2(q, i))
    return np.sqrt(energy) * np.exp(1j * theta) / 32768.0
