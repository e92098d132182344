Known issues
============

This list holds every feature that is not built yet, every target that is
missed or not yet measured, every test that fails, and every weakness we know
of. Each entry gives its reason. Work may land with these entries, but a
release has all its features and no known data corruption or hang.

Features not built
------------------

Every unit of the block is built. These flows are not provided yet.

=================================== ==========================================================
Item                                Reason and effect
=================================== ==========================================================
``make coverage``                   Not provided, so line and branch coverage are not
                                    measured. The top-level testbench takes 18 minutes to
                                    over an hour to compile in Verilator.
``make pnr``                        Not provided, so the routed layout, its equivalence
                                    check and the gate-level reset test are not run.
=================================== ==========================================================

Targets
-------

=============================================== ==============================================
Target                                          Status
=============================================== ==============================================
At most 30,000 standard cells per track         Met in ``make synth`` (29,040)
Every path at 3.0 ns at the slow corner         Met by synthesis' layout estimate (+85 ps), which
                                                is the target of ``make synth``. The timing with
                                                an ideal clock and fan-out wires misses by
                                                179.1 ps on the gain unit's fine-gain multiply,
                                                whose one-hot slot select fans out to every
                                                per-track field
Error rate at most 1.3 times the float model's  Met in ``make ber`` (1.02 to 1.04 times on the
                                                four tracks, 506,592 bits each). At that plant
                                                the Euclidean mode reads about 1.0e-3 against
                                                1.55e-3, so the contexts show no gain there
Gain, phase and frequency lock within 150 bits  Met at 20 and 50 Mb/s (worst bits 97 and 86),
                                                missed at 80 Mb/s (worst bit 237 in
                                                ``make lock``), after two attempts
All 32 tracks at 80 Mb/s, 20% backpressure      Met in the ``throughput`` test, see the README
=============================================== ==============================================

Lock misses the 150-bit target at 80 Mb/s because the acquisition loop leaves
a frequency error near the 0.1% limit and the hand-over to tracking inside
the preamble moves the period by about 0.1% and the timing by up to 0.07 bit.
The tracks lock by bit 60 to 110 and break the rule again near the hand-over.
A gear shift tried on the model brought every track to bit 140 or earlier,
but a nearly identical variant did not, so it was not built.

Failing tests
-------------

Each test below is tagged ``@known`` in its list and runs in ``make test``
(``lock_default_80``, also tagged ``@slow``, in ``make test-all``), and none
fails the suite.

========================== =========================================================
Test                       Reason
========================== =========================================================
``lock_80``                Lock by bit 150 missed on two of four tracks (worst bit
                           237), see Targets
``lock_default_80``        The lock test on all 32 tracks (``@slow``): 9 of 32
                           tracks lock late and one never, see Targets
``gain_p6``, ``gain_m6``   The gain locks on every track by bit 56 to 138, but one
                           track each breaks the timing loop's frequency rule
                           until bit 167 (p6) or 199 (m6). In p6 the zero-gain
                           start loaded a fine gain below 0.5, the VGA stepped and
                           its 96-frame hold froze acquisition for about 60 bits.
                           In m6 the needed fine gain sits on the window edge of
                           2.0, which has no hysteresis
========================== =========================================================

Budget lines
------------

``make synth`` compares each unit with its line in ``syn/budget.tsv``. These
lines are missed, and the per-track target is met all the same.

================================== ========== ========== ======================================
Line                               Cells      Line       Reason
================================== ========== ========== ======================================
Statistics engine                  22,483     15,000     Two attempts. The shared solver keeps
                                                         a deep pipeline with six multipliers
                                                         (about 13,000 cells). A solver that
                                                         holds each stage for a frame is the
                                                         next step
Branch metrics and parameter store 28,055     26,000     The store's write port from the engine
                                                         and its read-back add about 900 to a
                                                         line that was already over
ACS ring                           7,003      6,000      Over since the first synthesis
================================== ========== ========== ======================================

Fault table
-----------

``dv/mutants/mutants.tsv`` holds 33 rows. 42 were drawn in all: 30 in the
first draw across the units built then, and 12 in one later draw across the
new units (the statistics engine was left out because it was still changing).
Eight rows left because their line is gone after the units were rewritten, and
one (M043) because it does not build. Of the 33, 14 are killed and run in
``make mutants``, 8 are proved equivalent with eqy
(``dv/mutants/equiv.py``), one is waived and 10 survive. None of the 10 is
waived, so the table is over the rule of at most two waived survivors until
each gets a test or a proof.

=================== ===========================================================
Rows                Status and reason
=================== ===========================================================
M009                Waived: the fault makes a loop run about 2^31 passes per
                    clock edge, so no simulation reaches its cycle watchdog,
                    and a wall-clock time-out is no kill
M002, M006, M013,   Survive. A reset value that is overwritten or refreshed
M033, M035, M036,   before use. They look equivalent from reset, but eqy
M037                compares partitions from any state, so they need a proof
                    that starts from reset
M016                Survives. A state encoding moved to the unused code 3;
                    eqy's recode left partitions unproved
M030                Survives. The filter rounding of the asperity and dropout
                    detectors changes, but no test reaches a threshold edge
M041                Survives. A state register gains an upper bit that is
                    always zero, which eqy's induction cannot see
M038, M042          Proved equivalent at four tracks per lane only
=================== ===========================================================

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
* FLAG_PRE comes 17 to 32 bits before the preamble's end, or earlier after a
  VGA step, so a sync flywheel counted from it lands early by that amount. A
  dropout over the start of the preamble delays the detection without a VGA
  step and puts the mark after the preamble's end.
* The VGA law (16 codes per doubling) is an assumption of the gain chapter,
  which the testbench's AFE model follows. VGA_LATENCY must equal the AFE's
  latency plus about two frames, or the gain is off by a factor of two for a
  few frames while adaptation is held. The 96-frame hold after a VGA step
  comes from an estimate, not a measurement.
* The gain loop's tracking error skips words whose ideal value is 0, so such
  targets adapt more slowly. Targets whose taps sum past 127 clip at the
  equalizer's 8-bit output.
* The offset-DAC hysteresis tests are statistical. The firm guarantee is the
  front end checker's band rule.
* The LMS error is clamped to ±31 codes, which slows adaptation from a very
  distant start. A FIR_COEF write to one pair tap clears the other pair tap's
  fraction (specified). The LMS constraints are checked by assertions in
  simulation and have no formal proof.
* The post-processor's correlator ignores ERASE and FREEZE, so it can correct
  inside an erased codeword. A track disabled while codewords are held loses
  up to 68 decisions. GLB_PPP changes are defined only between sectors.
* A sync match that completes before FLAG_PRE still counts. No directed test
  covers the wider loss-of-sync window with M > 1.
* The row base of a track that joins mid-sector far beyond the skew limit
  shifts it by whole rows.
* The lane's event counters lag their events by up to four cycles, which
  relies on each unit raising a given code of a track at most once per frame.
  This is asserted in simulation only, and the output scheduler's events are
  not slot-locked.
* The write formatter samples its layout registers when it enters each field,
  so a change in mid-sector is not supported. TLAST on a sector's last byte is
  not checked.
* The statistics engine: unsolved contexts keep ADD = 0 while solved ones
  carry a positive offset, so the metrics favour unsolved contexts until all
  16 are solved. A DET_COMMIT between a refresh's store read and its write is
  lost. The store resets to zero, so software must write CTX_RESET before
  CTX_EN. T_b is formed from the rounded taps. After a target commit the
  means hold residuals against the old target for about 2^K updates of each
  context. A context whose mean is near ±127 with a variance below about 1 has
  covariances that are mostly rounding. No engine test puts FREEZE on a
  training or data word at the top level, and the engine's tests use lane 0
  only. ``stat_singular_l1`` checks the singular path and the kept values
  only, because every job of its run is singular. The solver's arithmetic is
  checked within the chapter's float tolerance, with no bit-exact reference.
  At the error-rate plant the contexts show no gain over the Euclidean
  metric, and the plant setting (0.052 bit of jitter) was interpolated from
  calibration runs that no make target reproduces.
* The gain error's ERR_MIN (AGC_LOOP) is a fixed value, not derived from the
  adapted target, so software must reprogram it when the target's small and
  large ideal values stop straddling the 16-code step. The 96-frame hold after
  a VGA step also applies during acquisition, and the fine-gain window (0.5 to
  2.0) has no hysteresis.
* The stream checker cannot see the skew limit, so it accepts any row-0
  segment as a new sector with a new row base. When no lower-numbered track
  sends in a late track's first row, the stream cannot show whether that
  segment joined the current row or started the next one, and the checks take
  the earlier.
* Every loop and statistics test uses one seed. The loop tests' drift limits
  (0.05 bit and 5%) follow the lock rule of the timing chapter, because the
  requirements give no drift figure, and the margin is narrow (3.6% measured
  in ``lms_converge``). The gain loop shifts (10 and 12) are the tests' own
  choices.
* No top-level loop, statistics, post-processor or write-formatter test has
  run in Verilator, because under load the top-level testbench did not finish
  compiling within an hour (``basic_l1`` built in about 18 minutes once and
  passed). Their unit testbenches run in both simulators.
