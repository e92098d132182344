Known issues
============

This list holds every feature that is not built yet, every target that is
missed or not yet measured, every test that fails, and every weakness we know
of. Each entry gives its reason. Work may land with these entries, but a
release has all its features and no known data corruption or hang.

Features not built
------------------

=================================== ==========================================================
Item                                Reason and effect
=================================== ==========================================================
Preamble qualifier                  Later work. Framing searches the sync mark from arming
                                    (ENABLE or SECTOR_ARM) and flywheels a missed mark from
                                    the end of the sync window instead of the preamble end.
Tentative detector                  Later work. Nothing needs its decisions until the loops
                                    exist.
Timing loop                         Later work (Mueller-Muller detector, second-order loop,
                                    zero-phase start, window slip test). The strobes follow
                                    TRK_BIT_PERIOD, TRK_START_PHASE and TRK_PHASE_STEP only,
                                    so tape-speed wander is not tracked. ITR_LOOP and
                                    ITR_SLIP read as zero.
Gain loop and VGA range search      Later work. The fine gain and the VGA code come from
                                    AGC_CFG. AGC_LOOP reads as zero.
LMS equalizer adaptation            Later work. The coefficients come from FIR_COEF. EQ_CFG
                                    reads as zero.
Statistics engine                   Later work (target adaptation, context statistics,
                                    solver, update counts). The parameter store is loaded
                                    over the register port, and CTX_RESET loads
                                    Euclidean-equivalent parameters. STAT_CFG reads as zero.
Parity post-processor               Later work. Segments carry parity status 0 or 1 and are
                                    never corrected. GLB_PPP_* read as zero.
Write formatter                     Later work. ``wr_tready`` is held low and the writer bus
                                    is idle. WR_CFG and WR_PERIOD read as zero.
Coverage, ``make pnr``, ``make ber`` Not provided yet, so line and branch coverage, the
                                    routed layout with its equivalence check and the error
                                    rate target are not measured.
=================================== ==========================================================

Targets
-------

=============================================== ==============================================
Target                                          Status
=============================================== ==============================================
At most 30,000 standard cells per track         Met in ``make synth``, see the README
Error rate at most 1.3 times the float model's  Not measured: ``make ber`` does not exist yet
Gain, phase and frequency lock within 150 bits  Not measured: the loops are not built
All 32 tracks at 80 Mb/s, 20% backpressure      Measured by the ``throughput`` test, see the
                                                README
=============================================== ==============================================

Failing tests
-------------

None at the time of writing beyond those tagged ``@known`` in
``dv/tests/tests.txt``, which are listed here.

Fault table
-----------

``dv/mutants/mutants.tsv`` holds 30 drawn faults (32 drawn, two did not
build and left the table). The 14 rows whose named test kills them run in
``make mutants`` and so in CI. The other 16 fall short of the rule of at most
two waived survivors. The rows below survive every test they were
run against (their own unit's tests and 16 top-level tests) and are kept out
of CI until each gets a new test or an equivalence proof. None is waived.

=============== =============================================================
Rows            What the faulted line is
=============== =============================================================
M002, M006,     Reset value of a data or slot register that is overwritten
M011, M012,     before it is used
M013
M004            Default read data of an address that no register decodes,
                whose read is refused and returns zero
M007            Start value of a Hamming-distance count
M009            A loop that never ends, so the simulation stops only at the
                wall-clock limit, which is no kill
M014            Loop bound of the survivor holding ring
M016            Encoding of one register-port state
M018, M032      An unused upper bit of a register image
M019, M020,     A local width or count constant
M025, M030
=============== =============================================================

Weaknesses
----------

* The offset-DAC code can toggle by one whenever the DC estimate sits at an
  integer, and each toggle is an AFE bus update. There is no hysteresis.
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
* An active track whose decisions stop holds the rows forever when no track
  with a found position exists to time it out.
* A track that starts its sector while the others are in mid-sector has its
  rows dropped as late, because the row counter returns to 0 only when no
  track participates.
* At a ratio near 1 the cubic interpolator's error and a least-squares
  equalizer leave little margin. The throughput test at 80 Mb/s counts a few
  bit errors in 49,152 with 1 code rms of noise.
* A period outside the legal range cannot be written, but the interpolator
  itself has no guard against one.
* The reliabilities are checked against the model's rules, not against an
  independent soft-output computation.
* The memories are not cleared at reset or restart. The checkers assert that
  no location is read before it is written.
