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
make mutants # planted one-line faults, each against the test that must catch it
make formal  # SymbiYosys proofs of the banks, the input stage and the update handshake
make coverage # line, branch and cover point coverage under Verilator
make synth   # synthesis of the default build at the slow corner, 80 MHz
```

`make test` is the test command. `.ci/run` runs lint, elab, mutants, formal,
coverage and test. The tools
behind each step and their commands are described in `tools/README.rst`.

## Documents

The documents in `doc/` are reStructuredText:

- *Honeydew-SCS signal component separator* (`doc/`, main file
  `interface.rst`) is the specification: ports, formats, timing, registers,
  calibration and the arithmetic of every unit, bit for bit.
- *Honeydew-SCS architecture review* lists the review findings, their fixes and
  the tests that cover them.

## Measured results

Every figure below was measured on this tree by the make target named with it.
The targets are those of the statement of work.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Branch phase error against double precision, worst of all phase tests | 4 LSB max, 1 LSB RMS | 1.38 LSB max, 0.45 LSB RMS | `make test` (phase_matched, phase_mismatch, phase_small, phase_limits, corners) |
| Recombination EVM, 64-QAM OFDM, mismatch 0.8 to 1 dB and 8 to 10 degrees | -60 dB | -80.0 dB worst of three seeds | `make test` (recombination) |
| Error power in the adjacent 20 MHz channel | -70 dB | -88.7 dB worst | `make test` (recombination) |
| Calibration residual after eight blocks, 50 dB SNR, k = 1, 12 runs | 0.02 dB, 0.1 degree | 0.0044 dB, 0.046 degree worst | `make test` (cal_converge, cal_converge_extreme, cal_converge_wrap, cal_gaps, cal_delay_ends, cal_recombine) |
| Recombination after calibration | -60 dB, -70 dB | -81.8 dB EVM, -89.4 dB adjacent | `make test` (cal_recombine) |
| Cartesian amplitude | within 0.01 dB | -0.0007 to +0.0008 dB | `make test` (invariants) |
| Latency, default and phase-only build | at most 128 | 119 and 100, equal to the BUILD register | `make test` (smoke) |
| Line coverage of the RTL, after exclusions | 90 % | 99.5 % (1454 of 1461) | `make coverage` |
| Branch coverage of the RTL, after exclusions | 90 % | 99.3 % (564 of 568) | `make coverage` |
| Cover points of the test plan with a hit | all | 53 of 53 | `make coverage` |
| Worst setup slack at 80 MHz, slow corner, synthesis estimate of the layout | not negative | +0.04 ns | `make synth` |
| Worst setup slack of the netlist before any repair (ideal clock, wires by fan-out) | | -2.62 ns | `make synth` |
| Cells, area (cells and the two SRAM macros) | | 136,654 cells, 2.40 mm² | `make synth` |

Area by unit from `make synth`, in the default build:

| Unit | Cells | Area (µm²) |
|---|---|---|
| hds_in | 2,746 | 34,761 |
| hds_polar | 10,168 | 189,767 |
| hds_arg | 36,320 | 561,993 |
| hds_asin | 26,041 | 507,903 |
| hds_combine | 12,211 | 228,872 |
| hds_cal (with the SRAM macros) | 41,174 | 766,449 |
| hds_regs | 7,979 | 109,635 |

`make test` runs 108 regression lines: the unit benches of hds_arg, hds_asin
and hds_cal, the top-level tests of both builds under the simulator, and a
subset under Verilator, including runs from a random initial state.

## Verification

The testbench is class-based SystemVerilog with a scoreboard that predicts
every output slot from a bit-exact C model of the specification, bounded by a
real-valued model, and runs under the simulator and under Verilator. The hds_arg,
hds_asin and hds_cal units have benches of their own. NumPy scripts recompute
the phase accuracy, the recombination EVM and the adjacent-channel error from
the dumped outputs. Bound checkers carry the concurrent assertions of every
unit.

`make mutants` applies 30 deliberate one-line faults (`dv/mutants/mutants.tsv`)
to copies of the RTL, each against its test: 29 are caught and one, M32, is
waived with its reason in `dv/mutants/waivers.tsv`.

`make formal` proves with SymbiYosys (k-induction, induction length 4 to 6)
that the active copy of a bank is never written, that a swapped copy keeps its
contents until its reload at L + 1 edges after the swap, that swaps, the armed
state and MISSED follow the frame-strobe table and the commit, that every APB
write to a shadow lands once and a held write waits at most L + 2 cycles, that
every calibration update commits exactly once, that `irq` is the OR of the
enabled status bits, and that hds_in neither drops nor duplicates a beat. The
hds_regs proofs run at the shipped latencies 119 and 100 and at 6. Cover tasks
reach every event and both wait bounds. Every property also runs as a
concurrent assertion in simulation.

`make coverage` builds the benches with Verilator's line and user coverage,
runs the whole regression list on them and reports the RTL's line and branch
coverage by unit, after the exclusions in `dv/coverage/exclusions.tsv`, each
with its reason. It fails below 90 % or when a cover point of the test plan
(`dv/coverage/cover_points.tsv`) has no hit.

## Known issues

- No layout has been run. `make pnr` does not exist yet, so routing, hold
  timing, the fast corner, the equivalence check of the routed netlist and the
  gate-level test are not done. Timing at 80 MHz rests on the synthesis
  estimate, which the netlist timed before repair does not confirm.
- Synthesis leaves one tie-high net driving about 19,800 pins, above the
  kit's fan-out and load limits. The layout must split it.
- Mutant M32, a rounding fault in hds_cal's vectoring CORDIC, is waived. It
  moves a reported gain angle by 2 LSB in half the blocks, and the calibration
  section bounds the angles only to 2 LSB, so it shows only where the CORDIC's
  own error adds to it. No test reached such a block.
- A few stages hold a carry chain of 21 or 22 bits, one or two bits past the
  stage rule: the Newton subtract and the square-root remainder in hds_arg, and
  the arcsine compare, angle update and output in hds_asin. Synthesis meets the
  clock on them.
- In hds_cal the divider's set-up cycle holds a negate in front of wide shifts,
  and the sequential CORDIC shifts x and y by a variable amount in front of its
  adds.
- The clamp of the arcsine argument to 741,455 in hds_arg has not been reached
  by any test input.
- The wrap of the 16-bit accepted and refused counters is not tested.
- In hds_cal three arms are never reached and are believed unreachable, but
  are not excluded from coverage: the left-shift limit of the quality
  exponent, the quality of a negative fit, and the saturation of a rounded
  amplitude state. The default arm of the solver's operation case is reached
  only from the power-up value of its unreset operation word.
- The hds_cal unit bench does not run from a random initial state (the
  top-level tests do).
