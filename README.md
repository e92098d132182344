# Rifted-RDC read channel

Rifted-RDC is the read channel block of an enterprise tape drive's read/write
channel ASIC. It reads 32 tape tracks with eight lanes, and each lane shares one
datapath among four tracks in a four-cycle frame. A lane conditions the ADC
samples, interpolates them to the bit rate, equalizes them and detects the bits
with a 16-state noise-predictive soft-output Viterbi detector. Framing finds the
sync marks, and the output scheduler sends row-aligned soft-bit segments on a
64-bit AXI4-Stream. The RTL is Verilog-2005 and the testbench SystemVerilog. The
block is built for ASAP7 at 333 MHz with least area as the goal.

```
            lane 0 .. NUM_LANES-1 (TRACKS_PER_LANE tracks each)
 ADC ──► FE ──► AGC ──► ITR ──► EQ ──► SOVA ──► FRM ──► SEGBUF ─┐
          │      │                                               │
          └──────┴──► AFE control bus                            ▼
 APB ──► CTRL ──► LREGS (per lane)                   OUT (row scheduler) ──► AXI4-Stream
          └──► irq
```

## Features

- 8 lanes of 4 tracks by default; 1 to 8 lanes, 2 to 4 tracks per lane and 8 to
  14 equalizer taps by parameter.
- Per-track front end with DC offset loop driving the AFE's offset DAC,
  quadratic asymmetry correction, and saturation, thermal-asperity and dropout
  flags that erase the affected bits and freeze adaptation.
- Fine gain and per-track VGA and offset codes on the AFE control bus.
- Timing recovery with a per-track NCO in sample units, a bit-exact cubic Farrow
  interpolator, skips, stuffs and slip reporting, for baud-to-sample ratios of
  0.20 to 0.995.
- FIR equalizer with per-track coefficients in a register file shared by the
  lane.
- 16-state, 32-branch soft-output Viterbi detector with the noise-predictive
  form of the correlation-sensitive branch metric, a per-track parameter store,
  16 ACS units in a four-stage ring with modulo path metrics, banked survivor
  memory, one traceback engine per lane with 4-bit reliabilities, and output
  retiming at a fixed latency. A Euclidean mode is a register setting.
- Framing with sync and resync mark search at a programmable Hamming tolerance,
  codeword framing with parity status, and slip handling.
- Per-track segment rings and a row scheduler that deskews up to 64 bits of
  track skew, with erasure, timeout and overflow flags in TUSER.
- APB3 register port, per-track event counters and interrupts, and a C register
  header (`sw/include/rft_rdc_regs.h`).

The preamble qualifier, the tentative detector, the timing, gain and LMS loops,
the statistics engine, the parity post-processor and the write formatter are not
built yet. Their registers are in the map, and `doc/known_issues.rst` lists what
is missing.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, with `rft_rdc.f` (shipped build) and `sim.f` (macro models for simulation) |
| `dv/` | Testbenches, bound checkers, the NumPy reference model, tests and fault table |
| `doc/` | Specification in reStructuredText, starting at `doc/index.rst` |
| `syn/` | Timing constraints and the cell budget |
| `sw/` | C register header |
| `tools/` | Everything specific to the team's simulator, synthesis, router and equivalence checker |

## Building and testing

The test command is

```
make ci
```

which runs lint, the elaboration check and every test that is not tagged slow,
and ends with a line `N passed, N failed`. `.ci/run` installs the Python packages
of the reference model and then runs `make ci`. `doc/flow.rst` describes every
target, and `tools/README.rst` says which tool runs each step.

## Measured results

Each figure names the make target that measured it. The synthesis figures are
for the default build (8 lanes, 4 tracks per lane, 10 taps) at the ASAP7 slow
corner and a 3.0 ns clock, before placement.

| Figure | Target | Result | Make target |
|---|---|---|---|
| Standard cells per track, excluding macros | at most 30,000 | 16,291 | `make synth` |
| Worst setup slack, ideal clock | at least 0 ps | +92.6 ps | `make synth` |
| Macros | | 56 fakeregfile_128x64, 8 fakeregfile_64x64 | `make synth` |
| 32 tracks at 80 Mb/s, TREADY low 20% of the time | no loss | 3,840 beats, none lost, no overflow (10 bit errors in 49,152 bits, see known issues) | `make test` (`throughput`) |
| Bit errors at high SNR, one lane, 20, 50 and 80 Mb/s | zero | 0 in 48 segments | `make test` (`basic_l1`) |
| Interpolator, equalizer, branch-metric and decision streams against the model | bit-exact | bit-exact in every top-level test | `make test` (POST step) |
| Path-metric spread inside half the modulo range | proved | 141 of 141 proof tasks pass | `make formal` |
| Error rate against the floating-point model | at most 1.3 times | not measured | none yet |
| Lock within 150 bits of the preamble at ±1% | lock | not measured, loops not built | none yet |

Three units are over their line of the plan's per-lane budget in `make synth`:
branch metrics and parameter store (27,324 cells against 26,000), the ACS ring
(7,005 against 6,000), and segment buffer with lane registers (13,836 against
13,000, which also has to hold the write formatter). The total stays well under
the per-track target. `doc/known_issues.rst` lists what is not built or not yet
measured.
