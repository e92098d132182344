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
lane also formats and writes the tracks' sectors. A timing-based servo
demodulator beside the lanes reads four servo heads and sends a position,
speed and LPOS record per head and servo frame on a stream of its own. The
RTL is Verilog-2005 and the testbench SystemVerilog. The block is built for ASAP7 at 333 MHz with least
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
              └──► SRV_REGS ──────────────┘
 servo samples ──► COND ──► PULSE ──► FRAME ──► POS ──► OUT (2 entries per head) ──► servo AXI4-Stream
                             └──► DIV ◄──────────┘ └──► LPOS
```

## Features

- 8 lanes of 4 tracks by default; 1 to 8 lanes, 2 to 4 tracks per lane and 8 to
  14 equalizer taps by parameter.
- Per-track front end with a DC offset loop (with hysteresis on the offset-DAC
  code), quadratic asymmetry correction, and saturation, thermal-asperity and
  dropout flags that erase the affected bits and freeze every adaptive loop.
- Gain loop with acquisition and tracking gains, digital fine gain in a
  window of 0.625 to 2.5, coarse VGA steps on the AFE control bus with
  latency compensation, and a VGA range search before acquisition.
- Preamble qualifier: tone search with a programmable window that raises
  SYNC_MISS each time it closes without a tone, zero-phase and zero-gain
  start, data-aided timing and gain errors over the whole preamble with a
  gear shift, the preamble-end mark (FLAG_PRE) on a fixed bit of the sync
  mark, and hand-over to decision-directed tracking from that word without
  a step.
- Timing recovery with a per-track NCO, a bit-exact six-tap cubic Farrow
  interpolator whose coefficients are designed for a flat response up to
  0.3 cycles per sample, a second-order Mueller-Muller loop for baud-to-sample ratios of 0.20 to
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
  lane around a single multiplier, with 16-bit operands and a Newton step on
  its reciprocal, which serves each track in a turn of seven frames.
- Framing with sync and resync mark search at a programmable Hamming
  tolerance, loss-of-sync recovery and slip handling.
- Parity post-processor with a correlator for eight signed error events. It
  never corrects a codeword that carries an erased or frozen decision.
- Per-track segment rings and a row scheduler that deskews up to 64 bits of
  track skew, with erasure, timeout and overflow flags in TUSER. A track
  that starts a new sector while its old one is still queued keeps both.
- Write formatter: sector format with preamble, sync, training burst, parity,
  resync marks and postamble, precompensation codes and one writer bus per
  lane.
- Timing-based servo demodulator for four heads in the same four-cycle frame:
  DC removal, a moving sum of 2^D samples whose D follows the tracked pitch,
  parabolic pulse times with a shared slot-locked divider, 5-5-4-4 burst
  and frame sync in both tape directions with flywheel and loss, two
  position samples per frame with their own valid bits, a speed sample, the
  LPOS bit and word framer, and a FIFO in which each head owns two of eight
  entries, with its own register block (format registers, last record and
  event counters held once for the four heads) and per-head interrupt
  events.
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

which runs lint, the elaboration check, the reference model's own tests and
every test that is not tagged slow, line and branch coverage and the cover
points in Verilator over the top-level tests of every build, the proofs, and
the whole fault table with the proofs of its equivalent rows, and ends with a
line `N passed, N failed`.
`.ci/run` installs the Python packages of the reference model and then runs
`make ci`. Outside CI, `make test-all` adds the extra seeds, `make
test-verilator` runs the top-level tests in Verilator, `make lock`, `make
ber-cal` and `make ber` measure the targets, and `make synth` times all 32
tracks. `make pnr` lays out one lane with its shared control (one lane, four
tracks, ten taps), the reduced size that the requirements allow for a block
past 40,000 cells, and `make eqcheck` and `make netlist-sim` check its
netlists. `make mutants-equiv` runs the proofs of the fault table's equivalent rows
alone. `doc/flow.rst` describes every target, and `tools/README.rst` gives
the tool versions and says which tool runs each step.

## Measured results

Each figure names the make target that measured it. The synthesis figures are
for the default build (8 lanes, 4 tracks per lane, 10 taps) at the ASAP7 slow
corner and a 3.0 ns clock, before placement. The layout is that of one lane
with its shared control and the servo demodulator, the reduced size that the
requirements allow for a block past 40,000 cells.

| Figure | Target | Result | Make target |
|---|---|---|---|
| Standard cells per track, excluding macros, servo demodulator included | at most 30,000 | 28,320 | `make synth` |
| Setup slack, synthesis' layout estimate | at least 0 ps | +275.0 ps | `make synth` |
| Worst setup slack, ideal clock and fan-out wires | at least 0 ps | +15.5 ps (the servo conditioning unit's head select into its amplitude registers), no negative slack | `make synth` |
| Macros | | 64 fakeregfile_128x64, 40 fakeregfile_64x64 | `make synth` |
| Servo demodulator, all four heads, excluding macros (it has none) | at most 15,000 | 14,408 (frame sync 4,548, registers 2,045, FIFO 1,712, conditioning 1,442, position 1,367, LPOS 1,175, divider 1,113, pulses 1,006); its worst path, the block's worst, +15.5 ps with an ideal clock | `make synth` |
| Layout, both corners, with the hold margin of `doc/flow.rst` (early delays 5% fast on clock and data, and 10 ps) | every net routed, no violation, no negative slack | Every net routed, no router violation, setup +668.3 ps (slow) and +1,586.0 ps (fast), hold +43.2 ps and +14.7 ps, 13,453 hold buffers, 13 macros, utilization 59.3% of a 43,826.4 µm² core | `make pnr` |
| Routed netlist against the RTL | equal | Equal (the checker's control rule off) | `make eqcheck` |
| Synthesized netlist of the lane, started from X | `basic_l1` passes, control outputs known after reset | `basic_l1` passes, every control output known in all 19,216 cycles after reset | `make netlist-sim` |
| 32 tracks at 80 Mb/s, TREADY low 20% of the time | no loss | 3,840 beats, none lost, no overflow, no wrong bit | `make test` (`throughput`) |
| Lock within 150 bits of a 256-bit preamble at ±1% | bit 150 | Missed at 80 Mb/s on the reference channel with DC offsets of up to 10 codes and a late sector start: at +1% 5 of 200 tracks of a two-track lane lock late, the worst at bit 179, and 2 of 160 of the default build (bit 154); at −1% none of 600 tracks of a two-track lane and 1 of 1,280 of the default build (bit 175). Met on the sampled-target channel with the same offsets, no track of 1,240 late at ±1% and the worst at bit 118. Met on the loop tests' channel at ±1%: worst bits 112 (20 Mb/s), 118 (50 Mb/s, with the ±6 dB gain tests) and 112 (80 Mb/s) at three seeds, on 32 tracks and on one lane | `make lock`, `make test` (`lock_ref`) |
| Error rate against the floating-point model, 4 tracks of 506,592 bits at the calibrated plant (jitter 0.1225 bit) | at most 1.3 times | 0.99 to 1.02 times (0.924e-3 to 1.034e-3, model 0.910e-3 to 1.048e-3) | `make ber-cal`, `make ber` |
| Euclidean-mode rate and data-dependent gain at the same plant | gain above 1 | 5.65e-3 to 5.95e-3, gain 5.85 pooled (5.46 to 6.22 per track) | `make ber` |
| Error rate per reliability value | falls as the value rises | falls from 3.07e-2 at value 9 to 1.04e-4 at value 15; values 13 and 14 read 3.9e-3 and 4.2e-3 (29 and 44 errors), which do not differ at that count; values 0 to 8 hold too few bits to judge | `make ber` |
| Interpolator, equalizer, tentative detector, branch-metric, decision, post-processor and output streams against the model | bit-exact | bit-exact in every top-level test | `make test` (POST step) |
| Line and branch coverage of the shipped RTL, and the test plan's cover points | at least 90%, every bin | 98.5% of lines, 98.4% of branches over seven builds (173 top-level tests, one known failure without data), 190 of 190 bins | `make coverage` |
| Path-metric spread, segment buffer, output FIFO and scheduler order, LMS constraints, solver turns, store writes and the servo FIFO | proved | 154 of 154 proof tasks | `make formal` |
| Fault table | no survivor, at most two waived | Missed. 81 rows: 55 killed, 22 proved equivalent on this tree, 2 waived (M009, M118), and M047 and M134 survived (`doc/known_issues.rst`) | `make mutants` |
| Servo position error of the design against the floating-point demodulator, rms over 2,000 frames of four heads at 1, 4 and 12 m/s in each direction | at most 1.3 times | 0.96 to 1.07 times (151 to 324 nm rms) | `make servo-accuracy` |
| LPOS words at the servo SNR (pulse peak 20 times the noise rms), 30 per head in each direction | every word correct | 120 of 120 words in each direction read equal to the written word (2 and 1 of them flagged for an erased data bit) | `make servo-accuracy` |
| Servo lock after enable | by the end of the second complete frame | first good LOCK record by the end of the second whole frame at 1, 4 and 12 m/s; one frame later with the pitch register a quarter or four times the true pitch | `make test` (`srv_*`) |
| Servo records under 20% backpressure, four heads at 12 m/s | none lost | none lost, every record equal to the model's | `make test` (`srv_backpressure_l1`) |

`syn/budget.tsv` gives each unit a line of cells per lane, and `make synth`
prints every unit against its line. Four units are over their lines: branch
metrics and parameter store (27,661 cells against 26,000), the ACS ring
(6,769 against 6,000), preamble qualifier and timing recovery (12,150
against 12,000), and framing and post-processor (12,529 against 12,500).
The total stays under the per-track target. `doc/known_issues.rst` lists every missed
target, failing test and weakness.

Every figure above was measured on the current tree, which holds the read
channel of release 1.0 (declared at commit `b38086b`) with its later
corrections, and the servo demodulator. The layout comes from `make pnr` on
this tree alone, with no ECO or metal change. The lock figures are those of
`make lock`, except the track counts of the reference and sampled-target
channels, which come from `lock_ref80` runs at the seeds that the known
issues name, under `make test`. `.ci/run` in a
clean clone with an empty HOME ended with exit 0 in 29.8 minutes on an
eight-core machine with no other job running (lint 25 s, elab 1 s, test
305 s with 302 passed, 0 failed and the two known failures, coverage
1,206 s, formal 36 s, mutants 213 s).
