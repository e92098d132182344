Verification
============

The top-level testbench ``rft_tb_top`` drives the whole block through its
ports, as a tape drive would. A behavioral head, media and AFE model per
track turns the bits of a formatted sector into ADC codes, the register port
configures and starts the tracks, and a sink takes the soft-bit stream under
programmable backpressure. A scoreboard compares every output segment with the
codewords that the formatter wrote, so no expected value comes from the
design. Monitors dump the internal word streams and events of every lane, and
the reference model (:doc:`model`) compares them bit for bit and cycle for
cycle where a test names it as its POST step. Checkers bound into the design
hold the invariants in every test. The testbench runs in the team simulator
and in Verilator.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Content
   * - ``dv/tb/rft_tb_top.sv``
     - Clock, reset, DUT, ADC drive, AFE bus, sink, watchdog, run-start check
   * - ``dv/tb/rft_tb_harness.svh``
     - Register port requester, reset sequence, dump files
   * - ``dv/tb/rft_tb_tests.svh``
     - Track set-up, run start, forced slips and the test scenarios
   * - ``dv/tb/rft_tb_tests_data.svh``
     - Scenarios of framing recovery, the scheduler, track resets, counters
       and interrupts, the post-processor and the write path
   * - ``dv/tb/rft_tb_write.svh``
     - Write data source per track, writer-bus capture and its checks
   * - ``dv/tb/rft_tb_tests_random.svh``
     - Constrained-random test
   * - ``dv/tb/rft_tb_tests_review.svh``
     - Tone search window, blocks of lanes that are not built, register writes
       that meet their event, and a new sector behind a queued one
   * - ``dv/tb/rft_tb_tests_saturate.svh``
     - Event counters driven to saturation
   * - ``dv/tb/rft_tb_apb.svh``, ``dv/tb/rft_tb_apb_if.sv``
     - Register port requester, a class behind a virtual interface
   * - ``dv/tb/rft_tb_cov.sv``
     - Covergroups of the test plan
   * - ``dv/tb/rft_tb_servo.svh``
     - Servo pattern source of one reader
   * - ``dv/tb/rft_tb_tests_servo.svh``
     - Servo scenarios, the checks of records against the pattern, and the
       servo dumps
   * - ``dv/tb/rft_tb_servo_cov.sv``
     - Covergroups of the servo test plan
   * - ``dv/tb/rft_tb_pkg.sv``
     - Random source, channel, formatter, equalizer design, scoreboard
   * - ``dv/tb/rft_tb_mon.sv``
     - Monitors of the lane's word streams and events
   * - ``dv/tb/rft_tb_bind.sv``
     - Checker binds
   * - ``dv/tb/tb.f``
     - File list

Every test uses a fixed seed, and every random value comes from the
testbench's own splitmix64 generator, so both simulators see the same
stimulus. Each test has a cycle watchdog (``+max_cycles``, 200,000 by
default) that ends it with TEST FAILED. A test prints TEST PASSED only with no
error and a positive number of checks, and it prints its check count.

Channel model
~~~~~~~~~~~~~

A track's readback is the sum of Lorentzian transition responses. Each
transition of the NRZ bits gets its own width (PW50 in bits, plus relative
width noise), a Gaussian position jitter, and more jitter and more width
noise when the previous transition is one bit earlier. On top of that come a
head amplitude error in dB, MR asymmetry (v + a·v²/A), additive Gaussian
noise, a sinusoidal baseline wander, track skew (the sector starts a number
of bits later), dropouts (an amplitude dip) and thermal asperities (a
baseline step with exponential decay). The tape speed can be off by a fixed
fraction (a frequency offset against TRK_BIT_PERIOD), and a speed ramp
changes the bit rate by a given factor over a range of bits at a constant
relative slope. The model keeps the true start of every bit cell, which the
lock measurement takes as its reference.

The AFE model low-pass filters with a Lorentzian response of 2 samples, whose
width adds to every transition's PW50. It applies the VGA code as 6.02 dB per
16 codes around 0x80, the law that :doc:`units/agc` assumes, and subtracts
the offset-DAC code, one code per ADC code, after a latency of 2 frames from
the AFE control bus. The 8-bit ADC rounds
and clips, and a test can force one sample to a given code. The lane's ADC
port carries the four tracks round-robin with ``adc_frame`` on slot 0, and the
slots at or above ``TRACKS_PER_LANE`` carry random codes. A test can make the
AFE slip its stream by a cycle. The port then repeats one code without a
marker, and from there on every sample and the marker arrive one cycle later.

Every data track gets 1 code rms of additive noise, 0.02 bits rms of
transition jitter (0.03 after a transition one bit earlier) and 2% rms width
noise.

The payload has no run-length limit, so at a ratio of 0.24 a run of equal bits
is a long quiet stretch that the default dropout detector would flag. The
tests set DO_COUNT to 255, except where a test wants a dropout.

Run start and strobes
~~~~~~~~~~~~~~~~~~~~~

With the timing loop off, which is every test outside the loop tests, each
track's bits are written at exactly the bit period of its TRK_BIT_PERIOD
value and aligned to the strobes that the timing recovery chapter defines. The testbench works out sample 0 of a
track's run from the specification alone.

#. The write of ENABLE whose setup phase is in cycle S is seen by the units
   from cycle S + 2 on (:doc:`interface`).
#. The front end applies ENABLE to the word in its stage 1, and a sample at
   the port in cycle p is in stage 1 in cycle p + 1 + d. The frame marker
   sets d so that the marked sample lands in slot 0, and the slot counter
   restarts at zero in the first cycle out of every reset (:doc:`units/fe`).
#. Sample 0 is therefore the first sample of the track's slot that is in
   stage 1 in cycle S + 2 or later, and it leaves the front end in cycle
   p + 5 + d.

For example, after the first reset the marker comes with every port cycle
that is a multiple of four, so d = 3, and a track of slot 1 enabled with
S = 100 starts with the sample of port cycle 101, in stage 1 in cycle 105.
A check asserts that the first valid front-end word of every run leaves in
the cycle of the third step, so a front end that disagrees fails the test
instead of moving the stimulus. Strobe k of the run falls at sample
1 + START + k·T, and the testbench places bit cell k so that strobe k samples
it at a chosen phase. The first 8 frames of a run carry neither signal nor
noise, and the noise of a sample depends only on its distance from the run's
start, so a run does not depend on when the test placed its sector.

A test forces a cycle slip with two phase steps of minus one bit period in
consecutive frames of a track. The period register is a multiple of 128, so
a step is exactly one bit. The first step must be taken by a frame that has
a strobe of its own, so that it leaves a stuff in the backlog and the second
step's late strobe is dropped. The testbench picks that frame from the strobe
times above and from the cycle in which the track's word reaches the timing
recovery (p + 6 + d), and checks that the two steps land in consecutive
frames.

With the LMS off, the testbench designs the FIR
coefficients and the 3-tap target (T0 fixed at 40) by least squares from the
channel's pulse, over every alignment, and writes them to FIR_COEF and
DET_TARGET. The pulse is taken as the cubic interpolator gives it, at eight
phases μ spread over a sample, and the normal equations and the residual are
averaged over these phases. This is the design that an LMS loop converges to.
A design from exactly sampled pulses does not see the interpolator's error,
which at a ratio of 0.96 is about 4.5 codes rms on an 80-code signal, and its
high-frequency boost amplifies that error at the equalizer output enough to
cost wrong bits in the throughput test. A track whose loops run only takes a
design whose largest coefficient is the main tap (FIR_TAPS/2), because the
LMS holds that tap and leaves the amplitude to the gain loop. With the
cursor elsewhere the LMS would shrink the cursor while the gain loop made up
for it, and the gain would rise without bound. The Euclidean weight is set to 1/4 (DET_CFG = 0x582), so that no
metric saturates. One track of four runs with EUCLID low and the parameter
store loaded with Euclidean-equivalent contexts (no predictor, ADD = 0,
WEIGHT = 0x58, T_b from the target), which gives the same decisions.

Sector formatter
~~~~~~~~~~~~~~~~

The formatter writes a 64-bit preamble of the 1100 tone, the 32-bit sync mark
0xB4D28E5A, an optional training burst (the x^7 + x^6 + 1 sequence), the
codewords (63 random payload bits and an even parity bit, first bit first), a
16-bit resync mark 0xE8B3 before every M-th codeword, and a 160-bit postamble
of the preamble tone. A test can ask for one codeword of odd parity, and for
resync marks with every fourth bit inverted, which no search tolerance of
the tests accepts. For the write tests it takes its payloads from a byte
stream instead, least significant bit first, as the writer does. The sync
search uses TOL = 2 and the resync search TOL = 1 with a half-width of 8 bits.
The tgt_mu test can lengthen the resync mark (``+resync_len``). A mark longer
than 16 bits takes the low bits of 0xDB8DE8B3, so the 24-bit mark is
0x8DE8B3, and it is searched with the same TOL and window.
Tests that flywheel set the sync window to end on the mark's last decision,
or a given number of bits earlier.

Scoreboard
~~~~~~~~~~

The scoreboard assembles five beats into a segment and checks:

* beat index 0 to 4 in order, TLAST on beat 4 only, TUSER equal on all beats
  except BEAT, reserved bit 31 zero,
* rows in order and tracks in order within a row, no segment twice, no row
  gap without OVERFLOW, and for a track that a test starts late, its rows on
  the row base that its first segment shows, taken again by the first
  segment of each new pass,
* ERASE = 1111 and PARITY = 3 on TIMEOUT and UNSYNC segments, PARITY = 0 or 1
  equal to the parity of the hard bits, PARITY = 2 only in the tests that run
  the post-processor and then with hard bits of even parity, and on a
  segment without erasure the parity of the written codeword,
* for a track with a written sector: every row sent, SYNC set, no TIMEOUT or
  UNSYNC, and the hard bits of every group that ERASE does not cover equal to
  the written codeword,
* erasures only where a test expects them, and at least one erased group
  where a test requires one,
* UNSYNC and RESYNC on the rows that a test names.

It also counts TIMEOUT segments for the tests that forbid them, and the
segments with PARITY = 1 and 2 per track, which the post-processor test
compares with the PARITY_FAIL and CORRECTED counters.

Register port and stream sink
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The requester drives APB3 transfers a tenth of a cycle after the clock edge
and waits up to 64 cycles for ``pready``. Read-check tasks compare under a
mask, and refused accesses are checked for ``pslverr``. The sink holds
``m_axis_tready`` high, low at random for a given share of the cycles, or low
for a fixed part of a period. While the block is in reset the testbench checks
that ``pready``, ``pslverr``, ``m_axis_tvalid``, ``afe_valid`` and ``irq`` are
low, starting two edges into the reset, because a flop that starts from a
random state takes the asynchronous reset at its first edge.

Write streams and writer bus
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each track has a byte source that offers the bytes of one sector, the last
with TLAST. Once it offers a byte it holds it until the byte is taken, and
only then may it pause, either at random (a share of the cycles that a test
sets) or for a stretch of cycles that a test places in the sector. New data
for a track that still offers a byte starts with that byte, because the
offer cannot be withdrawn.

A capture block takes every strobe of every lane's writer bus into a list
per track and counts the rises and falls of each write gate. In every cycle
it checks that ``wb_track`` carries (t − r) mod 4, where r is the first
cycle out of the last reset, that NRZ and precompensation are zero without
a strobe, that a strobe belongs to a built slot and has its gate high, that
a gate changes only in its own bus slot and rises only with a strobe, and
that ``wr_tready`` of a slot is high only in the cycle before its bus slot
and only while WRITE_EN is set as the units see it. In reset ``wr_tready``,
every strobe and every gate must be low.

A write test checks the captured cells of a sector against the sector
formatter's cells for the same bytes, every precompensation code against
the table of :doc:`interface` (written into the testbench on its own), that
each of the four table entries was used, one rise and one fall of the gate,
that every byte was taken, and at most one strobe per frame. The loopback
then gives each track's captured cells to its media model and reads them
back through the read path.

Dumps
~~~~~

Every test writes its dumps into the folder of ``+casedir``, unless
``+dump=0`` is given. The lines are plain text, decimal unless noted. Cycle 0
is the first edge after the first reset ends, and a line's cycle is the edge
at which the design samples the value. :doc:`model` gives the format that the
comparison reads.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - File
     - Line
   * - ``regs.txt``
     - ``# NUM_LANES TRACKS_PER_LANE FIR_TAPS``, then ``<cycle> <paddr hex>
       <pwdata hex>`` for every accepted write. The cycle is S + 2 for a setup
       phase in cycle S, the first cycle in which the units see the write
   * - ``resets.txt``
     - ``<assert> <release>`` for every reset after the first: the cycle in
       which ``rst_n`` falls and the first cycle out of reset
   * - ``adc_l<L>.txt``
     - ``<cycle> <adc_sample> <adc_frame>`` for every cycle
   * - ``fe_l<L>.txt``
     - ``<cycle> <track> <sample> <flags>`` for every valid ``rft_fe`` word
   * - ``itr_l<L>.txt``
     - The same for ``rft_itr``
   * - ``eq_l<L>.txt``
     - ``<cycle> <track> <y> <flags>`` for every valid ``rft_eq`` word
   * - ``bmu_l<L>.txt``
     - ``<cycle> <track> <m0> ... <m31>`` for every valid ``rft_sova_bmu`` word
   * - ``dec_l<L>.txt``
     - ``<cycle> <track> <bit> <rel> <y> <flags>`` for every decision
   * - ``events_l<L>.txt``
     - ``<cycle> <unit> <track> <code>`` for every event bit that ``rft_fe``,
       ``rft_itr`` or ``rft_frm`` raises (unit ``fe``, ``itr`` or ``frm``)
   * - ``ppp_l<L>.txt``, ``ppp_events_l<L>.txt``
     - Post-processor words and events, as :doc:`model` gives them
   * - ``wr_l<L>.txt``
     - ``<cycle> <slot> <tvalid> <tready> <tdata> <tlast>`` for every cycle
       in which a track's write stream has TVALID or TREADY high (write
       tests only)
   * - ``wb_l<L>.txt``
     - ``<cycle> <slot> <strobe> <nrz> <precomp> <gate>`` for every strobe and
       every change of a write gate (write tests only)
   * - ``out.txt``
     - ``<cycle> <tdata hex> <tuser hex> <tlast>`` for every accepted beat
   * - ``written_t<G>.txt``
     - ``<sector> <bits>`` for every sector written on global track G
   * - ``tdet_l<L>.txt``
     - ``<cycle> <track> <bit> <y> <s> <flags>`` for every valid tentative
       detector word
   * - ``truth_t<G>.txt``, ``loop_checks.txt``, ``reads.txt``
     - True cell starts, loop checks and FIR_COEF reads of the loop tests,
       in the formats of :doc:`model`

Checkers
--------

``rft_tb_bind.sv`` binds ``rft_chk_slot`` to the words of ``rft_fe``,
``rft_agc``, ``rft_itr``, ``rft_eq``, ``rft_sova_bmu``, ``rft_sova`` and
``rft_frm``, and the unit checkers of ``rft_ctrl``, ``rft_lregs``, ``rft_fe``,
``rft_agc`` and ``rft_eq``. The checkers of ``rft_itr``, ``rft_sova_acs``,
``rft_sova_pstore``, ``rft_sova_back``, ``rft_frm``, ``rft_segbuf`` and
``rft_out`` bind themselves, and the file list takes them all.

Two checkers belong to the top level.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Checker
     - Assertions
   * - ``rft_chk_top_dec``
     - Bound into ``rft_lane``. One equalizer word per interpolant, four
       cycles later. Per track, every decision carries the y and flags of the
       oldest step not yet decided, so nothing is lost, duplicated or
       reordered, and decision j leaves exactly ten cycles after the detector
       input of step j + 104 and at no other time
   * - ``rft_chk_top_stream``
     - Bound into ``rft_out``. AXI4-Stream hold rule, beat index, TLAST on
       beat 4, TUSER constant in a segment, reserved bit zero, erased
       flywheel segments, rows in order and tracks in order within a row,
       with every row base taken again in a new pass (the stream does not
       show a pass, so the scheduler's return to row 0 and its latched rows
       are read inside ``rft_out`` and queued with the segments started
       after them),
       OVERFLOW only after an ``out_overflow`` pulse, on every segment of its
       row, and on one of the two rows sent after the pulse. A cut row goes
       out without the flag and the stream does not show when a row started,
       so the checker allows one row in between, and overflow_l1 checks the
       exact row from the track sets

Proofs
------

``make formal`` proves with SymbiYosys what simulation reaches least often:
that the segment buffer and the output scheduler lose, duplicate and reorder
nothing, that the LMS keeps its two constraints, and that the path metrics
stay inside half the modulo range. Each job in ``dv/formal`` has a harness
(``rft_fv_*.sv``) that drives the unit from free inputs, resets it in the
first cycle and again whenever the solver chooses, and states its
properties as clocked assertions of one expression, which is the form the
proof flow reads. The harnesses look into the unit by hierarchical names
where an induction needs the unit's own state. Every property is also
written as concurrent SVA in the unit's bound checker, so it runs in every
simulation that binds the checker, over all tracks and all sizes.

We prove at small sizes, because the properties are per track and per
beat and do not depend on the number of lanes or tracks: two tracks per
lane (so the empty slots 2 and 3 are exercised as well), one lane at the
scheduler, and the full widths of words, rows and rings. A proof in prove
mode is a k-induction and holds for every depth. The cover tasks of
``eq_store``, ``out_fifo`` and ``out_sched`` show from reset that the
harness reaches what it checks: an LMS step that moves a pair tap and a
write of a main tap (64 cycles), a watched beat that leaves the stream after
a stall behind another beat (12 cycles), and a sent and a TIMEOUT segment
written whole and a rejoining track that waits for its row base (16 cycles).

========================= ========================================================= ============== =========================
Job (tasks)               Properties                                                Mode, depth    Size
========================= ========================================================= ============== =========================
``acs_spread`` (141)      Every pair of path metrics lies within 4·BM_MAX, and so   prove, 2       PM_W 16, BM_W 12
                          inside half the modulo range. The ring registers are
                          copies, and the best state is right.
``eq_store`` (3)          The LMS never moves the main tap or the difference of     prove, 6       TPL 2, 8, 10 and 14 taps
                          the pair taps, and the pair fraction is stored once.
                          The main tap and the pair difference of a ring entry
                          change only by a write of that track's own main or
                          pair tap, which applies exactly. An access is served
                          in its track's slot.
``segbuf_track``          One watched segment of a symbolic track and bit is        prove, 10      TPL 2, six-segment rings
                          counted once, five cycles after its last word. Its
                          beats are written with the right bit and reliability
                          into its own ring and are not overwritten until it is
                          popped. Its row and side information are at the head
                          once exactly the segments before it are popped, and a
                          read takes its own addresses. A segment that finds six
                          in the ring at its first beat is refused whole and
                          writes nothing.
``out_fifo``              Every beat written into the return FIFO leaves the        prove, 6       nine entries
                          stream exactly once, in order and unchanged, and
                          nothing else leaves. One credit goes back per entry,
                          and the AXI4-Stream hold rule holds.
``out_sched`` (prove)     A segment is read as beats 0 to 4 in consecutive cycles   prove, 8       one lane, TPL 2
                          from one slot, popped with beat 4 and never earlier.
                          Every beat read is written into the FIFO two cycles
                          later with its data, track and beat index, and TIMEOUT
                          segments are written empty. A segment's beats are
                          written in consecutive cycles, with TLAST on beat 4
                          and the same TUSER, row included, apart from the beat
                          index. A track keeps its row base while it has a
                          segment in the row being sent. A track that joins
                          with a found position takes a base beyond every row
                          started before the pass's first found track joined
                          (passes whose next row stays below 4095). The FIFO
                          never overruns.
========================= ========================================================= ============== =========================

The two scheduler jobs together carry every beat from the ring read to the
stream. ``out_sched`` proves the rule that ``out_fifo`` assumes, that a
beat is written only when the FIFO has room for it.

Environment rules
~~~~~~~~~~~~~~~~~

The harnesses assume only what the neighbouring units guarantee.

=============== ==============================================================
Job             Assumption
=============== ==============================================================
eq_store        The input slot advances by one every cycle. The register
                block issues one access at a time to an existing track.
segbuf_track    The word slot advances by one every cycle. The watched track's
                codeword bits arrive in order from bit 0, and a new bit 0 may
                come at any time.
out_fifo        A beat is written only into an entry the writer holds a credit
                for (proved by out_sched).
=============== ==============================================================

The scheduler's ring state, framing state, enables and TREADY are free, so
``out_sched`` also covers rings and positions that the block never shows.

Induction helpers
~~~~~~~~~~~~~~~~~

The induction needs the unit's state to agree with the harness. These
helper assertions are proved together with the properties.

* The equalizer's access registers match the request (``a_access_copy``).
* The segment rings' slots stay in range, and the count, pending commit,
  refusal flag, erase bits and accumulated hard bits and reliabilities of
  the watched track match the model (``a_ring``, ``a_pointers``,
  ``a_pending``, ``a_room``, ``a_fill_*``, ``a_sealed``, ``a_stored``).
* The FIFO's pointers and fill match the count of beats, and the watched
  beat sits at its entry or in the output register (``a_pointers``,
  ``a_queued``, ``a_watched``).
* The scheduler's credits, beats in flight and FIFO fill add up to nine
  (``a_credits``), and its read pipeline and row state agree with each
  other (``a_pipeline``, ``a_row_state``).

Checker counterparts
~~~~~~~~~~~~~~~~~~~~

======================== =====================================================================
Checker                  Concurrent assertions of the proved properties
======================== =====================================================================
``rft_chk_eq``           ``a_main_tap_fixed``, ``a_pair_difference``, ``a_pair_fraction_shared``
                         (all four ring entries), ``a_store_main``, ``a_store_pair``,
                         ``a_write_exact``, ``a_ack_in_slot``, ``a_access_registers``
``rft_chk_segbuf``       A segment model per track (a queue of the sealed segments with
                         their five beats): ``a_model_count``, ``a_head``, ``a_read_data``
                         (the beat read from the RAM two cycles after the request),
                         ``a_rel_written``, ``a_hard_written``, ``a_refused_silent``,
                         ``a_bits_in_order`` (the assumption, checked), ``a_pointers``
                         and ``a_no_overwrite``
``rft_chk_out``          A queue of the beats read: ``a_beat_delivered``, ``a_in_flight``,
                         ``a_read_unfinished``, ``a_pop_not_mid``, ``a_pop_slot``,
                         ``a_valid_held``, ``a_beat_order``, ``a_user_constant``,
                         ``a_last_on_beat_4``, ``a_timeout_empty``, ``a_lane_beats``,
                         ``a_pop_after_read``, ``a_fifo_room`` and ``a_base_steady``
======================== =====================================================================

The segment buffer's checker reads the data back through the real RAM and
compares all five beats of every segment, where the proof follows one bit
of one segment to its RAM addresses and leaves the RAM free. The RAM
wrapper has its own checker.

Results
~~~~~~~

In the ``.ci/run`` of the current tree, on eight cores with no other job
running, ``make formal`` passed all 154 proof tasks, those of the servo
included, in 50 s (see CI stages).

==================== ======= =======================
Job or task          Tasks   Result
==================== ======= =======================
acs_spread           141     all pass
eq_store             4       all pass
segbuf_track         1       pass
out_fifo             2       both pass
out_sched_prove      1       pass
out_sched_cover      1       pass
==================== ======= =======================

What the proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

* The scheduler's choice of rows (which track sends, times out or is
  dropped in which row, discards and cuts) is not proved. The stream
  checkers and overflow_l1 cover it in simulation.
* The LMS values are not proved, only the two constraints. eq_random and
  eq_converge compare the values with the model.
* ``segbuf_track`` has no cover task, because a watched segment needs 64
  words of its track, about 260 cycles, before it can be read. A cover run
  to 280 cycles had reached cycle 177 after 14 minutes and was stopped. No
  trace shows a refused segment either, since a ring fills only after six
  codewords. The induction covers both, and the faults below show that the
  properties see them.
* ``segbuf_track`` leaves the ring RAM free, so a fault inside the RAM
  wrapper is left to its checker and the simulation.

Before the jobs were committed, they were run once against one-line faults
in a copy of the RTL. None of the following passed. A pop of an empty ring
(segment buffer), a load under a stalled stream and a dropped beat under
backpressure (FIFO) gave a counterexample from reset. The others failed the
induction step: in the segment buffer a write of a refused segment's beats,
a read from the write slot, a full ring at five, swapped side-information
bits and reversed reliabilities; in the equalizer a pair tap with its own
fraction, a range check per pair tap, a write to the next index and an
access served in any slot; in the FIFO a write pointer without wrap-around;
in the scheduler a segment started with four credits and a pop with beat 3.
A drop that does not wait for the lane's pop of a read segment passed
``out_sched``, because the drop is decided again once the status settles,
and the proof does not look at the LATE_DROP event that the lost drop
raises.

Tests
-----

The tests are lines of ``dv/tests/tests.txt``, and ``make test`` runs them
all, with the unit tests, in about a minute and a half on eight cores. Every
test but the register tests (regs_l1, regs_default, lane_range_l1 and
reg_race_l1) has ``dv/model/check_streams.py`` as its
POST step, which compares the fe, itr, eq, bmu and dec streams, the events
and the output segments of every lane with the model. The register tests
leave the detector without a single decision, which the comparison refuses
as a check of nothing. reg_race_l1 runs one track on quiet media, sends no
segment and writes no dumps.

.. list-table::
   :header-rows: 1
   :widths: 20 16 64

   * - Test
     - Build
     - Content
   * - regs_l1
     - 1 lane
     - Reset value and implemented bits of every register (the loop, write
       and post-processor registers from the header's MASK\_ and RESET\_
       values), loop state read-only, refusals,
       commands, parameter store stage and commit, AFE updates after reset
       and after a register change, SAT event, status, W1C, RC counter,
       ``irq``
   * - regs_default
     - default
     - The same at 8 lanes (lane 7, blocks 9 to 15)
   * - basic_l1
     - 1 lane
     - Four tracks at 20, then 50, then 80 Mb/s, zero bit errors, register
       reads under traffic, sync and parity counters
   * - traffic_default
     - default
     - 32 tracks at 65 Mb/s with up to 20 bits of skew, DC loop on a third of
       the tracks
   * - sweep_l2_t3_f8
     - 2 lanes, 3 tracks, 8 taps
     - Six tracks at 35 Mb/s
   * - sweep_l1_t2_f14
     - 1 lane, 2 tracks, 14 taps
     - Two tracks at 80 Mb/s
   * - reset_l1
     - 1 lane
     - Reset in mid-traffic with an APB read in its access phase and a
       segment on the stream, write data offered, then an APB read in the
       first cycle out of reset, reset values, and a clean run
   * - randinit_l1
     - 1 lane, random start
     - A run at 50 Mb/s from a random initial state
   * - isolation_l1
     - 1 lane
     - Track 1 three times, lane-mates carrying data, noise and nothing, with
       a reset between runs. Its decisions (bit, rel, y, flags) and its
       segments must match exactly
   * - skew60_l2
     - 2 lanes
     - Eight tracks at 20 Mb/s, skew 0 to 60 bits, no erased segment
   * - clip_l1
     - 1 lane
     - One sample clipped to +127 in row 1 of track 0, at ratio 0.24 and
       0.96: the bit's group erased, no other bit wrong, one SAT each
   * - asperity_l1
     - 1 lane
     - A 70-code asperity with 120-sample decay in row 2 of track 1, DC loop
       on: erasure in row 2, rows 4 and 5 clean, one TA event
   * - dead_track_l1
     - 1 lane
     - Track 2 disabled in row 1: its later rows are at most TIMEOUT,
       lane-mates intact, status cleared
   * - sync_miss_l1
     - 1 lane
     - Sync mark of track 1 corrupted in 8 bits, with a training burst of 48
       bits and a resync mark every 2 rows: rows 0 and 1 UNSYNC, row 2 with
       RESYNC, rows 2 to 5 intact, SYNC_MISS 1
   * - slip_l1
     - 1 lane
     - A forced slip in row 1 of track 0 at 78 Mb/s: SLIP 1, row 1 UNSYNC,
       row 2 RESYNC and intact
   * - slip_old_resync_l1
     - 1 lane
     - Track 0 at 78 Mb/s with a resync mark every 2 rows. A slip 20 bits
       after the mark in front of row 2, while the mark's decisions are still
       in the detector, and a slip in the middle of the mark in front of row
       6. Rows 2, 3, 6 and 7 UNSYNC, rows 4 and 8 RESYNC and intact, SLIP 2,
       RESYNC_FOUND 3, RESYNC_MISS 1
   * - flywheel_leader_l1
     - 1 lane
     - Track 1's sync window closes 96 bits before its mark, so it flywheels
       96 bits ahead of its lane-mates, beyond the skew limit of 64. Its rows
       are UNSYNC, its status shows FLYWHEEL and the others POS_FOUND, no
       segment times out, no LATE_DROP
   * - frame_marker_l1
     - 1 lane, track 3 off
     - The AFE stream slips by one cycle in row 2, so the marker arrives one
       slot late from then on. One group of each running track erased near
       the slip, all rows intact otherwise, FRAME_ERR 1 and its status bit on
       each enabled track, 0 on the disabled one
   * - dropout_l1
     - 1 lane
     - A dip of 220 samples to 3% amplitude from row 2 of track 1 with
       DO_COUNT = 64: DROPOUT_ACTIVE during it, erasure inside it, bit errors
       allowed in rows 2 to 4 only, rows 5 and 6 clean, DROPOUT 1
   * - irq_l1
     - 1 lane
     - A codeword of odd parity on track 0, a clipped preamble sample on
       track 1, a corrupted sync mark on track 2, a sync window 40 bits early
       with N = 1 on track 3. Every counter and TRK_IRQ_STATUS exact, ``irq``
       low with every enable low, then ``irq`` and GLB_IRQ_SUMMARY following
       TRK_IRQ_ENABLE, W1C of single bits, two tracks requesting, a global
       enable without status, and counters cleared by a write
   * - flywheel_lead_l1, flywheel_lead_far_l1
     - 1 lane, tracks 2 and 3 off
     - Two tracks whose data lie within 16 bits of each other, one phase per
       lead with a reset between. Track 1's sync mark has five wrong bits
       against a tolerance of 1, and its sync window closes 85 to 125
       decisions (flywheel_lead_l1, steps of 5) or 144 to 192 decisions
       (flywheel_lead_far_l1, steps of 16) before the mark's last bit, so it
       flywheels that many bits ahead, which the test measures by matching
       its rows against its written bits. Track 0 finds its mark. Every row
       of track 0 intact and with SYNC, LATE_DROP 0 on both tracks, one
       SYNC_MISS on track 1. flywheel_lead_l1 also runs with ``_s2`` and
       ``_s3`` (``@slow``), from leads of 87 and 89
   * - pre_straddle_50_l1, pre_straddle_80_l1, pre_straddle_b1_50_l1,
       pre_straddle_b1_80_l1
     - 1 lane, tracks 1 to 3 off
     - 16 sectors of one track on the reference channel (below) at 50 or 80 Mb/s,
       gain loop on, PRE_CFG.DET_BLOCKS 0 (1 in the ``b1`` lines),
       FE_DROPOUT.DO_THRESH 0 and 1.5 codes rms of noise. The preamble
       follows 40 to 85 bits of silence, in steps of 3, so the
       16-interpolant blocks of the tone search meet its start at every
       alignment. Every sector acquired (TRK_STATUS.LOCKED) and its mark
       found (SYNC_FOUND 1), and the loop checks of ``check_loops.py``
   * - overflow_l1
     - 1 lane
     - Stream stalled on the first beat of row 0 until every ring holds six
       segments. Every row is whole, cut after its first tracks or missing,
       and the next row after a cut or missing one carries OVERFLOW. Row 0
       is cut after tracks 0 and 1, as in the example of :doc:`units/out`.
       GLB_OVERFLOW_COUNT and the OVERFLOW events equal the rows cut or
       missing, no LATE_DROP, then ``irq`` and GLB_IRQ_SUMMARY bit 8 with
       GLB_IRQ_ENABLE, W1C and the RC counter
   * - throughput
     - default
     - 32 tracks at 80 Mb/s, 24-row sectors, TREADY low 20% of the time at
       random: no loss, no OVERFLOW. Wrong bits are counted, not failed,
       and the comparison with the model covers them
   * - random_s101_l1 to random_s103_l1, random_s104_l2
     - 1 lane, 2 lanes
     - Three phases of random rate, sector layout, backpressure, and per
       track role, skew, start phase, metric, DC loop and interrupt enables,
       with the loops and a speed offset or with a clip or an asperity
       (below)

The 20, 50 and 80 Mb/s one-lane run with the model comparison is basic_l1.

The reference channel of pre_straddle and lock_ref80 (``loops.txt``) is the
one for which :doc:`units/itr` gives its recommended gains: the target
(40, 1, −34) at every rate, PRE_AMP = 148 and ERR_MIN = 2. The head has one
amplitude at every rate, the equalizer is designed by least squares for the
fixed target from the head's pulse scaled to PRE_AMP, as the zero-gain start
scales it, and the other settings are those of the loop tests. The head's
isolated transitions clip at the ADC, so every row of these tests may carry
erased groups.

Every line of flywheel_lead, pre_straddle, tgt_mu and lock_ref80, ``@slow``
ones included, ran on the current tree in the team simulator (``make test``,
``make lock`` and the ``@slow`` lines named alone), and all pass. The lines that are not
tagged ``@slow`` also run in Verilator in ``make coverage``. Verilator stops
at the first error, so there a failing line names only its first symptom.

Review tests
~~~~~~~~~~~~

The tests below cover rows 42 to 45 and 58 of :doc:`design_review`. They use the
one-lane build and the tasks of ``dv/tb/rft_tb_tests_review.svh``. Each runs
at three seeds, as the lines without a suffix and with ``_s2`` and ``_s3``.
None takes more than 20 s, so all fifteen lines run in ``make test``. In
lane_range_l1 the seed draws the probed slots, offsets and data, and in the
others it draws the media noise and the payloads.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Stimulus and check
   * - tone_search_l1
     - Track 3 carries noise of 12 codes rms and no tone, with QUAL_EN,
       PRE_SEARCH.WINDOW = 4 and a bit period of 1.5 samples, so a window of
       64 interpolants lasts exactly 96 frames (384 cycles). Tracks 0 to 2
       read a six-row sector without the qualifier and with PRE_SEARCH set,
       which opens no window. With SYNC_MISS enabled on track 3 alone,
       ``irq`` must first rise 392 to 424 cycles after the track's first
       front-end word and then exactly every 384 cycles. The span holds
       every strobe phase of the window's last interpolant, the four cycles
       to ``pqual_miss``, framing's next slot and the three cycles to
       ``irq``. Each rise shows TONE_MISS, the testbench clears the status
       bit, and COUNT[SYNC_MISS] equals the rises. The lane-mates count one
       SYNC_FOUND and no SYNC_MISS and show no TONE_MISS, and their rows
       leave whole, without TIMEOUT and without a segment of track 3. A
       SECTOR_ARM in mid-window clears TONE_MISS and gives three closures,
       the first 380 to 408 cycles after S + 2. TONE_MISS stays set while
       the track is disabled, a rising ENABLE clears it, and a disable in
       the middle of that window gives no SYNC_MISS, no count and no
       ``irq`` over three window lengths. POST is ``check_streams.py``
   * - lane_range_l1
     - Lane 0 is moved off its reset values, track 0 gets a SAT count and
       status bit with its enable set, and every register of lane 0 and of
       the global block is read. Then every block from 1 to 15 but 8 gets a
       read and a write of 19 offsets (TRK_CTRL with ENABLE and the
       commands, a W1C of every status bit, COUNT, DET_COMMIT, FIR_COEF
       and others) and of one random offset, each with a random slot. Every
       one must be refused with ``pready`` in cycle S + 2 and, for a read,
       zero read data. Every register read again must equal its first read,
       and ``irq`` must stay high
   * - reg_race_l1
     - Track 1 runs on quiet media, and a forced code of +127 raises SAT in
       cycle e = p + 5 + d for a sample at the port in cycle p
       (:doc:`units/fe`). ``irq`` must rise in cycle e + 3. A W1C of the SAT
       bit is applied at S + 1 = e − 3 to e + 3 with the bit set before: the
       bit must end set for S + 1 ≤ e and clear after, ``irq`` must not drop
       for S + 1 = e and must drop once for an earlier clear. The counter
       turn is taken from the ports (a COUNT read's ``pready`` lies three
       cycles after the turn that answers it). A COUNT write with S = e − 9
       to e + 7, from a count of at least one and then from 0xFF, must read
       1 when the event is raised in the clearing turn's cycle c or up to
       three cycles before it, or after it, and 0 when it is raised in
       c − 5 or earlier. An event raised in c − 4 may reach the counter in
       that cycle's turn or in the clearing one, so 0 and 1 are both
       accepted there. SAT leaves the front end in the cycle of its
       track's turn. The same W1C and COUNT sweeps then run against the
       SYNC_MISS of a silent track's tone search window (track 2), which
       framing raises two cycles before the turn. Its windows close exactly
       384 cycles apart, so the first ``irq`` gives the cycle of every later
       close
   * - deskew_epoch_l1
     - Two phases at 80 Mb/s with ``m_axis_tready`` high one cycle in forty
       until the second sectors' row 0 has been decided. First track 2
       reads two sectors of two rows back to back (a 16-bit postamble,
       SECTOR_ARM 24 bits after the first sector's last codeword) while its
       lane-mates read six rows, then every track does so. The testbench
       records whether the first sector's last row was still unsent when
       the second sector's row 0 was decided, which must hold for track 2
       and for at least one track of the second phase. Every row of every
       sector must be sent once with the written bits, without TIMEOUT or
       OVERFLOW, and every track counts no LATE_DROP, no OVERFLOW and one
       SYNC_FOUND per sector. The scoreboard starts a track's second sector
       when its ROW goes back, with a row base of its own. POST is
       ``check_streams.py``
   * - deskew_third_l1
     - One phase like those of deskew_epoch_l1. Track 2 is enabled 1,500
       cycles after its lane-mates, which read eight rows, and reads three
       sectors of one row back to back. The testbench records whether the
       first sector's row has not left the stream 590 cycles after the third
       sector's row 0 was decided. A popped segment leaves within 14 beats,
       one every 40 cycles, so the row was then still in its ring. That
       must hold. The checks are those of deskew_epoch_l1, with three
       SYNC_FOUND on track 2. POST is ``check_streams.py``

In the last run of ``make test`` on the current tree all fifteen lines
passed, with their POST comparisons where they have one, and so did the
other 42 lines of ``tests.txt`` and ``data.txt`` that are not tagged
``@slow``. ``make test SIM=verilator`` ran the fifteen lines, and all
passed. In tone_search_l1 the first close raised ``irq`` 413 cycles after
the first front-end word, and 394 cycles after S + 2 of the SECTOR_ARM, at
all three seeds, with 23 closes during the sector.
In deskew_third_l1 the first sector's row was still queued at all three
seeds, and track 2's three rows went out with the lane-mates' rows 6 and 7
and in a row of their own after them.
In deskew_epoch_l1 the first sector's last row was still queued
when the second sector's row 0 was decided on track 2 and on three of four
tracks of the second phase, and track 2's new rows went out with the
lane-mates' rows 4 and 5. A copy of the testbench whose probes went
to block 0, a built lane, failed lane_range_l1 with 42 errors: accesses not
refused, ``pready`` in cycle S + 3, and the SAT status bit of track 0 cleared
by a probe's W1C.

Corner tests
~~~~~~~~~~~~

The tests below hold corner cases of the register port, of a short ENABLE
low phase, of the post-processor and of the offset DAC, and three streams
that the output checkers must accept. They use the tasks of
``dv/tb/rft_tb_tests_corner.svh``.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Test
     - Build
     - Stimulus and check
   * - apb_reset_hold_l1, apb_reset_hold_default
     - 1 lane, default
     - A write of GLB_OUT_CFG and a read and a write of a random track's
       TRK_IRQ_ENABLE, each held by the requester (``psel``, ``penable``,
       address and data) while ``rst_n`` falls in cycle S or S + 1 for 1 to
       6 cycles, and with the setup phase in the last cycle of reset. Every
       held transfer must get ``pready`` within 40 cycles of the release. A
       completed write must read back its value, a refused one (PSLVERR) the
       reset value, and a held read must return the reset value. A read of
       GLB_ID and a write and read-back of a track and a global register
       follow each case
   * - enable_blip_l1, _s2, _s3
     - 1 lane
     - Every track reads 400 to 900 cycles of silence after a rising ENABLE.
       Then TRK_CTRL is written 0 and the next transfer, 0 to 2 cycles later
       (8 to 11 in the first phase), sets ENABLE again, which the testbench
       and the model apply 32 cycles after the clear. A sector with a broken
       sync mark follows, its rows flywheeled from the arming, and every row
       sent must carry the written bits. POST is ``check_streams.py``
   * - ppp_mark_flags_l1
     - 1 lane
     - A resync mark before every codeword. On track 0 a saturated sample
       lands on the first bit of the mark before row 2, and the samples
       around bit 30 of row 2 are pulled towards the inverted bit so that it
       is decided wrong. With a single-flip event of REL 5, row 2 must leave
       with PARITY 2, the written bits and reliability 5 at bit 30, and
       COUNT[CORRECTED] must read 1. POST is ``check_streams.py``
   * - fe_hold_band_l1
     - 1 lane
     - Track 0 carries a 7.3-code offset and 3 codes rms of noise, with the
       DC loop on, DC_SHIFT 5 and OFS_HYST 3. Forty times ADAPT_HOLD is set,
       AGC_LOOP is written with OFS_HYST 0 for 12 cycles and then 3 again,
       and the hold is released. Until the first hold every offset code on
       the AFE bus must equal the front end chapter's loop run on the ADC
       codes at the port, in cycle and value. In the held part the front end
       checker's ``a_code_band`` asserts the band of every code
   * - out_late_pop_l1_t2
     - 1 lane of 2 tracks
     - Sixteen rounds of two 12-row sectors at 80 Mb/s with the
       post-processor on and a skew limit of 32. Track 1 has a 16-bit resync
       mark before every second codeword, so it falls behind by 16 bits
       every two rows, and starts 0 to 15 bits (the round number) after
       track 0. Every round must time out a segment of track 1, and
       COUNT[LATE_DROP] must equal its TIMEOUT segments. Over the rounds at
       least one late drop must come while the lane reads beats 0 to 3 of
       the other slot's segment, which the testbench sees on the lane's
       segment read port. POST is ``check_streams.py``
   * - out_lone_passes_l1
     - 1 lane
     - Track 0 alone reads three one-row sectors at 80 Mb/s, each armed
       after the one before has been sent, so each is a pass of its own.
       Three segments must be sent, with three SYNC_FOUND and no LATE_DROP.
       POST is ``check_streams.py``
   * - out_mixed_sectors
     - default
     - Four phases, each with a random skew limit of 16 to 255 and
       ``m_axis_tready`` low 10 to 50% of the cycles at random. Each track
       reads a sector of 1 to 4 rows starting up to 400 bits after the first,
       one track in eight stays off, and every track is disabled between
       phases. The bound checkers and the scoreboard's structure checks judge
       the stream. A fifth phase under a skew limit of 230 starts tracks 5,
       17 and 26, which read a sector in the phase before, 200 to 207 bits
       after the others. Their rows 0 and 1 must be dropped late, their rows
       2 and 3 sent, and COUNT[LATE_DROP] must read 2

In the last run of ``make test`` on the current tree all ten lines passed in
the team simulator, in 6 to 95 s each on a loaded machine
(out_mixed_sectors the longest), and so did the 62 other lines of
``tests.txt`` and ``data.txt`` that are not tagged ``@slow``, whose
``check_streams.py`` comparisons were run again on their dumps with the
model's last change. ``make test-verilator`` passed the eight corner lines
of the one-lane builds and the 59 other lines of builds other than the
default one. Its default build (needed by apb_reset_hold_default,
out_mixed_sectors, regs_default, traffic_default and throughput) was still
compiling after 70 minutes on the loaded machine, so those five lines were
not run in Verilator. In out_late_pop_l1_t2 a late drop came during a segment
read in three of the 16 rounds, with track 1 starting 0, 11 and 15 bits
behind.

Loop tests
~~~~~~~~~~

The tests of ``dv/tests/loops.txt`` run the gain loop, the qualifier, the
timing loop and the LMS together, with a 256-bit preamble, PRE_CFG at
DET_BLOCKS = 1 and ACQ_LEN = 24, the loop gains that :doc:`units/itr`
recommends for the track's rate, AGC_LOOP at ACQ_SHIFT = 10 and TRK_SHIFT =
12, VGA_LATENCY from the AFE model's own latency, and EQ_CFG at STEP = 2.
PRE_AMP is the preamble's sample magnitude at the cell centres, taken from
the channel model through the interpolator. The equalizer is designed for
strobes at the cell centres, where the qualifier puts them, and each sector
is placed off the strobes by a random fraction of a bit, so that every track
acquires from a phase error. The POST step of every loop test is
``check_loops.py``, which compares all streams with the model and then runs
the test's loop checks. ``+loops`` turns the loops on in the tests of the
other lists.
Every loop test runs at three seeds. The line without a suffix runs in
``make test``, and the lines ``_s2`` and ``_s3`` run the same test at other
seeds and are tagged ``@slow``, so they run in ``make test-all``, and
``make lock`` runs those of the lock and gain tests.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Content
   * - lock_20, lock_50, lock_80, lock_default_20, lock_default_50,
       lock_default_80
     - Four tracks at 20, 50 or 80 Mb/s (32 in the lock_default tests), two at
       +1% and two at −1% tape speed: lock by bit 150 of the preamble on every
       track and held to the sync mark's last bit, sync found, LOCKED in
       TRK_STATUS, rows intact. ``make lock`` prints the worst lock bit and
       the late tracks of each test and rate
   * - gain_p6, gain_m6
     - The lock test at 50 Mb/s with a head amplitude error of +6 dB or −6 dB
   * - lock_ref80
     - The lock test on the reference channel at 80 Mb/s and −1% tape speed
       on four tracks, with 1.5 codes rms of noise and the DC loop on
   * - lock_ref80_dc, lock_ref80_fast, lock_sampled80
     - lock_ref80 on a lane of two tracks or on the default build with a DC
       offset of up to 10 codes and the sector starting up to 15 bits late,
       at −1% or, in the ``fast`` lines, +1% (``+speed=1``). The
       ``lock_sampled80`` lines read the sampled-target channel
       (``+sampled_target``, below), where no group may be erased
   * - flywheel_pre_50, flywheel_wide_20, flywheel_wide_80
     - Every track's sync mark is corrupted, so the track flywheels from
       FLAG_PRE. Track 0 reads a clean preamble, track 1 starts 6 dB high
       with the range search on, so the VGA code steps in the search, track
       2 has a dropout over the first 80 bits of its preamble, and track 3
       starts with its VGA code 9 dB low, so the gain loop steps the code
       in acquisition.
       The rows' hard bits are matched against the written sector at every
       shift within a row, and the best shift must be the one that
       :doc:`units/frm` gives: exactly on the codewords with WINDOW = LEN_S
       (flywheel_pre_50), 288 bits late with WINDOW = 320
       (flywheel_wide_*). One SYNC_MISS and no SYNC_FOUND on every track
   * - vga_range_high, vga_range_low
     - VGA code 16 codes (6 dB) too high, so that the peaks clip, or 80 codes
       too low, so that the preamble reads as a dropout, with the range
       search on. Every track must lock on its preamble and read its rows,
       and the VGA code must have moved the right way
   * - slip_hold_speed
     - Tape 0.1% fast with TRK_BIT_PERIOD nominal, a dropout that freezes the
       loop for 600 bits, BOUND = 66: at least one SLIP, rows after the hold
       unsynchronized until a resync mark
   * - slip_hold_offset
     - TRK_BIT_PERIOD holds a 1% offset correctly, a 60-bit hold: no SLIP
       and no LOSS_OF_SYNC
   * - ramp_short, ramp_full
     - One track per lane whose speed ramps from 72 to 80 Mb/s (CI) or from
       20 to 80 Mb/s (``@slow``) at the relative slope 1.8·10^−5 per bit that
       :doc:`units/itr` gives as the limit: every row intact, no SLIP, and
       every decision bit-exact with the model
   * - lms_converge
     - Odd tracks start from a least-squares equalizer for a PW50 of 0.3 bit
       instead of 0.5, and AGC_LOOP.ERR_MIN is 2 as :doc:`units/agc`
       recommends for their targets. The sector holds 480 rows, and after
       the sync mark the noise rises to 8 codes. From bit 1,000 on, the tentative detector's error rate of the
       detuned tracks must be within 1.3 times that of the right ones (the
       1,000 bits of :doc:`units/eq`), and the main tap and the pair
       difference must read back as written. In every 256-bit window of the
       data the mean timing error must stay within 0.05 bit of the cell
       centre, and the amplitude at the equalizer output within 5% of the
       target (the drift limits of :doc:`units/eq`)
   * - asperity_loops
     - A 70-code asperity in row 3 of track 1 with every loop on.
       TRK_LOOP_FREQ, TRK_LOOP_GAIN and FIR_COEF[0] are read while
       TA_ACTIVE is set and must not change, and the rows after it are intact
   * - coef_access
     - 32 FIR_COEF reads and writes at 80 Mb/s with LMS on every track, at
       varying cycle offsets, so that they meet LMS updates of the same
       track and of its lane-mates. Every read must equal the model's
       coefficient of the serving slot, and the equalizer stream must stay
       bit-exact
   * - isolation_loops_l1, sweep_loops_*
     - isolation and traffic with every loop on, at 1/4/10, 2/3/8, 1/2/14
       and the default build

Data-path tests
~~~~~~~~~~~~~~~

The data-path tests are lines of ``dv/tests/data.txt``, all on the one-lane
build. Each has the model comparison as its POST step, except the writer
tests that do not read, whose POST step ``dv/model/check_writer.py``
compares the writer bus alone, and the counter test, which dumps nothing.
Every one of them ends with no wrong bit on a strict track.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Content
   * - loss_of_sync_l1
     - Resync mark before every codeword. Track 1 (N = 2) misses the marks
       before rows 1 and 2, track 2 (N = 1) the same two. Row 2 of track 1
       and rows 1 and 2 of track 2 UNSYNC, row 3 RESYNC, rows 3 to 7 intact,
       status with LOSS_OF_SYNC in row 2 and found again in row 4, counters
       exact, and each status bit raising ``irq`` on its own enable
   * - dead_track_ref_l1
     - Track 2 disabled in row 1, then after a reset the same sectors without
       track 2. The lane-mates' decisions and segments are the same in both
       runs
   * - late_drop_l1
     - Track 3 starts 40 bits late with a skew limit of 8. Its rows are sent
       as TIMEOUT, LATE_DROP equals the TIMEOUT segments, no OVERFLOW
   * - reset_arm_l1
     - SECTOR_ARM in row 2 of track 0: no segment of track 0 from row 2 on,
       status back to ENABLED, lane-mates intact, and a second sector on
       every track read whole
   * - ctx_reset_l1
     - Track 1 in parameter-store mode with a bias on its odd contexts, and
       CTX_RESET in row 2. The store reads back Euclidean-equivalent, and the
       lane-mates' decisions and segments equal those of the same run without
       the reset
   * - irq_events_l1
     - A forced slip, an asperity, a dropout and a frame marker one slot late
       on one lane. Counts exact, each status bit raising ``irq`` on its own
       enable
   * - count_saturate_l1
     - Every sample of track 0 saturated for 320 frames: the SAT counter
       stops at 0xFF, stays there, clears on a write and counts again
   * - write_loopback_l1
     - Four tracks write a sector each at 35 and then at 80 Mb/s, with and
       without resync marks and training bursts and a random precompensation
       table. The written cells, codes, gate and bytes are checked, and the
       read path reads the cells back through the media model with no wrong
       bit
   * - write_underrun_l1
     - Track 0's source stalls in codeword 1, and track 1 sends TLAST two
       bits into codeword 2. Parity and fixed fields of both sectors, UNDERRUN
       1 and 3, and each status bit raising ``irq`` on its own enable
   * - write_tlast_l1
     - Track 0 sends its sector's bytes without TLAST, track 1 one byte more
       with TLAST on it, track 2 as it should. Tracks 0 and 2 write their
       sector bit for bit, track 1 its parity and fixed fields, UNDERRUN is 1,
       1 and 0, and track 0's status bits each raise ``irq`` on their own
       enable
   * - overflow_lead_l1
     - The stream is stalled from the start, and track 0 runs 60 bits ahead
       of the others at 80 Mb/s, so its ring fills first with its row 0
       segment already read. A row must be discarded for it alone. Rows are
       whole, cut after a prefix or discarded, OVERFLOW flags the next row
       sent, the OVERFLOW counters add up to GLB_OVERFLOW_COUNT, and track 0
       counts at least one
   * - flywheel_ahead_l1
     - Two tracks whose data lie within 16 bits. Track 1 misses its mark and
       flywheels 85, 100, 125 and 140 bits ahead of its data, one sector
       each, so its row 0 goes out before track 0 finds its mark. Every row
       of track 0 with SYNC and intact, no TIMEOUT, no LATE_DROP
   * - write_reset_l1
     - Sources that pause 30% and 20% of the time, a block reset in the
       middle of the writes with a register access and a stream offer in the
       first cycle out of reset and no byte taken after it, WRITE_EN cleared
       in mid-sector (gate down by the next register access, a new sector whole)
       and a
       SECTOR_ARM in mid-sector (the gate falls and rises again, and the new
       sector is laid out right)
   * - late_start_l1
     - Track 2 is enabled while the others are in row 3 and reads a sector of
       three rows, which must all be sent intact and in row order on a row
       base of their own, with no LATE_DROP
   * - stall_unsync_l1
     - No track has a found position, and track 3's decisions stop for 4,000
       cycles. The other tracks' rows must all be sent without OVERFLOW
   * - ppp_toggle_l1
     - GLB_PPP_CFG.ENABLE set and cleared with no track in a sector, read
       back
   * - ppp_correct_l1
     - Post-processor on, with single errors, tribits of both sign patterns
       and a five-bit event in the list, on noisy tracks at 80 Mb/s: a sector
       with the Euclidean detector, one with branch constants from a wrong
       target, and one with the threshold at 255. Corrected codewords of even
       parity, counters equal to the segments seen, failing codewords in the
       first two sectors and corrections in both, each status bit of the
       second sector raising ``irq`` on its own enable, and the
       post-processor's words and events against the model

Saturation tests
~~~~~~~~~~~~~~~~

The tests of ``dv/tests/saturate.txt`` drive every event counter of a track
to 0xFF on the one-lane build, next to count_saturate_l1, which does it for
SAT. A unit raises a given event of a track at most once per frame, and most
events come far less often (a resync mark once per codeword, an overflow once
per row), so these are long runs of 65,000 to 210,000 cycles. Each test
counts its events from the stimulus, except saturate_singular_l1, which
watches the engine's event port. Where the stimulus fixes the count, it reads the
counter exactly before saturation, then reads 0xFF after more than 255 events
and again after more of them, checks the status bit, clears the counter with
a write and reads 0. The runs dump nothing and have no POST step. A long
sector goes onto the media model about 64 samples ahead of its bits, because
the model sums over every transition that it holds.

.. list-table::
   :header-rows: 1
   :widths: 20 22 58

   * - Test
     - Events
     - Content
   * - saturate_front_l1
     - TA, DROPOUT, SLIP, SYNC_MISS, FRAME_ERR
     - Four quiet tracks at 80 Mb/s for 282 periods of 48 frames. Track 0
       gets an 80-code baseline step for the first half of each period
       (TA_SHIFT = 2), track 1 a 60-code sine of 16 samples for the first
       half only (ENV_SHIFT = 2, DO_COUNT = 8), track 2 a forced slip in each
       period, and track 3 a tone search window of one block (PRE_SEARCH = 1)
       with no tone, which closes every 16 interpolants. Counts of 100 after
       100 periods, SYNC_MISS within two of the windows closed after 20, then
       0xFF, cleared, and 2 after two more periods. Then the AFE stream moves
       one cycle later every 8 frames, 300 times, with FRAME_ERR at 100 after
       100 steps and at 0xFF on every track
   * - saturate_frame_l1
     - RESYNC_FOUND, RESYNC_MISS, LOSS_OF_SYNC, PARITY_FAIL, CORRECTED,
       LATE_DROP
     - One sector of 514 codewords at 80 Mb/s, every one of odd parity and
       all but row 0 after a 32-bit resync mark, which is searched with
       RESYNC_CFG.WINDOW = 0. The
       post-processor runs with the two single-error events at THRESH = 255.
       Track 0 finds every mark. Track 1 searches for the inverted pattern
       with N = 0, so it misses every mark and stays synchronized. Track 2
       misses every second mark with N = 1, so it loses sync 256 times and
       finds it again each time, with the rows after a miss UNSYNC and the
       next ones RESYNC. Track 3 starts 40 bits late with a skew limit of 8,
       so every segment of it times out and is dropped late. Exact counts in
       row 100, the counters equal to the segments with PARITY 1 and 2, and
       exactly one wrong bit in every corrected codeword
   * - saturate_sync_l1
     - SYNC_FOUND
     - 262 sync marks 48 bits apart on every track, in sectors of no
       codeword, with a SECTOR_ARM after each mark. SYNC_FOUND is 100 after
       100 marks, and no segment reaches the stream
   * - saturate_overflow_l1
     - OVERFLOW
     - A sector of 270 codewords at 60 Mb/s with TREADY low until its last
       row, track 0 60 bits ahead of the others so that its ring fills. The
       count is between 1 and 254 halfway. 264 rows are discarded and one is
       cut, each checked as in overflow_l1
   * - saturate_underrun_l1
     - UNDERRUN
     - Write streams of one byte with TLAST, in a sector of 5 codewords
       (UNDERRUN exactly 5) and then of 262, every written cell checked
   * - saturate_singular_l1
     - SINGULAR
     - The statistics engine on four tracks in a sector of 240 codewords at
       70 Mb/s behind a 512-bit training burst. From row 1 on DET_TARGET is (127, 127, 0) and the media is
       quiet, as in stat_singular_l1, so residuals of ideal value ±254 clip
       and their contexts are singular. Each counter must follow the
       engine's event port, watched on its own, and at least one track must
       pass 255 events

In saturate_singular_l1 track 3 raises 649 SINGULAR events and the others
3 to 28. We have not looked into what makes the rate differ so much between
tracks of the same quiet media.

Statistics engine tests
~~~~~~~~~~~~~~~~~~~~~~~

The tests of ``dv/tests/stat_top.txt`` run the statistics engine in a
one-lane build with the detector in predictor mode, and two of them watch
lane 1 of a two-lane build (the test line defines STAT_LANE). Each track gets a context
reset and then STAT_CFG (CTX_EN, and TGT_EN where the table says so, TGT_MU =
10, MIN_COUNT = 8 unless given) before it is enabled, because the parameter
store resets to zero. At the end every track is held (ADAPT_HOLD), and after
400 cycles its 16 contexts (DET_CTX), its 32 branch constants (DET_TB) and
its SINGULAR counter are read over the register port into
``stat_reads.txt``. The testbench also dumps, into ``stat_l<L>.txt`` of the
watched lane, every
decision word that leaves framing (``frm_dec_valid`` with bit, y, flags,
training bit and hold), the words that reach the engine's own port, every
store write of the engine and every SINGULAR event.

The POST step ``dv/model/rftmodel/stat.py`` runs the floating-point engine of
:doc:`model` on the decision words and compares each read-back context, and
each store write in its cycle, with the model within the tolerance of
:doc:`units/stat`. As that chapter's verification section asks, each solve is
a real solve of the context's moments as the pending register holds them,
that is the chapter's integer moment fields floored to 1/256. A context that
the model never solved since its reset must hold its Euclidean-equivalent
values exactly. ``--port`` takes the words at the engine's port instead, and
``--real-moments`` solves the real moments, which together tell a wiring
fault and a precision limit apart from a solver fault.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and check
   * - stat_learn_k10_l1, stat_learn_k4_l1
     - Four tracks at 50 Mb/s, a training burst of 1,024 bits and 48
       codewords, target adaptation on, K = 10 and K = 4. Every training
       decision must reach the engine with the burst's bit, every context
       read back against the model, no bit error
   * - stat_empty_l1
     - K = 10, a burst of 240 bits, and the tracks held right after it, so
       every solved context rests on a handful of updates from an empty
       start, where the first update has weight 1
   * - stat_hold_l1
     - Two tracks with a burst of 2,048 bits and MIN_COUNT = 40. Track 1
       misses its sync mark and flywheels from the end of its window, so all
       its training decisions carry ``frm_hold`` and none ``frm_train``, and
       no context may be solved. Track 0 finds its mark and learns from the
       same burst
   * - stat_singular_l1
     - The engine starts with a sector whose 64-bit training burst arms the
       tracks, held (ADAPT_HOLD) through it. After the sector, DET_TARGET =
       (127, 127, 0), and 1,000 cycles later, when the sector has left the
       detector, the hold is released on the quiet media. Every s is 0 or
       ±254, so each residual is either media noise about zero or clipped to
       exactly ±127. A context in which r_k−1 or r_k−2 is clipped has an
       empty variance and is singular. Such contexts must keep their reset
       values, every track must count SINGULAR, and the counter must equal
       the model's. The words of the dropout that the quiet media raises do
       not adapt
   * - stat_ctx_reset_l1
     - Four tracks with the engine and target adaptation, twice with a reset
       between. The second run resets the contexts of track 1 in row 12. The
       lane-mates' decisions (bit, reliability, y, flags) must equal those of
       the first run, and every store against the model with the reset
   * - stat_isolation_l1
     - Track 1 with the engine on, three times, its lane-mates carrying data,
       noise and nothing, each with the engine on. Its decisions must match
       exactly, and its store the model
   * - stat_freeze_l1, stat_freeze_lane1_l2
     - Four tracks with the engine and target adaptation. An asperity lies
       400 bits into the training burst of the first track and a dropout in
       row 8 of the second. Training words and data words with FREEZE must
       reach the engine on those tracks and on no other, and every store
       against the model, which adapts on no word with FREEZE on y_k, y_k−1
       or y_k−2. A model that ignores FREEZE gives 291 differences on the
       dumps of stat_freeze_l1
   * - stat_learn_lane1_l2
     - stat_learn_k10_l1 on the four tracks of lane 1 of a two-lane build
   * - stat_race_l1
     - One track with target adaptation (TGT_MU = 10, taken as 12) from a
       DET_TARGET 8 away in T1, whose target must commit at least four
       times. After each commit, which
       starts a refresh, one context (3 to 15) gets
       DET_COMMIT requests back to back for 800 cycles with its
       Euclidean-equivalent values, keeping P1 and P2 in one burst and
       changing P1 on every request in the next. The model must give every
       store write and the final store, and register commits must have
       landed between the refresh's two reads of their context with both
       outcomes (moved by the refresh, and kept as committed)
   * - tgt_mu4_l1 to tgt_mu8_l1, tgt_mu4_default, tgt_mu6_default,
       tgt_mu10_k10_default
     - Every track at 50 Mb/s with every loop, the DC loop and the engine
       with target adaptation (CTX_EN, TGT_EN, K = 10) at TGT_MU = 4 to 8,
       a training burst of 1,000 bits and 3 codes rms of noise. Every row
       as written and SYNC_FOUND 1 on every track. tgt_mu7_l1 runs seed 574,
       a scene at which a step of 2^−7 taken as given diverges, and
       tgt_mu8_l1 is the same scene at TGT_MU = 8. tgt_mu10_k10_default is
       the default build at K = 10 and TGT_MU = 10 with seed 1654. The
       checks are the scoreboard's, with no POST step, and on the four
       tracks of lane 0 no store write and no SINGULAR event of a track
       before its first training word leaves framing
   * - tgt_mu8_ref20_default, tgt_mu8_ref50_default, tgt_mu8_ref80_default,
       tgt_mu10_ref80_default
     - The same scene at 20, 50 and 80 Mb/s with K = 6, TGT_MU = 8,
       MIN_COUNT = 32 and a 24-bit resync mark before every second
       codeword, on the sampled-target channel (below) with DET_TARGET
       (40, 1, −34) and PRE_AMP = 148. tgt_mu10_ref80_default is the
       80 Mb/s scene at TGT_MU = 10 with seed 326. Every row as written, no
       group erased, SYNC_FOUND 1 and RESYNC_FOUND 3 (every mark) on every
       track
   * - ctxpre80_default_s401, ctxpre80_default_s402
     - tgt_mu8_ref80_default with TGT_EN low (``+tgt_off``), so only the
       contexts learn, at seeds 401 and 402. The preamble and the sync mark
       reach the engine with detected bits, and the dropout detector is at
       its reset value
   * - stat_lead_silence_l1, stat_lead_silence_tgt_l1
     - One track at 50 Mb/s with its loops off and DO_THRESH = 0, so the 56
       bits between its enable and its sector reach the engine as ADC
       samples of 0 with no FREEZE, which is more than MIN_COUNT words of
       one context. The sampled-target channel (32, 0, −5) with
       data-dependent coloured noise, a 133-bit preamble, a training burst
       of 1,038 bits and nine codewords, and the engine at K = 7 and
       MIN_COUNT = 52 after a context reset. DET_TARGET is (32, −4, −5)
       with CTX_EN alone, and (32, −4, −6) with TGT_EN at TGT_MU = 11. No
       store write and no SINGULAR event before the first training word,
       every row as written, SYNC_FOUND 1, and the store against the model.
       With TGT_EN the read-back waits 256 bits after the hold, for the
       commit that the bit counter's next wrap can still make and its
       refresh
   * - ppp_erase_l1
     - Four tracks at 80 Mb/s in the Euclidean mode with 10 codes of noise,
       the post-processor on with THRESH = 255, and asperities in rows 3, 7,
       11 and 15 of every track. No codeword with an ERASE or FREEZE decision
       may leave corrected, at least one of them must fail its parity, other
       codewords must still be corrected, and the stream comparison checks
       every word against the model
   * - ber_short_l1
     - The error-rate run below with 60,000 bits per track at a fixed jitter
       of 0.12 bits rms

Every test of the table also runs on two more seeds, as the lines with the
suffixes ``_s2`` and ``_s3``, which are tagged slow, except the tgt_mu
lines. Of those, tgt_mu4_l1 to tgt_mu6_l1 have one more seed (``_s2``,
``@slow``), and the others run at one seed.

The engine takes TGT_MU below the larger of 12 and K + 4 as that value
(:doc:`units/stat`), and every tgt_mu line of the table reads every row.
Four lines show the floor, because each read wrong bits on an engine with a
smaller one. On an engine that took TGT_MU below 8 as 8, tgt_mu4_default
and tgt_mu6_default read 1 and 11 wrong bits on one track each. On an
engine with a floor of 10, tgt_mu10_k10_default read 5 wrong bits on
track 12 at K = 10. tgt_mu10_ref80_default read one wrong bit (track 6,
row 1) on an engine that had the floor of 10 and also adapted from the
words in front of the training burst, so it shows the two rules together
and not the floor alone.

The ``_ref`` lines use the 24-bit resync mark (``+resync_len=24``). At
K = 6 the floor of 2^−12 sets the smallest step, with or without the K + 4
rule. On the engine that took TGT_MU = 8 as given, the scene of the three
tgt_mu8_ref lines also read every row, at the listed seed and at seeds 1 to
15 of every rate, and failed only the checker's assertion on the step, so
those three lines do not show the floor.

Their sampled-target channel (``+sampled_target``) takes the place of the
head. Every bit is a symbol at its cell centre, and the readback sums the
symbols' responses, raised-cosine pulses of roll-off 0.5 weighted by the
target (40, 1, −34) in ADC codes, so its bit-rate samples are the target's
ideal values. It has no transition noise, only the test's Gaussian noise.
stat_lead_silence uses the same channel with the taps (32, 0, −5) and
data-dependent coloured noise in place of the Gaussian noise. Each bit
carries a raised-cosine noise pulse of its own, so the samples at the cell
centres get σ·(w_k + 0.5·w_k−1) of white noise w, times 1.5 where the bit
differs from the one before, with σ = 2 codes (``+lead_noise``), and the
lead-in before the sector stays at code 0.
Its preamble reads about 148 half codes at every rate, and in the ADC dumps
of these lines under ``make test`` no sample passed 117 codes, so it never
clips. The head of the reference channel (``+reference``) does not suit this
test at 20 Mb/s. There its narrow pulses clip the preamble at the ADC (about
one sample in six), and the tone search takes no block that carries FREEZE,
so no track acquires and the tracks whose start phase is far from the cell
centre miss their sync mark.

The model follows the chapter's refresh turns of two contexts (read in
phases 4 and 16, written in phases 12 and 24, with the write-back of a commit
that changed the taps) and the pending lock of a solve. The comparison expects no store write after
the last cycle of the engine dump, because a refresh can still write after
the store is read back at the end of a test.

In the last run with ``make test``, stat_learn_k10_l1, stat_learn_k4_l1,
stat_empty_l1, stat_hold_l1, stat_singular_l1, stat_ctx_reset_l1,
stat_isolation_l1, stat_freeze_l1, stat_learn_lane1_l2, stat_freeze_lane1_l2
and ppp_erase_l1 passed. Their extra seeds (tagged ``@slow``) have not been
run on the current tree. stat_race_l1 and its seeds check the store against the model, with the store checker's bound of
9 cycles from a register request to its acknowledge, which a commit that
waits a frame behind an engine write needs (:doc:`units/sova`). stat_learn_k4_l1 has one early solve of context 0 on
track 1 (cycle 5338) outside the tolerance against a solve of the real
moments (``--real-moments``), with P2 = −57 where 64·p2 is −59.9. Against
the moments of the pending register it lies within the tolerance.

Every line of ``dv/tests/stat_top.txt`` that is not tagged ``@slow`` ran on
the current tree in the team simulator (``dv/run_tests.py`` with the list),
and all passed but the known failure tgt_mu_ref50_l1. stat_singular_l1_s2 and
stat_singular_l1_s3 passed as well.

stat_singular_l1 uses DET_TARGET = (127, 127, 0). A target of (127, 127,
127) would leave many residuals at ±127 minus the media noise, in contexts
with means near the clip and a variance below 1, where :doc:`units/stat`
allows the taps and the singular decision to differ from a float solve, so
the comparison could not judge them. The test has no context that is
solved without being singular, so it checks the singular path and the kept
values, not the solve.

The context reset loads T_b from the target that the engine has committed,
which the detector sees in place of DET_TARGET, and the model does the
same.

Constrained-random test
~~~~~~~~~~~~~~~~~~~~~~~

``+test=random`` (``dv/tb/rft_tb_tests_random.svh``) reads three phases of
sectors, each with a fresh plan drawn from the testbench's splitmix64
generator, so a seed gives the same stimulus in both simulators. We do not
use ``randomize()``, which is slow in Verilator. A phase draws one bit rate
for the whole tape (20, 35, 50, 65, 78 or 80 Mb/s, or any tenth of a Mb/s
between 20 and 80), one sector layout (4 to 6 codewords, a resync mark
before none, every or every second codeword, no training burst or 64 bits
of it), and one of three sink modes: TREADY always high, low at random for
up to 25% of the cycles, or low for up to a quarter of a period of 4 to 32
cycles. Rates and layouts are shared because the tracks of a tape move
together and the scheduler lines their rows up within 64 bits of skew. Per
track it draws the role (data 70%, noise 20%, off 10%), the skew (0 to 60
bits), the start phase, the metric (Euclidean on three tracks in four) and
the DC loop.

A seed also decides whether the acquisition and adaptive loops run for the
whole run. With them, every track gets a speed offset of up to ±0.5% and a
random phase against the preamble. Without them, a data track may get a
clipped sample in row 1 (one in five), whose erasure must land within three
bits of the main tap as in clip_l1, or, in sectors of at least five rows, a
thermal asperity in row 2 (one in five), whose rows may carry errors and
erasures and whose TA counter must rise. In mid-traffic every running
track gets a random TRK_IRQ_ENABLE, read back, and its ENABLED status bit is
read. After a phase the SYNC_FOUND counter of each track must equal the
number of its data phases.

The scoreboard checks every segment, and ``check_streams.py`` compares the
streams, events and segments with the model. ``dv/tests/tests.txt`` runs
seeds 101 to 103 at one lane and 104 at two lanes.

Error rate
~~~~~~~~~~

The error-rate runs read four tracks of one lane at 65 Mb/s with transition
jitter and width noise of the same rms value in bits (half as much again
after a transition one bit earlier) and 1 code rms of additive noise. Each
sector has a 1,024-bit training burst and up to 4,095 codewords, and the
engine runs with CTX_EN, K = 8 and MIN_COUNT = 8 from the first sector on,
without target adaptation. The testbench counts bit errors instead of
failing them. ``dv/model/ber.py`` aligns each written sector with the
decisions, runs the floating-point engine and detector on the same samples
y, and checks that the model's rate lies within a factor of two of 1e-3 and
that the design's is at most 1.3 times the model's.

The error-rate test sets DELTA_SHIFT = 5 in DET_CFG, where the other tests
keep 2. The metric counts 32 units per nat of log-likelihood
(:doc:`units/sova`), so a shift of 5 gives one reliability step per nat and
saturates at 15 nats. With a shift of 2 the reliability saturates at about
1.9 nats, and at a rate near 1e-3 nearly every decision would carry 15, so
the rate per reliability value could not be judged.

``make ber-cal`` finds the jitter (:doc:`model`). ``make ber`` then runs
ber_full_l1 (two sectors of 4,095 codewords per track, with the engine) and
ber_full_euclid_l1 (the same plant in the Euclidean mode) at that setting,
both tagged ``@slow``, and reports per track the design against the model,
the float batch solve, the Euclidean rates, the data-dependent gain of the
model and of the design, and the rate per reliability value. The README
gives the calibrated jitter and the figures of the last ``make ber`` on the
current tree. ``make test`` runs ber_short_l1 at a fixed jitter of 0.12,
which counts 41,376 bits per track and says that it is short of the
target's 500,000. In its last run the design was 0.91 to 1.07 times the
model on the four tracks, with the model at 7.61e-4 and the float
Euclidean detector at 5.178e-3, a gain of 6.80.

Design review rows
~~~~~~~~~~~~~~~~~~

The rows are those of :doc:`design_review`.

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - Row
     - Case
     - Covered by
   * - 1
     - Flags at skips and over filter windows
     - clip_l1 (erasure at 0.24 and 0.96, flags of every stream against the
       model). asperity_loops reads TRK_LOOP_FREQ, TRK_LOOP_GAIN and
       FIR_COEF[0] inside a flagged span, and every loop test compares the
       loop period and the gain loop's codes with the model change for
       change. The target and statistics check waits for a test of the
       statistics engine
   * - 3
     - Log-variance term and metric bound
     - basic_l1 and every POST step (bit-exact bmu and decisions)
   * - 5
     - Missed sync with a training burst
     - sync_miss_l1 (framing). The statistics check waits for the statistics
       engine
   * - 6
     - Cycle slip misframing
     - slip_l1, slip_old_resync_l1, and slip_hold_speed for the long dropout
       at a speed error
   * - 8
     - Release at step j + L
     - skew60_l2, and ``rft_chk_top_dec`` and the dec comparison in every
       test
   * - 9
     - Parameters committed together
     - basic_l1 (store loaded and read back), the parameter-store checker in
       every test
   * - 15
     - Resync mark written before a slip
     - slip_old_resync_l1
   * - 16
     - Flywheeled track ahead of the others
     - flywheel_leader_l1, flywheel_ahead_l1
   * - 17
     - Slip test of a frozen loop
     - slip_hold_speed (slip reported, rows unsynchronized until the next
       resync mark), slip_hold_offset (no slip)
   * - 19
     - VGA code far from its range
     - vga_range_high, vga_range_low
   * - 42
     - Track whose tone never comes
     - tone_search_l1
   * - 43
     - Access to a block of a lane that is not built
     - lane_range_l1, and regs_l1 and regs_default for zero read data on
       every refused read
   * - 44
     - W1C and COUNT clear that meet their event
     - reg_race_l1
   * - 45
     - New sector behind a queued sector
     - deskew_epoch_l1
   * - 58
     - Third sector behind a queued first one
     - deskew_third_l1
   * - 59
     - Servo tape in reverse
     - srv_f1_l1 to srv_r12_l1, srv_lpos_f_l1, srv_lpos_r_l1
   * - 60
     - Servo time base across changes of D
     - srv_ramp_l1, and srv_ramp_full_l1 outside CI
   * - 61
     - Servo acquisition with a wrong pitch register
     - srv_acquire_1_l1, srv_acquire_12_l1
   * - 62
     - Servo head isolation at the output FIFO
     - srv_isolation_l1, srv_overflow_l1
   * - 63
     - Servo position samples next to a dropout
     - srv_dropout_f_l1, srv_dropout_r_l1
   * - 64
     - Servo stripe pairing in LOCK
     - srv_backpressure_l1, srv_lpos_r_l1, srv_alone_h3_l1, srv_realign_l1

Rows 7 and 18 are covered in the model by ``dv/model/test_ppp.py`` (the
tribit on +++ and on +−+ at g = (1, 0.8, 0.2), the single error at
(32, 0, −32), and a tribit that wins over a correct bit with a small gain),
and in the design by ppp_correct_l1, which compares every corrected bit and
reliability with the model. Rows 2, 10, 17
and 19 need the statistics engine, the timing loop or the gain loop. Rows 4
and 11 to 14 are covered by the error-rate and synthesis targets.

Cover points
~~~~~~~~~~~~

The top-level checkers cover a released decision (``c_release``), a beat held
by backpressure (``c_backpressure``) and an accepted OVERFLOW beat
(``c_overflow``). The cover points of the test plan are covergroups of
``dv/tb/rft_tb_cov.sv``, which ``rft_tb_top`` instantiates and binds into
every lane's counter block. They use plain coverpoints and crosses only,
and ``make coverage`` reads their bins from Verilator's coverage data,
because ``get_coverage()`` returns 0 there.

================ ============================================================
Covergroup       Bins
================ ============================================================
cg_plan          Each track's plan at the start of every phase: bit rate
                 (20, 21 to 34, 35, 36 to 49, 50, 51 to 64, 65, 66 to 77,
                 78, 79 and 80 Mb/s), speed offset (−1%, slower, none,
                 faster, +1%), skew (0, up to 20, 40, 60 and 64 bits), role,
                 sink mode, loops on or off and metric, with the crosses of
                 rate with loops and with metric
cg_event         Each of the 16 event codes as it reaches a lane's counters
cg_sync          A loss of sync, and a found sync or resync mark on the same
                 track after it
cg_saturate      A counter read at 0xFF, per event code
cg_reset         Block reset with a track running, ENABLE and WRITE_EN
                 falling, CTX_RESET, PHASE_LOAD and SECTOR_ARM
cg_track_write   An accepted write of every writable track register (each
                 array as one bin)
cg_global_write  The same for the global registers
cg_stream        SYNC, RESYNC, UNSYNC, TIMEOUT, OVERFLOW, an erased group,
                 PARITY corrected and failed on an accepted beat, a beat held
                 by backpressure, and ``irq`` high
================ ============================================================

``make coverage`` fails on a bin that no test hits, unless the bin is named
in ``dv/tests/cover_excluded.txt``. Each line of that list holds the bin's
full name as the report prints it (for example
``cg_saturate.cp_code.code[15]``) and the reason why no test can reach it in a
reasonable run. The list is empty, because every bin is hit.

In the last ``make coverage`` all 168 bins were hit, among them every event
code at a lane's counters and every counter read at 0xFF. count_saturate_l1
saturates SAT and the tests of ``dv/tests/saturate.txt`` the other fifteen
(see Saturation tests). Seeds 101 to 108 of the random test visit every
rate bin with and without the loops, and saturate_overflow_l1 (60 Mb/s) and
saturate_singular_l1 (70 Mb/s) hit the crosses of no loops with 51 to 64 and
66 to 77 Mb/s as well.

Not covered
~~~~~~~~~~~

* ctx_reset_l1 resets a context under traffic with the store loaded by
  registers, and stat_ctx_reset_l1 with the statistics engine.
* The engine tests put FREEZE on training and data words from an asperity
  and a dropout (stat_freeze_l1), not from a saturated sample or a slip.
* reg_race_l1 aims its writes at SAT and at the tone window's SYNC_MISS,
  which reach the counter turn in two of its four phases. No other event
  code is raced.
* The track resets take effect with a pulse in cycle S + 2, and the earliest
  APB transfer after it has its setup phase in cycle S + 4, so the access
  "in the first cycle after the reset" is that one. The output stream is
  not aimed at the first cycle after a track reset, it only keeps flowing
  through it (reset_arm_l1, ctx_reset_l1, dead_track_ref_l1).
* The latency of ``irq`` after a register write is not specified. The tests
  look at ``irq`` four cycles after the write has completed.

Servo demodulator
-----------------

The servo tests drive the four servo readers of ``servo_sample`` from a
pattern source per head and take the records of ``m_servo_*`` with a sink of
their own. The source knows where every frame is, so the tests check the
records against the written tape, and ``dv/model/check_servo.py`` compares
every record and the registers at the end with the model bit for bit
(:doc:`model`).

Pattern source
~~~~~~~~~~~~~~

``rft_tb_servo`` (``dv/tb/rft_tb_servo.svh``) writes the default format of
:doc:`units/servo`: bursts of 5, 5, 4 and 4 stripes at ±6°, d0 = 50 µm, a
pitch of 5 µm, stripes 2.1 µm wide, A to C 100 µm and frames of 200 µm. The
LPOS words follow the sync pattern 0xE8 with 28 data bits drawn per word from
the seed, and each frame's bit moves stripes 2 and 4 of A and B by ±0.25 µm.
The reader moves along the tape with a speed profile (knots with linear
ramps, a slow relative wander, held within 1 to 12 m/s) in either direction,
and across it with an offset, a sinusoidal runout and ramped steps, held
within ±40 µm. Its readback is that of a flux-sensing reader: every stripe
gives a Lorentzian of the head's PW50 at its lower edge and a negative one at
its upper edge, in tape coordinates, so reverse motion gives the
time-reversed profile. Gaussian noise, amplitude steps and removed stripes or
bursts are added per head, and the sum is rounded and saturated to the 8-bit
code. Each head has its own random streams, so a head's samples do not depend
on the other heads.

While it runs, the source records the cycle in which the reader passes A1,
C1, the first and the last stripe of every frame, the true offset at the A-B
and C-D midpoints, the speed, the LPOS bit and the removed stripes. The
tests read these to map each record to its frame.

The readers are idle (code 0) in every read channel test, and
``m_servo_tready`` stays high there. The sink checks in every test that a
waiting record stays unchanged until it is taken and carries TLAST, and that
``m_servo_tvalid`` is low in reset. TREADY can be low in stall windows and
for a random share of the cycles.

Signal-to-noise ratio
~~~~~~~~~~~~~~~~~~~~~

The tests set the noise of each head so that the peak of an isolated
stripe's positive pulse is 20 times the noise rms (26 dB), and PW50 is drawn
from 0.9 to 1.1 µm per head (1 µm nominal, 7 to 83 samples from 12 to
1 m/s). The amplitude scale is 80 codes, which puts the pulse peak at about
76 codes and the noise rms at about 3.8 codes. The specification gives no
servo SNR of its own, so the accuracy runs use this one.

Checks against the pattern
~~~~~~~~~~~~~~~~~~~~~~~~~~

A record belongs to the last frame whose final stripe the reader passed
before the transfer, and the later records of a lock follow their FRAME
count. For a frame that lost no stripe, the record must be good with both
samples valid, the speed within 1% of the A-to-C interval of the pattern,
the LPOS bit as written unless it is erased, and both PES values within
1 µm of the true offset, plus the change of the offset from the frame
before to the frame after, because the parallel intervals see the lateral
motion. At 12 m/s srv_f12_l1 and srv_r12_l1 show an rms error of 0.19 to
0.46 µm per head and sample over all their frames, the lateral step and the
lower amplitude included (``make test``). Values outside the bound are
printed, and a head fails with more than one plus one in 200 of them or with
any beyond three times the bound, because a 2,000-frame run met two per
speed and direction. Noise may
erase the LPOS bit of a whole frame, as the chapter allows, and a test
fails when that happens in more than one record plus one in ten. A frame that lost a
stripe must come bad with no valid sample and an erased bit, and so must
the frame after one whose last burst lost a stripe between two others,
because the burst's tail arrives as a stray burst of that frame. Every frame
between a head's first and last record must have a record, except where a
test expects drops.

Lock is measured from the enable. A frame counts as whole when its first
stripe comes at least one pitch after the enable, and the first record must
be a good LOCK record with FRAME 0, belong to the first or second whole
frame, and be sent before the third begins. The acquisition tests, whose
pitch register is off by a factor of 4, allow one frame more, because SEARCH
learns the pitch from its eighth interval. So does the reacquisition after a
loss, because the noise of the empty frames leaves short intervals in the
history.

Checkers and proof
~~~~~~~~~~~~~~~~~~

Every top-level test binds the servo checkers ``rft_chk_srv_*`` into the
servo units. ``make formal`` proves the output FIFO (``srv_fifo_prove``,
unbounded by k-induction at depth 6, with ``srv_fifo_cover``): each accepted
record leaves once, unchanged and in its head's order, TVALID is high
exactly while a record is held, a head never holds more than two records, a
record is dropped exactly when its head holds two, the round-robin choice,
and TVALID, TDATA and TLAST held until the transfer. ``rft_chk_srv_out``
holds the same properties as concurrent assertions in every test. Both
tasks pass in ``make formal`` (see Proofs).

Servo tests
~~~~~~~~~~~

The tests are the lines of ``dv/tests/servo.txt``, each on the one-lane
build except srv_regs_default, and each with ``check_servo.py`` as its POST
step. Every run prints its check count.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Test
     - Seed
     - Content
   * - srv_regs_l1, srv_regs_default
     - 101, 102
     - GLB_CONFIG bit 16, reset values and stored bits of every servo
       register of heads 0 to 3, read-only registers, refused offsets and an
       unaligned address with PSLVERR, block 10 refused, then one bad frame
       on head 2: BAD_FRAME status, ``irq`` and summary bit 9, W1C and RC
       rules, SRV_LAST against the last record
   * - srv_alone_h0_l1 to srv_alone_h3_l1
     - 103 to 106
     - One head on, the others idle: heads 0 and 1 at 12 m/s forward and
       reverse, heads 2 and 3 at 4 m/s forward and reverse. Like every
       srv_run test, each head has a speed wander of 0.3% over seven
       frames, its amplitude at 70% from 40% of the run and at 115% from
       70%, and a lateral step of 8 µm over two frames at half the run
   * - srv_f1_l1, srv_r1_l1
     - 107, 108
     - Four heads at 1 m/s, forward and reverse, five frames, lock
   * - srv_f4_l1, srv_r4_l1
     - 109, 110
     - The same at 4 m/s, ten frames
   * - srv_f12_l1, srv_r12_l1
     - 111, 112
     - The same at 12 m/s, 30 frames
   * - srv_ramp_l1
     - 113
     - Each head goes down and back up by 3% of the speed a frame (a tape
       accelerating at 200 m/s² reaches that at 1.25 m/s) across one pair of
       D thresholds: 5.2 and 6.5 m/s (head 0), 2.6 and 3.3 m/s (head 1,
       reverse), 1.3 and 1.6 m/s (heads 2 and 3, head 3 in reverse).
       SRV_STATUS is read every 2,800 cycles, every D from 0 to 3 must be
       seen, and D must keep the true pitch over 2^D within 32/1.09 to
       80 × 1.09 samples, the rule's band widened for the lag of the tracked
       pitch. No frame may be bad or missed. The position error across the
       D changes is the model's to judge
   * - srv_acquire_1_l1, srv_acquire_12_l1
     - 114, 115
     - PITCH_INIT a quarter of the true pitch on heads 0 and 1 and four times
       it on heads 2 and 3, at 1 and 12 m/s: lock and good records. The
       register is the block's, so each pair is enabled right after its
       value is written
   * - srv_dropout_f_l1, srv_dropout_r_l1
     - 116, 117
     - Head h loses burst h (A, B, C, D) of one frame and one stripe of burst
       h + 1 of a later frame: bad records for both, good frames on both
       sides, the BAD count and no loss. A stripe lost inside the last burst
       to arrive splits it, and the tail makes the next frame bad as a stray
       burst, as the chapter reads (heads 2 forward and 3 reverse)
   * - srv_loss_l1
     - 118
     - Six frames without stripes on one head at a time, nine frames apart,
       with the block's LOSS_COUNT written as 4, 1, 0 and 2 before heads 0
       to 3 reach theirs: that many bad records with LOCK low on the last,
       one LOSS per head, reacquisition within two whole frames, LOSS status,
       ``irq`` and summary bit 9
   * - srv_disable_l1
     - 119
     - Head 1 disabled just after a frame close: no record of it later than
       8 cycles after S + 2, state disabled, and after a new enable FRAME 0
       and lock. The other heads miss nothing
   * - srv_isolation_l1
     - 120
     - Head 0 three times with the same pattern, the others carrying
       patterns, noise (enabled in reverse with PES_K, PES_R0 and interrupt
       enables of their own) and nothing, and TREADY low for four frames in
       the same place. Its records, and so its FRAME steps, must be
       identical, the stall must have cost it a record with its OVERFLOW
       status bit, and the block's OVERFLOW count must equal the FRAME steps
       of every head
   * - srv_lpos_f_l1, srv_lpos_r_l1
     - 121, 122
     - LPOS words at 12 m/s, each head's WORD status bit polled every 1,200
       cycles: each head's words in order, the block's counts and the ERASED
       flags against the words that the specification's framer finds in the
       written bits, erased bits left out. Head 3 loses a stripe in a data
       frame of its second word, head 2 one sync frame of it (a sync bit of
       0, so the word is still found) and head 1 two (the word is lost)
   * - srv_backpressure_l1
     - 123
     - Four heads at 12 m/s with TREADY low 20% of the cycles: no record
       lost, OVERFLOW 0
   * - srv_overflow_l1
     - 124
     - Four heads on the same frame positions, TREADY low for five frames:
       each head keeps two records and drops three, OVERFLOW 12 for the
       block, each head's status bit and ``irq``, and round-robin order
       after the stall
   * - srv_reset_block_l1
     - 125
     - Block reset with a record waiting and an APB read in flight, an APB
       write of SRV_SYNC (a Block register) in the first cycle out of reset
       read back through every head, every head disabled with its registers
       at reset and no record, then lock after a new enable
   * - srv_reset_enable_l1
     - 126
     - Head 2's ENABLE low in mid-traffic with a read of its state in the
       first cycle the port is free (S + 4); its LPOS word and status kept
       and no record of it, while SRV_LAST and the FRAMES count follow the
       other heads' records on the stream, other heads intact, then FRAME 0,
       lock and no valid LPOS word after the new enable
   * - srv_realign_l1
     - 127
     - ``servo_frame`` moves one cycle later in mid-traffic: the head order
       follows it, every head restarts as on an enable and locks again with
       FRAME 0, and no frame is missed before or after
   * - srv_scope_l1
     - 128
     - Four heads in LOCK at 12 m/s. SRV_FRAME_CFG with LPOS_THR 63 written
       through head 2's address reads the same through every head and erases
       the LPOS bit of every head's later records. PES_K 0 written through
       head 1's address reads back on head 1 only and zeroes head 1's
       position samples only
   * - srv_last_l1
     - 129
     - SRV_LAST_LO and SRV_LAST_HI read 0 before the first record, and HI
       reads 0 after a block reset until the first LO read while records
       arrive. Eight LO reads through the four heads' addresses return the
       last record taken from the stream by the cycle after the read, and HI,
       read after five more records or right away, returns its upper half
   * - srv_counts_l1
     - 130
     - Heads 1 and 3 each lose a burst: the block's counters hold the events
       of all heads, read the same through every head's address, and clear
       through any head's address, also while records arrive (the count is
       the records taken since the write's effect). Then head 0 runs four
       times on the same samples from a block reset, and a write to
       SRV_COUNT_FRAMES whose edge ends cycle e − 1, e and e + 1 of its
       second record leaves 1, 1 and 0 (the event in the write's cycle wins)

Results
~~~~~~~

In the ``.ci/run`` of the current tree (see CI stages) the 30 top-level
servo tests and the 24 tests of the two servo unit lists
(``servo_frame.txt``, ``servo_front.txt``) passed in ``make test`` with
their POST and PRE steps.

Servo unit benches
~~~~~~~~~~~~~~~~~~

Two units have benches of their own, because their edges are hard to reach
from the servo input. ``dv/units/servo_frame`` drives the frame logic and the
LPOS framer with stripe times, and ``dv/units/servo_front`` drives the
conditioning, pulse, divider and position units with samples. Each test's
PRE step writes the case from the chapter's rules with its own
implementation of them (``frame_case.py``, ``srv_front_case.py``), and the
bench compares every close, word or pulse with it. Both benches read their
cases through ``dv/units/rft_unit_case.svh``, as the read channel's unit
benches do.

=========================== ===================================================
Test                        Edge
=========================== ===================================================
servo_frame_window          A burst exactly at T/8 and 3T/8 and 1/128 sample
                            before, both directions, with T chosen so that 3T
                            is no multiple of 8
servo_frame_stray           −T/16 and 15T/16, both directions
servo_frame_extra           A joining stripe at I = P >> 1 and one step below,
                            in LOCK both ways and in SEARCH
servo_frame_burst           I = 1.5·P and one step above, and the 2·P burst
                            timeout
servo_frame_sync            One and two erased sync bits, and a bad frame's 0
                            where the pattern holds a 0 and a 1
srv_front_limits            The SEARCH pairing limit (t₂ − t₁ = 256 samples
                            and 1/64 sample either side) and the LOCK limit
                            48·P_int, also where it is no whole sample
srv_front_threshold         A peak exactly on the threshold and one step
                            above, both polarities, and a plateau
=========================== ===================================================

The case writers were run with each of these rules moved by one step, and
every such change moved the expected closes or pulses, so each case can fail.
No RTL fault was planted for them.

Accuracy runs
~~~~~~~~~~~~~

The runs tagged slow in ``dv/tests/servo.txt`` take 500 frames of each of
the four heads, 2,000 frames per speed and direction, at 1, 4 and 12 m/s
forward and reverse (srv_acc_f1_l1 to srv_acc_r12_l1, seeds 131 to 136),
LPOS words in each direction with 30 words per head (srv_acc_lpos_f_l1 and
srv_acc_lpos_r_l1, seeds 137 and 138), and the full ramp from 12 to 1.25 m/s
and back by 3% a frame on every head (srv_ramp_full_l1, seed 139). Their POST step is
``dv/model/servo_accuracy.py``. They run only in ``make test-all`` or by
name. The table gives the last run of ``make servo-accuracy`` on the
current tree (``JOBS=3``, the 1 m/s runs in about 13 minutes each), in which
all nine passed. Every folder at 4 and 12 m/s also passed ``check_servo.py``
bit for bit. The ratio is the design's rms position error over the float
demodulator's, on the samples that both give as valid. The PES values out
of bound stay within the allowance of one plus one in 200 records per head
(Checks against the pattern), and the LPOS runs read 120 of 120 words in
each direction equal to the written words.

================== ======= ============ =========== ===== ==========================
Run                Samples Design rms   Float rms   Ratio Testbench checks
================== ======= ============ =========== ===== ==========================
srv_acc_f1_l1      3,990   186.0 nm     187.8 nm    0.991 pass
srv_acc_r1_l1      3,990   151.3 nm     143.9 nm    1.052 pass
srv_acc_f12_l1     3,992   231.9 nm     241.1 nm    0.962 2 PES values out of bound
srv_acc_r12_l1     3,992   258.8 nm     246.4 nm    1.050 2 PES values out of bound
srv_acc_f4_l1      3,988   288.8 nm     298.4 nm    0.968 3 PES values out of bound
srv_acc_r4_l1      3,990   323.7 nm     303.5 nm    1.066 1 PES value out of bound
srv_acc_lpos_f_l1  8,674   194.8 nm     199.9 nm    0.974 pass, 120 words
srv_acc_lpos_r_l1  8,680   196.9 nm     186.4 nm    1.056 pass, 120 words
srv_ramp_full_l1   1,336   889.5 nm     889.1 nm    1.000 pass
================== ======= ============ =========== ===== ==========================

Servo cover points
~~~~~~~~~~~~~~~~~~

``dv/tb/rft_tb_servo_cov.sv`` samples the servo stream and the register
port only.

================ ============================================================
Covergroup       Bins
================ ============================================================
cg_srv_record    SPEED of a good record in each band in which D settles:
                 above 6.5 m/s (D 0), 3.3 to 5.2 (D 1), 1.6 to 2.6 (D 2)
                 and below 1.3 m/s (D 3)
cg_srv_status    STATE disabled, SEARCH and LOCK, and D 0 to 3, from reads
                 of SRV_STATUS
cg_srv_direction Forward and reverse, from SRV_CTRL writes that set ENABLE
cg_srv_lock      A head's first LOCK record (SEARCH to LOCK) and a record
                 with LOCK low after LOCK (LOCK to SEARCH)
cg_srv_bad       A bad frame
cg_srv_overflow  A head's OVERFLOW status bit read set, per head
cg_srv_word      A valid LPOS word read, clean and erased
================ ============================================================

In the ``.ci/run`` of the current tree ``make coverage`` hit all 22 servo
bins, among the 190 of the whole test plan (see Coverage). The servo's units
reach 100% of lines and branches except the position unit (104 of 112 lines,
15 of 16 branches) and the LOCK placement of the frame logic (25 of 26
branches).

Fault table
-----------

The deliberate test bugs of ``dv/mutants/mutants.tsv`` are one-line RTL
faults. ``make mutants`` applies each one to a copy of the tree and runs the
whole table in CI: a row with a test runs it on its copy, an equivalent row
reruns its proofs on the tree and a faulted copy, and the two waived rows are
listed with their reasons. A test that fails kills its row, and so does the
testbench's cycle watchdog. A build error, a wall-clock time-out or an
undecided proof is never a kill or a proof, and it fails the target.

The table holds 81 rows, 42 control and 39 data. The first two draws gave 42
rows, of which twelve left (eleven whose line is gone and one that does not
build). A third draw (M045 to M062, seed 3) added 18 rows across the front
end, equalizer, framing, post-processor, segment buffer, lane registers, write
formatter, control block, output scheduler and detector back end, and left
out the files that were then being rewritten. Three later draws (M100 to
M117) covered those files once they had landed, a fourth (M118 to M125) the
servo demodulator's units, and a fifth (M126 to M129) the servo units after
their rework, as described below. Every draw was committed before any of its
rows ran, and no fault has been rewritten or redrawn.

============================= ======= ========================================
Status                        Rows    Note
============================= ======= ========================================
Killed                        55      by the row's test, run on its copy
Equivalent                    22      eqy, Yosys's equiv passes, or a proof
                                      from reset (``dv/mutants/equiv.py``)
Waived                        2       M009 and M118, reasons in the table
Survived                      2       M047 and M134, known issues (see
                                      below and :doc:`known_issues`)
============================= ======= ========================================

In the ``.ci/run`` of the current tree, ``make mutants`` with ``JOBS=8``, the
core count as CI sets it, ran all 81 rows in 281 s on an eight-core machine
with no other job running. It printed 55 killed, 22 proved equivalent, 2
waived, 2 survived (M047 and M134, listed as known survivors), 0 not built
and 0 undecided, timed out or not run. A whole-table run uses about 22 to
27 minutes of processor time, most of it in the eqy proofs. Each test step
has 300 s (``MUTANT_TIMEOUT``), well above the 127 s of the slowest test
under load, and each proof file 1,200 s (``EQUIV_TIMEOUT``). On a machine
that other jobs kept at a load average of 60 to 177, the eqy proofs of M014,
M019, M020, M038, M039, M042, M044 and M128 had no answer within 1,200 s,
and with ``EQUIV_TIMEOUT=3000`` they passed in 554 to 1,679 s.

Of the third draw's rows, M046 and M052 are killed by
``loss_of_sync_l1`` and M055 by ``overflow_lead_l1``, which was written for it.
M030, which adds a fractional bit to the asperity and dropout filters, is
killed by ``fe_detect_edges`` (``dv/units/fe/tb_fe_env.sv``). That test steps
each track between two levels at settings where a filter crosses its
threshold within a few units of 2^−8 h, and it checks every TA and DROPOUT
event against the chapter's filter arithmetic.
Of the rows that change only a reset value, M002 and M035 are proved from
reset by k-induction and M006 by ABC's dprove, and M047 is not equivalent at
its unit's ports (see below). M016 (a state moved to an unused code), M054
(an index with an upper bit that stays 0) and M038 at two and three tracks a
lane are proved by k-induction over both designs with a map of the changed
register.
M038 and M042 are proved at two, three and four tracks a lane.
M041 widens the qualifier's state field by a bit that stays 0 and moves
every later field of the ring word up by one. ``M041.reset`` proves it by
k-induction with each 154-bit ring entry of the changed design mapped onto the
153-bit entry of the original and the new bit held at 0 (``shared = 1``,
bitwuzla), at two, three and four tracks a lane. M013 resets the gain unit's
code last sent of ring stage 3 to all ones. That code is compared only while
the slot's fresh flag is low, and a used fresh slot always sends and stores
its codes, so no test can see it. ``M013.reset`` states this as a relation
over the ring (fresh flags equal, and codes equal where the flag is low) with
every other register equal, and ABC's dprove proves it from reset at two,
three and four tracks a lane. The k-induction of the same wrapper was stopped
without an answer after 9 min with yices and 4 min with bitwuzla, and abc pdr
kept timing out on one assertion.
``flow.rst`` describes the three kinds of proof.

The rewritten qualifier, timing and gain units got ten rows (M100 to M109,
seed 100, five control and five data). Once they had landed, the statistics
engine and parameter store got four more (M110 to M113, seed 101, two control
and two data, without the generated table ``rft_stat_tables.v``), and the
branch metric and ACS units four (M114 to M117, seed 102, two control and two
data). Each draw was committed before any of its rows ran. M107 left the table
because its narrower ring word does not build.

====== ====== ======= ============================================================
Row    Unit   Kind    Result
====== ====== ======= ============================================================
M100   itr    control proved from reset by k-induction (``M100.reset``)
M101   agc    control killed by ``agc_loop_1`` (the checker's reset assertion)
M102   agc    control killed by ``agc_loop_1``
M103   agc    control killed by ``agc_loop_1``
M104   agc    control proved from reset by dprove, register free (``M104.reset``)
M105   itr    data    killed by ``itr_restart``
M106   itr    data    killed by ``itr_loop_1``
M108   pqual  data    killed by ``itr_acq_1``
M109   agc    data    killed by ``agc_loop_1``
M110   sova   control killed by ``sova_bmu_predict``
M111   stat   control killed by ``stat_empty_start``
M112   sova   data    killed by ``sova_bmu_ctxreset``
M113   stat   data    killed by ``stat_target``
M114   sova   control killed by ``sova_bmu_mixed`` (the ACS checker's restart word)
M115   sova   control killed by ``sova_bmu_mixed`` (the ACS checker's restart word)
M116   sova   data    killed by ``sova_bmu_predict``
M117   sova   data    killed by ``sova_bmu_maxmetric``
====== ====== ======= ============================================================

M112 changes ADD_E, which only a context reset loads, so its test is
``sova_bmu_ctxreset``.

The servo demodulator got eight rows (M118 to M125, seed 103, four control
and four data), drawn with ``--units srv`` from the ten ``rft_srv_*.v`` files.
``rft_servo.v`` was left out, because it only wires the units together. The
draw was committed before any of its rows ran. Each row's test is the
cheapest one that reaches its unit. The register file and the output queue
sit only in the top-level testbench, so their rows run srv_regs_l1, and the
other units run their unit tests. The rework of the servo for area removed
the lines of M120 (a per-head configuration reset), M123 and M125 (two
differences of the frame logic, now formed in ``rft_srv_burst.v``), so those
rows left the table, and a fifth draw (M126 to M129, seed 104, two control
and two data, ``--units srv``) took four rows from the reworked files. That
draw was committed before any of its rows ran.

====== ====== ======= ============================================================
Row    Unit   Kind    Result
====== ====== ======= ============================================================
M118   srv    control waived (see below)
M119   srv    control killed by ``srv_regs_l1`` (the register checker's status and
                      interrupt assertions)
M121   srv    control killed by ``srv_regs_l1`` (the register checker's
                      acknowledge assertion and a refused read)
M122   srv    data    killed by ``srv_front_mixed_1`` (stripe times against the
                      chapter's arithmetic)
M124   srv    data    killed by ``srv_front_mixed_1`` (the divider checker's bound
                      on each ratio)
M126   srv    control killed by ``servo_frame_pitch`` (the pitch at the start of
                      SEARCH)
M127   srv    control killed by ``srv_front_mixed_1`` (ratio visits of the
                      divider)
M128   srv    data    proved equivalent (``M128.eqy``, see below)
M129   srv    data    killed by ``servo_frame_basic`` (stripe numbers of the frame
                      sums)
====== ====== ======= ============================================================

M118 makes the output queue's loop over the heads count down from 0, the same
kind of fault as M009. Every evaluation of that block then runs about 2^31
passes, and the simulation stalls at time 0. Its test srv_regs_l1 and a second
try with srv_f12_l1 both stood at time 0 until their wall-clock limits of
300 s and 240 s ended them, while the unchanged tests pass in 11 s and 15 s.
The simulator's own note said that time 0 had stood for 120 s. A time-out is
no kill, and the cycle watchdog cannot fire within a single time step.
The row is not equivalent, because heads 1 to 3 would never queue a record,
so it is the table's second waived row, with ``in_ci`` 0, for the same reason
as M009. Its line is still in the output FIFO.

M128 widens the frame sums' field so that it reaches past the top of the
frame logic's data word. The simulator takes the select, writes to the bits
past the top are dropped and reads of them feed no port, because the sums
unit keeps its own port width, so servo_frame_basic passed with the fault.
``M128.eqy`` proves the frame logic with the fault equal to the unchanged one
with eqy (SAT strategy, depth 5), in 143 s. The proof reads the faulty copy
with slang's range check off (``-Wno-range-oob``), because the reader
refuses a constant select past the end of a vector.

Rows that came back
~~~~~~~~~~~~~~~~~~~

Nine rows of the first two draws survived and then left with their lines,
when the logic under them was moved or rewritten: M004, M007, M011, M018,
M025, M032, M033, M036 and M037. The logic itself was still there, so each
came back as an extra row with its original fault, placed with ``draw.py
--add`` on the line that now does the same job. M036 and M037 held two fields
of the qualifier ring through reset, and the ring is now packed and reset on
one line, so both came back as M137. The rows were committed before any of
them ran.

====== ====== ======= ================================ ===========================================
Row    Unit   Kind    Was                              Result
====== ====== ======= ================================ ===========================================
M130   lregs  control M004, a track's default read      killed by ``regs_l1``
                      data
M131   frm    control M007, the count at the start      killed by ``basic_l1``
                      of TAIL, now in
                      ``rft_frm_track.v``
M132   ctrl   control M011, the reset value of the      proved from reset (``M132.reset``)
                      write data register
M133   lregs  data    M018, upper bits of the           killed by ``regs_l1``
                      SECTOR_CFG2 image
M134   sova   data    M025, the trellis state count,    survived (see below)
                      now SOVA_STATES
M135   lregs  data    M032, upper bits of the           killed by ``regs_l1``
                      FE_ASYM image
M136   pqual  control M033, the reset value of FPREV,   proved from reset (``M136.reset``)
                      now a field of the ring's
                      reset word
M137   pqual  control M036 and M037, ring fields        killed by ``itr_acq_1``
                      held through reset
====== ====== ======= ================================ ===========================================

M131 starts the TAIL count at all ones instead of 0, so the track stays
active past the two slots of TAIL. The framing
checker's ``a_tail_two_slots`` follows the chapter's rule, that a track stays
active for the slot after its last bit and leaves the sector in the next, and
it fires in ``basic_l1``. M132 resets the control block's write data to all
ones. That register is read only in the state that completes a write, and the
only way into that state loads it from the bus, so ``M132.reset`` proves the
pair by k-induction with the write data equal wherever it is read. M136 sets
FPREV of every ring entry to 1 at reset. A slot's first valid sample
overwrites it, and it is read only through the freeze of the timing error,
which needs ACQ, so ``M136.reset`` proves the pair with FPREV free until the
entry reaches ACQ or LOCK.

M134 sets SOVA_STATES to 17. The extra ACS state reads branch metrics past
the end of the branch metric unit's output, no state has it as a
predecessor, the best-state search covers four groups of four states, and
the traceback and the reliability update index their words with a 4-bit
state. By reading, the detector's output is unchanged, so ``sova_mixed``
passes with the fault and no test can kill it. The fault also widens the
survivor memory words and changes their macro tiling (the delta banks from
one 128x64 macro to two), so no unit below ``rft_sova`` can carry the proof.
The ACS unit's decision and delta outputs gain the extra state's bits, which
differ, and only the traceback and the reliability update drop them. A proof
from reset of ``rft_sova`` with the RAM wrapper and the macro models, in the
form of ``dv/mutants/eqy/ID.reset`` (k-induction, bitwuzla), was tried with
``python3 dv/mutants/equiv.py M134`` and a 900 s limit. The limit ended it
in its first Yosys step, which reads the design, flattens it and maps its
memories to flops.
The proof is undecided, and no counterexample was found. The two designs
would also have different registers (the second macro of each delta bank),
which the check from reset does not accept. The row stays in the table as
survived and is listed in
:doc:`known_issues`. ``make mutants`` reports it as a known survivor, which
does not fail the target, and it fails if a row with another status survives.

Rows that moved
~~~~~~~~~~~~~~~

A row whose line moves keeps its text, and ``draw.py --relocate --since REV``
follows each line through the diff of its file. The changes to the control
block, the track registers, framing, the post-processor and the output
scheduler moved 19 rows (M003, M012, M016, M023, M029, M034, M045, M046,
M048, M050, M051, M055, M056, M058, M059, M130, M132, M133 and M135), and
the qualifier's even-block test and the statistics engine's TGT_MU floor
moved five more (M108, M111, M113, M136 and M137). The
front end's band test of held words split the line of M049 into three
branches, so its line is gone, and M049, which was killed, left the table.
M052 and M131 stand on lines whose text occurs more than once in
``rft_frm_track.v``, which the diff places where a search by text cannot.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

``make mutants`` and ``make mutants-equiv`` rerun the proof of every
equivalent row on the tree (``doc/flow.rst`` describes them), and in the
``.ci/run`` of the current tree every one of them passed (above).
``M059.equiv`` runs ``equiv_simple`` and ``equiv_induct`` over every
register and output and reads the RTL with read_slang, because Yosys's own
reader does not get through ``proc`` on the scheduler's loops within the
1,200 s limit.

The proofs from reset are unbounded. Both designs are in reset in step 0, a
register without a reset in both starts at any value, the same in both, and
a register that a row leaves without its reset starts at any value in the
changed design. M002, M035, M041 and M100 are proved by k-induction, and
M006, M013 and M104 by ABC's dprove, because k-induction had no answer
within minutes on ``rft_eq`` and ``rft_agc``. M002, M006, M013, M035, M041
and M104 are proved at two, three and four tracks a lane (the ``[reset
tpl2]`` and ``[reset tpl3]`` sections of their files), M006 at the default
of ten equalizer taps only. M100's unit has no parameter.

M047 is not equivalent at the ports of ``rft_ppp_corr``, so it stays a
survivor. The changed ``keep_r1`` keeps its kept event through reset, and
the event goes round the ring of four until the slot's ENABLE is low or a
codeword's bit 0 arrives. The check, run with these inputs fixed, gives:

============ ==================================================================
Stimulus     ``keep_r1`` holds a valid kept event at reset. Tracks 0 and 3 are
             enabled from the third cycle after reset, when track 3's first
             decoded bit arrives as the last bit of a codeword (``in_cw`` 1,
             ``in_bitpos`` 63, ``in_y`` 190). Two more bits of track 3
             follow, four and eight cycles later, with ``in_cw`` 0.
Expected     At the close of that codeword (``corr_close`` for track 3, cycle
             17), ``corr_keep_metric`` is 24, the event of the new bits.
Seen         ``corr_keep_metric`` is 2072, the event left from before reset.
============ ==================================================================

Within a track, framing's bit positions go up by one from word to word and
a new codeword starts at 0, so a slot's first codeword bit after a reset or
a rising ENABLE is expected at bit position 0, and the lane should not give
the unit this stimulus. A proof under that input contract needs assumptions
on the unit's inputs, which the check from reset does not take yet. It was
not run, so no proof covers the row at the unit or the lane. A unit
test can kill the row with a reset taken while a kept event sits in
``keep_r1``, followed by this stimulus.

The eqy rows take most of a proof run's time, because eqy splits the unit into 50 to
3,448 partitions (M040 and M020) and proves each in its own Yosys run. In
the target the eqy rows run with three partitions at once.

====== ====== ==================================
Row    Unit   Proof files
====== ====== ==================================
M002   sova   ``M002.reset`` (3 builds)
M006   eq     ``M006.reset`` (dprove, 3 builds)
M013   agc    ``M013.reset`` (dprove, 3 builds)
M014   sova   ``M014.eqy``
M016   ctrl   ``M016.reset``
M019   itr    ``M019.eqy``
M020   eq     ``M020.eqy``
M035   wfmt   ``M035.reset`` (3 builds)
M038   wfmt   ``M038.eqy`` and two ``.reset``
M039   tdet   ``M039.eqy``
M040   itr    ``M040.eqy``
M041   pqual  ``M041.reset`` (3 builds)
M042   wfmt   ``M042.eqy`` and two ``.reset``
M044   ppp    ``M044.eqy``
M047   ppp    ``M047.reset`` (fails)
M054   ppp    ``M054.reset``
M058   lregs  ``M058.equiv``
M059   out    ``M059.equiv`` (read_slang)
M100   itr    ``M100.reset``
M104   agc    ``M104.reset`` (dprove, 3 builds)
====== ====== ==================================

Status and known issues
-----------------------

Loop results
~~~~~~~~~~~~

In every loop test the fe, itr, eq, tdet, bmu and dec streams, the events,
the segments, the loop period and the gain loop's codes matched the model.
``make lock`` on the current tree measured the worst lock bit of each test
below, at its three seeds (the line without a suffix, ``_s2`` and ``_s3``).
The target is bit 150 of the 256-bit preamble, with the lock held to the
last bit of the sync mark. The whole run took about five minutes with ``JOBS=3``.

================== ============== ==============================================
Test               Worst lock bit Result
================== ============== ==============================================
lock_20            97, 80, 98     Met on every track
lock_50            107, 93, 86    Met on every track
lock_80            80, 78, 88     Met on every track
lock_default_20    111, 110, 112  Met on every track of 32
lock_default_50    101, 103, 107  Met on every track of 32
lock_default_80    112, 99, 92    Met on every track of 32
gain_p6            105, 118, 106  Met on every track
gain_m6            96, 86, 103    Met on every track
lock_ref80         115, 88, 94    Met on every track
================== ============== ==============================================

No track of these 360 locks late. The same ``make lock`` run covers
``lock_ref80_dc_*`` at seven seeds, with a DC offset of up to 10 codes and
a sector starting up to 15 bits late on a lane of two tracks, where every
track locks by bit 120, and ``lock_ref80_dc_default`` on the 32 tracks of
the default build, where every track locks by bit 128. It also runs the
worst seeds that runs of ``lock_ref`` at other seeds found (``LOCK_WORST``
in the Makefile). At +1% on the reference channel
``lock_ref80_fast_dc_1024`` locks at bit 179 and
``lock_ref80_fast_dc_default_1002`` at bit 154, so the target is missed
there (:doc:`known_issues`). ``lock_ref80_fast_dc_1060``,
``lock_ref80_fast_dc_default_1004`` and ``lock_ref80_fast_default_1002``
lock by bits 126, 127 and 145, the three ``lock_sampled80`` lines that pass
by bits 81, 99 and 114, and ``lock_sampled80_fast_dc_default_1008`` fails on
its three wrong bits. ``lock_ref80_dc_default_1035`` (bit 175 at −1%) joined
the list after that run and was run on its own. The tests keep
AGC_LOOP.ACQ_SHIFT at 10, because a slower gain loop (11) makes gain_m6 lock
late.

vga_range_high locks by bit 91 to 120, and vga_range_low by bit 126 to 162,
because its search first has to raise the code by 80. Both only ask that
every track acquire. In the flywheel tests every track's flywheeled rows
matched the written codewords at exactly the expected shift (0 with WINDOW
= LEN_S, 288 bits late with WINDOW = 320), at 20, 50 and 80 Mb/s and three
seeds, also after the VGA step in the search, the dropout over the
preamble's start and the VGA step in acquisition. The slip tests, the
coefficient access, the asperity, ramp_short, the isolation and the sweeps
pass at all three seeds, and so do ramp_full (ramp_full_s3 with the window
sum at 0.89 of the slip threshold on the postamble, see :doc:`known_issues`,
Weaknesses) and lms_converge (below).

The requirements ask that timing and amplitude do not drift against the
other loops over a long read, but give no figure. lms_converge therefore
takes the lock rule of :doc:`units/itr` as its limit, 0.05 bit in phase and
5% in gain, because a track that drifts past it would no longer count as
locked. The amplitude of a window is the least-squares ratio of the
equalizer output y to the ideal value s of its tentative decisions, so that
the share of weak and strong ideal values in a window does not count as
amplitude. The mean \|y\| of a window moves with that mix alone, since a
window of many strong ideal values has a larger \|y\| at the same gain.
The check does not watch the gain loop's total gain, because the side taps
change the equalizer's gain and the gain loop follows, as :doc:`units/agc`
says.

The test reads 480 rows and compares 60,336 bits per group, as eq_converge
compares 59,400, because counts of about 25 errors per group, mostly in
bursts, would scatter by more than the 30% that the limit allows. The
detuned start lies closer to the adapted taps than the right design,
because the noise rises after the design (:doc:`known_issues`). The test
gave the following figures.

================ ================== ============= ===============
Test             Wrong decisions,   Timing, worst Amplitude,
                 detuned / right    window (bit)  worst window
================ ================== ============= ===============
lms_converge     177 / 173          0.044         4.1%
lms_converge_s2  128 / 149          0.036         3.7%
lms_converge_s3  144 / 135          0.036         4.0%
================ ================== ============= ===============

The check holds every 256-bit window against the target, not against the
first window, as :doc:`units/eq` derives from the lock rule, because the
scatter of single windows alone can move a window 5% from the first. Two
deliberate test bugs, each applied to a copy of the testbench and never to
the product, showed that the check can fail in an 80-row version of the
test, whose streams matched the model. They have not been run on the
480-row test.

======================================== ==================================
Deliberate test bug                      Result of lms_converge
======================================== ==================================
ERR_MIN left at 0 on every track         Fails, tracks 0 and 1 at 6.4% and
                                         7.0% off the target
TRK_SHIFT 15 instead of 12               Fails, tracks 0 and 2 at 6.2% and
                                         5.0% off the target
======================================== ==================================

In the ``.ci/run`` of the current tree ``make test`` passed every test but
the two known failures (see CI stages), so every POST comparison of a
passing test found the streams, events, writer bus and segments equal to
the model's.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Result
   * - every top-level test
     - Own checks pass, POST passes, no assertion fails
   * - slip_old_resync_l1
     - Passes. A slip inside the window of a mark that has matched raises
       no RESYNC_MISS at p = e + 31 of that mark, which the event
       comparison would show as an unexpected ``frm`` event 8
   * - overflow_l1
     - Passes with the cut rule of :doc:`units/out`: row 0 leaves with
       tracks 0 and 1, row 1 carries OVERFLOW, GLB_OVERFLOW_COUNT is 1
   * - late_start_l1
     - Passes. The scoreboard, the stream checker and the model's order check
       order segments by scheduler row, the track's ROW plus its row base
       (:doc:`units/out`)
   * - stall_unsync_l1
     - Passes. The rows go out and the stalled track's segments leave as
       TIMEOUT, led by the furthest flywheeled track
   * - ppp_correct_l1
     - Passes. The Euclidean sector's failing codewords are corrected
       (THRESH is a cost, so a kept event above −THRESH corrects), and the
       mismatched-detector sector's corrections equal the model's
   * - ppp_toggle_l1
     - Passes. GLB_PPP_CFG.ENABLE set and cleared with no track enabled

Verilator
~~~~~~~~~

``make test-verilator`` runs every top-level test that is not tagged
``@slow`` in Verilator, one build per parameter set, which makes 160 tests
in seven builds, the same as in ``make coverage``. Verilator inlines every
testbench task at each call, so the test library is one initial block,
whose statements gate deduplication compares pairwise. The register port
requester is therefore a class, which keeps the block at about 0.9 million
tree nodes, and Verilator runs with
``-fno-dedup`` and takes 14 to 30 s. The largest C++ file (20 MB) compiles
in about two minutes at ``-O0`` and takes far longer at ``-O1``, so that
file alone is compiled at ``-O0`` and the design at ``-O1`` (:doc:`flow`).
The build times below come from a run of ``make test-verilator JOBS=2``
(2 make jobs a build, load average 8 to 16 from other jobs) on lists of 65
tests, which needed five of the seven builds. The one-lane build with two
tracks and the two-lane build with ``STAT_LANE`` were not in it.

=============================== ============ ===============
Build                           Verilator    Total
=============================== ============ ===============
1 lane                          17 s         218 s
1 lane, 2 tracks, 14 taps       16 s         142 s
2 lanes                         25 s         192 s
2 lanes, 3 tracks, 8 taps       26 s         271 s
8 lanes (default)               66 s         480 s
=============================== ============ ===============

The last whole run of ``make test-verilator`` (``JOBS=3``) ran the 75
tests, in six builds, that the lists held then. 67 passed with their POST
comparisons, among them every loop, lock, gain, post-processor, write and
random test and ber_short_l1. The other eight, statistics tests, passed
when rerun on their own with the monitor as it stands. The monitor copies
the store-write fields into variables of their widths before it prints
them, because Verilator leaves stale upper bits in ``$signed`` of the
hierarchical 8-bit ports. No other difference between the two simulators
is left open. Every top-level test of the present lists that is not tagged
``@slow`` also ran in Verilator, with coverage on, in the ``make coverage``
run below.

Coverage
~~~~~~~~

``make coverage`` measures the shipped RTL over every top-level test that is
not tagged ``@slow``, 173 tests in seven Verilator builds with coverage on:
one lane with four and with two tracks, the default eight lanes, two lanes
(once with ``STAT_LANE`` defined), and the sweeps 1/2/14 and 2/3/8.
``verilator_coverage`` merges the data of every test, so a generate branch
that only one build elaborates counts as hit once a test of that build hits
it. Two shipped files are left out of the figures:

* ``rtl/lane/rft_stat_tables.v``: the generated constant table. Its lines
  are table entries, and which of them a run reads depends on the data.
* ``rtl/include/rft_ram_tiling.vh``: constant functions that choose the
  macro tiling, which run only during elaboration.

``rft_sova.v``, ``rft_servo.v`` and ``rft_rdc.v`` hold only instances and assignments and
have no point. The three constant functions at the top of
``rft_ram_1r1w.v`` also run only during elaboration, and their 18 lines are
the file's only points, so it shows none of them hit. They are not excluded.

The figures below are those of the ``.ci/run`` of CI stages (below), on the
current tree. They are per file of ``rtl/``, each point counted once however
many instances and builds have it.

================ ============ ======== ============ ========
File             Lines        %        Branches     %
================ ============ ======== ============ ========
agc              191/192      99.5     87/92        94.6
eq               144/144      100.0    42/42        100.0
eq_lms           68/68        100.0    18/18        100.0
fe               206/215      95.8     36/42        85.7
frm              169/169      100.0    50/50        100.0
frm_track        162/163      99.4     42/44        95.5
itr              194/195      99.5     36/36        100.0
itr_farrow       23/23        100.0    4/4          100.0
itr_loop         73/78        93.6     16/16        100.0
itr_nco          112/113      99.1     43/44        97.7
lane             1/1          100.0    2/2          100.0
lregs            97/97        100.0    32/32        100.0
lregs_count      53/53        100.0    16/16        100.0
lregs_track      121/121      100.0    124/124      100.0
ppp              167/167      100.0    42/42        100.0
ppp_corr         184/184      100.0    40/42        95.2
ppp_energy       83/84        98.8     11/12        91.7
pqual            272/272      100.0    132/132      100.0
pqual_recip      34/34        100.0    0/0          100.0
segbuf           77/77        100.0    38/38        100.0
sova_acs         75/75        100.0    34/34        100.0
sova_acs_unit    1/1          100.0    2/2          100.0
sova_back        24/24        100.0    12/12        100.0
sova_bmu         138/138      100.0    36/36        100.0
sova_pstore      126/152      82.9     46/46        100.0
sova_retime      32/32        100.0    6/6          100.0
sova_surv        7/7          100.0    2/2          100.0
sova_tbk         140/140      100.0    28/28        100.0
stat             305/310      98.4     94/96        97.9
stat_solve       315/322      97.8     179/184      97.3
stat_turn        10/10        100.0    4/4          100.0
tdet             153/153      100.0    46/46        100.0
wfmt             263/263      100.0    62/66        93.9
reset_sync       5/5          100.0    2/2          100.0
ram_1r1w         0/18         0.0      0/0          100.0
srv_acc          9/9          100.0    6/6          100.0
srv_burst        9/9          100.0    6/6          100.0
srv_close        59/59        100.0    10/10        100.0
srv_cond         137/137      100.0    50/50        100.0
srv_div          54/54        100.0    28/28        100.0
srv_frame        128/128      100.0    60/60        100.0
srv_lock         24/24        100.0    25/26        96.2
srv_lpos         69/69        100.0    24/24        100.0
srv_out          29/29        100.0    10/10        100.0
srv_pos          104/112      92.9     15/16        93.8
srv_pulse        121/121      100.0    28/28        100.0
srv_regs         156/156      100.0    44/44        100.0
srv_search       14/14        100.0    22/22        100.0
srv_sums         19/19        100.0    2/2          100.0
srv_weights      54/54        100.0    2/2          100.0
ctrl             112/113      99.1     28/28        100.0
out              323/325      99.4     78/78        100.0
out_status       50/50        100.0    12/12        100.0
out_stream       31/31        100.0    16/16        100.0
whole design     5527/5613    98.5     1830/1860    98.4
================ ============ ======== ============ ========

In that run the 171 tests that are not known failures passed with their
data, and the report found 98.5% of the lines, 98.4% of the branches and
all 190 cover bins hit. Of the two known failures, lock_ref80_fast_dc_1024
leaves its data, and tgt_mu_ref50_l1 stops at its first error and leaves
none.

Besides the constant functions of ``rft_ram_1r1w.v``, the missed lines and
branches lie mostly in the parameter store's register read-back (26 lines),
the front end (9 lines, 6 branches), the servo position unit (8 lines), the
timing loop (5 lines), the gain unit (5 branches), the statistics engine and
solver (12 lines, 7 branches) and the write formatter (4 branches). The
annotated sources (``build/coverage/annotated/``) mark each one, and they
have not been gone through to write tests for them.

``make coverage`` took 1,206 s in that ``.ci/run`` (see CI stages), and most
of it goes to the seven Verilator builds.

CI stages
~~~~~~~~~

``make ci`` runs six stages. The times below are those of a ``.ci/run`` of
the current tree in a clean clone with an empty HOME, on an eight-core
machine with no other job running, 29.8 minutes in all. It ended with exit
0.

=========================== ============ ====================================
Stage                       Time         Content
=========================== ============ ====================================
``make lint``               25 s         Four sizes in Verilator and slang, 37
                                         testbench builds, the C header
``make elab``               1 s          The elaboration check
``make test``               305 s        The model's 191 tests, then 302
                                         tests that are not tagged ``@slow``
                                         and the two known failures
``make coverage``           1,206 s      Seven Verilator builds with coverage,
                                         173 top-level tests (one known
                                         failure left no data), 98.5% of
                                         lines and 98.4% of branches, 190 of
                                         190 bins
``make formal``             36 s         154 proof tasks
``make mutants``            213 s        The whole fault table, 81 rows
=========================== ============ ====================================

``make test-verilator`` (seven builds, every top-level test that is not tagged
``@slow``) runs outside CI. Its last whole run, on lists of 65 tests that
needed five builds, took 21 minutes with ``JOBS=2`` on a machine that other
jobs kept at a load average of about 8 to 16.
