# Honeydew-SCS

Honeydew-SCS is a signal component separator for an outphasing transmitter,
written in SystemVerilog for IHP SG13G2 at 80 MHz. It turns one 16-bit complex
stream at 80 MS/s into two constant-envelope branch signals, corrects branch
gain and phase mismatch per sample from a double-buffered coefficient bank, and
calibrates that mismatch from an observation receiver.

```
 s_axis ─► hds_in ─► hds_polar ─► hds_arg ─► hds_asin ─► hds_combine ─► out_phase1/2
 (I, Q)    gain,      CORDIC θ,    1/r, √P,   2 arcsine    θ ± α + offset,  out_i1/q1/i2/q2
           underflow  exact r²,    cos and    CORDICs      rotators         out_valid
                      limits       sin of α
              ▲           ▲           ▲            ▲            ▲     │
              └───────────┴─ coefficient copy named by each slot ┘     ▼
 APB4 ───► hds_regs (gain and branch banks, swaps, status, irq) ◄── hds_cal ◄── fb_axis
```

## Features

- One sample per clock, no stall, fixed latency of 119 cycles in the default
  build and 100 in the phase-only build, reported in the BUILD register.
- Input gain (UQ2.14) with symmetric saturation, underflow detection and idle
  slots that leave as zero envelope with the branches in antiphase.
- Envelope limited to [|a1 − a2|, a1 + a2] on the exact r², with sticky flags.
- Branch angles from the argument solver and two double-rotation arcsine
  CORDICs, with the argument kept at or below 1/√2.
- 16-bit branch phase words, and in the default build 14-bit constant-amplitude
  I/Q from a rotation CORDIC per branch.
- Gain and branch coefficient banks, each double-buffered, swapped on a frame
  strobe or a calibration commit, closed while slots still use the old copy.
- Calibration from the observation receiver: programmable delay 0 to 255,
  five correlations over blocks of 4,096 pairs, least-squares solve with a
  fit-quality gate, damped updates.
- APB4 registers with one level interrupt. The register header is
  `sw/hds_regs.h`.

## Builds

| Build      | CARTESIAN | CAL | Latency |
|------------|-----------|-----|---------|
| default    | 1         | 1   | 119     |
| phase-only | 0         | 0   | 100     |

## Running

```
make lint    # Verilator -Wall and slang on both builds
make elab    # structural elaboration: no latch, loop, undriven or multiply driven net
make test    # unit and top-level regression, prints "N passed, N failed"
```

`make test` is the test command, and `.ci/run` runs all three. The tools
behind each step and their commands are described in `tools/README.rst`.

## Documents

- `doc/interface.rst`: ports, formats, timing, registers, calibration and the
  arithmetic of every unit, bit for bit.
- `doc/design_review.rst`: the architecture review findings and their tests.

## Measured results

## Known issues
