# Honeydew-SCS

Honeydew-SCS is a signal component separator for an outphasing transmitter,
written in SystemVerilog for IHP SG13G2 at 80 MHz. It turns one 16-bit complex
stream at 80 MS/s into two constant-envelope branch signals, corrects branch
gain and phase mismatch per sample from a double-buffered coefficient bank, and
calibrates that mismatch from an observation receiver. This is release 1.0,
which the VERSION register reports as 0x0001_0000 (major 1, minor 0).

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
make lint     # Verilator -Wall and slang on both builds
make elab     # structural elaboration: no latch, loop, undriven or multiply driven net
make test     # unit and top-level regression, prints "N passed, N failed"
make mutants  # planted one-line faults, each against the test that must catch it
make formal   # SymbiYosys proofs of the banks, the input stage, the update and the counters
make coverage # line, branch and cover point coverage under Verilator
make synth    # synthesis of both builds at the slow corner, 80 MHz
make pnr      # layout of the default build at the slow and fast corners
make equiv    # equivalence of the routed netlist of make pnr and the RTL
make gate     # netlist runs: phase_matched and a start from X
```

`make test` is the test command. `.ci/run` runs lint, elab, mutants, formal,
coverage and test. `make synth`, `make pnr`, `make equiv` and `make gate` run
outside CI and need the IHP SG13G2 kit (`PDK_ROOT`) and the OpenROAD flow
scripts (`FLOW_HOME`). The tools behind each step and their commands are
described in `tools/README.rst`.

## Documents

The documents in `doc/` are reStructuredText:

- *Honeydew-SCS signal component separator* (`doc/`, main file
  `interface.rst`) is the specification: ports, formats, timing, registers,
  calibration and the arithmetic of every unit, bit for bit.
- *Honeydew-SCS architecture review* lists the review findings, their fixes and
  the tests that cover them.

## Measured results

Every figure below was measured on this tree by the make target named with it.
The targets are those of the statement of work. Release 1.0 passes `make pnr`:
the default build is laid out whole, every net is routed, the router reports
no DRC violation, and setup and hold slack are positive at the slow and the
fast corner at 80 MHz.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Branch phase error against double precision, worst of all phase tests | 4 LSB max, 1 LSB RMS | 1.38 LSB max, 0.45 LSB RMS | `make test` (phase_matched, phase_mismatch, phase_small, phase_limits, corners) |
| Recombination EVM, 64-QAM OFDM, mismatch 0.8 to 1 dB and 8 to 10 degrees | -60 dB | -80.0 dB worst of three seeds | `make test` (recombination) |
| Error power in the adjacent 20 MHz channel | -70 dB | -88.7 dB worst | `make test` (recombination) |
| Calibration residual after eight blocks, 50 dB SNR, k = 1, 12 runs | 0.02 dB, 0.1 degree | 0.0044 dB, 0.046 degree worst | `make test` (cal_converge, cal_converge_extreme, cal_converge_wrap, cal_gaps, cal_delay_ends, cal_recombine) |
| Recombination after calibration | -60 dB, -70 dB | -81.8 dB EVM, -89.4 dB adjacent | `make test` (cal_recombine) |
| Cartesian amplitude | within 0.01 dB | -0.0007 to +0.0008 dB | `make test` (invariants) |
| Latency, default and phase-only build | at most 128 | 119 and 100, equal to the BUILD register | `make test` (smoke) |
| Line coverage of the RTL, after exclusions | 90 % | 100.0 % (1574 of 1574) | `make coverage` |
| Branch coverage of the RTL, after exclusions | 90 % | 100.0 % (612 of 612) | `make coverage` |
| Cover points of the test plan with a hit | all | 53 of 53 | `make coverage` |
| Mutants caught | 30, at most two waived | 32 of 32, none waived | `make mutants` |
| Synthesis, default build: cells, area (cells and the two SRAM macros) | | 143,885 cells, 2.51 mm² | `make synth` |
| Synthesis, phase-only build: cells, area | | 85,248 cells, 1.45 mm² | `make synth` |
| Worst setup slack at 80 MHz, slow corner, synthesis estimate of the layout, default and phase-only | not negative | +0.66 ns and +1.35 ns | `make synth` |
| Worst setup slack of the default netlist before any repair (ideal clock, wires by fan-out) | | -0.05 ns (hds_in gain multiply) | `make synth` |
| Layout: cells (without fill), area of cells and macros | | 182,825 cells, 3.02 mm² | `make pnr` |
| Layout: core area, utilization | | 5.57 mm², 54.2 % | `make pnr` |
| Worst setup slack, slow corner (1.08 V) and fast corner (1.32 V) | not negative | +4.05 ns and +6.61 ns | `make pnr` |
| Worst hold slack, slow and fast corner | not negative | +0.40 ns and +0.12 ns | `make pnr` |
| Router DRC violations, unrouted nets, ports without a minimum and a maximum delay | 0 | 0, 0, 0 | `make pnr` |
| Equivalence of the routed netlist and the RTL | proved | equivalent (both checks exit 0) | `make equiv` |
| phase_matched on the synthesized netlist with the kit's cell models | pass | pass, 1.34 LSB max, 0.43 LSB RMS | `make gate` |
| Control outputs known after reset from X, 400 cycles | all | all six, 2,448 checks | `make gate` |

Area by unit from `make synth`, in the default build:

| Unit | Cells | Area (µm²) |
|---|---|---|
| hds_in | 2,732 | 34,741 |
| hds_polar | 10,142 | 189,197 |
| hds_arg | 38,956 | 607,272 |
| hds_asin | 26,166 | 515,446 |
| hds_combine | 12,168 | 228,267 |
| hds_cal (with the SRAM macros) | 45,651 | 820,458 |
| hds_regs | 8,050 | 112,222 |

The layout adds hold buffers, clock tree and the split tie cells to the
synthesized netlist. `make test` runs 119 regression lines: the unit benches
of hds_arg, hds_asin and hds_cal, the top-level tests of both builds under the
simulator, and a subset under Verilator, including runs from a random initial
state.

## Verification

The testbench is class-based SystemVerilog with a scoreboard that predicts
every output slot from a bit-exact C model of the specification, bounded by a
real-valued model, and runs under the simulator and under Verilator. The hds_arg,
hds_asin and hds_cal units have benches of their own. The calibration solver
has a bit-exact model of its own, written from the calibration section, and
the hds_cal and top-level benches compare every reported result, both
counters and every bank value that calibration writes exactly, with the
accuracy table checked against a double-precision solve. NumPy scripts
recompute the phase accuracy, the recombination EVM and the adjacent-channel
error from the dumped outputs. Bound checkers carry the concurrent assertions
of every unit, and every failed assertion counts in the bench's result line.

`make mutants` applies 32 deliberate one-line faults
(`dv/mutants/mutants.tsv`) to copies of the RTL, each against its test. All
are caught, and none is waived.

`make formal` proves with SymbiYosys (k-induction, induction length 3 to 6)
that the active copy of a bank is never written, that a swapped copy keeps its
contents until its reload at L + 1 edges after the swap, that swaps, the armed
state and MISSED follow the frame-strobe table and the commit, that every APB
write to a shadow lands once and a held write waits at most L + 2 cycles, that
every calibration update commits exactly once, that `irq` is the OR of the
enabled status bits, that hds_in neither drops nor duplicates a beat, and that
the accepted and refused counters each count exactly one per event, modulo
2^16. The hds_regs proofs run at the shipped latencies 119 and 100 and at 6.
Cover tasks reach every event and both wait bounds. Every property also runs
as a concurrent assertion in simulation.

`make coverage` builds the benches with Verilator's line and user coverage,
runs the whole regression list on them and reports the RTL's line and branch
coverage by unit, after the exclusions in `dv/coverage/exclusions.tsv`, each
with its reason. It fails below 90 % or when a cover point of the test plan
(`dv/coverage/cover_points.tsv`) has no hit.

`make equiv` proves the routed netlist equal to the RTL in two checks, the
synthesized netlist against the RTL and the routed netlist against the
synthesized one, with the SRAM macros compared at their pins. `make gate` runs
phase_matched on the synthesized netlist with the kit's cell models, and
starts the same netlist from X to check that `s_axis_tready`,
`fb_axis_tready`, `pready`, `pslverr`, `out_valid` and `irq` are known on
every cycle after reset.

## Known issues

- In hds_cal the divider's set-up cycle holds a negate in front of wide shifts,
  and the sequential CORDIC shifts x and y by a variable amount in front of its
  adds. Synthesis and the layout meet the clock on these paths.
- The calibration section's accuracy table is not met when one gain or one
  reference sum is far weaker than the other. With gain 2 at 1/64 of gain 1
  the divider and the 16-bit magnitude leave gain2_angle about 5 LSB off, and
  with reference 2 at 1/16 of reference 1 the angles are about 8 LSB off. The
  table holds down to a ratio of 1/4 and is borderline at 1/8. The two
  references of the block are its own branch outputs, of equal constant
  amplitude, and the stated mismatch is 1 dB, so only the unit bench can
  present such sums, and no regression line does (architecture review, NR-3).
- The clamp of the arcsine argument to 741,455 in hds_arg has not been reached
  by any test input.
- The default arm of the solver's operation case is reached only from the
  power-up value of its unreset operation word.
- The wrap of the 16-bit accepted and refused counters is proved in
  `make formal` and not simulated, because it takes 65,536 blocks.
- Under the simulator, an assertion that does not report through the checkers'
  failure count would not turn the result line to FAIL. The run still fails,
  because the simulator then exits non-zero. Under Verilator the bench also
  counts the simulator's own errors.
- The routed netlist is proved equal to the RTL through the synthesized
  netlist. A single check of the routed netlist against the RTL ended without
  an answer after 25 minutes, because the layout renames the registers.
- The phase-only build is synthesized and timed but not laid out.
