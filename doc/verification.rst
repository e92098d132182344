Verification
============

The top-level testbench ``rft_tb_top`` drives the whole block through its
ports, as a tape drive would. A behavioral head, media and AFE model per
track turns the bits of a formatted sector into ADC codes, the register port
configures and starts the tracks, and a sink takes the soft-bit stream under
programmable backpressure. A scoreboard compares every output segment with the
codewords that the formatter wrote, so no expected value comes from the
design. Monitors dump the internal word streams of every lane, and the
reference model compares them bit for bit where a test names it as its POST
step. Checkers bound into the design hold the invariants in every test. The
testbench runs in the team simulator and in Verilator.

Testbench
---------

========================= ==========================================================
File                      Content
========================= ==========================================================
``dv/tb/rft_tb_top.sv``   Clock, reset, DUT, ADC drive, AFE bus, sink, watchdog
``dv/tb/rft_tb_harness.svh`` Register port requester, reset sequence, dump files
``dv/tb/rft_tb_tests.svh`` Track set-up and the test scenarios
``dv/tb/rft_tb_pkg.sv``   Random source, channel, formatter, equalizer design,
                          scoreboard
``dv/tb/rft_tb_mon.sv``   Monitors of the lane's word streams
``dv/tb/rft_tb_bind.sv``  Checker binds
``dv/tb/tb.f``            File list
========================= ==========================================================

Every test uses a fixed seed, and every random value comes from the
testbench's own splitmix64 generator, so both simulators see the same
stimulus. Each test has a cycle watchdog (``+max_cycles``, 200,000 by
default) that ends it with TEST FAILED. A test prints TEST PASSED only with no
error and a positive number of checks, and it prints its check count.

Channel model
~~~~~~~~~~~~~

A track's readback is the sum of Lorentzian transition responses. Each
transition of the NRZ bits gets its own width (PW50 in bits, plus relative
width noise), a Gaussian position jitter, and more jitter when the previous
transition is one bit earlier. On top of that come MR asymmetry
(v + a·v²/A), additive Gaussian noise, a sinusoidal baseline wander, a speed
ramp (the bit period grows linearly over a range of bits), track skew (the
sector starts a number of bits later), dropouts (an amplitude dip) and thermal
asperities (a baseline step with exponential decay).

The AFE model low-pass filters with a Lorentzian response of 2 samples, whose
width adds to every transition's PW50. It applies the VGA code as 0.1 dB per
code around 0x80 and subtracts the offset-DAC code, one code per ADC code,
after a latency of 2 frames from the AFE control bus. The 8-bit ADC rounds
and clips, and a test can force one sample to a given code. The lane's ADC
port carries the four tracks round-robin with ``adc_frame`` on slot 0, and the
slots at or above ``TRACKS_PER_LANE`` carry random codes.

The timing loop is not built, so each track's bits are written at exactly
the bit period of its TRK_BIT_PERIOD value and aligned to the strobes that the
timing recovery chapter defines. We take sample 0 of a track's run from the
first valid front-end word after the track was enabled, because the cycle in
which a register write reaches the lane is not specified. Strobe k then falls
at sample 1 + START + k·T of the run, and the testbench places bit cell k so
that strobe k samples it at a chosen phase. The first 8 frames of a run carry
neither signal nor noise, and the noise of a sample depends only on its
distance from the run's start, so a run does not depend on when the test
placed its sector.

The equalizer's LMS loop is not built either. The testbench designs the FIR
coefficients and the 3-tap target (T0 fixed at 40) by least squares from the
channel's sampled pulse, over every alignment, and writes them to FIR_COEF and
DET_TARGET. The Euclidean weight is set to 1/4 (DET_CFG = 0x582), so that no
metric saturates. One track of four runs with EUCLID low and the parameter
store loaded with Euclidean-equivalent contexts (no predictor, ADD = 0,
WEIGHT = 0x58, T_b from the target), which gives the same decisions.

Every data track gets 1 code rms of additive noise, 0.02 bits rms of
transition jitter (0.03 after a transition one bit earlier) and 2% rms width
noise.

The payload has no run-length limit, so at a ratio of 0.24 a run of equal bits
is a long quiet stretch that the default dropout detector would flag. The
tests set DO_COUNT to 255.

Sector formatter
~~~~~~~~~~~~~~~~

The formatter writes a 64-bit preamble of the 1100 tone, the 32-bit sync mark
0xB4D28E5A, an optional training burst (the x^7 + x^6 + 1 sequence), the
codewords (63 random payload bits and an even parity bit, first bit first), a
16-bit resync mark 0xE8B3 before every M-th codeword, and a 160-bit postamble
of the preamble tone. The sync search uses TOL = 2 and the resync search
TOL = 1 with a half-width of 8 bits.

Scoreboard
~~~~~~~~~~

The scoreboard assembles five beats into a segment and checks:

* beat index 0 to 4 in order, TLAST on beat 4 only, TUSER equal on all beats
  except BEAT, reserved bit 31 zero,
* rows in order and tracks in order within a row, no segment twice, no row
  gap without OVERFLOW,
* ERASE = 1111 and PARITY = 3 on TIMEOUT and UNSYNC segments, PARITY = 0 or 1
  equal to the parity of the hard bits, no PARITY = 2 (not built),
* for a track with a written sector: every row sent, SYNC set, no TIMEOUT or
  UNSYNC, and the hard bits of every group that ERASE does not cover equal to
  the written codeword,
* erasures only where a test expects them, and at least one erased group
  where a test requires one,
* UNSYNC and RESYNC on the rows that a test names.

Register port and stream sink
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The requester drives APB3 transfers a tenth of a cycle after the clock edge
and waits up to 64 cycles for ``pready``. Read-check tasks compare under a
mask, and refused accesses are checked for ``pslverr``. The sink holds
``m_axis_tready`` high, low at random for a given share of the cycles, or low
for a fixed part of a period. While the block is in reset the testbench checks
that ``pready``, ``pslverr``, ``m_axis_tvalid``, ``afe_valid`` and ``irq`` are
low, starting two edges into the reset, because a flop that starts from a
random state takes the asynchronous reset at its first edge. In every cycle
``wr_tready`` and the writer bus must be low, because the write formatter is
not built.

Dumps
~~~~~

Every test writes its dumps into the folder of ``+casedir``, unless
``+dump=0`` is given. The lines are plain text, decimal unless noted. Cycle 0
is the first edge after the first reset ends, and a line's cycle is the edge
at which the design samples the value.

================= ====================================================================
File              Line
================= ====================================================================
``regs.txt``      ``# NUM_LANES TRACKS_PER_LANE FIR_TAPS``, then every accepted write:
                  ``<cycle> <paddr hex> <pwdata hex>``. The cycle is the one in
                  which the register block takes the write, one before ``pready``
``adc_l<L>.txt``  ``<cycle> <adc_sample> <adc_frame>`` for every cycle
``fe_l<L>.txt``   ``<cycle> <track> <sample> <flags>`` for every valid ``rft_fe`` word
``itr_l<L>.txt``  The same for ``rft_itr``
``eq_l<L>.txt``   ``<cycle> <track> <y> <flags>`` for every valid ``rft_eq`` word
``bmu_l<L>.txt``  ``<cycle> <track> <m0> ... <m31>`` for every valid ``rft_sova_bmu``
                  word
``dec_l<L>.txt``  ``<cycle> <track> <bit> <rel> <y> <flags>`` for every decision
``out.txt``       ``<cycle> <tdata hex> <tuser hex> <tlast>`` for every accepted beat
``written_t<G>``  ``<sector> <bits>`` for every sector written on global track G
================= ====================================================================

Checkers
--------

``rft_tb_bind.sv`` binds ``rft_chk_slot`` to the words of ``rft_fe``,
``rft_agc``, ``rft_itr``, ``rft_eq``, ``rft_sova_bmu``, ``rft_sova`` and
``rft_frm``, and the unit checkers of ``rft_ctrl``, ``rft_lregs``, ``rft_fe``,
``rft_agc`` and ``rft_eq``. The checkers of ``rft_sova_acs`` and
``rft_sova_back`` bind themselves. ``rft_chk_itr`` is not bound, because its
ports mix signals of ``rft_itr`` and of ``rft_itr_nco``. The file list has no
checker of ``rft_frm``, ``rft_segbuf``, ``rft_out`` and ``rft_sova_pstore``,
because none exists yet.

Two checkers belong to the top level.

================= ===================================================================
Checker           Assertions
================= ===================================================================
``rft_chk_top_dec`` (bound into ``rft_lane``) one equalizer word per interpolant,
                  four cycles later. Per track, every decision carries the y and
                  flags of the oldest step not yet decided, so nothing is lost,
                  duplicated or reordered, and decision j leaves exactly ten cycles
                  after the detector input of step j + 104 and at no other time
``rft_chk_top_stream`` (bound into ``rft_out``) AXI4-Stream hold rule, beat index,
                  TLAST on beat 4, TUSER constant in a segment, reserved bit zero,
                  erased flywheel segments, rows in order and tracks in order within
                  a row, and OVERFLOW on exactly the first row sent after every
                  ``out_overflow`` pulse
================= ===================================================================

Tests
-----

The tests are lines of ``dv/tests/tests.txt``. CI runs all but the
``@slow`` one. The status is that of the last run of each test in the team
simulator, listed at the end.

==================== ======================= ================================================
Test                 Build                   Content
==================== ======================= ================================================
regs_l1              1 lane                  Reset value and implemented bits of every
                                             register, refusals, commands, parameter store
                                             stage and commit, AFE updates after reset and
                                             after a register change, SAT event, status,
                                             W1C, RC counter, ``irq``
regs_default         default                 The same at 8 lanes (lane 7, blocks 9 to 15)
basic_l1             1 lane                  Four tracks at 20, then 50, then 80 Mb/s,
                                             zero bit errors, register reads under traffic,
                                             sync and parity counters. POST compares the
                                             fe, itr, eq, bmu, dec and output streams
                                             with the model
traffic_default      default                 32 tracks at 65 Mb/s with up to 20 bits of
                                             skew, DC loop on a third of the tracks
sweep_l2_t3_f8       2 lanes, 3 tracks, 8    Six tracks at 35 Mb/s
sweep_l1_t2_f14      1 lane, 2 tracks, 14    Two tracks at 80 Mb/s
reset_l1             1 lane                  Reset in mid-traffic with an APB read in its
                                             access phase and a segment on the stream,
                                             write data offered, then an APB read in the
                                             first cycle out of reset, reset values, and a
                                             clean run
randinit_l1          1 lane, random start    A run at 50 Mb/s from a random initial state
isolation_l1         1 lane                  Track 1 three times, lane-mates carrying data,
                                             noise and nothing, with a reset between runs.
                                             Its decisions (bit, rel, y, flags) and its
                                             segments must match exactly
skew60_l2            2 lanes                 Eight tracks at 20 Mb/s, skew 0 to 60 bits,
                                             no erased segment
clip_l1              1 lane                  One sample clipped to +127 in row 1 of track 0,
                                             at ratio 0.24 and 0.96: the bit's group erased,
                                             no other bit wrong, one SAT each
asperity_l1          1 lane                  A 70-code asperity with 120-sample decay in
                                             row 2 of track 1, DC loop on: erasure in row 2,
                                             rows 4 and 5 clean, one TA event
dead_track_l1        1 lane                  Track 2 disabled in row 1: its later rows are
                                             at most TIMEOUT, lane-mates intact, status
                                             cleared
sync_miss_l1         1 lane                  Sync mark of track 1 corrupted in 8 bits, with
                                             a training burst of 48 bits and a resync mark
                                             every 2 rows: rows 0 and 1 UNSYNC, row 2 with
                                             RESYNC, rows 2 to 5 intact, SYNC_MISS 1
slip_l1              1 lane                  Two phase steps of minus one bit in track 0 at
                                             78 Mb/s: SLIP 1, row 1 UNSYNC, row 2 RESYNC
                                             and intact
overflow_l1          1 lane                  Stream stalled until every ring holds six
                                             segments: whole rows discarded, the next row
                                             flagged, GLB_OVERFLOW_COUNT equal to the rows
                                             missing, no LATE_DROP
throughput           default, ``@slow``      32 tracks at 80 Mb/s, 24-row sectors, TREADY
                                             low 20% of the time at random: no loss, no
                                             OVERFLOW. Wrong bits are counted, not failed
==================== ======================= ================================================

Design review rows
~~~~~~~~~~~~~~~~~~

===== ========================================= ==========================================
Row   Case                                      Covered by
===== ========================================= ==========================================
1     Flags at skips and over filter windows    clip_l1 (erasure at 0.24 and 0.96). The
                                                check that gain, timing, FIR, target and
                                                statistics are unchanged waits for the
                                                loops
3     Log-variance term and metric bound        basic_l1 (bit-exact bmu and decisions)
5     Missed sync with a training burst         sync_miss_l1 (framing). The statistics
                                                check waits for the statistics engine
6     Cycle slip misframing                     slip_l1. The long dropout at a frequency
                                                offset waits for the timing loop
8     Release at step j + L                     skew60_l2, and ``rft_chk_top_dec`` in every
                                                test
9     Parameters committed together             basic_l1 (store loaded and read back)
===== ========================================= ==========================================

Rows 2, 7 and 10 need the statistics engine and the post-processor, and rows
4 and 11 to 14 are covered by the error-rate and synthesis targets.

Cover points
~~~~~~~~~~~~

The top-level checkers cover a released decision (``c_release``), a beat held
by backpressure (``c_backpressure``) and an accepted OVERFLOW beat
(``c_overflow``). The tests together reach the bit rates 20, 35, 50, 65, 78 and
80 Mb/s, each TUSER flag (SYNC, RESYNC, UNSYNC, TIMEOUT, OVERFLOW, ERASE in
part), both metric modes, and each build parameter value. Line and branch
coverage comes from the Verilator run, which is not yet a make target.

Corner cases that need later units
----------------------------------

A full-range speed ramp during a read needs the timing loop, and a context
reset under traffic needs the statistics engine. The channel model already
produces speed ramps, and the tests are to be added with those units.

Status and known issues
-----------------------

In the last run in the team simulator, every test except those below passed
its own checks: traffic_default, both sweeps, reset_l1, randinit_l1,
isolation_l1, skew60_l2, asperity_l1, dead_track_l1, sync_miss_l1, slip_l1
and throughput (768 segments, no loss, no OVERFLOW, and 10 wrong bits in
49,152, which that test counts without failing). The simulator still
reports an error in every test, because ``rft_chk_acs`` (``a_bmu_slot``)
fails in the first cycles after each reset, and in randinit_l1 also
``rft_chk_fe`` at the first edge of the reset. The following tests fail on
the design.

================ ===========================================================================
Test             Failure
================ ===========================================================================
regs_l1,         SYNC_CFG reads back its reserved bits 7:6, 15:14 and 19:16, and RESYNC_CFG
regs_default     bits 7:6 and 15:14. EQ_CFG, listed as RW, reads zero after a write
basic_l1,        After a sector has ended and every row has left, clearing ENABLE of the
clip_l1          lane's tracks sends a TIMEOUT segment of row 0 for track 3
basic_l1 POST    ``rft_eq`` sends a valid word for an interpolant that enters in the cycle
                 in which its track's ENABLE is already low, which the model drops
overflow_l1      Row 0 leaves with tracks 0 and 1 only, and row 1 carries OVERFLOW
================ ===========================================================================

Verilator builds the testbench and runs it with the same results as the team
simulator. It stops at the first failed assertion unless the run gets
``+verilator+error+limit+N``.
