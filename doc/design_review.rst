Design review
=============

The plan was reviewed before design work by reviewers who took no part in it
and had only the requirements and the plan. They worked concrete cases
through it and reported the faults they could show. A second reading of the
plan added rows 15 to 19. Rows 20 to 23 came from reading the built units
against their tests, where a fault lay in the specification rather than in
one line of RTL. Rows 24 to 41 came from the closure of the acquisition, the
detector, the proofs, the error-rate plant and synthesis. Rows 42 to 45 are
cases that the interface chapter's latest revision settles, and rows 46 to
57 came from the work on the interpolator, the acquisition at 80 Mb/s, the
solver's precision, the deskew of a new sector, the layout and the test plan.
Row 58 came from a test of a third sector behind a queued one. Rows 59 to 63
came from a review of the servo demodulator's plan by a reviewer who had no
part in it, and row 64 from its first top-level runs. Rows 65 to 68 came
from the change that holds the servo's format registers, last record and
counters once for the block. Each row gives the
failing case, its severity, the fix now in the specification, and the test or
run that covers it. A test named with a
unit prefix runs in that unit's own testbench.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - At ratio 0.24 a one-sample clip falls between strobes, its flag rides a
       word with valid low and is dropped, and the next interpolant uses the
       clipped sample unflagged. At 0.96 the LMS and the statistics engine
       still adapt on windows that hold the clipped sample.
     - high
     - Flags of samples that yield no interpolant are ORed into the next
       interpolant, and every unit ORs FREEZE over its own input window.
     - ``clip_l1`` (one clipped sample, bit erased); ``itr_ratios``;
       ``asperity_loops`` (timing, gain and LMS state read over the register
       port through the flagged span); ``eq_freeze`` and the LMS checker's
       frozen-regressor rule; the gain checker's frozen-gain rule in every
       test. The statistics engine's three-sample freeze is checked in
       ``stat_*`` of its own testbench only
   * - 2
     - Empty contexts start from zero at weight 2^−4, so after a 256-bit
       training burst their moments are 20 to 60% low.
     - high
     - Update count per context, first update at weight 1, effective
       k = min(k, ⌈log2(n+1)⌉), and a minimum count before a solve.
     - ``stat_empty_start``, ``stat_forget_k4``, ``stat_forget_k10`` against
       a running mean and variance; ``stat_empty_l1`` at the top level
   * - 3
     - A log2 variance term overweights the variance by 1/ln 2 and can pick
       the wrong path. A negative log term breaks the path-metric bound.
     - medium
     - Natural-log term scaled to metric units and offset to be non-negative.
       Metrics lie in [0, BM_MAX].
     - ``sova_bmu_*`` bit-exact branch metrics, ``make formal``
       (``acs_spread``), the ACS bound checker in every test
   * - 4
     - A pure-shift weight misweights e² by up to 2^±0.5 (about ±1.5 dB)
       against an error-rate margin of about 0.22 dB.
     - medium
     - Weight stored as a mantissa of four bits and a shift.
     - ``sova_bmu_*`` bit-exact branch metrics, ``make ber`` (0.99 to 1.02
       times the model's rate)
   * - 5
     - After a missed sync mark the flywheeled position feeds known training
       bits one bit off and teaches every context the wrong bits.
     - high
     - Training bits are used only after a found sync mark. On a flywheeled
       position target and context adaptation hold through the window.
     - ``stat_hold_l1`` (statistics unchanged through the window of a
       flywheeled position) and the engine's own testbench. Framing side:
       ``sync_miss_l1``
   * - 6
     - A one-bit cycle slip leaves rows misframed, half of them pass parity
       and leave with high reliability. A slip inside a frozen hold is not
       seen.
     - high
     - A slip makes the track unsynchronized at once, its segments erased
       and flagged until a resync mark realigns it.
     - ``slip_l1``, ``slip_old_resync_l1``; the hold case by
       ``slip_hold_speed`` and ``itr_slip``
   * - 7
     - Post-processor energies precomputed per flip mask ignore the signs of
       neighbouring flips (a tribit has energy 1.6 on +−+ and 9.28 on +++).
     - medium
     - Events are signed patterns, tested only where the decided bits match
       their signs.
     - ``ppp_single_tribit``, ``ppp_random*``, the model's own tests of both
       tribit cases, ``ppp_correct_l1`` (corrected codewords against the
       model, bit for bit)
   * - 8
     - Release paced by job readiness made a track's output position depend
       on its job phase, so at ratio 0.24 a good segment was erased.
     - medium
     - Decision j is released when the track writes step j + L.
     - ``sova_full`` and ``sova_mixed`` in the detector's own testbench
       (release at step j + L), ``skew60_l2``
   * - 9
     - The solver wrote p and λ up to 16 frames before the branch constants
       that depend on them.
     - medium
     - A context's parameters and both of its T_b are committed in one cycle.
     - Parameter-store checker in every test, ``sova_bmu_predict`` (commits
       under traffic), the statistics checker's whole-context write rule
   * - 10
     - A context reset needed 16 writes to a one-port memory, which made it
       depend on lane-mates.
     - medium
     - Update counts in flops, a count of zero reads as empty, the reset
       takes one cycle.
     - ``sova_bmu_ctxreset`` (store side, one cycle, lane-mates unchanged),
       ``stat_ctx_reset`` (counts cleared in one cycle), ``ctx_reset_l1`` and
       ``stat_ctx_reset_l1`` at the top level
   * - 11
     - A solver that takes one context per cycle needs about 16 multipliers
       and two dividers, about 33,000 cells.
     - high
     - One shared solver per lane at one context per frame. Budget 15,000.
     - ``make synth``: the engine is 22,483 cells per lane, so the line is
       missed (see :doc:`known_issues`)
   * - 12
     - The branch metrics need 32 predictor multiplies and 32 squares per
       cycle, estimated at 26,000 cells or more.
     - high
     - Budget line 26,000 with the widths fixed in the detector chapter.
     - ``make synth`` cell count per unit
   * - 13
     - A retiming buffer of exactly 4,096 bits stays in flops (about 9,900
       cells).
     - medium
     - The buffer is one register-file macro, requested explicitly from the
       RAM wrapper.
     - ``make synth`` macro list
   * - 14
     - The ACS ring with its metrics and best-state search was estimated at
       6,000 cells against 4,000.
     - medium
     - Budget line 6,000.
     - ``make synth`` cell count per unit
   * - 15
     - A resync mark written before a cycle slip arrives after the slip report
       (the detector delays decisions by about 105 steps), realigns the track,
       and the shifted codewords after the slip leave unerased.
     - high
     - The slip rides as the SLIP flag on its sample through the detector.
       Framing is unsynchronized from the flagged decision and accepts only a
       resync mark that lies wholly after it.
     - ``slip_old_resync_l1``
   * - 16
     - A track whose preamble end is falsely early flywheels ahead of the
       others, becomes the leader, and every other track's good segments are
       timed out.
     - high
     - The skew limit is measured only from tracks whose position comes from
       a found mark. A flywheeled track can be timed out but never times out
       another.
     - ``flywheel_leader_l1``
   * - 17
     - The slip test of a frozen loop counted the drift that the frequency
       register predicts, which the NCO already applies. It misses a real
       slip after a speed change and reports a false one at a large offset.
     - medium
     - During a hold the slip test counts the hold length times a programmed
       bound on the frequency error, and asks for a resync mark once that
       reaches half a bit.
     - ``slip_hold_speed`` (0.1% off, 600-bit hold, slip reported) and
       ``slip_hold_offset`` (correct 1% offset, 60-bit hold, none); ``itr_slip``
   * - 18
     - The post-processor's event metric used −2·Σâv, half the correlation
       term for ±1 bits whose flips change a bit by 2, so it flips correct
       bits in favour of long events.
     - medium
     - The metric is −4A·Σâv minus the energy of the A-scaled target
       response to the ±2 bit changes.
     - ``ppp_single_tribit`` (energies 160 and 928), the model's tests of a
       single error, ``ppp_correct_l1``
   * - 19
     - A VGA code far too high clips every preamble peak, which freezes the
       gain loop, and a code far too low looks like a dropout. The track
       never acquires.
     - medium
     - A non-adaptive range search before acquisition steps the VGA code in
       fixed steps while the preamble tone is clipped or weak. Adaptive
       updates stay frozen on flags.
     - ``vga_range_high``, ``vga_range_low``, ``agc_lane_search_*``
   * - 20
     - A post-processor that corrects only events of positive metric never
       corrects an error of a matched detector, because the detector already
       chose the path with the better metric. In ``ppp_correct_l1`` the kept
       events of 22 failing codewords scored −29 to +1.
     - high
     - THRESH is a cost: a failing codeword is corrected when its kept event
       scores above −THRESH.
     - ``ppp_correct_l1``, the model's threshold test
   * - 21
     - The reset Euclidean weight of 1 saturates every branch metric whose
       error is 64 or more in magnitude, so large errors lose their order.
     - medium
     - DET_CFG resets to a weight of 1/4 and a Δ shift of 0.
     - ``isolation_l1`` and every top-level test's branch-metric comparison
   * - 22
     - After the VGA range search has moved the code, the tone is found many
       blocks after it began, and the preamble-end mark falls inside the sync
       mark, so no track finds its sync mark.
     - high
     - A qualifier that saw the VGA code move puts the mark on the first
       interpolant after its zero-phase step.
     - ``vga_range_low``, ``itr_acq_2``
   * - 23
     - Tracking gains taken from a stand-in detector with a Mueller-Muller
       slope nine times flatter than the lane's made the timing loop ring at
       the handover, and no row was sent at 50 and 80 Mb/s.
     - high
     - The timing chapter derives the tracking gains from the lane's own
       slope for the target.
     - ``lock_20``, ``lock_50``, ``ramp_short``, ``ramp_full``
   * - 24
     - At 80 Mb/s the hand-over from data-aided acquisition to
       decision-directed tracking fell inside the preamble, where the
       decision-directed error on the tone is not centred on the data-aided
       point, so the strobes and the frequency walked and 9 of 32 tracks of
       ``lock_default_80`` locked late.
     - high
     - The data-aided loop runs until the tone ends, with a fine gear inside
       it, and tracking takes over from the word that carries FLAG_PRE, with
       no step in phase or period.
     - ``itr_acq_*``, ``lock_20``, ``lock_50``, ``lock_80``,
       ``lock_default_80`` at three seeds (``make lock``)
   * - 25
     - FLAG_PRE was counted from the tone's start, so it came 17 to 32 bits
       before the preamble's end, earlier after a VGA step and late after a
       dropout over the preamble's start, and a sync flywheel counted from
       it landed early by that amount.
     - high
     - The mark is placed from the tone's end and the pattern's position, on
       bit 4 of the sync mark, and framing restarts its count there.
     - ``itr_acq_2``, ``itr_acq_nodata``, ``flywheel_pre_50`` and ``flywheel_wide_20`` (clean, VGA
       step in the search and in acquisition, dropout over the preamble's
       start)
   * - 26
     - With the qualifier on, a sync window of LEN_S counted from arming
       closed before FLAG_PRE, so a missed mark flywheeled from the wrong
       point.
     - high
     - While QUAL_EN is set the sync window waits for FLAG_PRE.
     - ``flywheel_pre_50`` at three seeds
   * - 27
     - The sync mark's effect on the last preamble samples moved the
       data-aided gain by about 5 to 7% just at the hand-over.
     - medium
     - Each data-aided gain error waits three interpolants and is dropped
       when the tone ends within them.
     - ``lock_50``, ``gain_p6``, ``gain_m6`` at three seeds
   * - 28
     - A track 6 dB off needs a fine gain on the window edge of 2.0, so the
       VGA stepped in mid-acquisition and its 96-frame hold froze the loops
       for about 60 bits.
     - medium
     - The fine-gain window is 0.625 to 2.5, and in acquisition the hold
       after a VGA step is the AFE latency plus four frames.
     - ``gain_p6``, ``gain_m6``, ``agc_lane_1``
   * - 29
     - The fine-gain multiply sat behind a one-hot slot select that fans
       out to every per-track field, and missed 3.0 ns by 179 ps with an
       ideal clock.
     - medium
     - The next word's slot is known a cycle ahead, so its gain is selected
       then and registered.
     - ``make synth``, ``agc_loop_*``
   * - 30
     - A context reset and every context not yet solved carried ADD = 0,
       while a solved context carries 16·ln(16σ²), about 90 to 110 units,
       so the metrics favoured unsolved contexts by about three nats.
     - medium
     - Euclidean-equivalent contexts carry ADD_E, the term that the
       Euclidean weight stands for in the same units.
     - ``stat_*`` of the engine's testbench, ``sova_bmu_ctxreset``,
       ``stat_ctx_reset_l1``
   * - 31
     - A DET_COMMIT that reached the store between a target refresh's read
       and its write was overwritten by the refresh and lost.
     - high
     - The refresh reads the store again in its write phase. It moves the
       T_b held then when the taps are unchanged, and writes the stored
       values back when a commit changed them, so the later write wins.
     - ``stat_commit_race``, ``stat_race_l1``
   * - 32
     - The shared solver kept a deep pipeline of six multipliers and missed
       its budget line of 15,000 cells by about 7,500.
     - medium
     - One multiplier, used by each track in a turn of seven frames in its
       own slot, so each track is solved every 112 cycles.
     - ``make synth``, the solver-turn checker and ``stat_solve`` proof
   * - 33
     - The post-processor corrected codewords that carried ERASE or FREEZE,
       whose y and decisions it cannot trust.
     - high
     - A codeword with either flag on any of its 64 decisions is never
       corrected, and a failing one leaves as uncorrected.
     - ``ppp_erase``, ``ppp_erase_l1``, the post-processor checker
   * - 34
     - A write stream whose TLAST did not fall on the sector's last byte was
       neither flagged nor counted.
     - medium
     - The formatter raises UNDERRUN once when the sector's last payload bit
       does not come from the TLAST byte, and the sector keeps its length.
     - ``wfmt_tlast_missing``, ``write_tlast_l1``
   * - 35
     - A late drop and a discard of different tracks in one cycle shared one
       event track field, so one event could be merged or counted on the
       wrong track.
     - medium
     - LATE_DROP and OVERFLOW wait in per-track queues and leave in the
       track's own turn.
     - ``late_drop_l1``, ``overflow_lead_l1``, the scheduler checker's queue
       assertions
   * - 36
     - A track that left its sector and joined again while one of its
       segments was being sent under backpressure took its new row base at
       once, so beat 0 carried row 0 and beats 1 to 4 row 4095. Found by the
       scheduler proof, not seen in simulation.
     - high
     - The row is taken when beat 0 is issued, and a joining track takes its
       new base only with an empty ring and no segment in the row being sent.
     - ``out_sched`` proof (``a_write_user``, ``a_base_steady``), the
       scheduler checker's ``a_user_constant`` and ``a_base_steady``
   * - 37
     - The error-rate plant lost the signal of about one sample in 750,
       because the channel model's readback loop stopped at the first
       transition past its window, and every newer transition behind it
       was left out. The residuals became heavy-tailed, and the
       data-dependent detector, which trusts quiet contexts most, lost to the
       Euclidean one, in the model and in the design alike.
     - high
     - The loop skips a transition past the window and sums the rest. The
       plant is calibrated by ``make ber-cal``, not set by hand.
     - A rendering of the channel in Python with the testbench's own random
       sequence (found the fault), ``make ber-cal``, ``make ber``
   * - 38
     - After a commit waits a frame behind an engine write of the same
       track, the store acknowledges it up to 9 cycles after the request,
       and the checker's bound of 5 fired.
     - low
     - The chapter gives the bound of 9 cycles and the checker follows it.
     - ``stat_race_l1``
   * - 39
     - A tap of 1.16 at a scaling of δ = −1 clipped its scaled numerator at
       8,191, so the solver wrote P1 = 64 for a tap that fits its 8 bits.
     - medium
     - A solve whose scaled numerator clips is singular and keeps the old
       parameters.
     - ``stat_clip_mild``, ``stat_clip``
   * - 40
     - With a hold uncertainty of 50 ps the clock-tree step inserted 27,642
       hold buffers and stopped at its limit. A macro halo of 2 µm left
       1,081 router violations at facing register-file pins.
     - high
     - A hold margin of an early derate of 0.95 on clock and data with
       10 ps of hold uncertainty (:doc:`flow`, Hold margin), and a macro
       halo of 5 µm in the layout configuration.
     - ``make pnr``
   * - 41
     - In the full build the solver's turn counter selected the kind of a
       starting job for the store's write port, and through the store's next
       entry it reached the register read-back, missing 3.0 ns by 189.7 ps
       with an ideal clock in all eight lanes.
     - medium
     - The write port decodes the running job's registered kind. A store
       write comes only from a running job, so the writes keep their values
       and cycles.
     - ``make synth``, the engine's unit tests, ``stat_learn_k10_l1``
   * - 42
     - With QUAL_EN set, a track whose tone never comes stayed in its search
       without an event until it was armed again, so software could not
       tell a missing preamble from a late one.
     - medium
     - PRE_SEARCH gives the tone search a window. Each window that closes
       without a tone raises SYNC_MISS and sets TRK_STATUS.TONE_MISS, and
       the track sends nothing while the rows leave without it.
     - ``tone_search_l1``
   * - 43
     - At one lane, an access to blocks 1 to 7 reached the shared control's
       lane vectors past their end, which gave x in simulation and any value
       in the netlist.
     - medium
     - Blocks 1 to 7 of a one-lane build are refused like blocks 9 to 15,
       in cycle S + 2, and no lane sees the transfer. A refused read returns
       zero.
     - ``lane_range_l1``, the refusals of ``regs_l1`` and ``regs_default``
   * - 44
     - The chapter did not say in which cycle a W1C meets its event, nor
       whether an event that reaches its counter in the turn of a COUNT
       clear is counted, and no test aimed a write at that cycle.
     - low
     - A W1C acts at the edge that ends S + 1, and an event raised in that
       cycle wins. An event that reaches the counter in the clearing turn
       counts after the clear.
     - ``reg_race_l1``
   * - 45
     - A track that started a new sector while old segments were still in
       its ring kept its old row base until the ring was empty, so a
       new-sector segment that arrived first was judged late and dropped.
     - high
     - The old segments leave first with their own rows, and the new
       sector's segments are placed by their own base.
     - ``deskew_epoch_l1``
   * - 46
     - The cubic Lagrange interpolator is flat only near DC. At the 80 Mb/s
       preamble tone (0.24 cycles per sample) its gain falls from 1.0 at
       μ = 0 to 0.90 at μ = 0.5, so the tone's amplitude swings 10% as the
       phase drifts and the gain part of the lock rule failed on 6 of 96
       tracks.
     - high
     - A cubic Farrow interpolator over six taps whose sub-filters are a
       minimax design over 0 to 0.3 cycles per sample, written in d = μ − ½.
       Its gain changes by at most 1.0% over μ anywhere in that band.
     - ``itr_ratios`` with its gain sweep against the chapter's table,
       ``make lock`` (32 tracks at 20, 50 and 80 Mb/s, three seeds)
   * - 47
     - With the flat interpolator, 80 Mb/s tones still ripple about ±2.6%
       with μ, from the alias of the tone's third harmonic, and at the
       coarse gain the gain loop followed that ripple (±3.8%), so 1 to 9 of
       108 tracks locked late.
     - high
     - The fine gear divides the data-aided gain error by four, rounded half
       to even.
     - ``make lock``, ``lock_default_80`` at three seeds
   * - 48
     - ``ppp_erase_l1_s2`` sent no row for track 3. Its 32-bit sync mark came
       with five wrong decisions at a raw error rate near 5%, against a
       tolerance of 2, and with no sync window the track searched forever.
     - low
     - The framing chapter states what a mark needs to be found and what a
       wider tolerance costs in false matches. The test sets the sync window,
       so a missed mark flywheels onto its position.
     - ``ppp_erase_l1`` at three seeds
   * - 49
     - The LMS test's 5% drift limit compared each 256-bit window with the
       first one, so the scatter of the windows (about 1.5% rms) failed two
       seeds without any drift.
     - low
     - The equalizer chapter derives the limit from the lock rule and checks
       each window against the ideal decision values.
     - ``lms_converge``, ``_s2``
   * - 50
     - The solver's 8-bit reciprocal and its truncated 13-bit covariances put
       ADD up to 12 units below the float solve and the weight up to 1.8
       times too high at prediction gains of 55 to 120.
     - medium
     - 16-bit operands, rounded covariances and one Newton-Raphson step on
       the shared multiplier. ADD is within 1 unit below a prediction gain of
       32 and within 1 + g/16 everywhere.
     - ``stat_clip``, the statistics unit tests bit for bit against the
       chapter's integer solve, ``solve_sweep.py``
   * - 51
     - A context whose noise is strongly predictable clipped its scaled
       numerator and kept stale parameters as singular, exactly where
       prediction gains most.
     - medium
     - Each numerator takes the least exponent of 0 to 4 at which it fits,
       so such a context gets its nearest taps. Singular remains a guard.
     - ``stat_ctx_reset_l1_s2``, the statistics unit tests
   * - 52
     - Nothing asserted that a store write comes only from a running job of
       the solver, on which its shared write port relies.
     - low
     - A checker assertion and a proof task state it.
     - ``make formal`` (``stat_solve`` write task), every top-level test
   * - 53
     - The first epoch rule let a track that restarts behind a backlog take
       the next row as its base, so it lagged the leader by about 150 bits
       and its second row was timed out and dropped.
     - high
     - A new sector's base lines the track up with the leader and is never
       below the next row.
     - ``deskew_epoch_l1`` (phase 1)
   * - 54
     - The layout closed on one tree by chance and left 108 router
       violations on the next. The register files' pins sat on the router's
       M3 and M5 tracks beside the macros' blockages and supply pins.
     - high
     - Macros in mirrored columns with their pins facing the cells, placed
       so no M3 or M5 track crosses a pin strip, a power grid with no strap
       near a pin, and four 64x64 register files for the moments memory.
     - ``make pnr``, ``make eqcheck``
   * - 55
     - The deskew change's leader tree and base write, and the interpolator's
       restart into its position adder, missed 3.0 ns by 202 ps and 79 ps
       with an ideal clock in the full build.
     - medium
     - The leader tree compares two lanes a stage, the base is written a
       cycle after its take, the slot's pending phase commands are selected
       in stage 0, and the NCO sums its candidate positions before it
       selects one.
     - ``make synth``
   * - 56
     - Coverage counted the one-lane build only, 133 of 167 cover bins were
       hit, and a missed bin did not fail the target.
     - low
     - ``make coverage`` runs every build, the random test walks every rate
       bin with and without the loops, six tests saturate every counter, and
       a missed bin that the plan does not exclude fails the target.
     - ``make coverage``
   * - 57
     - The LMS test read the two pair taps in two transfers while the LMS
       ran, so a step between them could carry into one tap only and the
       constrained difference looked off by one.
     - low
     - The test stops the LMS before it reads the taps.
     - ``lms_converge``, ``lms_converge_s2``
   * - 58
     - A track read three sectors of one row behind a backlog at 80 Mb/s with
       TREADY high one cycle in forty. At its third join its first sector's
       row still waited, so the old count took both earlier sectors. The
       middle sector's row was judged against the first sector's base and
       dropped as late, with LATE_DROP, and the third sector's row went out
       in its place.
     - high
     - A second count per track holds the middle sector's segments. The
       middle sector takes its own base once the old segments have left, its
       count becomes the old count when that base is written, and the newest
       sector's base stays due.
     - ``deskew_third_l1`` and its seeds; the checker's sector counts; the
       scheduler proof's ``a_mid_due`` and ``c_middle_base``
   * - 59
     - The tape runs in reverse. The bursts arrive as B5 A5 D4 C4, the
       5-5-4-4 match names B as A, and at d = 50 µm the two position samples
       read 0.476 and 0.526 instead of 0.500, 11 to 12 µm off. The speed
       sample is 5% long, and the LPOS word comes bit-reversed with its sync
       last, so it is never found.
     - high
     - Each head has a direction bit. In reverse the head names the bursts
       from D C B A, numbers the stripes from the far end and negates the
       stripe times, and the word framer matches the reversed sync.
     - ``srv_f1_l1`` to ``srv_r12_l1`` (both directions at 1, 4 and 12 m/s,
       records against the pattern and the model), ``srv_lpos_f_l1`` and
       ``srv_lpos_r_l1`` (words against the written words)
   * - 60
     - A change of the smoothing length D moves the time base. D stepping
       from 2 to 1 at 4 m/s moves later pulses one sample early, which moves
       r₁ by about 114 nm of position in a frame that passes every check. A
       D fixed for 1 m/s leaves 1.4 to 1.6 samples of pulse-time noise at
       12 m/s.
     - medium
     - The head picks D from its tracked pitch with hysteresis, changes it
       only between bursts, and corrects every pulse time by the moving
       sum's delay of (2^D − 1)/2 samples.
     - ``srv_ramp_l1`` (every change of D in both directions, D against the
       pitch, records against the model), ``srv_ramp_full_l1`` (slow)
   * - 61
     - SEARCH never acquires below two thirds of the register's speed. With
       the pitch register at 104 samples and the tape at 2.5 m/s every
       in-burst interval (158 to 167 samples) exceeds 1.5 × 104, so each
       stripe closes a burst of one and the estimate never learns.
     - medium
     - In SEARCH the pitch is the smallest of the last eight stripe
       intervals, which is always an in-burst one, and the register is only
       the first guess.
     - ``srv_acquire_1_l1``, ``srv_acquire_12_l1`` (register a quarter and
       four times the true pitch)
   * - 62
     - One eight-record FIFO shared by the heads breaks head isolation. At
       12 m/s with TREADY low for 50 µs, head 0's third record is dropped
       with four heads on and kept with one.
     - medium
     - Each head owns two of the eight entries and drops only on its own
       occupancy, and the FIFO drains round-robin.
     - ``srv_isolation_l1`` (head 0's records identical with the other heads
       on, noisy or off, under a stall), ``srv_overflow_l1`` (exact drops per
       head)
   * - 63
     - r₂ measured from C to the next frame's A. A dropout of one A burst
       spoils the previous frame's r₂, which either discards a valid r₁ and
       LPOS bit or forms r₂ against a flywheeled time (0.48 µm of error sent
       as good), and every record waits 100 µm of tape.
     - medium
     - r₂ is C to D over B to D, so each frame closes at its own D burst, and
       each position sample has its own valid bit.
     - ``srv_dropout_f_l1``, ``srv_dropout_r_l1`` (one burst of each kind
       and single stripes, flags and values of the frames on both sides)
   * - 64
     - In LOCK a stripe's second pulse had to come within half the tracked
       pitch of its first. The pulses of a 2.1 µm stripe are 0.42 pitch
       apart, and SEARCH leaves P 9% to 13% low (the smallest of eight
       jittered intervals), so the first frames after LOCK lost stripes and
       came bad, and a bad frame does not correct P. At 12 m/s in reverse
       the first one or two records of a head were bad.
     - medium
     - The LOCK pairing limit is three quarters of the tracked pitch.
     - ``srv_backpressure_l1``, ``srv_lpos_r_l1``, ``srv_alone_h3_l1``,
       ``srv_realign_l1`` (first record good and in LOCK)
   * - 65
     - With the last record held per head, SRV_LAST_LO and SRV_LAST_HI read
       one after the other can straddle a new record. At 12 m/s a head
       makes a record every 17 µs, and a read pair that waits behind other
       APB traffic returns the low half of one record and the high half of
       the next.
     - low
     - One last record for the block. A SRV_LAST_LO read keeps bits 63:32 of
       the same record for SRV_LAST_HI, which returns them until the next
       SRV_LAST_LO read.
     - ``srv_last_l1`` (LO and HI pairs while records keep arriving, both 0
       before the first record)
   * - 66
     - A format register written through one head while the heads are meant
       to share one format leaves them on different thresholds, loss counts
       or sync patterns, with no status to show it.
     - low
     - The format registers are held once and every head's address reaches
       them. PES_K and PES_R0 stay per head, because each reader has its own
       offset and gain.
     - ``srv_scope_l1`` (a Block write through one head reaches every head,
       a Head write changes only its head), ``srv_regs_l1``
   * - 67
     - One counter per kind counts the events of four heads. If two heads
       could raise one kind in a cycle, a step of one would lose an event.
     - low
     - Frames close, words are found and records are made one head at a
       time, so at most one event of a kind comes in a cycle, and the
       register checker asserts it.
     - ``srv_counts_l1`` (counts against the model's sum over the heads, a
       clear that meets an event), ``srv_overflow_l1``
   * - 68
     - At the tests' SNR noise erases about 5% of the LPOS bits of good
       frames. With a sync pattern that allowed no erased bit, a word was
       lost in 120 (forward run of 30 words per head).
     - medium
     - A sync pattern may hold one erased bit. An erased bit of a good frame
       keeps the sign of L, which is wrong far less often than it is erased.
     - ``servo_frame_sync`` (one and two erased sync bits, a bad frame's 0
       in the pattern), ``srv_lpos_f_l1``, ``srv_acc_lpos_f_l1``,
       ``srv_acc_lpos_r_l1``
