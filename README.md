# Honeydew-SCS

Honeydew-SCS is a signal component separator for an outphasing transmitter,
written in SystemVerilog for IHP SG13G2 at 80 MHz, with a crest-factor
reduction engine that runs ahead of it and an adaptive predistorter that runs
after it. The separator turns one 16-bit complex stream at 80 MS/s into two
constant-envelope branch signals, corrects branch gain and phase mismatch per
sample from a double-buffered coefficient bank, and calibrates that mismatch
from an observation receiver. The engine lowers the peak-to-average ratio of
the stream with band-limited cancellation pulses before it reaches the
separator. The predistorter corrects each branch phase from tables indexed by
the outphasing angle, which it learns from the observation receiver, so that
the two amplifiers' dependence on each other through the combiner is undone.

This is release 1.2 of the repository: the separator 1.0, the crest-factor
reduction engine 1.0 and the adaptive predistorter 1.0. Each block passes
`make pnr`, `make equiv` and `make gate`, and each VERSION register reads
0x0001_0000 (major 1, minor 0).

```
            hds_cfr_top (crest-factor reduction engine)
 s_axis ─► input    ─► stage 1 ─► stage 2 ─► output hold ─► m_axis ══► s_axis of hds_top
 (I, Q)    register    detect, cancel pulses,   register
           epochs      delay line, subtract
              ▲           ▲
              └─ bank copy named by each slot ─ hds_cfr_regs ◄── APB4, frame_strobe

            hds_top (signal component separator)
 s_axis ─► hds_in ─► hds_polar ─► hds_arg ─► hds_asin ─► hds_combine ─► out_phase1/2
 (I, Q)    gain,      CORDIC θ,    1/r, √P,   2 arcsine    θ ± α + offset,  out_i1/q1/i2/q2
           underflow  exact r²,    cos and    CORDICs      rotators         out_valid
                      limits       sin of α
              ▲           ▲           ▲            ▲            ▲     │
              └───────────┴─ coefficient copy named by each slot ┘     ▼
 APB4 ───► hds_regs (gain and branch banks, swaps, status, irq) ◄── hds_cal ◄── fb_axis

            hds_dpd_top (adaptive predistorter)
 in_valid ─► input    ─► hds_dpd_apply ────────► rotators ─► output    ─► out_phase1/2
 in_phase1   register    Δ, entry, fraction,                 registers    out_i1/q1/i2/q2
 in_phase2   slot, tag   interpolation, θ + T                   │          out_valid
                            ▲ tables of the slot's copy        │ record of each sample
 APB4 ───► hds_dpd_regs (bank of two copies, swaps,            ▼
           closure, settings, status, irq) ◄── hds_dpd_update ◄── hds_dpd_accum ◄── hds_dpd_capture ◄── fb_axis
                                               tests, per-bin      bin sums,          alignment line,
                                               solve, shadow       forwarding,        reference, error,
                                               writes              touched mask       bin contributions
```

## Features

The separator (`hds_top`):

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

The crest-factor reduction engine (`hds_cfr_top`):

- One sample per clock, no stall, fixed latency of 180 cycles in the default
  build and 91 in the single-stage build (57 + M per stage), reported in the
  BUILD register.
- AXI4-Stream input and output. Gap slots leave where they entered, and an
  output hold register keeps a beat presented until it is accepted, dropping
  and counting later beats (OVERFLOW).
- Per stage, magnitude and angle by an 18-iteration vectoring CORDIC, a peak
  test with one sample of look-ahead, and the correction scalar by a rotation
  CORDIC that replays the angle.
- Up to eight cancellation pulse generators per stage, allocated lowest
  first, a skipped peak counted when none is free, exact products and a
  segmented sum tree rounded once, and a symmetric limit only on slots that
  received a tap.
- An epoch number per burst of the enable, so that no pulse reaches a later
  burst.
- A coefficient bank of two copies (threshold and enable of each stage, pulse
  taps p(0) to p(32) in Q2.14), swapped on a frame strobe and closed while
  slots or pulses still use the old copy.
- APB4 registers with sticky flags, 16-bit peak, skip and overflow counters and
  one level interrupt. The register header is `sw/hds_cfr_regs.h`.

The adaptive predistorter (`hds_dpd_top`):

- Takes the separator's output bundle (`in_valid` and two 16-bit phase words)
  and drives the DACs with the separator's output formats. One sample per
  clock, no stall, fixed latency of 31 cycles in the default build and 12 in
  the phase build, reported in the BUILD register. Gaps leave at their own
  positions, and the block disabled or with zero tables passes the phase words
  bit for bit.
- Per branch, a table of 64 entries over the whole outphasing turn (signed,
  8 fraction bits of the phase LSB), linear interpolation with a 10-bit
  fraction and one rounding, in the default build followed by the separator's
  rotator.
- Adaptation from the observation receiver: an alignment line of 256 records
  with pairing at a delay of 0 to 255 cycles, the reference rebuilt from the
  uncorrected phase words, a1, a2, o1 and o2, the error against the last
  accepted block's gain inverse, and five sums per bin in a RAM with
  read-modify-write, forwarding from every update in flight and a touched
  mask.
- After each block of 2^L pairs (L = 12 to 16), energy and quality tests
  (ρ² against QMIN), then a sequential pass over the 64 bins on one shared
  float unit and divider: a regularized 2x2 solve per bin with λ = κ·E/64 and
  the ridge ρ = η·(Scc + Sdd)/2, damped steps of 2^-m and a clamp of c and d.
- A bank of two copies (T1, T2, a1, a2, o1, o2), swapped at the end of a pass or
  on the next frame strobe, closed while slots still read the old copy, with
  restarts on every change of the reference or of the delay.
- APB4 registers with sticky REFUSED, LIMITED, SWAPPED and MISSED flags,
  16-bit refusal, update and clamp counters and one level interrupt. The
  register header is `sw/hds_dpd_regs.h`.

## Builds

The separator's two builds:

| Build      | CARTESIAN | CAL | Latency |
|------------|-----------|-----|---------|
| default    | 1         | 1   | 119     |
| phase-only | 0         | 0   | 100     |

The engine's two builds, which share one file list (`rtl/hds_cfr.f`):

| Build        | STAGES | CPGS | HALF_LENGTH | Latency |
|--------------|--------|------|-------------|---------|
| default      | 2      | 8    | 32          | 180     |
| single-stage | 1      | 4    | 32          | 91      |

The regression also runs the engine with three stages and five CPGs, which is
not shipped.

The predistorter's two builds, which share one file list (`rtl/hds_dpd.f`):

| Build   | CARTESIAN | ADAPT | Latency |
|---------|-----------|-------|---------|
| default | 1         | 1     | 31      |
| phase   | 0         | 0     | 12      |

Each RTL file and each bound checker is named in exactly one file list. The
block lists (`rtl/hds.f`, `rtl/hds_phase.f`, `rtl/hds_cfr.f`,
`rtl/hds_dpd.f` and their checker lists) and the chain benches include the
shared packages and wrappers (`rtl/hds_shared.f`, `rtl/hds_shared_ram.f`,
`rtl/sva_shared.f`) and each block's own units with `-f`, so no build reads a
file twice.

## Running

```
make lint     # Verilator -Wall and slang on all six builds
make elab     # structural elaboration: no latch, loop, undriven or multiply driven net
make test     # model self-test, unit, top-level and chain regression, prints "N passed, N failed"
make mutants  # planted one-line faults, each against the test that must catch it
make formal   # SymbiYosys proofs of the banks, the input stage, the update, the counters and the bin sums
make coverage # line, branch and cover point coverage under Verilator
make synth    # synthesis of all six builds at the slow corner, 80 MHz
make pnr      # layout of the three blocks' default builds at the slow and fast corners
make equiv    # equivalence of the routed netlists of make pnr and the RTL
make gate     # netlist runs: one top-level test of each block and a start from X
```

`make test` is the test command. `.ci/run` runs lint, elab, mutants, formal,
coverage and test. `make synth`, `make pnr`, `make equiv` and `make gate` run
outside CI and need the IHP SG13G2 kit (`PDK_ROOT`) and the OpenROAD flow
scripts (`FLOW_HOME`). The tools behind each step and their commands are
described in `tools/README.rst`.

## Documents

The documents in `doc/` are reStructuredText:

- *Honeydew-SCS signal component separator* (`doc/`, main file
  `interface.rst`) is the separator's specification: ports, formats, timing,
  registers, calibration and the arithmetic of every unit, bit for bit.
- *Honeydew-SCS crest-factor reduction engine* (`doc/cfr/`, main file
  `interface.rst`) is the engine's specification: ports, both AXI4-Stream
  ports, registers, reset, latency and its arithmetic, bit for bit.
- *Honeydew-SCS adaptive predistorter* (`doc/dpd/`, main file
  `interface.rst`) is the predistorter's specification: ports, pairing, the
  adaptation cycle, restarts, status and reset, with its arithmetic bit for
  bit (`arithmetic.rst`) and its registers and bank (`registers.rst`).
- *Honeydew-SCS architecture review* lists the review findings of the three
  blocks, their fixes and the tests that cover them.

## Measured results

Every figure below was measured on this tree by the make target named with it.
The targets are those of the statement of work and, for the engine and the
predistorter, of their plans. The separator's and the engine's figures were
measured on the RTL of their releases, which this tree keeps unchanged. All
three blocks pass `make pnr`: the default build of each is laid out whole,
every net is routed, the router reports no DRC violation, and setup and hold
slack are positive at the slow and the fast corner at 80 MHz.

### Separator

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
synthesized netlist.

### Crest-factor reduction engine

The engine's targets are measured on the seeded OFDM-like 64-QAM waveform
(`dv/tests/cases/ofdm_64qam_long_seed1.hex`, 128,000 samples, RMS envelope
12 dB below full scale, 9.36 dB peak-to-average ratio at 0.01 % of the CCDF)
with the 65-tap test pulse (`dv/tests/cases/cfr_pulse.hex`), stage 1 at 7 dB
above the input RMS (T = 18,427) and stage 2 at T + 3, as the rounding bound
of the specification requires.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Throughput | one sample per clock, no stall | one sample per clock, `s_axis_tready` never low while enabled, 128,000 of 128,000 beats delivered | `make test` (smoke, targets_7db) |
| Latency, default and single-stage build | fixed, at most 100 cycles per stage, equal to BUILD | 180 and 91 (89 per stage), equal to the BUILD register | `make test` (smoke) |
| Output against the double-precision model, same input and peaks | 4 LSB max, 1 LSB RMS per rail | 1.24 LSB max, 0.12 LSB RMS on the waveform, 3.16 LSB max and 0.45 LSB RMS worst of all tests | `make test` (targets_7db, accuracy and every test's scoreboard) |
| Peak-to-average ratio at 0.01 % of the CCDF, T = 7 dB, default build | 7.3 dB or less | 7.06 dB | `make test` (targets_7db) |
| EVM of output against input at that threshold | -28 dB or better | -29.30 dB | `make test` (targets_7db) |
| Error power in the adjacent 20 MHz channels | -70 dB | -91.06 dB and -85.26 dB | `make test` (targets_7db) |
| Skipped peaks at T = 5 dB, default build, bit-exact model and RTL | none | none (2,165 and 535 peaks) | `make test` (skips_5db) |
| Chain into the separator's default build, matched branches, a1 + a2 0.5 dB above T | no upper-limit flag, -60 dB EVM, -70 dB adjacent | no UPPER, -82.96 dB EVM, -89.12 dB and -89.11 dB adjacent | `make test` (chain) |
| Line coverage of the RTL, after exclusions | 90 % | 100.0 % (468 of 468) | `make coverage` |
| Branch coverage of the RTL, after exclusions | 90 % | 100.0 % (189 of 189) | `make coverage` |
| Cover points of the test plan with a hit | all | 49 of 49 | `make coverage` |
| Mutants caught | at least two per unit, at most two waived | 18 of 20 killed, 2 proved equivalent, none waived | `make mutants` |
| Synthesis, default build: cells, area | | 144,012 cells, 2.29 mm² | `make synth` |
| Synthesis, single-stage build: cells, area | | 56,277 cells, 0.94 mm² | `make synth` |
| Worst setup slack at 80 MHz, slow corner, synthesis estimate of the layout, default and single-stage | not negative | +0.72 ns and +0.67 ns | `make synth` |
| Worst setup slack of the default netlist before any repair (ideal clock, wires by fan-out) | | +0.33 ns (a CPG's final product add) | `make synth` |
| Layout: cells (without fill), area of cells | | 181,797 cells, 2.74 mm² | `make pnr` |
| Layout: core area, utilization | | 5.08 mm², 53.9 % | `make pnr` |
| Worst setup slack, slow corner (1.08 V) and fast corner (1.32 V) | not negative | +3.79 ns and +6.50 ns | `make pnr` |
| Worst hold slack, slow and fast corner | not negative | +0.48 ns and +0.13 ns | `make pnr` |
| Router DRC violations, unrouted nets, ports without a minimum and a maximum delay | 0 | 0, 0, 0 | `make pnr` |
| Equivalence of the routed netlist and the RTL | proved | equivalent (both checks exit 0) | `make equiv` |
| targets_7db on the synthesized netlist with the kit's cell models | pass | pass, 644,070 checks, 1.24 LSB max, 0.12 LSB RMS, 7.06 dB | `make gate` |
| Control outputs known after reset from X | all five | all five, 12,143 checks | `make gate` |

Area by unit from `make synth`, in the engine's default build (each of the two
stages holds one detector, one canceller and one delay line):

| Unit | Cells | Area (µm²) |
|---|---|---|
| hds_cfr_detect, stage 1 and 2 | 10,417 and 10,446 | 198,003 and 198,514 |
| hds_cfr_cancel, stage 1 and 2 | 36,825 and 37,352 | 506,306 and 510,452 |
| hds_cfr_delay (delay line of registers), stage 1 and 2 | 18,439 and 18,442 | 354,673 and 347,903 |
| hds_cfr_regs | 8,528 | 132,612 |
| Input and output registers, each stage's subtract and limit | 3,563 | 42,013 |

`make test` runs the predistorter model's self-test and 313 regression
lines: the unit benches of hds_arg, hds_asin and hds_cal and of the
predistorter's update pass and bin sums, the top-level tests of both separator
builds, of the engine's three builds and of both predistorter builds under the
simulator, a subset of each under Verilator, including runs from a random
initial state, the chain tests of the engine ahead of the separator, and the
chain of all three blocks.

### Adaptive predistorter

The predistorter's targets are measured on the outphased test waveform
(`dv/tests/cases/dpd_phases_long_seed1.hex`, written by its generator from the
seeded OFDM-like 64-QAM waveform at 12 dB below full scale, limited 7 dB above
its RMS, with a2 1 dB below a1 and a1 + a2 0.5 dB above the limit) and the
plant model of the tests. Branch k, sent at phase θ_k, leaves the plant as a_k
(1 − m_k cos²(Δ/2)) exp(j(θ_k + P_k sin²(Δ/2) + S_k sin Δ)), where Δ = θ1 − θ2
is the outphasing that was sent, with m1 = 0.056, m2 = 0.034, P1 = 10°, P2 =
−8°, S1 = 0 and S2 = 4° (0.5 and 0.3 dB of amplitude, 10, −8 and 4 degrees of
phase). The plant's output is fed back through a gain of 0.7 at 1.1 rad, with
seeded Gaussian noise 50 dB below its own power, 16-bit quantization and a
feedback delay drawn from the seed (122 cycles for seed 1). DELAY.D is set to
that delay, and the other settings are the defaults. EVM is taken after the
best complex gain, and the adjacent-channel error is the worse of the two
adjacent 20 MHz channels against the channel power, each over the samples that
one update's tables corrected. The plant measures the output power over each
block of 16,384 presented samples and sets the noise of the next block from it
(in the first block, from the samples so far), so the noise follows the output
as the tables converge. Every target run measures its feedback SNR against the
noise-free output and fails outside 50 ± 0.2 dB. The runs measured 49.93 to
50.05 dB. The figures below hold for that plant.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Throughput | one sample per clock, no stall, every pair of a block used | one sample per clock; with zero feedback the decisions are exactly 2^L + 256 edges apart, and every table entry matches the model after each pass | `make test` (throughput, and every dpd test's scoreboard) |
| Latency, default and phase build | fixed, at most 40 cycles, equal to BUILD | 31 and 12, equal to the BUILD register | `make test` (latency) |
| Corrected phase words against a double-precision interpolation of the same tables | within 1 LSB | 0.500 LSB max over all 83 predistorter runs | `make test` (every dpd and vdpd test) |
| Cartesian outputs against a double-precision rotation | 4 LSB max, 1 LSB RMS, amplitude within 0.01 dB | 0.710 LSB max, 0.297 LSB RMS, 0.00078 dB | `make test` (every dpd and vdpd test) |
| Convergence from zero tables, after 16 updates (zero tables: −12.77 dB EVM, −19.91 dB adjacent) | EVM −40 dB, adjacent-channel error −45 dB | −44.95 dB EVM, −50.77 dB adjacent | `make test` (converge) |
| Stability, every update from the 16th to the 64th | both figures met | worst −44.66 dB EVM, −50.34 dB adjacent | `make test` (converge) |
| Convergence and stability with the feedback noise 48 dB below the output (a harsher plant than stated) | as above | −44.95 dB EVM, −50.77 dB adjacent after 16 updates, worst −44.65 dB and −50.33 dB | `make test` (converge_48db) |
| Mirrored plant, after 16 updates and every later update to the 64th | EVM −30 dB | −34.86 dB after 16, worst −33.92 dB, −37.10 dB after 64 | `make test` (mirror) |
| Linear plant, each of 8 updates | EVM −60 dB, every entry within 0.1 degree | worst −76.53 dB, largest entry 0.043 degree | `make test` (linear) |
| Lower-limited samples (outphasing of a half turn), plant and mirror, after 16 updates | converge across the half turn | −45.08 and −35.19 dB EVM overall, the lower-limited samples at −13.09 and −19.56 dB against +10.32 and +7.31 dB at zero tables | `make test` (lower_limit, lower_limit_mirror) |
| First blocks from zero tables, correct delay, 8 seeds | no refusal in the first 16 blocks | none refused on any seed | `make test` (first_blocks 1 to 8) |
| Feedback delay off by one | every block refused, tables unchanged | 8 of 8 refused for quality (ρ² 0.794), no update, every table entry zero | `make test` (delay_off_by_one) |
| Adaptation period at 4,096-pair blocks, d = 255 | at most 16,384 cycles from one swap to the next | 11,958 cycles longest | `make test` (adapt_period) |
| Chain: engine, separator (calibrated, then held), predistorter with the separator's a1, a2, o1, o2, plant, after 32 updates (start −32.61 dB) | EVM −38 dB, adjacent-channel error −45 dB | −43.49 dB EVM, −49.07 dB adjacent | `make test` (dpdchain chain) |
| Line coverage of the RTL, after exclusions | 90 % | 98.9 % (1368 of 1383) | `make coverage` |
| Branch coverage of the RTL, after exclusions | 90 % | 97.9 % (612 of 625) | `make coverage` |
| Cover points of the test plan with a hit | all | 47 of 47 | `make coverage` |
| Mutants caught | at least two per unit, at most two waived | 25 rows: 22 killed, 2 proved equivalent, 1 waived | `make mutants` |
| Gain inverse at the ends of its shift range, feedback scaled by 8, by 1/64 and mostly noise | every output, flag, counter and table entry equal to the model | sh from 0 (limited) to 33, the largest that the ports allow, error rails saturated about 14,000 times in gain_steps and 35,000 in gain_floor, all equal to the model | `make test` (gain_steps, gain_floor, gain_ceiling) |
| Steps at the saturation of the pass's conversion to an integer (2^26 − 1), clamp limit 0x7FFF | every output, flag, counter and table entry equal to the model | 25 to 36 steps a run at X = 26 that only the saturation clamps, of both signs, beside steps at X = 25 and X ≥ 27 (seeds 1 to 3); on the update pass's own bench 42 of 42 placed edges a block, from X = −2 to X = 28, and limits met exactly | `make test` (step_edge) |
| Synthesis, default build: cells, area (cells and the eleven SRAM macros) | | 190,684 cells, 3.51 mm² | `make synth` (synth-dpd-default) |
| Synthesis, phase build: cells, area | | 63,081 cells, 0.90 mm² | `make synth` (synth-dpd-phase) |
| Worst setup slack at 80 MHz, slow corner, synthesis estimate of the layout, default and phase build | not negative | +0.28 ns (the update pass's operand register) and +0.12 ns (APB read path into the read data register) | `make synth` |
| Worst setup slack of the netlist before any repair (ideal clock, wires by fan-out), default and phase build | | +0.62 ns (the update pass's divider into its register file) and +1.97 ns (APB read path) | `make synth` |
| Layout: cells (without fill), area of cells and macros | | 238,627 cells, 4.03 mm² | `make pnr` (pnr-dpd) |
| Layout: core area, utilization | | 7.79 mm², 51.7 % | `make pnr` (pnr-dpd) |
| Worst setup slack, slow corner (1.08 V) and fast corner (1.32 V) | not negative | +1.28 ns and +5.49 ns | `make pnr` (pnr-dpd) |
| Worst hold slack, slow and fast corner | not negative | +0.25 ns and +0.12 ns | `make pnr` (pnr-dpd) |
| Router DRC violations, unrouted nets, ports without a minimum and a maximum delay | 0 | 0, 0, 0 | `make pnr` (pnr-dpd) |
| Equivalence of the routed netlist and the RTL, eleven macros compared at their pins | proved | equivalent (both checks exit 0) | `make equiv` (equiv-dpd) |
| offsets on the synthesized netlist with the kit's cell and macro models | pass | pass, 281,741 checks, every table entry equal to the model after each pass | `make gate` (gate-dpd-test) |
| Control outputs known after reset from X | all five | all five, 78,121 checks | `make gate` (gate-dpd-reset) |

Area by unit from `make synth`, in the predistorter's default build:

| Unit | Cells | Area (µm²) |
|---|---|---|
| hds_dpd_apply | 17,004 | 212,714 |
| hds_dpd_capture (with the three line macros) | 68,384 | 1,293,442 |
| hds_dpd_accum (with the eight bin macros) | 7,583 | 561,372 |
| hds_dpd_update | 28,708 | 381,242 |
| hds_dpd_regs (both bank copies) | 56,408 | 805,403 |

The layout places the three line macros along the top edge of the core and
the eight bin macros in two rows of four along the bottom edge, facing each
other across a channel that holds the bin-sum logic. The ports sit on the
side edges. The layout adds about 28,000 hold buffers, the clock tree and the
split tie cells to the synthesized netlist.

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

`make mutants` applies 77 deliberate one-line faults
(`dv/mutants/mutants.tsv`) to copies of the RTL, each against its test: 32 on
the separator's units, 20 on the engine's and 25 on the predistorter's. The
drawn rows have four per unit. One more on the predistorter's update unit was
named outside the draw: it stops the first saturating exponent of the pass's
conversion to an integer from saturating, and step_edge catches it.
Seventy-two are caught, two on the engine's register unit and two on the
predistorter's register unit and top are proved equivalent, and one on the
predistorter's update unit is waived (`dv/mutants/waivers.tsv`).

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

The engine has a bench of its own (`dv/cfr/tb/`), class-based and
constrained-random, which runs under the simulator and under Verilator. Its
scoreboard pushes every slot, valid or gap, into a bit-exact C model of the
engine's specification and checks every output cycle, the hold register and
its drops, every status flag at its edge, every counter and `irq`, with a
register model of the bank's swaps, closures and held writes. A
double-precision model, given the same input and the peaks that the bit-exact
model let take a CPG, bounds every output beat. Both models and the bench were
written from the specification without reading the RTL. NumPy scripts compute
the peak-to-average ratio, the EVM and the adjacent-channel error, and the
difference from the double-precision model, from the dumped beats. The chain
bench (`dv/cfr/chain/`) drives the separator's default build from the engine,
checks each against its own model and runs the separator's recombination
script on the result.

`make formal` proves, for the engine, that the active copy of its bank is
never written, that swaps, the armed state and MISSED follow the frame-strobe
table, that the bank is closed from a swap to exactly C edges later and then
reloaded in every field, and that every shadow write lands once, a held one at
s + C + 1 at the earliest. These proofs are unbounded (IC3), at one and two
stages with M = 2 and a closure of 6 edges, and cover tasks reach a swap, a
MISSED, a held write and the reload.

The predistorter has a bench of its own (`dv/dpd/tb/`), class-based and
constrained-random, which runs under the simulator and under Verilator, in
both builds. Its scoreboard predicts every output cycle (`out_valid`, both
phase words and the I/Q) from a bit-exact C model of the specification
(`dv/dpd/model/`), and models the adaptation cycle itself: the record line and
the pairing, fill and pointer rules, block opening and closing, the decision
edge, passes, swaps, closures, restarts and held writes. The C model does the
arithmetic of each pair, the block tests and the pass, and every table entry
is compared bit for bit after every pass, through the outputs and by reading
the whole bank back. A double-precision model bounds the corrected phase words
and the Cartesian outputs. The models and the bench were written from the
specification without reading the RTL. The model's own self-test (`make
model-check-dpd`, run by `make test`) checks its pass numbers against exact
fractions in Python. A C model of the plant (the branch gains given under
Measured results, their mirrored variant with P1, P2 and S2 negated and a
linear one with m_k = P_k = S_k = 0, the receiver's gain and phase, seeded
noise 50 dB below its own output power, measured block by block, and 16-bit
feedback) feeds the target tests. A NumPy script computes the EVM and the
adjacent-channel error from the dumped plant outputs and the limited input,
independently of the models. The update pass and the bin sums have unit
benches of their own (`dv/dpd/unit/`), the first against the bit-exact model,
the second against plain per-bin sums. The chain bench (`dv/dpd/chain/`) runs
the engine, the separator's default build with its calibration converged and
then held, and the predistorter with the separator's active a1, a2, o1 and o2,
on the plant.

`make formal` proves, for the predistorter, that the active copy of its bank
is never written, that swaps, reloads after swaps, restarts, stops and
discards, MISSED and held writes follow the register section, that only a swap
or a DISARM clears an arm that software wrote, and that no APB table write
lands while the pass owns the shadow, by k-induction (depth 8) with two
entries per table, in both builds. It proves that every read of the bin sums
equals a plain per-bin sum of the contributions since the block's clear, with
forwarding from every update in flight and the touched mask, by k-induction
(depth 8) at four bins and at two bins with reduced widths and segments. Cover
tasks reach the events of both proofs.

`make equiv` proves the routed netlist equal to the RTL in two checks, the
synthesized netlist against the RTL and the routed netlist against the
synthesized one, with the SRAM macros compared at their pins, for each
block. `make gate` runs phase_matched on the separator's synthesized netlist,
targets_7db on the engine's and offsets on the predistorter's, with the kit's
cell and macro models, and starts each netlist from X to check that its
control outputs (`s_axis_tready`, `fb_axis_tready`, `pready`, `pslverr`,
`out_valid` and `irq` of the separator, `s_axis_tready`, `m_axis_tvalid`,
`pready`, `pslverr` and `irq` of the engine, `fb_axis_tready`, `pready`,
`pslverr`, `out_valid` and `irq` of the predistorter) are known on every
cycle after reset.

## Known issues

- In hds_cal the divider's set-up cycle holds a negate in front of wide shifts,
  and the sequential CORDIC shifts x and y by a variable amount in front of its
  adds. Synthesis and the layout meet the clock on these paths.
- The calibration section's accuracy table holds down to a gain ratio of 1/4
  and is not met when one gain or one reference sum is weaker still. A plant
  with a weak branch presents the first case at the ports, because the
  references are the block's own outputs but the plant sets G1 and G2. The
  larger magnitude lies in 0x8000 to 0xFFFF and both are truncated, so at a
  gain ratio r the truncation of the weaker one alone can reach 1/(r 2^15)
  relative, which is 2^-12 at r = 1/8. On the default build, with input uniform
  over the disc of radius a1 + a2, STEP 7, 50 dB SNR and branch phase
  differences up to 10 degrees, 512 blocks at each ratio were compared with a
  double-precision solve of the same block sums. The magnitude ratio was off by
  at most 1.51e-4 relative at 1/4, 1.87e-4 at 1/5 and 1.96e-4 at 1/6, and by
  2.66e-4 at 1/7 and 2.69e-4 at 1/7.84, past the table's 2^-12 = 2.44e-4 (in 1
  and 9 of the 512 blocks). Angles stayed within 1 LSB of the rounded solve at
  every ratio. With |G2|/|G1| or |G1|/|G2| at 1/16 the magnitude ratio was off
  by up to 8.3e-4 relative and an angle by up to 2.2 LSB, and at 1/64 by 2.4e-2
  and 16.9 LSB. With reference 2 at 1/16 of reference 1 the angles are about 8
  LSB off, and only the unit bench can present such sums, because the two
  references are branch outputs of equal constant amplitude. No regression line
  runs these cases. The requirements need accuracy only through the
  convergence target at up to 1 dB of mismatch, which is met (architecture
  review, NR-3).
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
- The separator's phase-only build, the engine's single-stage build and the
  predistorter's phase build are synthesized and timed but not laid out.
- The engine's output stays within 4 LSB and 1 LSB RMS of the
  double-precision model on the test waveform, but the bound is not general.
  The errors of overlapping correction scalars add on a slot, and an input
  built with eight peaks two slots apart at T = 8,000 leaves one slot 4.1 LSB
  off (architecture review, ER-1). No regression line runs that input.
- In the engine's peak test, the epoch compare of the neighbours never
  decides anything at the top level, because a new epoch starts only after
  two or more gap slots and gaps already count as zero. Only the CPGs' epoch
  rule acts. A fault in that compare would not be seen by the tests.
- The engine's formal proof of the bank runs in CI at M = 2 and a closure of
  6 edges. The proof's task shipped1 takes the single-stage build's closure of
  125 edges and runs only when named. It passed once, in 21 minutes, on an
  earlier revision of the proof harness. At the default build's closure of
  214 edges the proof was still open after 100 minutes, so that size has no
  task and is not proved.
- A shadow register of the engine read while its bank is closed returns the
  old set, as in the separator, so a read-modify-write then writes back old
  values (architecture review, ER-2).
- The predistorter's bank proof runs with two entries per table. The front end
  of the proof did not finish elaborating the 64-entry tables within 15
  minutes, so the shipped size is not proved. The bin-sum proof runs at four
  and two bins with reduced widths.
- Mutant M64 of the predistorter's update unit is waived: it changes only the
  exponent and sign of a zero quotient, which no later step reads, and this was
  reasoned and run, not proved (`dv/mutants/waivers.tsv`).
- The scoreboard of the predistorter's bench learns the edge of an end-of-pass
  swap from SWAPPED on `irq`, because the specification bounds the pass but
  does not fix its length. Adaptation tests therefore keep INT_EN at SWAPPED
  alone (arm_restart adds MISSED, which only a strobe sets). During a pass it
  does not check LIMITED, CLAMP_COUNT, LAST_PASS.CLAMPED or shadow table reads
  to the edge. In strobe mode it masks ARMED, BUSY and STATE while the pass
  runs, and BUSY in the one cycle after a restart or stop drops such a pass,
  because the edge at which a pass arms is not visible at the ports. Each is
  checked once the pass has ended.
- The predistorter's gain inverse never has a shift above 34 (its arithmetic
  section "Gain inverse" gives the bound), so the limit of the shift at 47 in
  the update unit and the zero that the capture unit gives for a shift of 35
  or more are kept but never reached, and no test covers them.
- Under Verilator the line coverage of the capture unit's shift-and-clamp
  function counts its arms as unreached, although gain_steps and gain_floor
  drive its product past both clamps (about 1,500 and 19,000 times on the I
  rail in a run of each with a counter added to a copy of the unit). The
  counts in the function's own lines are not reliable there.
- The predistorter's worst hold slack at the fast corner is +0.12 ns, positive
  but below the 0.2 ns margin that the layout aims for.
- The layouts are checked by the router's own DRC only. The PDK's DRC and LVS
  decks have not been run on the GDS of any block.
