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
``make coverage``                   Not provided. The top-level testbench takes longer than
                                    an hour to compile in Verilator on this testbench's
                                    size, so line and branch coverage are not measured.
``make pnr``                        Not provided, so the routed layout, its equivalence
                                    check and the gate-level reset test are not run.
=================================== ==========================================================

Targets
-------

=============================================== ==============================================
Target                                          Status
=============================================== ==============================================
At most 30,000 standard cells per track         CELLS_STATUS
Every path at 3.0 ns at the slow corner         SLACK_STATUS
Error rate at most 1.3 times the float model's  Met in ``make ber`` (0.97 to 1.00 times on the
                                                four tracks, 506,592 bits each), measured
                                                before the last fixes of the statistics
                                                engine and not repeated since. At that plant
                                                the Euclidean mode reads about 1.0e-3 against
                                                1.5e-3, so the contexts show no gain there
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

Each test below is tagged ``@known`` in its list, runs in ``make test`` and
does not fail the suite.

======================= =========================================================
Test                    Reason
======================= =========================================================
KNOWN_TABLE
======================= =========================================================

Budget lines
------------

UNIT_BUDGET

Fault table
-----------

FAULT_TABLE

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
* STATISTICS_WEAKNESSES
* Every loop and statistics test uses one seed. The loop tests' drift limits
  (0.05 bit and 5%) and the gain loop shifts (10 and 12) are the tests' own
  choices, not the specification's.
* No loop, statistics, post-processor or write-formatter test has run in
  Verilator, because the top-level testbench did not finish compiling within
  an hour. Their unit testbenches run in both simulators.
