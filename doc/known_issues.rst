Known issues
============

This list holds every feature that is not built yet, every target that is
missed or not yet measured, every test that fails, and every weakness we know
of. Each entry gives its reason. Work may land with these entries, but a
release has all its features and no known data corruption or hang.

Features not built
------------------

Every unit of the block and every flow of :doc:`flow` is built.

Targets
-------

=============================================== ==============================================
Target                                          Status
=============================================== ==============================================
At most 30,000 standard cells per track         Met in ``make synth`` (28,320 with the servo
                                                demodulator)
Every path at 3.0 ns at the slow corner         Met in ``make synth``: worst +15.5 ps with
                                                an ideal clock and fan-out wires (the
                                                servo conditioning unit's head select into
                                                its amplitude registers), and +275.0 ps by
                                                synthesis' layout estimate
Layout of one lane with its shared control      Met in ``make pnr``: every net routed, no
and the servo demodulator                       router violation, setup +668.3 ps (slow)
                                                and +1,586.0 ps (fast), hold +43.2 ps and
                                                +14.7 ps over the hold margin of
                                                :doc:`flow`, core 43,826.4 µm²,
                                                utilization 59.3%. The routed netlist
                                                equals the RTL (``make eqcheck``), and
                                                ``basic_l1`` passes on the synthesized
                                                netlist (``make netlist-sim``)
Error rate at most 1.3 times the float model's  Met in ``make ber``: 0.99 to 1.02 times on
                                                four tracks of 506,592 bits at the jitter
                                                of 0.1225 bit that ``make ber-cal`` found
                                                (the model read 1.019e-3 there)
Data-dependent rate below the Euclidean rate    Met in the same ``make ber`` run: the
                                                Euclidean rate is 5.85 times the
                                                data-dependent rate, pooled
Reliability error rate falling with the value   Met in the same ``make ber`` run from value
                                                9 (3.07e-2) to value 15 (1.04e-4). Values
                                                13 and 14 read 3.9e-3 and 4.2e-3 from 29
                                                and 44 errors, which do not differ at that
                                                count. Values 0 to 8 hold too few bits to
                                                judge
Gain, phase and frequency lock within 150 bits  Missed at 80 Mb/s on the reference channel,
                                                met on the sampled-target channel and on the
                                                loop tests' channel. In ``make lock`` the
                                                worst tracks lock at bits 112, 118 and 179
                                                at 20, 50 and 80 Mb/s, and 2 of 302 tracks
                                                at 80 Mb/s lock late, both on the reference
                                                channel at +1% with a DC offset. Runs of
                                                ``lock_ref`` under ``make test`` with a DC
                                                offset of up to 10 codes and the sector
                                                starting 0 to 15 bits late (see below):
                                                on the reference channel 5 of 200 tracks
                                                of a lane of two tracks at +1% lock late,
                                                the worst at bit 179, 2 of 160 of the
                                                default build at +1% (bit 154), none of
                                                600 of a lane of two tracks at −1% and 1
                                                of 1,280 of the default build at −1% (bit
                                                175). On the sampled-target channel none
                                                of 1,240 tracks locks late at ±1%, the
                                                worst at bit 118
All 32 tracks at 80 Mb/s, 20% backpressure      Met in the ``throughput`` test, see the README
Every fault-table row killed or proved, at      Missed in ``make mutants``: M047 and M134
most two waived                                 survive, and M009 and M118 are waived (see
                                                Fault table below)
Line and branch coverage at least 90%           Met in ``make coverage`` (98.5% of lines and
                                                98.4% of branches, seven builds, 190 of 190
                                                cover bins)
=============================================== ==============================================

The margin of the gain rule at 80 Mb/s is thin. On the loop tests' channel
the tone's sample magnitude ripples by about ±2.6% with the interpolator
phase μ, mostly from the alias of the tone's third harmonic (0.72 cycles per
sample, above half the sample rate), and the samples carry 4 to 5% rms of
noise each, 1.3% rms in a 16-bit mean. The acquisition cannot remove a
ripple that sits in the samples, only keep the gain loop from following it,
which the fine gear's quarter gain error does (:doc:`units/pqual`).

The solver's ADD is meant to stay within 1 unit of the float solve over
the whole range of the statistics. It does below a prediction gain of 32
(worst 0.92). Above that the rounding of the 16-bit covariances leaves up
to 2.88 units at gains of 64 to 128, 3.37 at 128 to 256 and up to 34 above
512, always within 1 + g/16 (``dv/units/stat/solve_sweep.py``, 200,000
random contexts). The 8-bit reciprocal with its Newton step contributes
less than 1 unit up to a gain of 500, so wider covariances, not the
reciprocal, would be the next step.

Failing tests
-------------

These tests are tagged ``@known``. They run in ``make test``, or in ``make
lock`` where they are also tagged ``@slow``, and are reported there without
failing it.

=================================== ===================================================
Test                                Reason
=================================== ===================================================
lock_ref80_dc_default_1035          Track 11 locks at bit 175 (frequency part, one
                                    window 0.1007% off)
lock_ref80_fast_dc_1024             Track 0 locks at bit 179 (gain part, down to
                                    −7.0%)
lock_ref80_fast_dc_default_1002     Track 29 locks at bit 154 (gain part)
lock_sampled80_fast_dc_default_1008 Track 31 reads three wrong bits in rows 0 and 1,
                                    one row with its parity passed
tgt_mu_ref50_l1                     65 wrong bits outside erased groups, with SYNC set
                                    and no slip event (track 2 slips up to four bits)
=================================== ===================================================

The coarse acquisition gear ends once two blocks of 16 interpolants in a row
are pulled in, with ACQ_LEN as its bound (:doc:`units/pqual`). The sweeps
behind the lock row ran on this tree at seeds 1001 to 1100 (+1%) and 1301
to 1600 (−1%) on a lane of two tracks, 1001 to 1005 (+1%) and 1001 to 1040
(−1%) on the default build, and 1001 to 1150 and 1001 to 1010 on the
sampled-target channel. On the reference channel at +1% six of the seven
late tracks miss on the gain part. Their window magnitude swings by 5 to 7%
over about 30 bits, the period over which μ runs through its range at +1%,
because the tone's sample magnitude changes with μ (the alias of its third
harmonic, see Targets above) and a 16-bit window averages little of it. The
late tracks at −1% and one at +1% miss on the frequency part in a single
window, at 0.1005 to 0.1020%. The sampled-target channel's pulse has no
energy at the third harmonic of the tone, and there no track is late.

``lock_sampled80_fast_dc_default_1008`` locks every track by bit 126, but
track 31, with a DC offset of 8.15 codes, reads three wrong bits in its
first two rows, one of them with its parity passed, so this is silent data
corruption. The design's streams equal the model's. The track's equalizer
output lies 12 to 15 codes rms from the target's ideal values for about 250
bits after the sync mark, against 3 on the preamble. The equalizer's LMS
adapts through the preamble, where the tone leaves every frequency but its
own unconstrained and the DC loop has not yet removed the offset, and with
EQ_CFG.LMS_EN written high only after the sync mark the same run reads
every row. Holding the LMS until the preamble has ended is not built.

``tgt_mu_ref50_l1`` reads the testbench's reference head at 50 Mb/s with
3 codes rms of noise, where about 3% of the front end's words are erased for
clipping, and no resync marks. The design's fe, itr, eq and tdet streams
equal the model's, and with the engine's store writes given to the model
every later stream does too, so the errors are the channel's. On track 2
the timing loop's period drifts by 0.3 to 0.43% and the decisions fall one
bit behind the written bits near sector bit 830 and four bits by bit 1792.
Neither slip test reports it, because the window test sums only the
proportional corrections and no word arrives frozen, so SYNC stays set and
only the block parity marks some of the shifted rows. At seeds 1 to 10 of
this scene five runs read wrong bits outside erased groups, and 11 of the 23
rows that carry them leave with their parity passed. This is silent data
corruption on a channel that drifts this far. With a resync mark before
every second codeword the marks realign the track and the wrong bits fall
from 65 to 23 (seed 1). A slip test on the integral path (the period's
drift from its value at the sync mark) is not built.

The smallest target step is the larger of 2^−12 and 2^−(K+4), and a track
adapts nothing before its training burst (:doc:`units/stat`). On the
sampled-target channel at 80 Mb/s with K 6, TGT_MU 10, MIN_COUNT 32 and a
24-bit resync mark before every second codeword, every row reads as written
at seeds 301 to 420 on this engine. An engine that adapted from the fifth
word of a run with a floor of 2^−10 read one wrong bit at seed 326 of these
(``tgt_mu10_ref80_default``), and with only the training-start rule added it
read every row at all 120 seeds. The scene shows the fault too rarely to set
the floor from its own runs, so 2^−12 is not measured against 2^−11.

Contexts learned before the training burst were not seen to make a track
miss its sync mark or read a row wrong here. On the engine that adapted
from the fifth word of a run, seeds 401 to 464 of the ``ctxpre80`` scene
(TGT_EN low, and again high) and seeds 1 to 20 of each ``stat_lead_silence``
line read every row and found every mark. These lines therefore check the
rule itself: no store write and no SINGULAR event of a track before its
first training word, which that engine failed at every one of these seeds.

Budget lines
------------

``make synth`` compares each unit with its line in ``syn/budget.tsv``. These
lines are missed, and the per-track target is met all the same.

================================== ========== ========== ======================================
Line                               Cells      Line       Reason
================================== ========== ========== ======================================
Branch metrics and parameter store 27,661     26,000     Most of it is the 32 filter
                                                         products (about 5,500), the 32
                                                         weight products (about 4,100), the
                                                         shifters (about 2,400) and the
                                                         store's 832 bits of flops per track
ACS ring                           6,769      6,000      Most of it is the path-metric ring
                                                         of 1,024 flops and the 16 ACS units
Preamble qualifier and timing      12,150     12,000     150 cells over. The qualifier's
recovery                                                 pull-in test adds two block sums in
                                                         stage B, two state bits per track and
                                                         the block judgement, about 200 cells
                                                         per lane
Framing and post-processor         12,529     12,500     29 cells over. Synthesis moves a
                                                         unit by tens of cells between runs
                                                         when any source file changes, and
                                                         this line has no margin for it
================================== ========== ========== ======================================

Servo demodulator
-----------------

Every unit of the servo demodulator is built and runs in the top-level tests,
with its FIFO proof and its rows of the fault table. Its area stays under
the 15,000-cell line with a narrow frame logic state, datapath registers
without reset, and the format registers, the last record and the counters
held once for the block. These of its targets and checks are met with a
thin margin or are incomplete.

================================ =============================================
Target or check                  Status
================================ =============================================
At most 15,000 cells for the     Met in ``make synth`` (14,408). The line has
whole demodulator                592 cells to spare, and synthesis moves a
                                 unit by up to about 100 cells between runs
                                 of the same source
Every servo path at 3.0 ns       Met in ``make synth``. The worst servo path
                                 (+15.5 ps with an ideal clock) runs from the
                                 conditioning unit's head select into its
                                 amplitude registers. The same path has more
                                 than +500 ps in a synthesis of the servo
                                 alone, so the full build spends it on area
Lock by the end of the second    Met with the right pitch register. With the
complete frame                   register a quarter or four times the true
                                 pitch the first good record may come one
                                 frame later, because SEARCH needs eight
                                 intervals before its pitch is right, and the
                                 acquisition tests allow that frame
================================ =============================================

* A stripe lost between two others of the last burst to arrive (D forward,
  A in reverse) splits that burst. The frame closes bad at the split, and
  the tail starts before the next frame's window opens, so that whole frame
  is bad as well. One lost stripe then costs two frames of position samples
  (srv_dropout_f_l1, srv_dropout_r_l1).
* The parallel intervals A-to-C and B-to-D see the lateral motion within a
  frame. A lateral change of 2 µm across a frame moves a position sample by
  about 0.5 µm, by the format's geometry. The testbench bounds each PES
  value by 1 µm plus the lateral change around its frame, and the model
  judges the exact values.
* At the tests' SNR (pulse peak 20 times the noise rms) noise erases LPOS
  bits of whole frames, 6 of head 0's 130 records in srv_ramp_l1 (``make
  test``). A sync pattern with one erased bit still finds its word, and one
  with two loses it (servo_frame_sync, srv_lpos_f_l1). The tests allow such
  erasures, up to one plus one in ten records, and print their count.
* The LPOS target is read as 100 words per direction over the four heads.
  The slow runs of ``make servo-accuracy`` pass 30 words per head, 120 per
  direction.
* The accuracy ratio compares the design with a floating-point demodulator
  that shares its decision structure (D, windows, thresholds, pairing), so
  it measures the arithmetic, not the structure. The accuracy script pairs
  records with the pattern's frames by their cycles, which holds only while
  the stream is not stalled for long, and the accuracy runs have no stall.
* The model checks that the records missing from a stream fit the FIFO's
  drop rule, but it does not predict the cycle of each record or the
  round-robin order. The exact stream checks of srv_reset_enable_l1,
  srv_last_l1 and srv_counts_l1 assume TREADY high.
* The block's counters count four heads, so at 12 m/s SRV_COUNT_FRAMES
  saturates after about 0.27 s. Saturation is reached by no top-level test,
  only by the register checker's comparison in every cycle. The checker's
  assertion that at most one event of a kind comes in a cycle cannot fail
  with the units' ports, which carry one event of a kind each.
* SRV_LAST_HI is read and checked at the end of srv_last_l1 and of the
  register tests, not in every test.
* PITCH_INIT and AMP_INIT reach the units of a head in different cycles of
  its first visits, which the interface chapter turns into a rule for
  software (hold them for 64 cycles after the head starts). No test writes
  them inside that window.
* ``m_servo_tdata`` comes from the four heads' oldest FIFO entries through a
  four-way select, not from a register.
* A record still being formed when its head is disabled or realigned is not
  made (specified). An LPOS word found at the close of a frame whose record
  is then not made still raises WORD.
* The disable test aims at a record whose frame closed just before the
  disable, and cannot show that it hit that case.
* Most datapath registers of the servo have no reset. Their reads sit behind
  reset control flags, and the checkers assert that every output and every
  operand under its valid flag is known.
* The frame logic adds a stripe into the frame sums one visit after the
  stripe arrives, from the stored time of the last stripe, so it relies on
  the pulse rules' visit without a stripe after every stripe, which a
  checker asserts.

Fault table
-----------

``dv/mutants/mutants.tsv`` holds 81 rows: 55 killed, 22 equivalent, M009
and M118 waived, and M047 and M134 survived. ``make mutants`` runs every row in
CI (see the verification chapter for its counts and time).

* M009 and M118 are waived. Each makes a loop count down from 0 against an
  upper bound, so one evaluation runs about 2^31 passes and the simulation
  stalls inside one time step, where the cycle watchdog cannot fire, and a
  wall-clock time-out is no kill. Neither is equivalent.
* M134 survives. It sets SOVA_STATES to 17. The extra ACS state reads branch
  metrics past the end of the branch metric unit's output, no state has it
  as a predecessor, the best-state search covers four groups of four, and
  the traceback and the reliability update index decisions and deltas with
  a 4-bit state. By reading, the faulty detector gives the same output, so
  no test can kill it. The fault also widens the survivor memory words (the
  delta banks from 64 to 68 bits), which changes their macro tiling, so a
  proof has to cover the whole detector with its memories. A proof from
  reset of ``rft_sova`` had no answer within 900 s (Yosys had not finished
  reading the design and mapping its memories), so the row is undecided.
  It stays in the table as survived, and ``make mutants`` counts it without
  failing.
* M047 survives. Its proof from reset fails, because the changed
  ``keep_r1`` keeps a kept event through reset and the event can reach
  ``corr_keep_metric`` (the verification chapter gives the case). The case
  needs a reset while a kept event sits in ``keep_r1`` and then a slot whose
  first codeword bit is bit 63. By the framing chapter, which numbers every
  codeword from bit 0, framing does not deliver that, so only a unit test
  with such an input could kill the row, and none is written. No checker or
  proof of that contract at framing's output has been run. The row stays in the table as
  survived.
* A proof holds for the tree it ran on. ``make mutants`` reruns every proof,
  so a change to a file with an equivalent row shows up there.
* The eqy proofs of M014, M019, M020, M038, M039, M042, M044 and M128 take
  143 to 785 s alone on one core, and CI gives each proof file 1,200 s. On a
  machine that other jobs kept at a load average of 60 to 177 all eight ran
  past that limit, which fails ``make mutants``. With a 3,000 s limit they
  passed in 554 to 1,679 s.

Weaknesses
----------

* The testbench designs its equalizers, targets and PRE_AMP from the pulse
  as a cubic Lagrange interpolator gives it, not the six-tap interpolator
  of the design. A design from the six-tap table gives a higher PRE_AMP at
  80 Mb/s, with which ``lock_default_80`` has missed the gain part of the
  lock rule, so the testbench keeps the Lagrange pulse. The gain margin of
  the lock rule at 80 Mb/s is thin either way (see Targets).
* On quiet media with DET_TARGET at (127, 127, 0), saturate_singular_l1 sees
  about 650 SINGULAR events on three tracks and 3 on the fourth, and at
  80 Mb/s it saw 568 on one track and 2 or 3 on the others. The cause has not
  been looked into.
* The thermal-asperity detector looks at the DC-corrected sample, so an
  asperity ends once the fast DC loop has absorbed the step. The DC loop is
  deliberately not held on asperity samples, because it must follow the
  baseline. Realistic head data should check both choices.
* Dropout detection works only once the DC loop has removed the offset.
* The rings of every slot-locked unit have four entries, so a build with two
  or three tracks per lane carries unused state.
* While unsynchronized, framing accepts the first resync match in a window of
  ±31 bits. With a 16-bit mark and a tolerance of 1, about 1.6% of windows take
  a false match. The framing chapter advises tolerance 0 for short marks.
* A period outside the legal range cannot be written, but the interpolator
  itself has no guard against one.
* The reliabilities are checked against the model's rules, not against an
  independent soft-output computation.
* The memories are not cleared at reset or restart. The checkers assert that
  no location is read before it is written.
* The zero-gain start comes out up to 8.6% high on the channel of the
  acquisition tests (:doc:`units/pqual`), because the folded third harmonic
  of the 1100 pattern adds to the samples and M is biased. The gain loop
  removes it during acquisition.
* At 80 Mb/s the alias of the preamble's third harmonic, which lies above half
  the sample rate, moves the zero of the data-aided timing error by up to
  ±0.008 bit with the period of the μ cycle, and the acquisition loop lets T_f
  wander by about 0.1% with it. The 80 Mb/s tracks of the acquisition tests
  lock at bits 33 to 105. The track of acquisition scene 3 whose first 48
  preamble bits lie under a dropout locks at bits 167 and 147 in
  itr_acq_3_s41 and itr_acq_3_s42, which is 119 and 99 bits after the
  dropout ends. The lock target is not applied to that track, because its
  preamble is 208 bits long. The timing recovery chapter gives the
  analysis.
* The tracking gains of the timing loop rest on the Mueller-Muller slope of
  one target, computed from an ideal-equalization formula and not measured on
  the lane. Other targets need other gains.
* The tracking loop keeps taking decision-directed errors over the postamble
  tone, where the error is not centred, until the qualifier is armed again.
  With tracking shifts above the table's this swings the strobes. ramp_full_s3
  keeps the 20 Mb/s shifts over its ramp to 80 Mb/s, and on this tree the
  window sum of its track reaches 0.89 of the slip threshold on the
  160-bit postamble against at most 0.70 over the rest of the sector (the
  model's loop state). A hold from framing's sector end
  would come late, because framing sees a bit about 110 bits after its
  interpolant (the detector's L = 104 and the equalizer's main tap), which is
  after the end of a postamble shorter than that.
* The detuned start of the lms_converge tests lies closer to the adapted taps
  than the right design does, because the noise rises after the design, so
  these tests show no convergence from a distant start at the top level.
  eq_converge shows it at the unit level.
* The window slip test uses back-to-back windows, so a correction split
  across two windows can be missed. The hold test counts only error words that
  arrive frozen, so no drift is counted while the detector sends no words.
* No slip test looks at the integral path of the timing loop, so a slip
  that comes from the period drifting is not reported
  (``tgt_mu_ref50_l1`` above).
* ``check_streams.py`` does not replay the statistics engine's store writes,
  so its comparison of the bmu and later streams fails on any top-level test
  with CTX_EN set. The tgt_mu tests therefore have no POST step and rest on
  the scoreboard, which checks the rows against the written bits and does
  not read the PARITY flag.
* A store read-back over the register port is logged in the cycle in which
  the read returns, and the POST step compares it with the model's store of
  that cycle. A refresh that writes the same context in that cycle is then
  in the model but not in the value read, and the comparison fails (TB1 one
  apart on context 2, seen with TGT_EN on). A target commit can still
  follow ADAPT_HOLD at the next wrap of the bit counter, so
  stat_lead_silence reads the store only after that commit's refresh. The
  other engine tests read 400 cycles after the hold, where such a refresh
  can meet the read.
* The testbench's count of training errors compares framing's training bit
  with its own sequence, not with the decisions, so it cannot show a slip
  inside the training burst. The engine keeps learning from such decisions.
* The testbench's reference head clips the preamble at the ADC at 20 Mb/s
  (about one sample in six). The tone search takes no block that carries
  FREEZE, so no track of the tgt_mu test acquires there, and that test runs
  the reference target at 20 Mb/s on the sampled-target channel only.
* The qualifier steps forward only. Below a baud-to-sample ratio of 0.219 a
  3/4-bit step reaches the NCO's position limit.
* The VGA law (16 codes per doubling) is an assumption of the gain chapter,
  which the testbench's AFE model follows. VGA_LATENCY must equal the AFE's
  latency as the gain chapter derives it, or the gain is off by a factor of
  two for a few frames while adaptation is held.
* The gain loop's tracking error skips words whose ideal value is 0, so such
  targets adapt more slowly. Targets whose taps sum past 127 clip at the
  equalizer's 8-bit output.
* The offset-DAC hysteresis tests are statistical. The firm guarantee is the
  front end checker's band rule.
* The LMS error is clamped to ±31 codes, which slows adaptation from a very
  distant start. A FIR_COEF write to one pair tap clears the other pair tap's
  fraction (specified).
* No directed test covers the wider loss-of-sync window with M > 1.
* The row base of a track that joins mid-sector far beyond the skew limit
  shifts it by whole rows.
* The write formatter samples its layout registers when it enters each field,
  so a change in mid-sector is not supported. A misplaced TLAST shares the
  UNDERRUN counter, because all 16 event codes are taken, so software cannot
  tell it from an underrun. After a missing or late TLAST the following
  sectors stay shifted until WRITE_EN is cleared. The checker's
  ``a_no_byte_after_tlast`` clears only when the gate falls or WRITE_EN is
  cleared, so a SECTOR_ARM restart before cell 0 after TLAST was taken would
  fire it falsely. No test does this.
* The gain error's ERR_MIN (AGC_LOOP) is a fixed value, not derived from the
  adapted target, so software must reprogram it when the target's small and
  large ideal values stop straddling the 16-code step.
* The stream checker cannot see the skew limit, so it accepts any row-0
  segment as a new sector with a new row base. When no lower-numbered track
  sends in a late track's first row, the stream cannot show whether that
  segment joined the current row or started the next one, and the checks take
  the earlier. The stream checker and ``rft_chk_out`` learn where a pass
  starts from the scheduler's return to row 0 inside ``rft_out``, so they
  depend on those internal names. The model's order check sees the stream
  alone, assumes a new pass wherever one can have started, and applies the
  first-row rule to the first found track of a pass only.
* The corner tests check that a held APB transfer is answered within 40
  cycles of the release, not the exact cycle of ``pready``. The last phase
  of out_mixed_sectors places its late tracks 200 to 207 bits behind, where
  on this tree their rows 0 and 1 are dropped late, and a change of the
  framing or scheduler latency can move that count and fail the test
  without any checker firing. out_late_pop_l1_t2 reaches a late drop during
  a segment read in three of its 16 rounds (track 1 starting 0, 11 and 15
  bits behind) on this tree.
* Statistics engine. The store resets to zero, so software must write
  CTX_RESET before CTX_EN. T_b is formed from the rounded taps. After a
  target commit the means hold residuals against the old target for about
  2^K updates of each context. A context whose mean is near ±127 with a
  variance below about 1 has covariances that are mostly rounding, and with
  a spread below about 0.5 and means near 20 its integer taps can differ from
  the float solve of the same moments by a little more than the tests'
  tolerance of 2/64. Each track is solved once every 112 cycles, so a
  context's parameters lag its statistics by up to 28 frames and 24 cycles.
  A pending update that lands in phases 0 to 7 of its track's solve is
  dropped, and that context waits for its next update. At a high prediction gain g the variance is a small
  difference of two terms about g times larger, so the rounding of the 16-bit
  covariances puts up to about g/40 units of error into ADD. The sweep
  ``dv/units/stat/solve_sweep.py`` finds ADD within 1 unit below g = 32 and
  within 1 + g/16 above, and no make target runs it. Four steps of the
  numerator exponent are shown to suffice only for a positive semi-definite
  system, and no test reaches the singular guard beyond them. The solve bound
  is asserted in simulation, and the turn proof covers the turn counter only,
  at two frames per turn and a depth of 72 (``make formal``).
* ``stat_singular_l1`` checks the singular path and the kept values only,
  because every job of its run is singular.
* Acquisition. FLAG_PRE comes 4 bits late for a sync mark whose first four
  bits are 1100. A dropout inside the preamble whose first samples arrive
  unflagged can end acquisition early and put FLAG_PRE inside the preamble.
  With QUAL_EN on, no tone found and PRE_SEARCH.WINDOW at 0, the track stays
  silent in its search (no SYNC_MISS) until it is armed again. The tone miss
  of the search window is checked at the unit level (``itr_acq`` tests) and
  from the ports in ``tone_search_l1``, and the framing checker's rule that
  it leaves as SYNC_MISS within three frames cannot tell it from a SYNC_MISS
  of framing's own in the same word. The frequency estimate from the tone's
  phase drift was not built, because the data-aided loop with its
  gear met the one-lane lock targets without it. The lock rule's gain check
  over the sync mark is an estimate from the total gain, because the mark
  has no preamble samples.
* The loop tests' drift limits are the lock rule applied to every 256-bit
  window of the data (0.05 bit and 5%, see :doc:`units/eq`), because the
  requirements give no drift figure. The gain loop shifts (10 and 12) are
  the tests' own choices.
* The lock rule's gain windows include the last preamble bits, whose
  samples carry the sync mark's intersymbol interference (up to 13% high
  and 27% low on the loop tests), while the reference of the mark's bits
  leaves them out. Of the late tracks of the current runs, only track 31
  of ``lock_ref80_fast_default_1002`` depends on them.
* A new sector behind a queued one is tested at 80 Mb/s with sectors of two
  rows (``deskew_epoch_l1``), and a third sector behind a queued first one
  with sectors of one row (``deskew_third_l1``). A fourth join while the
  first sector still waits is not handled, because the scheduler keeps one
  middle sector (:doc:`units/out`). The newest sector would then be judged
  against the middle sector's base. The checker flags the case, and no test
  reaches it. By our reckoning the specification's output bandwidth cannot
  produce it: two whole sectors (each with a preamble of 256 bits) would have
  to pass, about 2,500 cycles at 80 Mb/s, while one segment waits, and with
  TREADY high 80% of the time a row of 160 beats leaves in about 200 cycles
  against about 270 cycles per row. Only a stream far slower than the
  specification's, with few active tracks so that no ring overflows, reaches
  it, as ``deskew_third_l1`` does for the third join.
* The scheduler proof does not cover which track is sent, timed out or
  dropped in which row, nor discards. The segment buffer proof has no cover
  trace, because one needs about 260 cycles.
* The lines and branches that ``make coverage`` misses have not been gone
  through to write tests for them.
* The layout's equivalence proof runs with the checker's control rule off,
  because the synchronizer's second flop has no single-flop counterpart in
  the reference, so glitches on clocks and clears are not checked. The fast
  corner's library lacks the timing of XOR2x1, XOR2x2, XNOR2x1 and XNOR2x2
  from A to Y, so hold and setup through those arcs are not timed there. The
  gate-level test checks the ports only.
* The layout's hold slack at the fast corner is +9.9 ps over the hold margin
  of :doc:`flow` (``make pnr``), on a path from the ACS ring into a write
  data pin of a survivor-memory register file, so a small change to the
  netlist can turn it negative.
* The rule that places each macro's pins clear of the M3 and M5 tracks
  (:doc:`flow`) is a rule of this router's pin access on these register
  files, found by layout runs, not of the PDK.
* Synthesis results move by tens of picoseconds with any change to the
  source text, also on paths whose own source is unchanged.
