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
At most 30,000 standard cells per track         Met in ``make synth`` (27,174)
Every path at 3.0 ns at the slow corner         Met in ``make synth``: +159.0 ps by
                                                synthesis' layout estimate and +11.4 ps
                                                with an ideal clock and fan-out wires
Layout of one lane with its shared control      Met in ``make pnr``: every net routed, no
                                                router violation, setup +698.0 ps (slow)
                                                and +1,669.3 ps (fast), hold +37.0 ps and
                                                +7.9 ps, core 38,519.2 µm², utilization
                                                57.6%. The routed netlist equals the RTL
                                                (``make eqcheck``)
Error rate at most 1.3 times the float model's  Met in ``make ber``: 1.00 to 1.04 times on the
                                                four tracks, 506,592 bits each, at the jitter
                                                of 0.12 bit that ``make ber-cal`` found
Data-dependent rate below the Euclidean rate    Met in ``make ber``: the Euclidean rate over
                                                the data-dependent rate is 5.32 to 6.37 per
                                                track in the design (5.79 pooled) and 5.86
                                                pooled in the model
Reliability error rate falling with the value   Met in ``make ber`` over values 9 to 15. Values
                                                0 to 8 hold too few bits to judge
Gain, phase and frequency lock within 150 bits  Met at 20, 50 and 80 Mb/s on one lane at three
                                                seeds (worst bits 106, 118 and 121), and in
                                                the gain tests at ±6 dB. Missed in the 32-track
                                                runs at 80 Mb/s (``lock_default_80``), where 6
                                                of 96 tracks lock late, the worst at bit 263
                                                (``make lock``)
All 32 tracks at 80 Mb/s, 20% backpressure      Met in the ``throughput`` test, see the README
Line and branch coverage at least 90%           Met in ``make coverage`` (98.2% of lines and
                                                97.9% of branches, one-lane build)
=============================================== ==============================================

Lock at 80 Mb/s is now missed only in the 32-track runs, on the gain part of
the lock rule. At 80 Mb/s the preamble tone lies at 0.24 cycles per sample,
where the cubic interpolator's gain swings between 0.90 and 1.0 about every
25 bits as the phase drifts at ±1%, and that ripple uses most of the rule's
5% margin. Each miss is one 16-bit window at 5.0 to 5.4% gain error. This is
the third design of the acquisition. The second moved the hand-over to the
preamble's end, which fixed every one-lane case and the ±6 dB gain tests. A
larger acquisition shift (ACQ_SHIFT 11) brought the 32-track worst to bit 197
but broke ``gain_m6``, so it was not kept.

Failing tests
-------------

Each test below is tagged ``@known`` in its list and runs in ``make test``
or, where it is also tagged ``@slow``, in ``make test-all``. None fails the
suite.

=============================== ======================================================
Test                            Reason
=============================== ======================================================
``lock_default_80``, ``_s2``,   Lock by bit 150 missed on 3, 1 and 2 of 32 tracks,
``_s3``                         see Targets
``ramp_full_s3``                Two SLIP events on track 0 near bit 77,614 of 77,696,
                                on the postamble tone at 80 Mb/s. The rows are intact
                                and the model predicts the same slips. Which slip test
                                fires was not found
``lms_converge_s2``, ``_s3``    The amplitude at the equalizer output drifts 5.6% and
                                6.8% against the tests' 5% limit. The timing is within
                                its limit
``stat_clip``                   At prediction gains of 55 to 120, ADD comes out up to
                                12 below the float value and the weight up to 1.8
                                times too high. The design follows the chapter's
                                integer solve exactly, so the error is the chapter's
                                8-bit reciprocal, which here costs about twice the
                                g·2^−8 that the chapter states
``stat_ctx_reset_l1_s2``        The model does not know the rule that a solve whose
                                scaled numerator clips is singular. At cycle 5,343
                                track 2 raises SINGULAR for context 0, where the
                                model's float solve writes a tap of 74/64
``ppp_erase_l1_s2``             Track 3 never finds its preamble tone at this seed
                                (10 codes of noise and asperities), so framing stays
                                in its search, the track sends no row and the output
                                is incomplete at cycle 10,479. The cause was not found
=============================== ======================================================

Budget lines
------------

``make synth`` compares each unit with its line in ``syn/budget.tsv``. These
lines are missed, and the per-track target is met all the same.

================================== ========== ========== ======================================
Line                               Cells      Line       Reason
================================== ========== ========== ======================================
Branch metrics and parameter store 27,587     26,000     Two attempts. Most of it is the 32
                                                         filter products (about 5,500), the 32
                                                         weight products (about 4,100), the
                                                         shifters (about 2,400) and the
                                                         store's 832 bits of flops per track
ACS ring                           6,754      6,000      Two attempts. The path-metric ring
                                                         of 1,024 flops and the 16 ACS units
                                                         remain
================================== ========== ========== ======================================

Fault table
-----------

``dv/mutants/mutants.tsv`` holds 65 rows: 44 killed and run in
``make mutants``, 20 proved equivalent (``dv/mutants/equiv.py``) and M009
waived, because the fault makes a loop run about 2^31 passes per clock edge,
so no simulation reaches its cycle watchdog, and a wall-clock time-out is no
kill. None survives. The equivalence proofs run outside CI. M013 and M041
are proved at four tracks per lane only.

Weaknesses
----------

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
* The zero-gain start comes out 2 to 14% high on the test channel, because the
  folded third harmonic of the 1100 pattern adds to the samples. The gain loop
  removes it during acquisition.
* The tracking gains of the timing loop rest on the Mueller-Muller slope of
  one target, computed from an ideal-equalization formula and not measured on
  the lane. Other targets need other gains.
* The window slip test uses back-to-back windows, so a correction split
  across two windows can be missed. The hold test counts only error words that
  arrive frozen, so no drift is counted while the detector sends no words.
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
  the earlier.
* Statistics engine. The store resets to zero, so software must write
  CTX_RESET before CTX_EN. T_b is formed from the rounded taps. After a
  target commit the means hold residuals against the old target for about
  2^K updates of each context. A context whose mean is near ±127 with a
  variance below about 1 has covariances that are mostly rounding. Each
  track is solved once every 112 cycles, so a context's parameters lag its
  statistics by up to 28 frames and 24 cycles. A pending update that lands
  in phases 0 to 7 of its track's solve is dropped, and that context waits
  for its next update. A context whose noise is strongly predictable (a tap
  above about 1 on a residual of larger scale) clips its scaled numerator and
  keeps its last parameters, and the error-rate cost of that rule is not
  measured. The solve bound is asserted in simulation, and the proof covers
  the turn counter only, at two frames per turn and a depth of 72
  (``make formal``). No assertion states that a store write comes only from
  a running job, on which the solver's write port relies.
* ``stat_singular_l1`` checks the singular path and the kept values only,
  because every job of its run is singular.
* Acquisition. FLAG_PRE comes 4 bits late for a sync mark whose first four
  bits are 1100. A dropout inside the preamble whose first samples arrive
  unflagged can end acquisition early and put FLAG_PRE inside the preamble.
  With QUAL_EN on and no tone found, framing stays in its search (no
  SYNC_MISS) until the track is armed again. The frequency estimate from the
  tone's phase drift was not built, because the data-aided loop with its
  gear met the one-lane lock targets without it. The lock rule's gain check
  over the sync mark is an estimate from the total gain, because the mark
  has no preamble samples.
* The loop tests' drift limits (0.05 bit and 5%) follow the lock rule of the
  timing chapter, because the requirements give no drift figure. The gain
  loop shifts (10 and 12) are the tests' own choices.
* A track that starts a new sector while segments of its old sector are still
  in its ring keeps its old row base until the ring is empty, so a
  new-sector segment that arrives before the last old one has left is judged
  against the old base and normally dropped as late. This needs the old
  segments to wait through the new sector's preamble and first codeword
  under backpressure. No test reaches it.
* The scheduler proof does not cover which track is sent, timed out or
  dropped in which row, nor discards. The segment buffer proof has no cover
  trace, because one needs about 260 cycles.
* Line and branch coverage is measured on the one-lane build only, so the
  generate branches of the other builds are not counted. The cover points
  not hit are listed in :doc:`verification`. The missed lines and branches
  have not been gone through to write tests for them.
* At one lane, three reads in the shared control (``rft_ctrl.v`` line 199,
  ``rft_out.v`` near lines 338 and 587) can index past the end of their
  vector, which gives x in simulation and any value in the netlist. The
  equivalence proof treats x as a free value there.
* The layout's equivalence proof runs with the checker's control rule off,
  because the synchronizer's second flop has no single-flop counterpart in
  the reference, so glitches on clocks and clears are not checked. The fast
  corner's library lacks the timing of XOR2x2 and XNOR2x2 from A to Y, so
  those arcs are not timed there. The gate-level test checks the ports only.
* The layout's hold slack at the fast corner is +7.9 ps (``make pnr``), so a
  small change to the netlist can turn it negative.
* The rule that places each macro's pins clear of the M3 and M5 tracks comes
  from four runs of ``make pnr`` on one tree (:doc:`flow`). It is a rule of
  this router's pin access on these register files, not of the PDK.
* Synthesis results move by tens of picoseconds with any change to the
  source text, so the ideal-clock margin of the full build is thin.
