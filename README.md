# Rifted-RDC read channel

Rifted-RDC is the read channel block of an enterprise tape drive's read/write
channel ASIC. It reads 32 tape tracks with eight lanes, and each lane shares one
datapath among four tracks in a four-cycle frame. A lane conditions the ADC
samples, acquires each track on its preamble, interpolates the samples to the
bit rate under a timing loop, equalizes them with an adaptive FIR and detects
the bits with a 16-state data-dependent noise-predictive soft-output Viterbi
detector whose statistics are learned per track. Framing finds the sync marks,
a parity post-processor corrects the dominant error events, and the output
scheduler sends row-aligned soft-bit segments on a 64-bit AXI4-Stream. Each
lane also formats and writes the tracks' sectors. The RTL is Verilog-2005 and
the testbench SystemVerilog. The block is built for ASAP7 at 333 MHz with least
area as the goal.

```
            lane 0 .. NUM_LANES-1 (TRACKS_PER_LANE tracks each)
 ADC ──► FE ──► AGC ──► ITR ──► EQ ──► SOVA ──► FRM ──► PPP ──► SEGBUF ─┐
          │      ▲  ▲     ▲  ▲    │       ▲        │                    │
          │      │  └─ PQUAL ┘   └► TDET ─┤        └► STAT ─► SOVA      ▼
          │      └──────────────────────┘   (tentative decisions)   OUT (row scheduler) ──► AXI4-Stream
          └──────┴──► AFE control bus
 write streams ──► WFMT ──► writer bus
 APB ──► CTRL ──► LREGS (per lane) ──► irq
```

## Features

- 8 lanes of 4 tracks by default; 1 to 8 lanes, 2 to 4 tracks per lane and 8 to
  14 equalizer taps by parameter.
- Per-track front end with a DC offset loop (with hysteresis on the offset-DAC
  code), quadratic asymmetry correction, and saturation, thermal-asperity and
  dropout flags that erase the affected bits and freeze every adaptive loop.
- Gain loop with acquisition and tracking gains, digital fine gain, coarse VGA
  steps on the AFE control bus with latency compensation, and a VGA range
  search before acquisition.
- Preamble qualifier: tone search, zero-phase and zero-gain start, data-aided
  timing and gain errors, hand-over to decision-directed tracking, and the
  preamble-end mark for framing.
- Timing recovery with a per-track NCO, a bit-exact cubic Farrow interpolator,
  a second-order Mueller-Muller loop for baud-to-sample ratios of 0.20 to
  0.995, and cycle-slip tests on stuffs, on the corrections of a window and on
  the predicted drift of a frozen loop.
- 4-state tentative detector that gives the loops decisions eight bits back.
- FIR equalizer with per-track coefficients in a shared register file and a
  delayed LMS update whose main tap and pair difference stay fixed.
- 16-state, 32-branch soft-output Viterbi detector with the noise-predictive
  form of the correlation-sensitive branch metric, 16 ACS units in a
  four-stage ring with modulo path metrics, banked survivor memory, one
  traceback engine per lane with 4-bit reliabilities, and a Euclidean mode.
- Statistics engine: target adaptation, 16 contexts per track with mean bias,
  2-tap predictor and log variance, training from the shared training burst,
  forgetting factors 1 − 2^−k with k from 4 to 10, and one shared solver per
  lane.
- Framing with sync and resync mark search at a programmable Hamming
  tolerance, loss-of-sync recovery and slip handling.
- Parity post-processor with a correlator for eight signed error events.
- Per-track segment rings and a row scheduler that deskews up to 64 bits of
  track skew, with erasure, timeout and overflow flags in TUSER.
- Write formatter: sector format with preamble, sync, training burst, parity,
  resync marks and postamble, precompensation codes and one writer bus per
  lane.
- APB3 register port, per-track event counters and interrupts, and a C register
  header (`sw/include/rft_rdc_regs.h`).

Every adaptive loop, the statistics engine, the post-processor and the write
formatter leave reset disabled, and software enables them with their register
fields. `doc/known_issues.rst` lists what is missing or missed.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, with `rft_rdc.f` (shipped build) and `sim.f` (macro models for simulation) |
| `dv/` | Testbenches, bound checkers, the NumPy reference model, tests and fault table |
| `doc/` | Specification in reStructuredText, starting at `doc/index.rst` |
| `syn/` | Timing constraints and the cell budget of each unit (`syn/budget.tsv`) |
| `sw/` | C register header |
| `tools/` | Everything specific to the team's simulator, synthesis, router and equivalence checker |

## Building and testing

The test command is

```
make ci
```

which runs lint, the elaboration check, every test that is not tagged slow
and the fault table's CI rows, and ends with a line `N passed, N failed`.
`.ci/run` installs the Python packages of the reference model and then runs
`make ci`. `doc/flow.rst` describes every target, and `tools/README.rst` says
which tool runs each step.

## Measured results

Each figure names the make target that measured it. The synthesis figures are
for the default build (8 lanes, 4 tracks per lane, 10 taps) at the ASAP7 slow
corner and a 3.0 ns clock, before placement.

| Figure | Target | Result | Make target |
|---|---|---|---|
| Standard cells per track, excluding macros | at most 30,000 | 29,040 | `make synth` |
| Setup slack, synthesis' layout estimate | at least 0 ps | +85 ps | `make synth` |
| Worst setup slack, ideal clock and fan-out wires | at least 0 ps | −179.1 ps, in the gain unit's fine-gain multiply (see known issues) | `make synth` |
| Macros | | 64 fakeregfile_128x64, 80 fakeregfile_32x46, 8 fakeregfile_64x64 | `make synth` |
| 32 tracks at 80 Mb/s, TREADY low 20% of the time | no loss | 3,840 beats, none lost, no overflow, no wrong bit | `make test` (`throughput`) |
| Lock within 150 bits of a 256-bit preamble at ±1%, worst track | bit 150 | 97 at 20 Mb/s, 86 at 50 Mb/s, 237 at 80 Mb/s (missed) | `make lock` |
| Error rate against the floating-point model, 4 tracks of 506,592 bits | at most 1.3 times | 1.02 to 1.04 times (1.54e-3 to 1.59e-3); Euclidean mode 0.91e-3 to 1.02e-3 | `make ber` |
| Interpolator, equalizer, tentative detector, branch-metric, decision, post-processor and output streams against the model | bit-exact | bit-exact in every top-level test | `make test` (POST step) |
| Path-metric spread inside half the modulo range | proved | 141 of 141 proof tasks before this release's restyling of the detector's ports; since then one task (`copy`) was rerun and passed | `make formal` |

`syn/budget.tsv` gives each unit a line of cells per lane, and `make synth`
prints every unit against its line. Three units are over their lines: the
statistics engine (22,483 cells against 15,000), branch metrics and parameter
store (28,055 against 26,000) and the ACS ring (7,003 against 6,000). The
total stays under the per-track target. `doc/known_issues.rst` lists every missed target, failing
test and weakness.
