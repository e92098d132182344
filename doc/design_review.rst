Design review
=============

The plan was reviewed before design work by reviewers who took no part in it
and had only the requirements and the plan. They worked concrete cases
through it and reported the faults they could show. A second reading of the
plan added the last five rows. Each row gives the failing case, its severity,
the fix now in the specification, and the test or run that covers it. "Not yet
covered" means that the unit the row depends on is not built in this release.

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
     - ``clip_l1`` (one clipped sample, bit erased); ``itr_ratios`` in the
       interpolator's own testbench. Adaptation checks not yet covered
   * - 2
     - Empty contexts start from zero at weight 2^−4, so after a 256-bit
       training burst their moments are 20 to 60% low.
     - high
     - Update count per context, first update at weight 1, effective
       k = min(k, ⌈log2(n+1)⌉), and a minimum count before a solve.
     - Not yet covered (statistics engine)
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
     - ``sova_bmu_*`` bit-exact branch metrics. ``make ber`` not yet run
   * - 5
     - After a missed sync mark the flywheeled position feeds known training
       bits one bit off and teaches every context the wrong bits.
     - high
     - Training bits are used only after a found sync mark. On a flywheeled
       position target and context adaptation hold through the window.
     - Not yet covered (statistics engine). Framing side: ``sync_miss_l1``
   * - 6
     - A one-bit cycle slip leaves rows misframed, half of them pass parity
       and leave with high reliability. A slip inside a frozen hold is not
       seen.
     - high
     - A slip makes the track unsynchronized at once, its segments erased
       and flagged until a resync mark realigns it.
     - ``slip_l1``, ``slip_old_resync_l1``. The hold case is not yet covered
       (timing loop)
   * - 7
     - Post-processor energies precomputed per flip mask ignore the signs of
       neighbouring flips (a tribit has energy 1.6 on +−+ and 9.28 on +++).
     - medium
     - Events are signed patterns, tested only where the decided bits match
       their signs.
     - Not yet covered (post-processor)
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
       under traffic)
   * - 10
     - A context reset needed 16 writes to a one-port memory, which made it
       depend on lane-mates.
     - medium
     - Update counts in flops, a count of zero reads as empty, the reset
       takes one cycle.
     - ``sova_bmu_ctxreset`` (store side, one cycle, lane-mates unchanged).
       Update counts not yet covered (statistics engine)
   * - 11
     - A solver that takes one context per cycle needs about 16 multipliers
       and two dividers, about 33,000 cells.
     - high
     - One shared solver per lane at one context per frame. Budget 15,000.
     - Not yet covered (statistics engine)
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
     - Not yet covered (timing loop). Rule in the timing recovery chapter
   * - 18
     - The post-processor's event metric used −2·Σâv, half the correlation
       term for ±1 bits whose flips change a bit by 2, so it flips correct
       bits in favour of long events.
     - medium
     - The metric is −4A·Σâv minus the energy of the A-scaled target
       response to the ±2 bit changes.
     - Not yet covered (post-processor). Rule in the design chapter
   * - 19
     - A VGA code far too high clips every preamble peak, which freezes the
       gain loop, and a code far too low looks like a dropout. The track
       never acquires.
     - medium
     - A non-adaptive range search before acquisition steps the VGA code in
       fixed steps while the preamble tone is clipped or weak. Adaptive
       updates stay frozen on flags.
     - Not yet covered (gain loop). Rule in the design chapter
